// Formal harness of pna_fifo against a reference queue.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_fifo_formal #(
    parameter  int unsigned Depth  = 3,
    parameter  int unsigned Width  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i
);

  logic              in_ready;
  logic              out_valid;
  logic [ Width-1:0] out_data;
  logic [CountW-1:0] count;

  pna_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // REFERENCE QUEUE
  // Entry 0 is the oldest. A push and a pop in one cycle shift and append together.
  logic [Depth-1:0][Width-1:0] ref_q;
  logic [CountW-1:0] ref_count_q;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
    end else if (flush_i) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (pop && (i + 1 < Depth)) begin
        ref_q[i] <= ref_q[i+1];
      end
    end
    if (push) begin
      ref_q[32'(ref_count_q)-32'(pop)] <= in_data_i;
    end
  end

  // FIRST CYCLE IN RESET
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end
`endif

  // PROPERTIES
  `PNA_ASSERT(fifo_ready_iff_not_full, in_ready == (32'(ref_count_q) != Depth))
  `PNA_ASSERT(fifo_valid_iff_not_empty, out_valid == (ref_count_q != '0))
  `PNA_ASSERT(fifo_count_matches, count == ref_count_q)
  `PNA_ASSERT(fifo_head_in_order, out_valid -> (out_data == ref_q[0]))

  // Invariant of the ring, for the unit's own assertions
  logic [31:0] ring_end;

  assign ring_end = 32'(u_fifo.rd_ptr_q) + 32'(u_fifo.count_q);

  `PNA_ASSERT(fifo_count_matches_pointers,
              32'(u_fifo.wr_ptr_q) == ((ring_end >= Depth) ? (ring_end - Depth) : ring_end))

endmodule
