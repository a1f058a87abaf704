// SRV6 FRAME BUILDER
class tb_srv6;
  bit [47:0] eth_dst = 48'h02_00_5e_00_00_01;
  bit [47:0] eth_src = 48'h02_00_5e_00_00_02;
  bit [15:0] ethertype = 16'h86dd;
  bit [3:0] ip_version = 4'd6;
  bit [7:0] traffic_class = 8'h00;
  bit [19:0] flow_label = 20'h0;
  bit [7:0] ip_next = 8'd43;
  bit [7:0] hop_limit = 8'd64;
  bit [127:0] sa = 128'h2001_0db8_0000_0040_0000_0000_0000_0001;
  bit [127:0] da;
  bit [7:0] srh_next = 8'd59;
  int hdr_ext_len = -1;  // -1: from the segment list and TLV bytes
  bit [7:0] routing_type = 8'd4;
  int segments_left = 0;
  int last_entry = -1;  // -1: number of segments minus one
  bit [7:0] flags = 8'h00;
  bit [15:0] tag = 16'h0;
  bit [127:0] segs[$];  // segs[i] is Segment List[i]
  int tlv_bytes = 0;  // padding after the segment list
  bytes_t tlv_data;  // its bytes, zero past the end
  bytes_t payload;
  int length_delta = 0;  // stated IPv6 payload length minus the actual one
  bit da_from_list = 1;  // DA = Segment List[SL] when building

  function int srh_bytes();
    if (hdr_ext_len >= 0) return 8 * (hdr_ext_len + 1);
    return 8 + 16 * segs.size() + tlv_bytes;
  endfunction

  function int header_bytes();
    return 54 + srh_bytes();
  endfunction

  function bytes_t build();
    bytes_t frame;
    int srh_len = 8 + 16 * segs.size() + tlv_bytes;
    int hel = (hdr_ext_len >= 0) ? hdr_ext_len : (srh_len / 8 - 1);
    int le = (last_entry >= 0) ? last_entry : (segs.size() - 1);
    int ip_pay = srh_len + payload.size() + length_delta;
    if (da_from_list && segments_left < segs.size()) da = segs[segments_left];
    push_n(frame, eth_dst, 6);
    push_n(frame, eth_src, 6);
    push_n(frame, ethertype, 2);
    push_n(frame, {ip_version, traffic_class, flow_label}, 4);
    push_n(frame, ip_pay & 16'hffff, 2);
    frame.push_back(ip_next);
    frame.push_back(hop_limit);
    push128(frame, sa);
    push128(frame, da);
    frame.push_back(srh_next);
    frame.push_back(8'(hel));
    frame.push_back(routing_type);
    frame.push_back(8'(segments_left));
    frame.push_back(8'(le));
    frame.push_back(flags);
    push_n(frame, tag, 2);
    foreach (segs[i]) push128(frame, segs[i]);
    for (int i = 0; i < tlv_bytes; i++) frame.push_back((i < tlv_data.size()) ? tlv_data[i] : 0);
    foreach (payload[i]) frame.push_back(payload[i]);
    return frame;
  endfunction
endclass

// Plain Ethernet frame of the given length that is never looked up
function automatic bytes_t plain_frame(tb_rng rng, int len, bit [15:0] ethertype,
                                       int unsigned mark);
  bytes_t frame;
  push_n(frame, 48'h02_00_5e_00_10_01, 6);
  push_n(frame, 48'h02_00_5e_00_10_02, 6);
  push_n(frame, ethertype, 2);
  push_n(frame, mark, 4);
  while (frame.size() < len) frame.push_back(rng.next8());
  while (frame.size() > len) void'(frame.pop_back());
  return frame;
endfunction

// HEADER DECODE
// Field view of a received or expected frame; nothing here is checked, see tb_model.
class tb_hdr;
  int size;
  bit eth_ipv6;
  bit [3:0] ip_version;
  int ip_pay;
  bit [7:0] ip_next;
  bit [127:0] sa;
  bit [127:0] da;
  bit [7:0] srh_next;
  int hel;
  bit [7:0] routing_type;
  int sl;
  int le;
  bit [15:0] tag;
  int srh_bytes;
  int hdr_bytes;

  function new(const ref bytes_t f);
    size = f.size();
    eth_ipv6 = size >= 14 && get16(f, 12) == 16'h86dd;
    if (size >= 62) begin
      ip_version = f[14][7:4];
      ip_pay = get16(f, 18);
      ip_next = f[20];
      sa = get128(f, 22);
      da = get128(f, 38);
      srh_next = f[54];
      hel = f[55];
      routing_type = f[56];
      sl = f[57];
      le = f[58];
      tag = 16'(get16(f, 60));
      srh_bytes = 8 * (hel + 1);
      hdr_bytes = 54 + srh_bytes;
    end
  endfunction

  // the frame is looked up (contract A3)
  function bit looked_up();
    return size > 64 && eth_ipv6 && ip_version == 6 && ip_next == 8'd43 && routing_type == 8'd4;
  endfunction

  function bit [127:0] seg(const ref bytes_t f, input int i);
    if (62 + 16 * i + 16 > f.size()) return '0;
    return get128(f, 62 + 16 * i);
  endfunction
endclass
