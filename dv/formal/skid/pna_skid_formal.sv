// Formal harness of pna_skid against a reference queue of two entries.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_skid_formal #(
    parameter int unsigned Width = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i
);

  logic             in_ready;
  logic             out_valid;
  logic [Width-1:0] out_data;

  pna_skid #(
      .Width(Width)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  // REFERENCE QUEUE
  logic [1:0][Width-1:0] ref_q;
  logic [1:0] ref_count_q;
  logic push;
  logic pop;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      ref_q[0] <= ref_q[1];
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
  // Ready stays high while the output takes every beat, so the buffer never costs a cycle.
  `PNA_ASSERT(skid_at_most_two, ref_count_q <= 2'd2)
  `PNA_ASSERT(skid_ready_iff_room, in_ready == (ref_count_q != 2'd2))
  `PNA_ASSERT(skid_valid_iff_held, out_valid == (ref_count_q != '0))
  `PNA_ASSERT(skid_head_in_order, out_valid -> (out_data == ref_q[0]))

  // Invariant of the buffer, for the unit's own assertions
  `PNA_ASSERT(skid_read_entry_first, u_skid.full_q[!u_skid.rd_sel_q] -> u_skid.full_q[u_skid.rd_sel_q])
  `PNA_ASSERT(skid_pointers,
              (u_skid.full_q[0] == u_skid.full_q[1]) == (u_skid.wr_sel_q == u_skid.rd_sel_q))

endmodule
