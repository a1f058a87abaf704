// Formal harness of pna_tblmgr_ver: in-flight counts, reclaim after drain and commit progress.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_tblmgr_ver_formal #(
    parameter int unsigned InflightW    = 4,
    parameter int unsigned FlipGuard    = 2,
    parameter int unsigned ReclaimBound = 3,  // cycles a table may take to reclaim
    localparam int unsigned CommitBound = ReclaimBound + 3  // cycles from drained to idle
) (
    input logic clk_i,
    input logic rst_ni,
    input logic commit_start_i,
    input logic issue_valid_i,
    input logic issue_ver_i,
    input logic take_local_aggregate_valid_i,
    input logic take_local_aggregate_ver_i,
    input logic retire_parse_valid_i,
    input logic retire_parse_ver_i,
    input logic retire_repl_valid_i,
    input logic retire_repl_ver_i,
    input logic retire_emit_valid_i,
    input logic retire_emit_ver_i,
    input logic sid_reclaim_done_i,
    input logic acl_reclaim_done_i
);

  localparam int unsigned ModelW = InflightW + 1;

  logic        commit_done;
  logic        live_ver;
  logic        commit;
  logic [31:0] version;
  logic        commit_busy;
  logic        sid_reclaim;
  logic        acl_reclaim;

  pna_tblmgr_ver #(
      .InflightW(InflightW),
      .FlipGuard(FlipGuard)
  ) u_ver (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .commit_start_i              (commit_start_i),
      .commit_done_o               (commit_done),
      .live_ver_o                  (live_ver),
      .commit_o                    (commit),
      .version_o                   (version),
      .commit_busy_o               (commit_busy),
      .issue_valid_i               (issue_valid_i),
      .issue_ver_i                 (issue_ver_i),
      .take_local_aggregate_valid_i(take_local_aggregate_valid_i),
      .take_local_aggregate_ver_i  (take_local_aggregate_ver_i),
      .retire_parse_valid_i        (retire_parse_valid_i),
      .retire_parse_ver_i          (retire_parse_ver_i),
      .retire_repl_valid_i         (retire_repl_valid_i),
      .retire_repl_ver_i           (retire_repl_ver_i),
      .retire_emit_valid_i         (retire_emit_valid_i),
      .retire_emit_ver_i           (retire_emit_ver_i),
      .sid_reclaim_o               (sid_reclaim),
      .sid_reclaim_done_i          (sid_reclaim_done_i),
      .acl_reclaim_o               (acl_reclaim),
      .acl_reclaim_done_i          (acl_reclaim_done_i)
  );

  // ---------------------------------------------------------------------------
  // FRAMES IN FLIGHT PER VERSION
  // ---------------------------------------------------------------------------
  logic [1:0][ModelW-1:0] model_cnt_q;
  logic [1:0][ModelW-1:0] model_enter;
  logic [1:0][ModelW-1:0] model_retire;

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      model_enter[v] = ModelW'(issue_valid_i && (issue_ver_i == 1'(v))) +
          ModelW'(take_local_aggregate_valid_i && (take_local_aggregate_ver_i == 1'(v)));
      model_retire[v] = ModelW'(retire_parse_valid_i && (retire_parse_ver_i == 1'(v))) +
          ModelW'(retire_repl_valid_i && (retire_repl_ver_i == 1'(v))) +
          ModelW'(retire_emit_valid_i && (retire_emit_ver_i == 1'(v)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_cnt_q <= '0;
    end else begin
      for (int v = 0; v < 2; v++) begin
        model_cnt_q[v] <= model_cnt_q[v] + model_enter[v] - model_retire[v];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RULES OF USE
  // ---------------------------------------------------------------------------
  // An old tag may still enter for FlipGuard cycles after the flip, never later.
  logic [1:0] window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else if (commit) begin
      window_q <= 2'(FlipGuard);
    end else if (window_q != '0) begin
      window_q <= window_q - 2'd1;
    end
  end

  `PNA_ASSUME(start_when_idle, commit_start_i -> !commit_busy)
  `PNA_ASSUME(issue_live_tag, (issue_valid_i && (issue_ver_i != live_ver)) -> (window_q != '0))
  `PNA_ASSUME(
      take_live_tag,
      (take_local_aggregate_valid_i && (take_local_aggregate_ver_i != live_ver)) -> (window_q != '0))

  // Only frames in flight retire, and the counts stay below the counter's limit.
  for (genvar v = 0; v < 2; v++) begin : g_count_rules
    `PNA_ASSUME(retire_in_flight, (model_cnt_q[v] + model_enter[v]) >= model_retire[v])
    `PNA_ASSUME(count_in_range, (model_cnt_q[v] + model_enter[v]) <= ModelW'((1 << InflightW) - 3))
  end

  // Each table answers its reclaim once, within ReclaimBound cycles.
  logic sid_wait_q;
  logic acl_wait_q;
  logic [2:0] sid_age_q;
  logic [2:0] acl_age_q;
  logic sid_open;
  logic acl_open;

  assign sid_open = sid_reclaim || sid_wait_q;
  assign acl_open = acl_reclaim || acl_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sid_wait_q <= 1'b0;
      acl_wait_q <= 1'b0;
      sid_age_q  <= '0;
      acl_age_q  <= '0;
    end else begin
      sid_wait_q <= sid_open && !sid_reclaim_done_i;
      acl_wait_q <= acl_open && !acl_reclaim_done_i;
      sid_age_q  <= (sid_open && !sid_reclaim_done_i) ? sid_age_q + 3'd1 : '0;
      acl_age_q  <= (acl_open && !acl_reclaim_done_i) ? acl_age_q + 3'd1 : '0;
    end
  end

  `PNA_ASSUME(sid_done_when_open, sid_reclaim_done_i -> sid_open)
  `PNA_ASSUME(acl_done_when_open, acl_reclaim_done_i -> acl_open)
  `PNA_ASSUME(sid_done_in_time,
              (sid_open && (32'(sid_age_q) >= ReclaimBound)) -> sid_reclaim_done_i)
  `PNA_ASSUME(acl_done_in_time,
              (acl_open && (32'(acl_age_q) >= ReclaimBound)) -> acl_reclaim_done_i)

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

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Counted exactly, also when a lookup, a local aggregate and all three retires meet in one cycle
  for (genvar v = 0; v < 2; v++) begin : g_count_checks
    `PNA_ASSERT(ver_count_exact, ModelW'(u_ver.inflight_q[v]) == model_cnt_q[v])
  end

  // No table is reclaimed while a frame of the old version is in flight
  `PNA_ASSERT(ver_sid_reclaim_drained, sid_reclaim -> (model_cnt_q[!live_ver] == '0))
  `PNA_ASSERT(ver_acl_reclaim_drained, acl_reclaim -> (model_cnt_q[!live_ver] == '0))
  `PNA_ASSERT(ver_done_drained, commit_done -> (model_cnt_q[!live_ver] == '0))

  // The same on the unit's own count, for its assertions
  `PNA_ASSERT(ver_unit_reclaim_drained,
              (u_ver.reclaiming || commit_done) -> (u_ver.inflight_q[u_ver.old_ver] == '0))

  // The live tag flips exactly in the cycle after the commit pulse, once per commit
  `PNA_ASSERT(ver_flip_on_commit, (live_ver != $past(live_ver)) == $past(commit && rst_ni))
  `PNA_ASSERT(ver_number_on_commit, version == ($past(version) + 32'($past(commit && rst_ni))))

  // Once the guard has passed and the old version has drained, the commit ends within CommitBound
  // cycles.
  logic [3:0] drained_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_age_q <= '0;
    end else if (commit_busy && !commit && (window_q == '0) && (model_cnt_q[!live_ver] == '0)) begin
      drained_age_q <= (drained_age_q == '1) ? drained_age_q : drained_age_q + 4'd1;
    end else begin
      drained_age_q <= '0;
    end
  end

  `PNA_ASSERT(ver_commit_bounded, 32'(drained_age_q) <= CommitBound)

endmodule
