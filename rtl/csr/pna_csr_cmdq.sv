// Command word FIFO in a two-port RAM with a small flop stage at its output.
module pna_csr_cmdq
  import pna_pkg::*;
#(
    parameter  int unsigned Depth  = CmdFifoWords,
    localparam int unsigned AddrW  = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [      31:0] push_data_i,
    output logic              full_o,
    output logic [CountW-1:0] count_o,      // words pushed and not yet popped
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [      31:0] out_data_o
);

  `include "pna_assert.svh"

  // Three output entries let the RAM read run ahead of the consumer with a registered read
  // decision, so the FIFO delivers one word per cycle.
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic [CountW-1:0] count_q;
  logic [CountW-1:0] ram_count_q;
  logic [AddrW-1:0] wr_ptr_q;
  logic [AddrW-1:0] rd_ptr_q;
  logic rd_pend_q;
  logic [OutCountW-1:0] out_count;
  logic push;
  logic write_q;
  logic [31:0] write_data_q;
  logic pop;
  logic ram_read;

  // A word is counted when it is accepted and written into the RAM one cycle later from a register, so
  // the RAM write enable comes from a flop while the space and the full flag already include the word.
  assign full_o = (count_q == CountW'(Depth));
  assign count_o = count_q;
  assign push = push_i && !full_o;
  assign pop = out_valid_o && out_ready_i;
  assign ram_read = (ram_count_q != '0) && ((32'(out_count) + 32'(rd_pend_q)) < OutDepth);

  // ---------------------------------------------------------------------------
  // POINTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      ram_count_q <= '0;
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      rd_pend_q   <= 1'b0;
      write_q     <= 1'b0;
    end else begin
      count_q     <= count_q + CountW'(push) - CountW'(pop);
      ram_count_q <= ram_count_q + CountW'(write_q) - CountW'(ram_read);
      rd_pend_q   <= ram_read;
      write_q     <= push;
      if (write_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_data_q <= push_data_i;
  end

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  logic [31:0] ram_rdata;

  pna_ram_1r1w #(
      .Depth(Depth),
      .Width(32)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_q),
      .waddr_i(wr_ptr_q),
      .wdata_i(write_data_q),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  logic out_room;

  pna_fifo #(
      .Depth(OutDepth),
      .Width(32)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_pend_q),
      .in_ready_o (out_room),
      .in_data_i  (ram_rdata),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (out_count)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(out_has_room, rd_pend_q |-> out_room)
  `PNA_ASSERT(count_in_range, 32'(count_q) <= Depth)
  `PNA_ASSERT(ram_count_bounded, ram_count_q <= count_q)
  `PNA_ASSERT(occupancy_consistent,
              32'(count_q) == (32'(ram_count_q) + 32'(write_q) + 32'(rd_pend_q) + 32'(out_count)))
  `PNA_ASSERT_KNOWN(push_known, push_i)
  `PNA_ASSERT_KNOWN(out_ready_known, out_ready_i)

endmodule
