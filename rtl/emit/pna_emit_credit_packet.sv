// Credit packet builder: two raw beats from the credit job and the engine registers.
module pna_emit_credit_packet
  import pna_pkg::*;
  import pna_emit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               credit_packet_valid_i,
    output logic               credit_packet_ready_o,
    input  pna_credit_packet_t credit_packet_i,
    input  pna_regs_t          regs_i,

    output logic      beat_valid_o,
    input  logic      beat_ready_i,
    output pna_beat_t beat_o
);

  `include "pna_assert.svh"

  localparam int unsigned RecordOffset = SegListOffset + SidBytes;  // 78

  logic second_q;
  logic [CreditPacketBytes*8-1:0] frame;

  // ---------------------------------------------------------------------------
  // FRAME
  // ---------------------------------------------------------------------------
  // Fields are big-endian: the first frame byte holds the most significant bits.
  always_comb begin
    frame = '0;

    // Ethernet
    for (int unsigned i = 0; i < 6; i++) begin
      frame[8*i+:8] = regs_i.eth_dst[8*(5-i)+:8];
      frame[8*(6+i)+:8] = regs_i.eth_src[8*(5-i)+:8];
    end
    frame[8*12+:8] = EtherTypeIpv6[15:8];
    frame[8*13+:8] = EtherTypeIpv6[7:0];

    // IPv6
    frame[8*Ip6Offset+:8] = 8'h60;
    frame[8*19+:8] = 8'(CreditPacketPayloadLen);
    frame[8*20+:8] = NextHdrRouting;
    frame[8*21+:8] = regs_i.hop_limit;
    for (int unsigned i = 0; i < SidBytes; i++) begin
      frame[8*(22+i)+:8] = regs_i.src_addr[8*(SidBytes-1-i)+:8];
      frame[8*(DaOffset+i)+:8] = credit_packet_i.ret_sid[8*(SidBytes-1-i)+:8];
    end

    // SRH with one segment, SL 0
    frame[8*SrhOffset+:8] = NextHdrNone;
    frame[8*HdrExtLenOffset+:8] = 8'(CreditPacketHdrExtLen);
    frame[8*56+:8] = RoutingTypeSrh;
    frame[8*60+:8] = credit_packet_i.epoch[15:8];
    frame[8*61+:8] = credit_packet_i.epoch[7:0];
    for (int unsigned i = 0; i < SidBytes; i++) begin
      frame[8*(SegListOffset+i)+:8] = credit_packet_i.ret_sid[8*(SidBytes-1-i)+:8];
    end

    // Record: qid, epoch, count, eight zero bytes
    frame[8*(RecordOffset+1)+:8] = credit_packet_i.qid;
    frame[8*(RecordOffset+2)+:8] = credit_packet_i.epoch[15:8];
    frame[8*(RecordOffset+3)+:8] = credit_packet_i.epoch[7:0];
    frame[8*(RecordOffset+6)+:8] = credit_packet_i.count[15:8];
    frame[8*(RecordOffset+7)+:8] = credit_packet_i.count[7:0];
  end

  // ---------------------------------------------------------------------------
  // BEATS
  // ---------------------------------------------------------------------------
  assign beat_valid_o = credit_packet_valid_i;
  assign beat_o = second_q ?
      '{
          data: DataW'(frame[CreditPacketBytes*8-1:DataW]),
          len_m1: BeatBytesW'(CreditPacketBytes - BeatBytes - 1),
          last: 1'b1
      } :
      '{data: frame[DataW-1:0], len_m1: '1, last: 1'b0};
  assign credit_packet_ready_o = beat_valid_o && beat_ready_i && second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else if (beat_valid_o && beat_ready_i) begin
      second_q <= !second_q;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(
      credit_packet_stable,
      (credit_packet_valid_i && !credit_packet_ready_o) |=> (credit_packet_valid_i && $stable
      (credit_packet_i)))
  `PNA_ASSERT_KNOWN(credit_packet_valid_known, credit_packet_valid_i)

endmodule
