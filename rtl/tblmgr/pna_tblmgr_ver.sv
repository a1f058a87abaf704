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
    input  logic        take_local_aggregate_valid_i,
    input  logic        take_local_aggregate_ver_i,
    input  logic        retire_parse_valid_i,
    input  logic        retire_parse_ver_i,
    input  logic        retire_repl_valid_i,
    input  logic        retire_repl_ver_i,
    input  logic        retire_emit_valid_i,
    input  logic        retire_emit_ver_i,
    output logic        sid_reclaim_o,
    input  logic        sid_reclaim_done_i,
    output logic        acl_reclaim_o,
    input  logic        acl_reclaim_done_i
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
  logic sid_done_q, sid_done_d;  // SID trie reclaimed
  logic acl_done_q, acl_done_d;  // ACL reclaimed
  logic live_ver_q;
  logic [31:0] version_q;
  logic [GuardW-1:0] guard_q, guard_d;

  // ---------------------------------------------------------------------------
  // IN-FLIGHT COUNTS
  // ---------------------------------------------------------------------------
  // A lookup, a local aggregate and all three retires can land on one version in the same cycle.
  logic [1:0][InflightW-1:0] inflight_q;
  logic [1:0][InflightW-1:0] inflight_d;
  logic [1:0] issue_hit;
  logic [1:0] take_hit;
  logic [1:0][1:0] enter_hits;
  logic [1:0][1:0] retire_hits;

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      issue_hit[v] = issue_valid_i && (issue_ver_i == 1'(v));
      take_hit[v] = take_local_aggregate_valid_i && (take_local_aggregate_ver_i == 1'(v));
      enter_hits[v] = 2'(issue_hit[v]) + 2'(take_hit[v]);
      retire_hits[v] = 2'(retire_parse_valid_i && (retire_parse_ver_i == 1'(v)))
          + 2'(retire_repl_valid_i && (retire_repl_ver_i == 1'(v)))
          + 2'(retire_emit_valid_i && (retire_emit_ver_i == 1'(v)));
      inflight_d[v] = inflight_q[v] + InflightW'(enter_hits[v]) - InflightW'(retire_hits[v]);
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
  assign old_drained = (inflight_q[old_ver] == '0) && (enter_hits[old_ver] == '0);

  // The two tables reclaim independently and may finish in either order.
  logic reclaiming;
  logic reclaim_all_done;

  assign reclaiming = state_q inside {StReclaim, StReclaimWait};
  assign sid_done_d = reclaiming && (sid_done_q || sid_reclaim_done_i);
  assign acl_done_d = reclaiming && (acl_done_q || acl_reclaim_done_i);
  assign reclaim_all_done = sid_done_d && acl_done_d;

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
        state_d = reclaim_all_done ? StDone : StReclaimWait;
      end
      StReclaimWait: begin
        if (reclaim_all_done) state_d = StDone;
      end
      StDone:  state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      guard_q    <= '0;
      sid_done_q <= 1'b0;
      acl_done_q <= 1'b0;
      live_ver_q <= 1'b0;
      version_q  <= '0;
    end else begin
      state_q    <= state_d;
      guard_q    <= guard_d;
      sid_done_q <= sid_done_d;
      acl_done_q <= acl_done_d;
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
  assign acl_reclaim_o = (state_q == StReclaim);
  assign commit_done_o = (state_q == StDone);
  assign commit_busy_o = (state_q != StIdle);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  for (genvar v = 0; v < 2; v++) begin : g_count_checks
    `PNA_ASSERT(no_underflow,
                ({1'b0, inflight_q[v]} + (InflightW + 1)'(enter_hits[v]))
                >= (InflightW + 1)'(retire_hits[v]))
    `PNA_ASSERT(no_overflow, inflight_q[v] <= {InflightW{1'b1}} - InflightW'(2))
  end

  // Once the guard has passed, no lookup or local aggregate may carry the old tag.
  `PNA_ASSERT(no_old_issue,
              (state_q == StDrain || reclaiming) |-> !(issue_valid_i && (issue_ver_i == old_ver)))
  `PNA_ASSERT(
      no_old_take,
      (state_q == StDrain || reclaiming) |-> !(take_local_aggregate_valid_i && (take_local_aggregate_ver_i == old_ver)))
  `PNA_ASSERT(start_when_idle, commit_start_i |-> (state_q == StIdle))
  `PNA_ASSERT(reclaim_after_drain, (reclaiming || commit_done_o) |-> (inflight_q[old_ver] == '0))
  `PNA_ASSERT(sid_reclaim_done_expected, sid_reclaim_done_i |-> reclaiming && !sid_done_q)
  `PNA_ASSERT(acl_reclaim_done_expected, acl_reclaim_done_i |-> reclaiming && !acl_done_q)
  `PNA_ASSERT_KNOWN(take_local_aggregate_known, take_local_aggregate_valid_i)
  `PNA_ASSERT_KNOWN(issue_known, issue_valid_i)
  `PNA_ASSERT_KNOWN(retire_parse_known, retire_parse_valid_i)
  `PNA_ASSERT_KNOWN(retire_repl_known, retire_repl_valid_i)
  `PNA_ASSERT_KNOWN(retire_emit_known, retire_emit_valid_i)

endmodule
