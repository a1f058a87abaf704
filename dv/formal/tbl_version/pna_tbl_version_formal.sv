// Formal harness of table versions: pna_tblmgr_ver and pna_acl with lookups and rule commands.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_tbl_version_formal
  import pna_pkg::*;
  import pna_acl_pkg::*;
#(
    parameter  int unsigned InflightW = 4,
    parameter  int unsigned FlipGuard = 2,
    localparam int unsigned ModelW    = InflightW + 1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        commit_start_i,
    input logic                        issue_valid_i,
    input logic                        issue_ver_i,
    input logic                        take_local_aggregate_valid_i,
    input logic                        take_local_aggregate_ver_i,
    input logic                        retire_parse_valid_i,
    input logic                        retire_parse_ver_i,
    input logic                        retire_repl_valid_i,
    input logic                        retire_repl_ver_i,
    input logic                        sid_reclaim_done_i,
    input logic                        cmd_valid_i,
    input pna_acl_cmd_t                cmd_i,
    input logic         [   RuleW-1:0] rule_i,                        // the watched rule
    input logic         [LocFuncW-1:0] key_sa_i,                      // the key of every lookup
    input logic         [    QidW-1:0] key_qid_i,
    input logic         [    PidW-1:0] key_pid_i
);

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  logic        commit_done;
  logic        live_ver;
  logic        commit;
  logic [31:0] version;
  logic        commit_busy;
  logic        sid_reclaim;
  logic        acl_reclaim;
  logic        acl_reclaim_done;

  // Retires from pna_emit stay at zero here. They count like those of pna_parse, which this harness
  // drives, and tblmgr_ver proves the counts with all three sources.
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
      .retire_emit_valid_i         (1'b0),
      .retire_emit_ver_i           (1'b0),
      .sid_reclaim_o               (sid_reclaim),
      .sid_reclaim_done_i          (sid_reclaim_done_i),
      .acl_reclaim_o               (acl_reclaim),
      .acl_reclaim_done_i          (acl_reclaim_done)
  );

  pna_lkup_req_t lkup;
  logic          init_busy;
  logic          res_valid;
  pna_acl_res_t  res;
  logic          cmd_ready;
  logic          done_valid;
  pna_status_e   done_status;

  always_comb begin
    lkup = '0;
    lkup.sa_pfx = key_sa_i;
    lkup.da[SidW-LocFuncW-1-:QidW] = key_qid_i;
    lkup.da[SidW-LocFuncW-QidW-1-:PidW] = key_pid_i;
    lkup.ver = issue_ver_i;
  end

  pna_acl u_acl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_busy_o   (init_busy),
      .lkup_valid_i  (issue_valid_i),
      .lkup_i        (lkup),
      .res_valid_o   (res_valid),
      .res_o         (res),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd_i),
      .done_valid_o  (done_valid),
      .done_status_o (done_status),
      .live_ver_i    (live_ver),
      .commit_i      (commit),
      .reclaim_i     (acl_reclaim),
      .reclaim_done_o(acl_reclaim_done)
  );

  // ---------------------------------------------------------------------------
  // FRAMES IN FLIGHT
  // ---------------------------------------------------------------------------
  // Per version: frames that entered (lookups and local aggregates) and have not retired, and
  // lookups still in the ACL pipeline, which may not retire before their result.
  localparam int unsigned Stages = AclLatency;

  logic [       1:0][ModelW-1:0] m_cnt_q;
  logic [       1:0][ModelW-1:0] m_done_q;  // in flight and free to retire
  logic [Stages-1:0]             pipe_valid_q;
  logic [Stages-1:0]             pipe_ver_q;
  logic [       1:0][ModelW-1:0] m_enter;
  logic [       1:0][ModelW-1:0] m_retire;
  logic [       1:0][ModelW-1:0] m_ready;
  logic [       1:0][ModelW-1:0] m_piped;
  logic [       1:0]             m_early;  // a lookup in the ACL's read stages

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      m_enter[v] = ModelW'(issue_valid_i && (issue_ver_i == 1'(v))) +
          ModelW'(take_local_aggregate_valid_i && (take_local_aggregate_ver_i == 1'(v)));
      m_retire[v] = ModelW'(retire_parse_valid_i && (retire_parse_ver_i == 1'(v))) +
          ModelW'(retire_repl_valid_i && (retire_repl_ver_i == 1'(v)));
      m_ready[v] = ModelW'(take_local_aggregate_valid_i && (take_local_aggregate_ver_i == 1'(v))) +
          ModelW'(pipe_valid_q[Stages-1] && (pipe_ver_q[Stages-1] == 1'(v)));
      m_piped[v] = '0;
      for (int s = 0; s < Stages; s++) begin
        m_piped[v] += ModelW'(pipe_valid_q[s] && (pipe_ver_q[s] == 1'(v)));
      end
      m_early[v] = (pipe_valid_q[0] && (pipe_ver_q[0] == 1'(v))) ||
          (pipe_valid_q[1] && (pipe_ver_q[1] == 1'(v)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_cnt_q      <= '0;
      m_done_q     <= '0;
      pipe_valid_q <= '0;
      pipe_ver_q   <= '0;
    end else begin
      for (int v = 0; v < 2; v++) begin
        m_cnt_q[v]  <= m_cnt_q[v] + m_enter[v] - m_retire[v];
        m_done_q[v] <= m_done_q[v] + m_ready[v] - m_retire[v];
      end
      pipe_valid_q <= {pipe_valid_q[Stages-2:0], issue_valid_i};
      pipe_ver_q   <= {pipe_ver_q[Stages-2:0], issue_ver_i};
    end
  end

  // ---------------------------------------------------------------------------
  // RULES OF USE
  // ---------------------------------------------------------------------------
  // pna_parse tags a lookup with the live version, or with the old one for FlipGuard cycles after
  // the flip, looks up at most every other cycle and not during the ACL's reset walk, and retires
  // a frame only after its results. pna_tblmgr sends one rule command at a time, holds it until it
  // is taken, and never while a commit runs, and starts a commit only when no command is open.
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

  `PNA_ASSUME(issue_live_tag, (issue_valid_i && (issue_ver_i != live_ver)) -> (window_q != '0))
  `PNA_ASSUME(
      take_live_tag,
      (take_local_aggregate_valid_i && (take_local_aggregate_ver_i != live_ver)) -> (window_q != '0))
  `PNA_ASSUME(issue_cadence, issue_valid_i -> (!pipe_valid_q[0] && !init_busy))
  for (genvar v = 0; v < 2; v++) begin : g_count_rules
    `PNA_ASSUME(retire_after_result,
                m_retire[v] <= m_done_q[v] + ModelW'(take_local_aggregate_valid_i && (take_local_aggregate_ver_i == 1'(v))))
    `PNA_ASSUME(count_in_range, (m_cnt_q[v] + m_enter[v]) <= ModelW'((1 << InflightW) - 3))
  end

  logic         cmd_open_q;  // taken and not done
  logic         cmd_stall_q;
  pna_acl_cmd_t cmd_q;  // the command taken last

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_open_q  <= 1'b0;
      cmd_stall_q <= 1'b0;
    end else begin
      cmd_stall_q <= cmd_valid_i && !cmd_ready;
      if (cmd_valid_i && cmd_ready) begin
        cmd_open_q <= 1'b1;
      end else if (done_valid) begin
        cmd_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready) begin
      cmd_q <= cmd_i;
    end
  end

  pna_acl_cmd_t cmd_held_q;

  always_ff @(posedge clk_i) begin
    cmd_held_q <= cmd_i;
  end

  `PNA_ASSUME(cmd_held, cmd_stall_q -> (cmd_valid_i && (cmd_i == cmd_held_q)))
  `PNA_ASSUME(cmd_one_at_a_time, cmd_valid_i -> (!cmd_open_q && !commit_busy && !init_busy))
  `PNA_ASSUME(cmd_prefix_length, cmd_valid_i -> (32'(cmd_i.plen) <= LocFuncW))
  `PNA_ASSUME(commit_when_quiet,
              commit_start_i -> (!commit_busy && !cmd_valid_i && !cmd_open_q && !init_busy))

  // The SID table answers its reclaim once, within three cycles
  logic       sid_wait_q;
  logic [2:0] sid_age_q;
  logic       sid_open;

  assign sid_open = sid_reclaim || sid_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sid_wait_q <= 1'b0;
      sid_age_q  <= '0;
    end else begin
      sid_wait_q <= sid_open && !sid_reclaim_done_i;
      sid_age_q  <= (sid_open && !sid_reclaim_done_i) ? sid_age_q + 3'd1 : '0;
    end
  end

  `PNA_ASSUME(sid_done_when_open, sid_reclaim_done_i -> sid_open)
  `PNA_ASSUME(sid_done_in_time, (sid_open && (sid_age_q >= 3'd3)) -> sid_reclaim_done_i)

  // The watched rule and key are constants
`ifdef FORMAL
  logic started_q = 1'b0;
  logic [RuleW-1:0] rule_q;
  logic [LocFuncW+QidW+PidW-1:0] key_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    rule_q    <= rule_i;
    key_q     <= {key_sa_i, key_qid_i, key_pid_i};
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume ((rule_i == rule_q) && ({key_sa_i, key_qid_i, key_pid_i} == key_q));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // RULE MODEL
  // ---------------------------------------------------------------------------
  // The watched rule in each version tag, from the command results: an add that succeeds puts it
  // in the pending version, a delete takes it out and holds its index until the next reclaim,
  // and the reclaim after a commit, once answered, starts the pending version as a copy of the
  // live one. Whether the rule matches the key is worked out from the command, over the whole
  // source prefix.
  function automatic logic [LocFuncW-1:0] prefix_mask(logic [PlenW-1:0] len);
    return ~({LocFuncW{1'b1}} >> len);
  endfunction

  function automatic logic rule_matches(pna_acl_cmd_t cmd);
    return (((key_sa_i ^ cmd.prefix) & prefix_mask(cmd.plen)) == '0) && (key_qid_i >= cmd.qid_lo) &&
        (key_qid_i <= cmd.qid_hi) && (key_pid_i >= cmd.pid_lo) && (key_pid_i <= cmd.pid_hi);
  endfunction

  logic         [1:0] m_live_q;  // the rule is in the version of each tag
  logic               m_held_q;  // deleted, index not free before the next reclaim
  pna_acl_cmd_t       m_cmd_q;  // the add that made the rule
  logic               pend_ver;
  logic               m_add;
  logic               m_del;
  logic               m_copy;

  assign pend_ver = !live_ver;
  assign m_add = done_valid && (done_status == StatusOk) && !cmd_q.del && (cmd_q.rule == rule_i);
  assign m_del = done_valid && (done_status == StatusOk) && cmd_q.del && (cmd_q.rule == rule_i);
  assign m_copy = acl_reclaim_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_live_q <= '0;
      m_held_q <= 1'b0;
      m_cmd_q  <= '0;
    end else begin
      if (m_add) begin
        m_live_q[pend_ver] <= 1'b1;
        m_cmd_q            <= cmd_q;
      end
      if (m_del) begin
        m_live_q[pend_ver] <= 1'b0;
        m_held_q           <= 1'b1;
      end
      if (m_copy) begin
        m_live_q[pend_ver] <= m_live_q[live_ver];
        m_held_q           <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // A lookup's hit on the watched rule is that rule in the version its tag names, and that
  // version does not change while any frame of it is in flight
  `PNA_ASSERT(acl_stage_tag, u_acl.rd_valid_q == pipe_valid_q[1])
  `PNA_ASSERT(acl_stage_version, u_acl.rd_valid_q -> (u_acl.rd_ver_q == pipe_ver_q[1]))
  `PNA_ASSERT(
      acl_hit_of_version,
      u_acl.rd_valid_q -> (u_acl.u_match.hits_d[rule_i] == (m_live_q[pipe_ver_q[1]] && rule_matches(
      m_cmd_q))))
  `PNA_ASSERT(version_still_while_used, (m_add || m_del || m_copy) -> (m_cnt_q[pend_ver] == '0))

  // The commit returns, and the tables reclaim, only when no frame of the old version is in
  // flight, so no lookup takes the old version after the commit has returned
  `PNA_ASSERT(commit_returns_drained,
              commit_done -> ((m_cnt_q[!live_ver] == '0) && (m_piped[!live_ver] == '0)))
  `PNA_ASSERT(reclaim_drained, (sid_reclaim || acl_reclaim) -> (m_cnt_q[!live_ver] == '0))
  `PNA_ASSERT(
      counts_exact,
      (ModelW'(u_ver.inflight_q[0]) == m_cnt_q[0]) && (ModelW'(u_ver.inflight_q[1]) == m_cnt_q[1]))

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // These tie the version sequence, the ACL's masks, update engine, lookup stages and table
  // words to the model in every cycle. In the proof each table keeps only the watched rule's bit
  // of the word that the key reads; in simulation the same bit is read from the memory.
  localparam int unsigned Tables = NumShort + 1;  // chunk tables, the pid table, the qid table

  // States of pna_tblmgr_ver
  localparam logic [2:0] VerIdle = 3'd0;
  localparam logic [2:0] VerFlip = 3'd1;
  localparam logic [2:0] VerGuard = 3'd2;
  localparam logic [2:0] VerDrain = 3'd3;
  localparam logic [2:0] VerReclaim = 3'd4;
  localparam logic [2:0] VerReclaimWait = 3'd5;
  localparam logic [2:0] VerDone = 3'd6;

  logic [Tables-1:0][QidW-1:0] watch_row;  // word of each table that the key reads
  logic [Tables-1:0][QidW-1:0] walk_row;  // step of an add's walk that rewrites that word
  logic [Tables-1:0]           kept;
  logic [Tables-1:0]           read_bit;  // the watched bit in each table's read data

  for (genvar j = 0; j < NumShort; j++) begin : g_short_watch
    localparam int unsigned Group = j / GroupTables;

    assign watch_row[j] = QidW'((j == ShortPid) ? ChunkW'(key_pid_i) : src_chunk(key_sa_i, j));
    assign walk_row[j]  = {GroupW'(Group), ShortRowW'(watch_row[j])};
    assign read_bit[j]  = u_acl.short_rdata[j][rule_i];
`ifdef FORMAL
    assign u_acl.g_short[j].u_ram.watch_addr = ShortRowW'(watch_row[j]);
    assign u_acl.g_short[j].u_ram.watch_bit  = rule_i;
    assign kept[j]                           = u_acl.g_short[j].u_ram.kept_q;
`else
    assign kept[j] = u_acl.g_short[j].u_ram.mem_q[ShortRowW'(watch_row[j])][rule_i];
`endif
  end

  assign watch_row[NumShort] = key_qid_i;
  assign walk_row[NumShort]  = key_qid_i;
  assign read_bit[NumShort]  = u_acl.qid_rdata[rule_i];
`ifdef FORMAL
  assign u_acl.u_qid.watch_addr = key_qid_i;
  assign u_acl.u_qid.watch_bit  = rule_i;
  assign kept[NumShort]         = u_acl.u_qid.kept_q;
`else
  assign kept[NumShort] = u_acl.u_qid.mem_q[key_qid_i][rule_i];
`endif

  // Membership of the key's word in each table for a command, as the walk writes it
  function automatic logic member(int unsigned j, pna_acl_cmd_t cmd);
    if (j < NumChunks) begin
      return ((ChunkW'(watch_row[j]) ^ src_chunk(cmd.prefix, j)) &
              src_chunk(prefix_mask(cmd.plen), j)) == '0;
    end else if (j == ShortPid) begin
      return (key_pid_i >= cmd.pid_lo) && (key_pid_i <= cmd.pid_hi);
    end
    return (key_qid_i >= cmd.qid_lo) && (key_qid_i <= cmd.qid_hi);
  endfunction

  // The command result in its done cycle, before the model takes it
  logic               upd_done_ok;
  logic         [1:0] m_live_now;
  logic               m_held_now;
  pna_acl_cmd_t       m_cmd_now;

  assign upd_done_ok = (u_acl.u_upd.state_q == StDone) && (u_acl.u_upd.status_q == StatusOk) &&
      (cmd_q.rule == rule_i);

  always_comb begin
    m_live_now = m_live_q;
    m_held_now = m_held_q;
    m_cmd_now  = m_cmd_q;
    if (upd_done_ok) begin
      m_live_now[pend_ver] = !cmd_q.del;
      if (cmd_q.del) begin
        m_held_now = 1'b1;
      end else begin
        m_cmd_now = cmd_q;
      end
    end
  end

  logic walking;
  logic walking_rule;

  assign walking = u_acl.u_upd.state_q inside {StRowRead, StRowWrite, StRowHold};
  assign walking_rule = walking && (cmd_q.rule == rule_i);

  // Commands and the update engine
  `PNA_ASSERT(inv_cmd_open, cmd_open_q == !(u_acl.u_upd.state_q inside {StInit, StIdle}))
  `PNA_ASSERT(inv_cmd_copy, cmd_open_q -> (u_acl.u_upd.cmd_q == cmd_q))
  `PNA_ASSERT(inv_cmd_stall, !cmd_stall_q)
  `PNA_ASSERT(
      inv_cmd_kind,
      ((walking || (u_acl.u_upd.state_q == StAddCheck)) -> !cmd_q.del) && ((u_acl.u_upd.state_q == StDelCheck) -> cmd_q.del))
  `PNA_ASSERT(inv_no_cmd_in_commit, commit_busy -> !cmd_open_q)
  `PNA_ASSERT(
      inv_walk_free_rule,
      walking -> (!u_acl.mask_q[0][cmd_q.rule] && !u_acl.mask_q[1][cmd_q.rule] && !u_acl.u_upd.waiting_q[cmd_q.rule]))
  `PNA_ASSERT(
      inv_walk_rows,
      (u_acl.u_upd.state_q inside {StRowWrite, StRowHold}) -> ((u_acl.u_upd.qid_in_q == u_acl.u_upd.qid_in) && (u_acl.u_upd.slot_in_q == u_acl.u_upd.slot_in)))

  // Masks and held indices of the watched rule
  `PNA_ASSERT(
      inv_masks,
      (u_acl.mask_q[0][rule_i] == m_live_now[0]) && (u_acl.mask_q[1][rule_i] == m_live_now[1]) && (u_acl.u_upd.waiting_q[rule_i] == m_held_now))
  `PNA_ASSERT(
      inv_init,
      (u_acl.u_upd.state_q == StInit) -> ((m_live_q == '0) && !m_held_q && !cmd_open_q && (u_ver.state_q == VerIdle)))

  // Table words of the watched rule: they hold its last add while a version or a held index
  // names it, the init walk clears them, and an add's walk rewrites them in its order
  for (genvar j = 0; j < Tables; j++) begin : g_word_checks
    `PNA_ASSERT(inv_word_of_rule, ((m_live_now != '0) || m_held_now) -> (kept[j] == member(
                j, m_cmd_now)))
    `PNA_ASSERT(inv_word_init,
                ((u_acl.u_upd.state_q == StInit) && (((j < NumShort) ?
                watch_row[j] : walk_row[j]) < u_acl.u_upd.row_q)) -> !kept[j])
    `PNA_ASSERT(inv_word_walk,
                (walking_rule && (walk_row[j] < u_acl.u_upd.row_q)) -> (kept[j] == member(j, cmd_q
                )))
  end

  // The word in rewrite, when it is the key's word, keeps the watched bit or takes its member
  // bit; the read data of the walk step and of a lookup hold the kept bit
  for (genvar j = 0; j < NumShort; j++) begin : g_short_rewrite
    localparam int unsigned Slot = j % GroupTables;

    `PNA_ASSERT(inv_rewrite_read,
                ((u_acl.u_upd.state_q == StRowWrite) &&
                (u_acl.u_upd.row_q == walk_row[j])) -> (read_bit[j] == kept[j]))
    `PNA_ASSERT(inv_rewrite_held,
                ((u_acl.u_upd.state_q == StRowHold) &&
                (u_acl.u_upd.row_q == walk_row[j])) -> (u_acl.u_upd.slot_word_q[Slot][rule_i] ==
                ((cmd_q.rule == rule_i) ? u_acl.u_upd.slot_in_q[Slot] : kept[j])))
  end
  `PNA_ASSERT(
      inv_rewrite_read_qid,
      ((u_acl.u_upd.state_q == StRowWrite) && (u_acl.u_upd.row_q == key_qid_i)) -> (read_bit[NumShort] == kept[NumShort]))
  `PNA_ASSERT(
      inv_rewrite_held_qid,
      ((u_acl.u_upd.state_q == StRowHold) && (u_acl.u_upd.row_q == key_qid_i)) -> (u_acl.u_upd.qid_word_q[rule_i] == ((cmd_q.rule == rule_i) ? u_acl.u_upd.qid_in_q : kept[NumShort])))

  // Lookup stages
  `PNA_ASSERT(
      inv_lookup_stage,
      (u_acl.lk_valid_q == pipe_valid_q[0]) && (pipe_valid_q[0] -> ((u_acl.lk_ver_q == pipe_ver_q[0]) && (u_acl.lk_qid_q == key_qid_i))))
  for (genvar j = 0; j < NumShort; j++) begin : g_lookup_rows
    `PNA_ASSERT(inv_lookup_row,
                pipe_valid_q[0] -> (u_acl.lk_short_q[j] == ShortRowW'(watch_row[j])))
    `PNA_ASSERT(inv_lookup_read, pipe_valid_q[1] -> (read_bit[j] == kept[j]))
  end
  `PNA_ASSERT(inv_lookup_read_qid, pipe_valid_q[1] -> (read_bit[NumShort] == kept[NumShort]))

  // Version sequence
  for (genvar v = 0; v < 2; v++) begin : g_frame_counts
    `PNA_ASSERT(inv_frames,
                (m_cnt_q[v] == m_done_q[v] + m_piped[v]) && (m_done_q[v] <=
                m_cnt_q[v]) && (m_cnt_q[v] <= ModelW'((1 << InflightW) - 3)))
  end
  `PNA_ASSERT(inv_cadence, !(pipe_valid_q[0] && pipe_valid_q[1]))
  `PNA_ASSERT(
      inv_state_known,
      u_ver.state_q inside {VerIdle, VerFlip, VerGuard, VerDrain, VerReclaim, VerReclaimWait, VerDone})
  `PNA_ASSERT(
      inv_window,
      ((window_q != '0) == (u_ver.state_q == VerGuard)) && ((u_ver.state_q == VerGuard) -> (2'(u_ver.guard_q) == window_q)))
  `PNA_ASSERT(
      inv_old_drained,
      (u_ver.state_q inside {VerIdle, VerFlip, VerReclaim, VerReclaimWait, VerDone}) -> (m_cnt_q[!live_ver] == '0))
  `PNA_ASSERT(inv_old_quiet,
              (u_ver.state_q inside {VerIdle, VerFlip}) -> (m_piped[!live_ver] == '0))
  `PNA_ASSERT(
      inv_reclaim_flags,
      ((u_ver.sid_done_q || u_ver.acl_done_q) -> (u_ver.state_q inside {VerReclaimWait, VerDone})) && (sid_wait_q -> ((u_ver.state_q == VerReclaimWait) && !u_ver.sid_done_q)) && ((sid_age_q != '0) -> sid_wait_q) && (sid_age_q <= 3'd3))
  `PNA_ASSERT(
      inv_acl_reclaim,
      u_acl.u_upd.reclaim_done_q -> ((u_ver.state_q == VerReclaimWait) && !u_ver.acl_done_q))
  `PNA_ASSERT(inv_acl_idle_in_commit, commit_busy -> (u_acl.u_upd.state_q == StIdle))

endmodule
