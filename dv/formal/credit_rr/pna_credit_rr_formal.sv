// Formal harness of pna_credit_rr: a queue with batches waiting is served within Width - 1 other takes.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_credit_rr_formal #(
    parameter  int unsigned Width = 5,
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] req_i,
    input logic             take_i,
    input logic [ IdxW-1:0] watch_i  // the request under watch, any index held for the whole run
);

  logic            valid;
  logic [IdxW-1:0] idx;
  logic [IdxW-1:0] take_idx;

  pna_credit_rr #(
      .Width(Width)
  ) u_rr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (req_i),
      .take_i    (take_i),
      .take_idx_i(take_idx),
      .valid_o   (valid),
      .idx_o     (idx)
  );

  // RULES OF USE
  // As in pna_credit_jobs, the choice is registered when no take is made, and a take serves the
  // registered choice while its queue still has a batch waiting.
  logic sel_valid_q;
  logic [IdxW-1:0] sel_idx_q;
  logic [IdxW-1:0] watch_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_idx_q   <= '0;
    end else begin
      sel_valid_q <= valid && !take_i;
      sel_idx_q   <= idx;
    end
  end

  always_ff @(posedge clk_i) begin
    watch_prev_q <= watch_i;
  end

  assign take_idx = sel_idx_q;

  `PNA_ASSUME(take_registered_choice, take_i -> (sel_valid_q && req_i[sel_idx_q]))
  `PNA_ASSUME(watch_in_range, 32'(watch_i) < Width)
  `PNA_ASSUME(watch_fixed, watch_i == watch_prev_q)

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
  // Takes of other queues while the watched one keeps a batch waiting
  logic [3:0] passed_q;
  logic served;

  assign served = take_i && (take_idx == watch_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (!req_i[watch_i] || served) begin
      passed_q <= '0;
    end else if (take_i && (passed_q != '1)) begin
      passed_q <= passed_q + 4'd1;
    end
  end

  `PNA_ASSERT(crr_choice_requested, valid -> req_i[idx])
  `PNA_ASSERT(crr_choice_in_range, valid -> (32'(idx) < Width))
  `PNA_ASSERT(crr_bounded_wait, 32'(passed_q) < Width)

endmodule
