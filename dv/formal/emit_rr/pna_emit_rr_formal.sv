// Formal harness of pna_emit_rr: a request held high is served within Width - 1 other takes.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_emit_rr_formal #(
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

  pna_emit_rr #(
      .Width(Width)
  ) u_rr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .take_i (take_i),
      .valid_o(valid),
      .idx_o  (idx)
  );

  // RULES OF USE
  // The scheduler takes only a valid pick and never in two cycles running.
  logic take_prev_q;
  logic [IdxW-1:0] watch_prev_q;
  logic [Width-1:0] req_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_prev_q <= 1'b0;
      req_prev_q  <= '0;
    end else begin
      take_prev_q <= take_i;
      req_prev_q  <= req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    watch_prev_q <= watch_i;
  end

  `PNA_ASSUME(take_valid_pick, take_i -> valid)
  `PNA_ASSUME(take_spaced, !(take_i && take_prev_q))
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
  // Takes of other requests while the watched one stays high
  logic [3:0] passed_q;
  logic served;

  assign served = take_i && (idx == watch_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (!req_i[watch_i] || served) begin
      passed_q <= '0;
    end else if (take_i && (passed_q != '1)) begin
      passed_q <= passed_q + 4'd1;
    end
  end

  `PNA_ASSERT(rr_pick_was_requested, valid -> req_prev_q[idx])
  `PNA_ASSERT(rr_pick_in_range, valid -> (32'(idx) < Width))
  `PNA_ASSERT(rr_bounded_wait, 32'(passed_q) < Width)

endmodule
