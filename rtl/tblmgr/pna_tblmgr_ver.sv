// Live table version, frames in flight per version and the commit sequence.
module pna_tblmgr_ver #(
    parameter int unsigned InflightW = 16,
    parameter int unsigned FlipGuard = 2    // cycles after the flip before the old count is trusted
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        commit_start_i,
    output logic        commit_done_o,
    output logic        live_ver_o,
    output logic        commit_o,
    output logic [31:0] version_o,
    output logic        commit_busy_o,
    input  logic        issue_valid_i,
    input  logic        issue_ver_i,
    input  logic        retire_parse_valid_i,
    input  logic        retire_parse_ver_i,
    input  logic        retire_repl_valid_i,
    input  logic        retire_repl_ver_i,
    output logic        sid_reclaim_o,
    input  logic        sid_reclaim_done_i
);

  `include "pna_assert.svh"

  localparam int unsigned GuardW = $clog2(FlipGuard + 1);

  typedef enum logic [2:0] {
    StIdle,
    StFlip,
    StGuard,
    StDrain,
    StReclaim,
    StReclaimWait,
    StDone
  } state_e;

  state_e state_q, state_d;
  logic live_ver_q;
  logic [31:0] version_q;
  logic [GuardW-1:0] guard_q, guard_d;

  // ---------------------------------------------------------------------------
  // IN-FLIGHT COUNTS
  // ---------------------------------------------------------------------------
  // An issue and both retires can land on one version in the same cycle.
  logic [1:0][InflightW-1:0] inflight_q;
  logic [1:0][InflightW-1:0] inflight_d;
  logic [1:0] issue_hit;
  logic [1:0][1:0] retire_hits;

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      issue_hit[v] = issue_valid_i && (issue_ver_i == 1'(v));
      retire_hits[v] = 2'(retire_parse_valid_i && (retire_parse_ver_i == 1'(v)))
          + 2'(retire_repl_valid_i && (retire_repl_ver_i == 1'(v)));
      inflight_d[v] = inflight_q[v] + InflightW'(issue_hit[v]) - InflightW'(retire_hits[v]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_d;
    end
  end

  // ---------------------------------------------------------------------------
  // COMMIT SEQUENCE
  // ---------------------------------------------------------------------------
  logic old_ver;
  logic old_drained;

  assign old_ver = !live_ver_q;
  assign old_drained = (inflight_q[old_ver] == '0) && !issue_hit[old_ver];

  always_comb begin
    state_d = state_q;
    guard_d = guard_q;
    unique case (state_q)
      StIdle: begin
        if (commit_start_i) state_d = StFlip;
      end
      StFlip: begin
        state_d = StGuard;
        guard_d = GuardW'(FlipGuard);
      end
      StGuard: begin
        guard_d = guard_q - 1'b1;
        if (guard_q <= GuardW'(1)) state_d = StDrain;
      end
      StDrain: begin
        if (old_drained) state_d = StReclaim;
      end
      StReclaim: begin
        state_d = sid_reclaim_done_i ? StDone : StReclaimWait;
      end
      StReclaimWait: begin
        if (sid_reclaim_done_i) state_d = StDone;
      end
      StDone:  state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      guard_q    <= '0;
      live_ver_q <= 1'b0;
      version_q  <= '0;
    end else begin
      state_q <= state_d;
      guard_q <= guard_d;
      if (state_q == StFlip) begin
        live_ver_q <= !live_ver_q;
        version_q  <= version_q + 32'd1;
      end
    end
  end

  assign live_ver_o = live_ver_q;
  assign version_o = version_q;
  assign commit_o = (state_q == StFlip);
  assign sid_reclaim_o = (state_q == StReclaim);
  assign commit_done_o = (state_q == StDone);
  assign commit_busy_o = (state_q != StIdle);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  for (genvar v = 0; v < 2; v++) begin : g_count_checks
    `PNA_ASSERT(no_underflow,
                ({1'b0, inflight_q[v]} + (InflightW + 1)'(issue_hit[v]))
                >= (InflightW + 1)'(retire_hits[v]))
    `PNA_ASSERT(no_overflow, !(issue_hit[v] && (inflight_q[v] == '1)))
  end

  // Once the guard has passed, no lookup may carry the old tag.
  `PNA_ASSERT(
      no_old_issue,
      (state_q inside {StDrain, StReclaim, StReclaimWait}) |-> !(issue_valid_i && (issue_ver_i == old_ver)))
  `PNA_ASSERT(start_when_idle, commit_start_i |-> (state_q == StIdle))
  `PNA_ASSERT(reclaim_done_expected,
              sid_reclaim_done_i |-> (state_q inside {StReclaim, StReclaimWait}))
  `PNA_ASSERT_KNOWN(issue_known, issue_valid_i)
  `PNA_ASSERT_KNOWN(retire_parse_known, retire_parse_valid_i)
  `PNA_ASSERT_KNOWN(retire_repl_known, retire_repl_valid_i)

endmodule
