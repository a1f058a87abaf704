// ID REGISTER
// "PNA" and release 1.0, as the interface specification gives it
localparam bit [31:0] IdRelease = 32'h504e_4110;

// RANDOM NUMBERS
// A private xorshift generator keeps every run reproducible from its seed alone.
class tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 64'h1;
    void'(next64());
  endfunction

  function longint unsigned next64();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  function int unsigned next32();
    longint unsigned value = next64();
    return value[63:32];
  endfunction

  // uniform in lo..hi
  function int unsigned range(int unsigned lo, int unsigned hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = longint'(hi) - longint'(lo) + 1;
    return lo + int'(next64() % span);
  endfunction

  function bit chance(int unsigned pct);
    return range(0, 99) < pct;
  endfunction

  function byte unsigned next8();
    return next32() & 8'hff;
  endfunction
endclass

// BYTE STRINGS
typedef byte unsigned bytes_t[$];

function automatic bit [127:0] get128(const ref bytes_t b, input int off);
  bit [127:0] value = '0;
  for (int i = 0; i < 16; i++) value = {value[119:0], b[off+i]};
  return value;
endfunction

function automatic int unsigned get16(const ref bytes_t b, input int off);
  return {b[off], b[off+1]};
endfunction

function automatic int unsigned get32(const ref bytes_t b, input int off);
  return {b[off], b[off+1], b[off+2], b[off+3]};
endfunction

function automatic void put128(ref bytes_t b, input int off, input bit [127:0] value);
  for (int i = 0; i < 16; i++) b[off+i] = value[127-8*i-:8];
endfunction

function automatic void put16(ref bytes_t b, input int off, input int unsigned value);
  b[off]   = value[15:8];
  b[off+1] = value[7:0];
endfunction

function automatic void put32(ref bytes_t b, input int off, input int unsigned value);
  for (int i = 0; i < 4; i++) b[off+i] = value[31-8*i-:8];
endfunction

function automatic void push128(ref bytes_t b, input bit [127:0] value);
  for (int i = 0; i < 16; i++) b.push_back(value[127-8*i-:8]);
endfunction

function automatic void push_n(ref bytes_t b, input longint unsigned value, input int nbytes);
  for (int i = nbytes - 1; i >= 0; i--) b.push_back(8'((value >> (8 * i)) & 8'hff));
endfunction

function automatic bit bytes_equal(const ref bytes_t a, const ref bytes_t b);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

// first differing byte, -1 when equal
function automatic int bytes_diff(const ref bytes_t a, const ref bytes_t b);
  int n = (a.size() < b.size()) ? a.size() : b.size();
  for (int i = 0; i < n; i++) if (a[i] != b[i]) return i;
  if (a.size() != b.size()) return n;
  return -1;
endfunction

function automatic string bytes_hex(const ref bytes_t b, input int off, input int n);
  string s = "";
  for (int i = off; i < off + n && i < b.size(); i++) s = {s, $sformatf("%02x", b[i])};
  return s;
endfunction

// IPV6 TEXT FORM
function automatic int hex_digit(byte c);
  if (c >= "0" && c <= "9") return c - "0";
  if (c >= "a" && c <= "f") return c - "a" + 10;
  if (c >= "A" && c <= "F") return c - "A" + 10;
  return -1;
endfunction

// Parses "fc00:a:1:17::" or "fc00:a:1:17::/64"; plen is 128 when absent, -1 on a syntax error.
function automatic bit [127:0] ip6_parse(input string text, output int plen);
  bit [15:0] head[$];
  bit [15:0] tail[$];
  bit seen_gap = 0;
  string addr = text;
  int slash = -1;
  int i = 0;
  bit [127:0] value = '0;
  plen = 128;
  for (int k = 0; k < text.len(); k++) if (text.getc(k) == "/") slash = k;
  if (slash >= 0) begin
    addr = text.substr(0, slash - 1);
    plen = text.substr(slash + 1, text.len() - 1).atoi();
  end
  while (i < addr.len()) begin
    int digits = 0;
    bit [15:0] group = 0;
    if (addr.getc(i) == ":") begin
      if (i + 1 < addr.len() && addr.getc(i + 1) == ":") begin
        seen_gap = 1;
        i += 2;
        continue;
      end
      i++;
      continue;
    end
    while (i < addr.len() && hex_digit(
        addr.getc(i)
    ) >= 0) begin
      group = {group[11:0], 4'(hex_digit(addr.getc(i)))};
      digits++;
      i++;
    end
    if (digits == 0 || digits > 4) begin
      plen = -1;
      return '0;
    end
    if (seen_gap) tail.push_back(group);
    else head.push_back(group);
  end
  if (head.size() + tail.size() > 8 || (!seen_gap && head.size() != 8)) begin
    plen = -1;
    return '0;
  end
  foreach (head[k]) value[127-16*k-:16] = head[k];
  foreach (tail[k]) value[16*(tail.size()-1-k)+:16] = tail[k];
  return value;
endfunction

function automatic string ip6_str(bit [127:0] value);
  string s = "";
  for (int k = 0; k < 8; k++) begin
    s = {s, $sformatf("%0x", value[127-16*k-:16])};
    if (k < 7) s = {s, ":"};
  end
  return s;
endfunction

function automatic bit [127:0] prefix_mask(int plen);
  bit [127:0] mask = '0;
  for (int k = 0; k < plen && k < 128; k++) mask[127-k] = 1'b1;
  return mask;
endfunction

// PCAP FILES
class tb_pcap_writer;
  int fd;

  function new(string path);
    fd = $fopen(path, "wb");
    if (fd == 0) $fatal(1, "TB: cannot open %s", path);
    put_le(32'ha1b2c3d4);
    put_le(32'h0004_0002);
    put_le(0);
    put_le(0);
    put_le(65535);
    put_le(1);
  endfunction

  function void put_le(int unsigned value);
    // version 2.4 is written as two 16-bit fields
    $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function void write(const ref bytes_t frame, input longint unsigned cycle);
    put_le(int'(cycle / 1000000));
    put_le(int'(cycle % 1000000));
    put_le(frame.size());
    put_le(frame.size());
    foreach (frame[i]) $fwrite(fd, "%c", frame[i]);
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass

// Reads every record of a pcap file (either byte order, Ethernet link type).
function automatic int pcap_read(input string path, ref bytes_t frames[$]);
  int fd = $fopen(path, "rb");
  bytes_t hdr;
  bit swap;
  int ch;
  if (fd == 0) return -1;
  for (int i = 0; i < 24; i++) begin
    ch = $fgetc(fd);
    if (ch < 0) begin
      $fclose(fd);
      return -1;
    end
    hdr.push_back(8'(ch));
  end
  if (hdr[0] == 8'hd4 && hdr[1] == 8'hc3) swap = 0;
  else if (hdr[0] == 8'ha1 && hdr[1] == 8'hb2) swap = 1;
  else begin
    $fclose(fd);
    return -1;
  end
  forever begin
    bytes_t rec;
    bytes_t frame;
    int unsigned incl;
    for (int i = 0; i < 16; i++) begin
      ch = $fgetc(fd);
      if (ch < 0) break;
      rec.push_back(8'(ch));
    end
    if (rec.size() == 0) break;
    if (rec.size() != 16) begin
      $fclose(fd);
      return -1;
    end
    incl = swap ? {rec[8], rec[9], rec[10], rec[11]} : {rec[11], rec[10], rec[9], rec[8]};
    for (int unsigned i = 0; i < incl; i++) begin
      ch = $fgetc(fd);
      if (ch < 0) begin
        $fclose(fd);
        return -1;
      end
      frame.push_back(8'(ch));
    end
    frames.push_back(frame);
  end
  $fclose(fd);
  return frames.size();
endfunction
