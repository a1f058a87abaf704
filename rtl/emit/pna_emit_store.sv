// Emit buffer for one aggregate, with the header fields the packer needs.
module pna_emit_store
  import pna_pkg::*;
  import pna_emit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Fill
    input logic               clear_i,
    input logic               wr_valid_i,
    input logic [BufIdxW-1:0] wr_idx_i,
    input logic [  DataW-1:0] wr_data_i,
    input logic               wr_live_i,   // forwarded line after line 0
    input logic               wr_open_i,   // the buffer is filled, from flops

    // Packer read, data valid in the next cycle only
    input  logic               rd_en_i,
    input  logic [BufIdxW-1:0] rd_idx_i,
    input  logic               rd_fetch_i,  // the read fetches a new line, for the assertions
    output logic [  DataW-1:0] rd_data_o,

    // Line presence and header fields
    output logic [AggMaxLines-1:0] present_o,      // written in an earlier cycle
    output logic                   head_valid_o,
    output logic [            1:0] head_full_o,    // full header beats, H div 64
    output logic [    HdrRotW-1:0] head_rot_o,     // H mod 64 = 8 * rot + 6
    output logic [      DataW-1:0] head_rewrite_o
);

  `include "pna_assert.svh"

  localparam int unsigned NumSegs = MaxSegLeft;  // Segment List[0] to [6] can become the DA

  // ---------------------------------------------------------------------------
  // LINE RAM
  // ---------------------------------------------------------------------------
  // Header line 0 is held in flops for the rewrite, so the RAM holds lines 1 to 34. While the buffer
  // is filled the RAM is written in every cycle, and a cycle without a line writes a spare row, which
  // the 64-row register files have anyway. The forwarded line's match then steers only the address,
  // and the write enable comes from flops.
  localparam int unsigned SpareRow = BufRamLines;

  localparam int unsigned BypassSlices = DataW / 64;

  logic ram_line;
  logic [BufRamAddrW-1:0] ram_waddr;
  logic [DataW-1:0] ram_rdata;
  logic [BypassSlices-1:0] bypass_q;
  logic [DataW-1:0] wr_data_q;
  logic bypass_hit;

  assign ram_line  = wr_valid_i && (wr_idx_i != '0);
  assign ram_waddr = ram_line ? BufRamAddrW'(wr_idx_i - 1'b1) : BufRamAddrW'(SpareRow);

  pna_ram_1r1w #(
      .Depth(BufRamDepth),
      .Width(DataW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_open_i),
      .waddr_i(ram_waddr),
      .wdata_i(wr_data_i),
      .re_i   (rd_en_i),
      .raddr_i(BufRamAddrW'(rd_idx_i - 1'b1)),
      .rdata_o(ram_rdata)
  );

  // A read of the line written in the same cycle takes the write data, because the RAM returns the
  // old word. The write data is registered in every cycle, without an enable, so that no late read
  // or write decision reaches its 512 flops. Only forwarded lines after line 0 are read in the cycle
  // they are written.
  assign bypass_hit = wr_live_i && (wr_idx_i == rd_idx_i);

  always_ff @(posedge clk_i) begin
    wr_data_q <= wr_data_i;
  end

  // The bypass select has one flop per 64 bits, kept apart, so that no deep buffer tree lies between
  // the select and the 512-bit mux that feeds the packer.
  for (genvar slice = 0; slice < BypassSlices; slice++) begin : g_bypass
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_q[slice] <= 1'b0;
      end else begin
        bypass_q[slice] <= bypass_hit;
      end
    end

    assign rd_data_o[slice*64+:64] = bypass_q[slice] ? wr_data_q[slice*64+:64] :
        ram_rdata[slice*64+:64];
  end

  // ---------------------------------------------------------------------------
  // PRESENCE
  // ---------------------------------------------------------------------------
  logic [AggMaxLines-1:0] present_q;
  logic [AggMaxLines-1:0] wr_onehot;

  always_comb begin
    wr_onehot = '0;
    if (wr_valid_i) begin
      wr_onehot[wr_idx_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else if (clear_i) begin
      present_q <= wr_onehot;
    end else begin
      present_q <= present_q | wr_onehot;
    end
  end

  assign present_o = present_q;

  // ---------------------------------------------------------------------------
  // HEADER LINE 0
  // ---------------------------------------------------------------------------
  logic [DataW-1:0] head_q;
  logic [7:0] ext_len;
  logic [7:0] seg_left;
  logic [4:0] head_words;  // H div 8 = 7 + hdr ext len; H mod 8 is always 6

  // Until line 0 is in, the register takes every line offered, so its load enable is a flop. Line 0
  // sets its presence bit in the cycle it is written, and the register holds it from then on.
  always_ff @(posedge clk_i) begin
    if (!present_q[0]) begin
      head_q <= wr_data_i;
    end
  end

  assign head_valid_o = present_q[0];
  assign ext_len = head_q[8*HdrExtLenOffset+:8];
  assign seg_left = head_q[8*SegLeftOffset+:8];
  assign head_words = 5'd7 + ext_len[4:0];
  assign head_full_o = head_words[4:3];
  assign head_rot_o = head_words[2:0];

  // ---------------------------------------------------------------------------
  // NEXT SEGMENT
  // ---------------------------------------------------------------------------
  // Segment List[SL-1] starts at byte 46 + 16 * SL and can straddle header lines. Each byte loads the
  // write data in every cycle until its own header line is present, and holds from then on, as head_q
  // does. The line comes from SL in head_q, so the load enables are flops. Before line 0 is in, that
  // SL follows the write data and means nothing, but no header line is present then and every byte
  // loads.
  localparam int unsigned HdrLineW = 2;

  logic [SidW-1:0] da_q;
  logic [SidW-1:0] da_d;
  logic [SidBytes-1:0][HdrLineW-1:0] da_line;
  logic [SidBytes-1:0] da_load;
  logic [7:0] wr_seg_left;

  // Source line of each byte
  always_comb begin
    for (int unsigned j = 0; j < SidBytes; j++) begin
      da_line[j] = '0;
      for (int unsigned s = 0; s < NumSegs; s++) begin
        // Frame byte of byte j of Segment List[s]; byte 0 is the most significant
        automatic int unsigned pos = SegListOffset + SidBytes * s + j;
        if (seg_left == 8'(s + 1)) begin
          da_line[j] = HdrLineW'(pos >> BeatBytesW);
        end
      end
      da_load[j] = !present_q[BufIdxW'(da_line[j])];
    end
  end

  // Byte select, with SL taken from line 0 itself while line 0 is written. An SL out of range selects
  // Segment List[0], so that the load never depends on the write data.
  assign wr_seg_left = present_q[0] ? seg_left : wr_data_i[8*SegLeftOffset+:8];

  always_comb begin
    da_d = da_q;
    for (int unsigned j = 0; j < SidBytes; j++) begin
      if (da_load[j]) begin
        for (int unsigned s = 0; s < NumSegs; s++) begin
          automatic int unsigned pos = SegListOffset + SidBytes * s + j;
          if ((s == 0) || (wr_seg_left == 8'(s + 1))) begin
            da_d[8*(SidBytes-1-j)+:8] = wr_data_i[8*(pos&(BeatBytes-1))+:8];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    da_q <= da_d;
  end

  // ---------------------------------------------------------------------------
  // REWRITE
  // ---------------------------------------------------------------------------
  always_comb begin
    head_rewrite_o = head_q;
    for (int unsigned j = 0; j < SidBytes; j++) begin
      head_rewrite_o[8*(DaOffset+j)+:8] = da_q[8*(SidBytes-1-j)+:8];
    end
    head_rewrite_o[8*SegLeftOffset+:8] = seg_left - 1'b1;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(write_in_range, wr_valid_i |-> (32'(wr_idx_i) < AggMaxLines))
  `PNA_ASSERT(
      fetch_present,
      rd_fetch_i |-> rd_en_i && (present_q[rd_idx_i] || (wr_live_i && (wr_idx_i == rd_idx_i))))
  `PNA_ASSERT(read_in_range, rd_en_i |-> (rd_idx_i != '0) && (32'(rd_idx_i) < AggMaxLines))
  `PNA_ASSERT(live_write_later_line, wr_live_i |-> wr_valid_i && (wr_idx_i != '0))
  `PNA_ASSERT(write_when_open, wr_valid_i |-> wr_open_i)
  `PNA_ASSERT(head_not_at_clear, (wr_valid_i && (wr_idx_i == '0)) |-> !clear_i)
  `PNA_ASSERT(
      header_in_order,
      (wr_valid_i && (wr_idx_i != '0) && (wr_idx_i < BufIdxW'(HdrLines))) |-> (present_q[0] && !clear_i))
  `PNA_ASSERT(header_length_legal, head_valid_o |-> (ext_len <= 8'd16) && (ext_len >= 8'd2))
  `PNA_ASSERT(segments_left_legal,
              head_valid_o |-> (seg_left >= 8'd1) && (seg_left <= 8'(MaxSegLeft)))
  // A header line is written once, so a byte that holds its line is never owed a later write, and
  // Segment List[SL-1] lies inside the header, so it is whole once the packer's carry line is in.
  `PNA_ASSERT(header_line_once, (wr_valid_i && (32'(wr_idx_i) < HdrLines)) |-> !present_q[wr_idx_i])
  `PNA_ASSERT(next_segment_whole,
              (head_valid_o && present_q[BufIdxW'(head_full_o)]) |-> (da_load == '0))
  `PNA_ASSERT_KNOWN(write_known, wr_valid_i)
  `PNA_ASSERT_KNOWN(read_known, rd_en_i)

endmodule
