// Frame builders and the reference model of the output stage's frames.
package emit_tb_pkg;

  import pna_pkg::*;

  typedef byte unsigned bytes_t[$];

  // Ethernet source byte 6 tells the scoreboard which class a frame belongs to
  localparam byte unsigned MarkAgg = 8'ha6;
  localparam byte unsigned MarkPass = 8'h9a;
  localparam byte unsigned MarkRepl = 8'hb7;
  localparam byte unsigned MarkCredit = 8'hc8;

  // Expected frame with its ordering key
  class exp_frame;
    bytes_t bytes;
    int     slot;
    bit     forbidden;  // a slot whose completion failed its length check: must never leave
    int     rel_cycle;
    int     need_cycle;  // lines for the first two beats and data line 0 forwarded, verdict in
    int     gid;
  endclass

  function automatic byte unsigned rand_byte();
    return 8'($urandom_range(0, 255));
  endfunction

  function automatic bytes_t rand_bytes(int n);
    bytes_t b;
    for (int i = 0; i < n; i++) begin
      b.push_back(rand_byte());
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // CONSUMER STALLS
  // ---------------------------------------------------------------------------
  `include "pna_tb_stall.svh"

  // ---------------------------------------------------------------------------
  // REDUCE HEADER
  // ---------------------------------------------------------------------------
  // Ethernet, IPv6 and an SRH of 8 * (ext + 1) bytes with last_entry + 1 segments; the active
  // segment is Segment List[sl] and equals the DA. Bytes past the segment list are TLV padding.
  function automatic bytes_t reduce_header(int qid, int slot, int serial, int ext, int last_entry,
                                           int sl, int pay_bytes);
    bytes_t h;
    int hlen;
    int plen;
    hlen = 62 + 8 * ext;
    plen = 8 * (ext + 1) + pay_bytes;
    h = rand_bytes(hlen);
    h[6] = MarkAgg;
    h[7] = 8'(qid);
    h[8] = 8'(slot);
    h[9] = 8'(serial >> 16);
    h[10] = 8'(serial >> 8);
    h[11] = 8'(serial);
    h[12] = 8'h86;
    h[13] = 8'hdd;
    h[14] = 8'h60;
    h[15] = 8'h00;
    h[16] = 8'h00;
    h[17] = 8'h00;
    h[18] = 8'(plen >> 8);
    h[19] = 8'(plen);
    h[20] = 8'd43;
    h[54] = 8'd59;
    h[55] = 8'(ext);
    h[56] = 8'd4;
    h[57] = 8'(sl);
    h[58] = 8'(last_entry);
    h[59] = 8'h00;
    for (int i = 0; i < 16; i++) begin
      h[38+i] = h[62+16*sl+i];
    end
    return h;
  endfunction

  // Aggregate per the specification: SL minus one, DA = Segment List[SL - 1], payload = result.
  function automatic bytes_t aggregate_frame(bytes_t hdr, bytes_t payload);
    bytes_t f;
    int sl;
    f = hdr;
    sl = int'(hdr[57]);
    f[57] = 8'(sl - 1);
    for (int i = 0; i < 16; i++) begin
      f[38+i] = hdr[62+16*(sl-1)+i];
    end
    foreach (payload[i]) f.push_back(payload[i]);
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // CREDIT PACKET
  // ---------------------------------------------------------------------------
  function automatic bytes_t credit_frame(pna_credit_packet_t c, pna_regs_t r);
    bytes_t f;
    for (int i = 0; i < 94; i++) f.push_back(8'h00);
    for (int i = 0; i < 6; i++) begin
      f[i]   = r.eth_dst[8*(5-i)+:8];
      f[6+i] = r.eth_src[8*(5-i)+:8];
    end
    f[12] = 8'h86;
    f[13] = 8'hdd;
    f[14] = 8'h60;
    f[18] = 8'd0;
    f[19] = 8'd40;
    f[20] = 8'd43;
    f[21] = r.hop_limit;
    for (int i = 0; i < 16; i++) begin
      f[22+i] = r.src_addr[8*(15-i)+:8];
      f[38+i] = c.ret_sid[8*(15-i)+:8];
      f[62+i] = c.ret_sid[8*(15-i)+:8];
    end
    f[54] = 8'd59;
    f[55] = 8'd2;
    f[56] = 8'd4;
    f[57] = 8'd0;
    f[58] = 8'd0;
    f[59] = 8'd0;
    f[60] = c.epoch[15:8];
    f[61] = c.epoch[7:0];
    f[78] = 8'd0;
    f[79] = c.qid;
    f[80] = c.epoch[15:8];
    f[81] = c.epoch[7:0];
    f[82] = 8'd0;
    f[83] = 8'd0;
    f[84] = c.count[15:8];
    f[85] = c.count[7:0];
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // BEATS AND LINES
  // ---------------------------------------------------------------------------
  function automatic logic [DataW-1:0] line_of(bytes_t b, int line);
    logic [DataW-1:0] d;
    d = '0;
    for (int i = 0; i < 64; i++) begin
      if (64 * line + i < b.size()) d[8*i+:8] = b[64*line+i];
    end
    return d;
  endfunction

  function automatic pna_beat_t beat_of(bytes_t b, int idx);
    pna_beat_t x;
    int rem;
    rem = b.size() - 64 * idx;
    x.data = line_of(b, idx);
    x.last = (rem <= 64);
    x.len_m1 = (rem >= 64) ? 6'd63 : 6'(rem - 1);
    return x;
  endfunction

  function automatic int num_beats(bytes_t b);
    return (b.size() + 63) / 64;
  endfunction

  // First differing byte, or -1
  function automatic int first_diff(bytes_t a, bytes_t b);
    int n;
    n = (a.size() < b.size()) ? a.size() : b.size();
    for (int i = 0; i < n; i++) begin
      if (a[i] != b[i]) return i;
    end
    if (a.size() != b.size()) return n;
    return -1;
  endfunction

  // Where two frames differ: byte, beat and both values
  function automatic string diff_text(bytes_t got, bytes_t want, int d);
    string g;
    string w;
    g = (d < got.size()) ? $sformatf("%02h", got[d]) : "none";
    w = (d < want.size()) ? $sformatf("%02h", want[d]) : "none";
    return $sformatf("byte %0d (beat %0d): %s, expected %s", d, d / 64, g, w);
  endfunction

endpackage
