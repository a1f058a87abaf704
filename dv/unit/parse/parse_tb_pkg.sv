// Frame builder and byte-level reference model for the intake testbench.
package parse_tb_pkg;

  import pna_pkg::*;

  typedef byte unsigned bytes_t[$];

  // ---------------------------------------------------------------------------
  // FRAME SETTINGS
  // ---------------------------------------------------------------------------
  class FrameCfg;
    int ethertype = 'h86dd;
    int version = 6;
    int next_hdr = 43;
    int rtype = 4;
    int hel = 4;  // SRH bytes = 8 * (hel + 1)
    int last_entry = 1;
    int sl = 1;
    bit da_is_seg = 1'b1;  // DA equals Segment List[SL]
    int da_flip = -1;  // byte of DA that differs when da_is_seg is 0, at random when < 0
    int tag = 0;
    int pay_len = 64;
    int plen_delta = 0;  // stated IPv6 payload length minus the real one
    int len_delta = 0;  // bytes added to (or removed from) the built frame
    int total_len = -1;  // when >= 0, the frame is cut or padded to this length
    bytes_t payload;  // when not empty, used as the payload

    // Smallest well-formed SRH for a number of segments, plus TLV bytes
    function void set_segments(int segments, int tlv_words);
      last_entry = segments - 1;
      hel        = 2 * segments + tlv_words;
      if (sl > last_entry) sl = last_entry;
    endfunction
  endclass

  function automatic byte unsigned rand_byte();
    return byte'($urandom_range(255, 0));
  endfunction

  function automatic bytes_t build_frame(FrameCfg c);
    bytes_t d;
    bytes_t srh;
    int     srh_bytes;
    int     plen;
    int     seg_at;

    srh_bytes = 8 * (c.hel + 1);
    plen      = srh_bytes + c.pay_len + c.plen_delta;
    if (plen < 0) plen = 0;
    if (plen > 65535) plen = 65535;

    // Ethernet
    repeat (12) d.push_back(rand_byte());
    d.push_back(byte'(c.ethertype >> 8));
    d.push_back(byte'(c.ethertype));

    // IPv6
    d.push_back(byte'((c.version << 4) | $urandom_range(15, 0)));
    repeat (3) d.push_back(rand_byte());
    d.push_back(byte'(plen >> 8));
    d.push_back(byte'(plen));
    d.push_back(byte'(c.next_hdr));
    d.push_back(byte'(64));
    repeat (32) d.push_back(rand_byte());  // SA and DA, DA set below

    // SRH with segments and TLV bytes at random
    for (int i = 0; i < srh_bytes; i++) srh.push_back(rand_byte());
    srh[0] = 8'd59;
    srh[1] = byte'(c.hel);
    srh[2] = byte'(c.rtype);
    srh[3] = byte'(c.sl);
    srh[4] = byte'(c.last_entry);
    srh[5] = 8'd0;
    srh[6] = byte'(c.tag >> 8);
    srh[7] = byte'(c.tag);
    // A mismatching DA differs from the segment in one bit
    seg_at = 8 + 16 * c.sl;
    if (seg_at + 16 <= srh_bytes) begin
      for (int i = 0; i < 16; i++) d[38+i] = srh[seg_at+i];
      if (!c.da_is_seg) begin
        int flip_byte;
        flip_byte = (c.da_flip >= 0) ? c.da_flip : $urandom_range(15, 0);
        d[38+flip_byte] = d[38+flip_byte] ^ byte'(1 << $urandom_range(7, 0));
      end
    end
    foreach (srh[i]) d.push_back(srh[i]);

    // Payload
    if (c.payload.size() != 0) begin
      foreach (c.payload[i]) d.push_back(c.payload[i]);
    end else begin
      repeat (c.pay_len) d.push_back(rand_byte());
    end

    // Length changes
    if (c.len_delta > 0) repeat (c.len_delta) d.push_back(rand_byte());
    if (c.len_delta < 0) repeat (-c.len_delta) void'(d.pop_back());
    if (c.total_len >= 0) begin
      while (d.size() > c.total_len) void'(d.pop_back());
      while (d.size() < c.total_len) d.push_back(rand_byte());
    end
    return d;
  endfunction

  // Any frame at random that is not looked up: other EtherType, version, next header,
  // routing type, or one beat long
  function automatic bytes_t build_other(int kind, int len);
    FrameCfg c;
    c = new();
    c.total_len = len;
    unique case (kind)
      0: c.ethertype = 'h0800;
      1: c.version = 4;
      2: c.next_hdr = 17;
      3: c.rtype = 3;
      default: c.total_len = (len > 64) ? 64 : len;
    endcase
    return build_frame(c);
  endfunction

  // Malformed SRH checks
  localparam int BadLastEntry = 1;  // last entry > 7
  localparam int BadSl = 2;  // SL > last entry
  localparam int BadSrhSize = 4;  // SRH bytes < 8 + 16 * (last entry + 1)
  localparam int BadHdrSize = 8;  // H > 192
  localparam int BadPlen = 16;  // IPv6 payload length < SRH bytes
  localparam int BadShort = 32;  // frame ends before byte H

  // ---------------------------------------------------------------------------
  // CONSUMER STALLS
  // ---------------------------------------------------------------------------
  `include "pna_tb_stall.svh"

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // Classification, malformed checks and lengths, computed on the frame's bytes
  class Frame;
    int            id;
    bytes_t        data;
    int            len;

    // Model results
    bit            lkup;
    int            hel;
    int            srh_bytes;
    int            h;
    int            plen;
    int            stated;
    bit            len_err;
    bit            malformed;
    int            bad_mask;  // one bit per malformed check
    bit            da_match;
    bit            sl_zero;
    int            pay_bytes;
    int            hdr_end_beat;  // beat holding byte H - 1, or the last beat if earlier

    // Decision chosen by the test
    pna_decision_t dec;
    pna_steer_e    steer;

    // Observed along the way
    int            beat_cycle                                                            [$];
    int            lkup_cycle;
    bit            ver;
    bit            rel_seen;
    int            rel_cycle;
    int            dec_cycle;

    function new(int id, bytes_t data);
      this.id   = id;
      this.data = data;
      this.len  = data.size();
      model();
      dec       = '0;
      dec.steer = SteerPass;
      steer     = SteerPass;
    endfunction

    function int byte_at(int i);
      return (i < len) ? int'(data[i]) : 0;
    endfunction

    function void model();
      int sl;
      int last_entry;
      int seg_at;
      lkup = (len > 64) && (byte_at(12) == 'h86) && (byte_at(13) == 'hdd) &&
          ((byte_at(14) >> 4) == 6) && (byte_at(20) == 43) && (byte_at(56) == 4);
      hel = byte_at(55);
      sl = byte_at(57);
      last_entry = byte_at(58);
      srh_bytes = 8 * (hel + 1);
      h = 54 + srh_bytes;
      plen = (byte_at(18) << 8) | byte_at(19);
      stated = 54 + plen;
      len_err = (len != stated);
      bad_mask = 0;
      if (last_entry > 7) bad_mask |= BadLastEntry;
      if (sl > last_entry) bad_mask |= BadSl;
      if (srh_bytes < 8 + 16 * (last_entry + 1)) bad_mask |= BadSrhSize;
      if (h > 192) bad_mask |= BadHdrSize;
      if (plen < srh_bytes) bad_mask |= BadPlen;
      if (len < h) bad_mask |= BadShort;
      malformed = (bad_mask != 0);
      sl_zero   = (sl == 0);
      seg_at    = 62 + 16 * sl;
      da_match  = (seg_at + 16 <= len);
      for (int i = 0; i < 16; i++) begin
        if (byte_at(38 + i) != byte_at(seg_at + i)) da_match = 1'b0;
      end
      pay_bytes    = (plen - srh_bytes) & 'hffff;
      hdr_end_beat = (h - 1) / 64;
      if ((len - 1) / 64 < hdr_end_beat) hdr_end_beat = (len - 1) / 64;
    endfunction

    function int beats();
      return (len + 63) / 64;
    endfunction

    // Header lines that the accumulator stream carries raw
    function int hdr_beats();
      return (h + 63) / 64;
    endfunction

    function bit is_complete_accum();
      return (steer == SteerAccum) && dec.complete;
    endfunction
  endclass

endpackage
