// Random legal stimulus for every formal harness, so that their assertions also run in Verilator.
module tb_formal;

  import pna_pkg::*;
  import pna_repl_pkg::*;
  import pna_acl_pkg::*;

  localparam int unsigned Cycles = 40000;

  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = !clk_i;
  end

  // Mostly low rates, with busy and quiet phases so that settled checks and full states both occur
  logic busy;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // ---------------------------------------------------------------------------
  // FIFO AND SKID BUFFER
  // ---------------------------------------------------------------------------
  // Index 0 and 1 drive the FIFOs of depth 3 and 4, index 2 the skid buffer.
  logic [2:0]      fifo_flush;
  logic [2:0]      fifo_in_valid;
  logic [2:0][1:0] fifo_in_data;
  logic [2:0]      fifo_out_ready;
  logic [2:0]      fifo_in_ready;

  logic [2:0]      fifo_stalled_q;

  assign fifo_in_ready = {u_skid.in_ready, u_fifo4.in_ready, u_fifo3.in_ready};

  always_ff @(posedge clk_i) begin
    fifo_stalled_q <= fifo_in_valid & ~fifo_in_ready & ~fifo_flush & {3{rst_ni}};
  end

  pna_fifo_formal #(
      .Depth(3)
  ) u_fifo3 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (fifo_flush[0]),
      .in_valid_i (fifo_in_valid[0]),
      .in_data_i  (fifo_in_data[0]),
      .out_ready_i(fifo_out_ready[0])
  );

  pna_fifo_formal #(
      .Depth(4)
  ) u_fifo4 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (fifo_flush[1]),
      .in_valid_i (fifo_in_valid[1]),
      .in_data_i  (fifo_in_data[1]),
      .out_ready_i(fifo_out_ready[1])
  );

  pna_skid_formal u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_in_valid[2]),
      .in_data_i  (fifo_in_data[2]),
      .out_ready_i(fifo_out_ready[2])
  );

  // ---------------------------------------------------------------------------
  // ACCUMULATOR BANK
  // ---------------------------------------------------------------------------
  logic       bank_rd;
  logic [1:0] bank_rd_addr;
  logic       bank_wr;
  logic [1:0] bank_wr_addr;
  logic [1:0] bank_wr_data;
  logic       bank_readback;
  logic [1:0] bank_readback_addr;

  pna_accum_bank_formal u_bank (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_i     (bank_rd),
      .rd_addr_i(bank_rd_addr),
      .wr_i     (bank_wr),
      .wr_addr_i(bank_wr_addr),
      .wr_data_i(bank_wr_data),
      .readback_i     (bank_readback),
      .readback_addr_i(bank_readback_addr)
  );

  // ---------------------------------------------------------------------------
  // VERSION COUNTS
  // ---------------------------------------------------------------------------
  logic ver_commit_start;
  logic ver_issue_valid;
  logic ver_issue;
  logic ver_take_valid;
  logic ver_take;
  logic ver_retire_parse_valid;
  logic ver_retire_parse;
  logic ver_retire_repl_valid;
  logic ver_retire_repl;
  logic ver_retire_emit_valid;
  logic ver_retire_emit;
  logic ver_sid_done;
  logic ver_acl_done;

  pna_tblmgr_ver_formal u_ver (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .commit_start_i      (ver_commit_start),
      .issue_valid_i       (ver_issue_valid),
      .issue_ver_i         (ver_issue),
      .take_local_aggregate_valid_i   (ver_take_valid),
      .take_local_aggregate_ver_i     (ver_take),
      .retire_parse_valid_i(ver_retire_parse_valid),
      .retire_parse_ver_i  (ver_retire_parse),
      .retire_repl_valid_i (ver_retire_repl_valid),
      .retire_repl_ver_i   (ver_retire_repl),
      .retire_emit_valid_i (ver_retire_emit_valid),
      .retire_emit_ver_i   (ver_retire_emit),
      .sid_reclaim_done_i  (ver_sid_done),
      .acl_reclaim_done_i  (ver_acl_done)
  );

  // ---------------------------------------------------------------------------
  // GRANT COUNTS
  // ---------------------------------------------------------------------------
  logic                grant_queue_event_valid;
  pna_queue_event_t            grant_queue_event;
  logic                grant_free_valid;
  logic     [QidW-1:0] grant_free_qid;
  logic     [QidW-1:0] grant_rd_qid;
  logic                grant_take_valid;
  logic                grant_take_qid;

  pna_credit_grant_formal #(
      .Slots(6),
      .Batch(3)
  ) u_grant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .queue_event_valid_i      (grant_queue_event_valid),
      .queue_event_i            (grant_queue_event),
      .slot_free_valid_i(grant_free_valid),
      .slot_free_qid_i  (grant_free_qid),
      .g_rd_qid_i       (grant_rd_qid),
      .take_valid_i     (grant_take_valid),
      .take_qid_i       (grant_take_qid)
  );

  // ---------------------------------------------------------------------------
  // ROUND ROBIN
  // ---------------------------------------------------------------------------
  logic [4:0] rr_req;
  logic       rr_take;

  pna_emit_rr_formal #(
      .Width(5)
  ) u_rr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rr_req),
      .take_i (rr_take),
      .watch_i(3'd3)
  );

  logic [4:0] crr_req;
  logic       crr_take;

  pna_credit_rr_formal #(
      .Width(5)
  ) u_crr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (crr_req),
      .take_i (crr_take),
      .watch_i(3'd1)
  );

  // ---------------------------------------------------------------------------
  // AGGREGATE SCHEDULER
  // ---------------------------------------------------------------------------
  logic                        sched_rel_valid;
  pna_cmpl_rel_t               sched_rel;
  logic                        sched_len_valid;
  logic                        sched_len_ok;
  logic                        sched_cmpl_valid;
  logic          [   QidW-1:0] sched_cmpl_qid;
  logic                        sched_cmpl_ok;
  logic                        sched_cmpl_staged;
  logic                        sched_queue_event_valid;
  pna_queue_event_t                    sched_queue_event;
  logic          [        1:0] sched_active;
  logic          [        1:0] sched_parent_credit;
  logic          [ReplLineW:0] sched_space;
  logic                        sched_release;
  logic                        sched_commit_valid;
  logic                        sched_commit_readback;
  logic          [   QidW-1:0] sched_commit_qid;
  logic          [  SlotW-1:0] sched_commit_next;

  pna_emit_sched_formal u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmpl_rel_valid_i (sched_rel_valid),
      .cmpl_rel_i       (sched_rel),
      .cmpl_len_valid_i (sched_len_valid),
      .cmpl_len_ok_i    (sched_len_ok),
      .cmpl_valid_i     (sched_cmpl_valid),
      .cmpl_qid_i       (sched_cmpl_qid),
      .cmpl_ok_i        (sched_cmpl_ok),
      .cmpl_staged_i    (sched_cmpl_staged),
      .queue_event_valid_i      (sched_queue_event_valid),
      .queue_event_i            (sched_queue_event),
      .q_active_i       (sched_active),
      .parent_credit_avail_i    (sched_parent_credit),
      .local_aggregate_space_i     (sched_space),
      .release_i        (sched_release),
      .commit_valid_i   (sched_commit_valid),
      .commit_readback_i(sched_commit_readback),
      .commit_qid_i     (sched_commit_qid),
      .commit_next_i    (sched_commit_next)
  );

  // ---------------------------------------------------------------------------
  // PRODUCER POINTERS AND SLOT COUNTS
  // ---------------------------------------------------------------------------
  logic                      cs_lkup_valid;
  logic                      cs_lkup_qid;
  logic           [     1:0] cs_lkup_pid;
  logic           [SeqW-1:0] cs_lkup_seq;
  logic                      cs_lkup_tag_ok;
  logic                      cs_hdr_valid;
  pna_hdr_info_t             cs_hdr;
  logic                      cs_lpm_valid;
  pna_lpm_res_t              cs_lpm;
  pna_acl_res_t              cs_acl;
  logic                      cs_cmd_valid;
  pna_qcmd_kind_e            cs_cmd_kind;
  logic                      cs_cmd_qid;
  logic                      cs_free_valid;
  logic                      cs_free_qid;
  logic           [     1:0] cs_free_cnt;

  pna_ctx_slot_formal #(
      .Slots    (3),
      .Producers(3)
  ) u_cs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lkup_valid_i (cs_lkup_valid),
      .lkup_qid_i   (cs_lkup_qid),
      .lkup_pid_i   (cs_lkup_pid),
      .lkup_seq_i   (cs_lkup_seq),
      .lkup_tag_ok_i(cs_lkup_tag_ok),
      .hdr_valid_i  (cs_hdr_valid),
      .hdr_i        (cs_hdr),
      .lpm_valid_i  (cs_lpm_valid),
      .lpm_i        (cs_lpm),
      .acl_i        (cs_acl),
      .grp_i        ('0),
      .cmd_valid_i  (cs_cmd_valid),
      .cmd_kind_i   (cs_cmd_kind),
      .cmd_qid_i    (cs_cmd_qid),
      .free_valid_i (cs_free_valid),
      .free_qid_i   (cs_free_qid),
      .free_cnt_i   (cs_free_cnt)
  );

  // Next sequence each producer sends; restarted when its queue is cleared
  int unsigned cs_sent[2][3];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cs_sent <= '{default: 0};
    end else if (u_cs.lkup && (cs_lkup_seq == SeqW'(cs_sent[cs_lkup_qid][cs_lkup_pid]))) begin
      cs_sent[cs_lkup_qid][cs_lkup_pid] <= cs_sent[cs_lkup_qid][cs_lkup_pid] + 1;
    end
    if (rst_ni && u_cs.walk_done) begin
      for (int p = 0; p < 3; p++) cs_sent[u_cs.seq_qid_q][p] <= 0;
    end
  end

  // ---------------------------------------------------------------------------
  // CREDITS GRANTED AND USED
  // ---------------------------------------------------------------------------
  logic          cc_queue_event_valid;
  pna_queue_event_kind_e cc_queue_event_kind;
  logic          cc_queue_event_qid;
  logic          cc_rd_qid;
  logic          cc_dec_valid;
  logic          cc_dec_pid;
  logic          cc_free_valid;
  logic          cc_free_qid;
  logic          cc_take_valid;
  logic          cc_take_qid;

  pna_ctx_credit_formal #(
      .Slots(6),
      .Batch(3)
  ) u_cc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .queue_event_valid_i (cc_queue_event_valid),
      .queue_event_kind_i  (cc_queue_event_kind),
      .queue_event_qid_i   (cc_queue_event_qid),
      .g_rd_qid_i  (cc_rd_qid),
      .dec_valid_i (cc_dec_valid),
      .dec_pid_i   (cc_dec_pid),
      .free_valid_i(cc_free_valid),
      .free_qid_i  (cc_free_qid),
      .take_valid_i(cc_take_valid),
      .take_qid_i  (cc_take_qid)
  );

  // ---------------------------------------------------------------------------
  // SLOT ORDER OF AGGREGATES
  // ---------------------------------------------------------------------------
  logic                 eo_rel_valid;
  logic                 eo_rel_qid;
  logic                 eo_rel_ok;
  logic                 eo_verdict_valid;
  logic                 eo_fwd_valid;
  logic                 eo_readback_ready;
  logic                 eo_first_valid;
  logic                 eo_beat_valid;
  logic                 eo_beat_last;
  logic                 eo_beat_ready;
  logic           [1:0] eo_parent_credit;
  logic                 eo_latch_valid;
  logic                 eo_latch_qid;
  logic                 eo_cmd_valid;
  pna_qcmd_kind_e       eo_cmd_kind;
  logic                 eo_cmd_qid;
  logic                 eo_cmd_up;

  pna_emit_order_formal #(
      .Slots(3)
  ) u_eo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rel_valid_i    (eo_rel_valid),
      .rel_qid_i      (eo_rel_qid),
      .rel_ok_i       (eo_rel_ok),
      .verdict_valid_i(eo_verdict_valid),
      .fwd_valid_i    (eo_fwd_valid),
      .readback_ready_i     (eo_readback_ready),
      .first_valid_i  (eo_first_valid),
      .beat_valid_i   (eo_beat_valid),
      .beat_last_i    (eo_beat_last),
      .beat_ready_i   (eo_beat_ready),
      .parent_credit_i        (eo_parent_credit),
      .latch_valid_i  (eo_latch_valid),
      .latch_qid_i    (eo_latch_qid),
      .cmd_valid_i    (eo_cmd_valid),
      .cmd_kind_i     (eo_cmd_kind),
      .cmd_qid_i      (eo_cmd_qid),
      .cmd_up_i       (eo_cmd_up)
  );

  // ---------------------------------------------------------------------------
  // REPLICA RING
  // ---------------------------------------------------------------------------
  logic                 ring_rpl_valid;
  pna_rpl_beat_t        ring_rpl;
  logic                 ring_resv_valid;
  logic           [5:0] ring_resv_lines;
  logic                 ring_cancel_valid;
  logic           [5:0] ring_cancel_lines;
  logic                 ring_local_aggregate_valid;
  pna_local_aggregate_beat_t       ring_local_aggregate;
  logic                 ring_live_ver;
  logic                 ring_grp_ready;
  pna_grp_t             ring_grp;
  logic                 ring_out_ready;
  int unsigned          ring_rpl_beats;  // beats planned for the frame in progress
  int unsigned          ring_local_aggregate_beats;

  pna_repl_ring_formal u_ring (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rpl_valid_i        (ring_rpl_valid),
      .rpl_i              (ring_rpl),
      .local_aggregate_resv_valid_i  (ring_resv_valid),
      .local_aggregate_resv_lines_i  (ring_resv_lines),
      .local_aggregate_cancel_valid_i(ring_cancel_valid),
      .local_aggregate_cancel_lines_i(ring_cancel_lines),
      .local_aggregate_valid_i       (ring_local_aggregate_valid),
      .local_aggregate_i             (ring_local_aggregate),
      .live_ver_i         (ring_live_ver),
      .grp_rd_ready_i     (ring_grp_ready),
      .grp_rd_i           (ring_grp),
      .out_ready_i        (ring_out_ready),
      .child_sid_i        ('0),
      .watch_i            (ReplLineW'(1))
  );

  // ---------------------------------------------------------------------------
  // TABLE VERSIONS
  // ---------------------------------------------------------------------------
  // One rule is watched and every lookup carries one key, as in the proof.
  localparam logic [RuleW-1:0] TvRule = RuleW'(37);
  localparam logic [LocFuncW-1:0] TvKeySa = 64'h2001_0db8_0000_4123;
  localparam logic [QidW-1:0] TvKeyQid = QidW'(17);
  localparam logic [PidW-1:0] TvKeyPid = PidW'(5);

  logic         tv_commit_start;
  logic         tv_issue_valid;
  logic         tv_issue_ver;
  logic         tv_take_valid;
  logic         tv_take_ver;
  logic         tv_retire_parse_valid;
  logic         tv_retire_parse_ver;
  logic         tv_retire_repl_valid;
  logic         tv_retire_repl_ver;
  logic         tv_sid_done;
  logic         tv_cmd_valid;
  pna_acl_cmd_t tv_cmd;

  pna_tbl_version_formal u_tv (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .commit_start_i      (tv_commit_start),
      .issue_valid_i       (tv_issue_valid),
      .issue_ver_i         (tv_issue_ver),
      .take_local_aggregate_valid_i   (tv_take_valid),
      .take_local_aggregate_ver_i     (tv_take_ver),
      .retire_parse_valid_i(tv_retire_parse_valid),
      .retire_parse_ver_i  (tv_retire_parse_ver),
      .retire_repl_valid_i (tv_retire_repl_valid),
      .retire_repl_ver_i   (tv_retire_repl_ver),
      .sid_reclaim_done_i  (tv_sid_done),
      .cmd_valid_i         (tv_cmd_valid),
      .cmd_i               (tv_cmd),
      .rule_i              (TvRule),
      .key_sa_i            (TvKeySa),
      .key_qid_i           (TvKeyQid),
      .key_pid_i           (TvKeyPid)
  );


  // ---------------------------------------------------------------------------
  // SID TRIE VERSIONS
  // ---------------------------------------------------------------------------
  // The trie runs with its real allocator and RAMs here, and one leaf word is watched.
  localparam int unsigned SvKeyW = 9;
  localparam int unsigned SvLenW = 4;

  logic              sv_commit_start;
  logic              sv_acl_done;
  logic              sv_retire_valid;
  logic              sv_retire_ver;
  logic              sv_lkup_valid;
  logic [SvKeyW-1:0] sv_lkup_key;
  logic              sv_lkup_ver;
  logic              sv_cmd_valid;
  logic              sv_cmd_del;
  logic [SvKeyW-1:0] sv_cmd_key;
  logic [SvLenW-1:0] sv_cmd_len;
  logic [       1:0] sv_cmd_data;

  pna_sid_version_formal u_sv (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .commit_start_i    (sv_commit_start),
      .acl_reclaim_done_i(sv_acl_done),
      .retire_valid_i    (sv_retire_valid),
      .retire_ver_i      (sv_retire_ver),
      .lkup_valid_i      (sv_lkup_valid),
      .lkup_key_i        (sv_lkup_key),
      .lkup_ver_i        (sv_lkup_ver),
      .cmd_valid_i       (sv_cmd_valid),
      .cmd_del_i         (sv_cmd_del),
      .cmd_key_i         (sv_cmd_key),
      .cmd_len_i         (sv_cmd_len),
      .cmd_data_i        (sv_cmd_data),
      .watch_bank_i      (3'd5),
      .watch_addr_i      (4'd2),
      .ram_data_i        ('0),
      .alloc_answer_i    (1'b0),
      .alloc_ok_i        (1'b0),
      .alloc_ptr_i       ('0)
  );

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Inputs change on the falling edge, from the state the rising edge left. Outputs that follow
  // an input combinationally are not read here, since they still show the previous inputs.
  task automatic drive();
    logic [1:0] held;
    logic [1:0] used;
    logic free_ok;
    logic [QidW-1:0] qid;

    // A stalled beat is held, as the FIFO's rule of use requires
    for (int i = 0; i < 3; i++) begin
      if (!fifo_stalled_q[i]) begin
        fifo_in_valid[i] = chance(busy ? 80 : 30);
        fifo_in_data[i]  = 2'($urandom);
      end
      fifo_flush[i] = (i < 2) && chance(2);
      fifo_out_ready[i] = chance(busy ? 40 : 90);
    end

    bank_rd = chance(50);
    bank_rd_addr = 2'($urandom);
    bank_wr = chance(50) && !(bank_rd && u_bank.u_bank.pend_valid_q);
    bank_wr_addr = 2'($urandom);
    bank_wr_data = 2'($urandom);
    bank_readback = chance(50);
    bank_readback_addr = 2'($urandom);

    ver_commit_start = !u_ver.commit_busy && chance(5);
    ver_issue_valid = chance(busy ? 50 : 10);
    ver_issue = (u_ver.window_q != '0) ? 1'($urandom) : u_ver.live_ver;
    ver_take_valid = chance(busy ? 20 : 5);
    ver_take = (u_ver.window_q != '0) ? 1'($urandom) : u_ver.live_ver;
    for (int v = 0; v < 2; v++) begin
      if (u_ver.model_cnt_q[v] > 5'd10) begin
        if (ver_issue == 1'(v)) ver_issue_valid = 1'b0;
        if (ver_take == 1'(v)) ver_take_valid = 1'b0;
      end
    end
    ver_retire_parse = 1'($urandom);
    ver_retire_parse_valid = chance(40) && (u_ver.model_cnt_q[ver_retire_parse] != '0);
    ver_retire_repl = 1'($urandom);
    held = (u_ver.model_cnt_q[ver_retire_repl] > 5'd1) ? 2'd2 :
        2'(u_ver.model_cnt_q[ver_retire_repl]);
    used = 2'(ver_retire_parse_valid && (ver_retire_parse == ver_retire_repl));
    ver_retire_repl_valid = chance(40) && (held > used);
    ver_retire_emit = 1'($urandom);
    held = (u_ver.model_cnt_q[ver_retire_emit] > 5'd2) ? 2'd3 :
        2'(u_ver.model_cnt_q[ver_retire_emit]);
    used = 2'(ver_retire_parse_valid && (ver_retire_parse == ver_retire_emit)) +
        2'(ver_retire_repl_valid && (ver_retire_repl == ver_retire_emit));
    ver_retire_emit_valid = chance(40) && (held > used);
    ver_sid_done = u_ver.sid_open && ((32'(u_ver.sid_age_q) >= 3) || chance(30));
    ver_acl_done = u_ver.acl_open && ((32'(u_ver.acl_age_q) >= 3) || chance(30));

    grant_queue_event_valid = chance(2);
    grant_queue_event = '0;
    grant_queue_event.qid = QidW'($urandom_range(1));
    grant_queue_event.kind = chance(20) ? QueueEventClose : (chance(50) ? QueueEventOpen : QueueEventReplay);
    grant_queue_event.cfg.slots = 9'd6;
    grant_queue_event.cfg.credit_batch = 8'd3;
    grant_queue_event.cfg.epoch = 16'($urandom);
    qid = QidW'($urandom_range(1));
    free_ok = u_grant.m_open_q[qid[0]] && (u_grant.m_owed_q[qid[0]] < u_grant.m_slots_q[qid[0]]);
    grant_free_valid = busy && chance(60) && free_ok;
    grant_free_qid = qid;
    grant_rd_qid = QidW'($urandom_range(1));
    grant_take_qid = 1'($urandom);
    grant_take_valid = chance(busy ? 50 : 80) && u_grant.take_ready && u_grant.job_pending[
        grant_take_qid] && !(u_grant.take_prev_q && (u_grant.take_prev_qid_q == grant_take_qid)) &&
        !(grant_queue_event_valid && (grant_queue_event.qid[0] == grant_take_qid));

    for (int i = 0; i < 5; i++) begin
      if (chance(20)) rr_req[i] = !rr_req[i];
    end
    rr_take = u_rr.valid && !u_rr.take_prev_q && chance(60);

    for (int i = 0; i < 5; i++) begin
      if (chance(20)) crr_req[i] = !crr_req[i];
    end

    // Spacing, verdicts and the emit buffer as the harness assumes them
    sched_rel_valid = (u_sched.rel_prev_q == '0) && (32'(u_sched.verdicts_owed) < 3) && chance(30);
    sched_rel.qid = QidW'($urandom_range(1));
    sched_rel.slot = SlotW'($urandom_range(3));
    if (u_sched.opened_q && (sched_rel.qid == u_sched.opened_qid_q)) sched_rel_valid = 1'b0;
    sched_len_valid = (u_sched.verdicts_owed != '0) && chance(40);
    sched_len_ok = chance(90);
    sched_queue_event_valid = chance(1);
    sched_queue_event = '0;
    sched_queue_event.qid = QidW'($urandom_range(1));
    sched_queue_event.kind = chance(20) ? QueueEventClose : (chance(50) ? QueueEventOpen : QueueEventReplay);
    sched_queue_event.cfg.dest = pna_dest_e'($urandom_range(2));
    sched_queue_event.cfg.lines = LinesW'($urandom_range(1, 4));
    sched_queue_event.cfg.slots = SlotsW'(4);
    sched_cmpl_qid = QidW'($urandom_range(1));
    sched_cmpl_ok = chance(95);
    sched_cmpl_staged = chance(20);
    sched_cmpl_valid = !u_sched.cmpl_any_prev_q && (!sched_cmpl_ok || (u_sched.cmpl_prev_q == '0)) &&
        chance(40) &&
        !(sched_cmpl_ok && !sched_cmpl_staged && (u_sched.m_ready_q[sched_cmpl_qid[0]] >= 2));
    if (chance(5)) sched_active = 2'($urandom);
    // A parent credit taken after a claim is still there, and no queue event meets the take
    sched_parent_credit = 2'($urandom);
    if (u_sched.parent_credit_take_valid) begin
      sched_parent_credit[u_sched.parent_credit_take_qid[0]] = 1'b1;
      if (sched_queue_event.qid == u_sched.parent_credit_take_qid) sched_queue_event_valid = 1'b0;
    end
    sched_space = (ReplLineW + 1)'($urandom_range(512));
    sched_commit_qid = u_sched.alloc_qid_q;
    sched_commit_readback = !u_sched.alloc_cut_q;
    sched_commit_next = SlotW'($urandom_range(3));
    sched_commit_valid = u_sched.alloc_q && !u_sched.buf_started_q && !u_sched.dropped_q &&
        (u_sched.start_prev_q == '0) &&
        !(sched_queue_event_valid && (sched_queue_event.qid == u_sched.alloc_qid_q)) && chance(40);
    sched_release = u_sched.alloc_held_q && (u_sched.dropped_q ||
        (u_sched.buf_started_q ? (u_sched.run_q != '0) : (!sched_commit_valid && chance(10)))) &&
        chance(50);
    crr_take = u_crr.sel_valid_q && crr_req[u_crr.sel_idx_q] && chance(60);

    // Producers send their next sequence while they hold a credit, with a few errors. A latched
    // or closed queue is replayed or opened again.
    cs_lkup_qid = 1'($urandom);
    cs_lkup_pid = 2'($urandom_range(2));
    cs_lkup_seq = SeqW'(cs_sent[cs_lkup_qid][cs_lkup_pid]);
    cs_lkup_valid = chance(busy ? 50 : 15) &&
        (cs_sent[cs_lkup_qid][cs_lkup_pid] <
         32'(u_cs.m_done_q[cs_lkup_qid]) + 3 - 32'(u_cs.m_unfreed_q[cs_lkup_qid]));
    if (chance(1)) begin
      cs_lkup_seq   = SeqW'($urandom);
      cs_lkup_valid = 1'b1;
    end
    cs_lkup_tag_ok = !chance(1);
    cs_hdr_valid = chance(60);
    cs_hdr = '0;
    cs_hdr.da_match = 1'b1;
    cs_hdr.malformed = chance(1);
    cs_hdr.pay_bytes = chance(1) ? LenW'(128) : LenW'(64);
    cs_lpm_valid = chance(60);
    cs_lpm.hit = 1'b1;
    cs_lpm.behav = chance(99) ? BehavReduce : pna_behav_e'($urandom_range(3));
    cs_acl.match = 1'b1;
    cs_acl.permit = 1'b1;
    cs_acl.rule = '0;
    cs_cmd_qid = 1'($urandom);
    cs_cmd_kind = u_cs.latched_q[cs_cmd_qid] ? QcmdReplay :
        (!u_cs.open_q[cs_cmd_qid] ? QcmdOpen : (chance(20) ? QcmdClose : QcmdReplay));
    cs_cmd_valid = u_cs.latched_q[cs_cmd_qid] ?
        chance(10) : (!u_cs.open_q[cs_cmd_qid] ? chance(20) : chance(1));
    cs_free_qid = 1'($urandom);
    cs_free_cnt = 2'($urandom_range(1, 2));
    cs_free_valid = chance(busy ? 20 : 50);

    // Queue events now and then, producers deciding on the queue read a cycle earlier, frees of
    // completed slots and job service
    cc_queue_event_valid = chance(1);
    cc_queue_event_kind = chance(20) ? QueueEventClose : (chance(50) ? QueueEventOpen : QueueEventReplay);
    cc_queue_event_qid = 1'($urandom);
    if (!u_cc.m_open_q[cc_queue_event_qid]) cc_queue_event_valid = chance(10);
    cc_rd_qid = 1'($urandom);
    cc_dec_valid = chance(busy ? 70 : 30);
    cc_dec_pid = 1'($urandom);
    cc_free_valid = chance(busy ? 20 : 60);
    cc_free_qid = 1'($urandom);
    cc_take_valid = chance(busy ? 20 : 70);
    cc_take_qid = 1'($urandom);

    // Completions with a few length errors, forwarding with gaps, read-back and output stalls,
    // parent credits mostly held, and queues stopped now and then and replayed
    eo_rel_valid = chance(busy ? 60 : 20);
    eo_rel_qid = 1'($urandom);
    eo_rel_ok = !chance(2);
    eo_verdict_valid = chance(50);
    eo_fwd_valid = chance(busy ? 90 : 60);
    eo_readback_ready = chance(70);
    eo_first_valid = chance(60);
    eo_beat_valid = chance(80);
    eo_beat_last = chance(40);
    eo_beat_ready = chance(busy ? 50 : 90);
    eo_parent_credit = {!chance(10), !chance(10)};
    eo_latch_valid = chance(1);
    eo_latch_qid = 1'($urandom);
    eo_cmd_qid = 1'($urandom);
    eo_cmd_up = 1'($urandom);
    eo_cmd_kind = !u_eo.open_q[eo_cmd_qid] ? QcmdOpen : (chance(20) ? QcmdClose : QcmdReplay);
    eo_cmd_valid = !u_eo.open_q[eo_cmd_qid] ?
        chance(20) : (!u_eo.active_q[eo_cmd_qid] ? chance(10) : chance(1));

    // Replicate frames of 2 to 12 lines and now and then one of up to 512, a tenth of them one
    // beat too long or too short and so discarded; beats are held while stalled
    if (!u_ring.rpl_stall_q) begin
      if (!u_ring.rpl_busy_q) begin
        int unsigned lines;
        lines = chance(3) ? $urandom_range(2, 512) : $urandom_range(2, 12);
        ring_rpl_beats = lines;
        if (chance(10)) ring_rpl_beats = chance(50) ? lines + 1 : lines - 1;
        if (ring_rpl_beats < 2) ring_rpl_beats = 2;
        ring_rpl = '0;
        ring_rpl.frame_bytes = LenW'(lines * BeatBytes - $urandom_range(0, BeatBytes - 1));
        ring_rpl.grp.count = ChildCntW'($urandom_range(0, 3));
        ring_rpl.ver = 1'($urandom);
        ring_rpl_valid = chance(busy ? 60 : 20);
      end else begin
        ring_rpl_valid = chance(90);
      end
      ring_rpl.beat.last = u_ring.rpl_busy_q && (32'(u_ring.rpl_beats_q) + 1 >= ring_rpl_beats);
      ring_rpl.len_err = ring_rpl.beat.last && ((32'(u_ring.rpl_beats_q) + 1 !=
          32'(u_ring.rpl_lines_q)) || chance(5));
    end

    // Local aggregates of 2 to 8 beats, each beat reserved in an earlier cycle, and reservations
    // that are returned now and then
    ring_resv_lines = 6'($urandom_range(2, 10));
    ring_resv_valid = chance(busy ? 20 : 5) && (SpaceW'(ring_resv_lines) <= u_ring.local_aggregate_space);
    if (!u_ring.local_aggregate_stall_q) begin
      if (!u_ring.local_aggregate_busy_q) begin
        ring_local_aggregate_beats = $urandom_range(2, 8);
        ring_local_aggregate = '0;
        ring_local_aggregate.gid = GidW'($urandom);
      end
      ring_local_aggregate_valid = chance(busy ? 50 : 20) && (u_ring.resv_q != '0);
      ring_local_aggregate.beat.last = u_ring.local_aggregate_busy_q && (32'(u_ring.local_aggregate_beats_q) + 1 >= ring_local_aggregate_beats);
    end
    ring_cancel_lines = 6'($urandom_range(1, 4));
    ring_cancel_valid = chance(3) &&
        ((32'(ring_cancel_lines) + 32'(ring_local_aggregate_valid)) <= 32'(u_ring.resv_q));
    ring_live_ver = 1'($urandom);
    ring_grp_ready = chance(60);
    ring_grp = '{base: ChildW'($urandom), count: ChildCntW'($urandom_range(0, 3))};
    ring_out_ready = chance(busy ? 50 : 90);

    // Lookups and local aggregates with the live tag, or with either tag in the window after a
    // flip; retires only of frames whose results are out; rule commands and commits when the
    // manager would send them
    tv_issue_ver = (u_tv.window_q != '0) ? 1'($urandom) : u_tv.live_ver;
    tv_issue_valid = chance(busy ? 50 : 20) && !u_tv.pipe_valid_q[0] && !u_tv.init_busy &&
        (u_tv.m_cnt_q[tv_issue_ver] < 5'd9);
    tv_take_ver = (u_tv.window_q != '0) ? 1'($urandom) : u_tv.live_ver;
    tv_take_valid = chance(5) && (u_tv.m_cnt_q[tv_take_ver] < 5'd9);
    tv_retire_parse_ver = 1'($urandom);
    tv_retire_parse_valid = chance(40) && (u_tv.m_done_q[tv_retire_parse_ver] != '0);
    tv_retire_repl_ver = !tv_retire_parse_ver;
    tv_retire_repl_valid = chance(20) && (u_tv.m_done_q[tv_retire_repl_ver] != '0);
    tv_sid_done = u_tv.sid_open && ((u_tv.sid_age_q >= 3'd3) || chance(40));
    tv_cmd_valid = !u_tv.cmd_open_q && !u_tv.commit_busy && !u_tv.init_busy && chance(3);
    tv_cmd = '0;
    tv_cmd.rule = chance(60) ? TvRule : RuleW'($urandom_range(30, 45));
    tv_cmd.del = chance(40);
    tv_cmd.permit = 1'($urandom);
    tv_cmd.plen = PlenW'($urandom_range(0, 64));
    tv_cmd.prefix = (chance(80) ? TvKeySa :
                     64'($urandom) << 32) & ~({LocFuncW{1'b1}} >> tv_cmd.plen);
    tv_cmd.qid_lo = chance(80) ? TvKeyQid - QidW'($urandom_range(0, 3)) : TvKeyQid + 1'b1;
    tv_cmd.qid_hi = TvKeyQid + QidW'($urandom_range(0, 3));
    tv_cmd.pid_lo = PidW'($urandom_range(0, 5));
    tv_cmd.pid_hi = chance(90) ? PidW'($urandom_range(5, 63)) : PidW'(4);
    tv_commit_start = !u_tv.commit_busy && !tv_cmd_valid && !u_tv.cmd_open_q && !u_tv.init_busy &&
        chance(2);

    // A command is held until the trie takes it, and a commit starts only while the trie is idle
    if (u_sv.cmd_open_q || !u_sv.cmd_ready) begin
      if (u_sv.cmd_open_q) sv_cmd_valid = 1'b0;
    end
    if (!sv_cmd_valid && !u_sv.cmd_open_q && !u_sv.commit_busy && !u_sv.init_busy && chance(
            busy ? 30 : 5
        )) begin
      sv_cmd_valid = 1'b1;
      sv_cmd_del   = chance(40);
      sv_cmd_len   = SvLenW'($urandom_range(3, SvKeyW));
      sv_cmd_key   = SvKeyW'($urandom) & ~({SvKeyW{1'b1}} >> sv_cmd_len);
      sv_cmd_data  = 2'($urandom);
    end
    sv_commit_start = !u_sv.commit_busy && !u_sv.init_busy && !u_sv.cmd_open_q && !sv_cmd_valid &&
        chance(3);
    sv_lkup_valid = !u_sv.lkup_last_q && !u_sv.init_busy && chance(busy ? 90 : 30);
    sv_lkup_key = SvKeyW'($urandom);
    sv_lkup_ver = (u_sv.window_q != '0) ? 1'($urandom) : u_sv.live_ver;
    if (u_sv.in_pipe[sv_lkup_ver] + u_sv.left_q[sv_lkup_ver] > 5'd9) sv_lkup_valid = 1'b0;
    sv_retire_ver = 1'($urandom);
    sv_retire_valid = chance(40) && (u_sv.left_q[sv_retire_ver] != '0);
    sv_acl_done = (u_sv.acl_reclaim || u_sv.u_ver.reclaiming) && !u_sv.u_ver.acl_done_q &&
        chance(30);
  endtask

  // ACTIVITY
  // Each run must reach the states the properties are about, or it proves little.
  int unsigned fifo_full;
  int unsigned bank_deferred;
  int unsigned commits;
  int unsigned grant_settled_jobs;
  int unsigned rr_waits;
  int unsigned crr_waits;
  int unsigned back_claims;
  int unsigned slot_wraps;
  int unsigned ctx_forwards;
  int unsigned ctx_held;
  int unsigned queue_clears;
  int unsigned credit_waits;
  int unsigned credit_batches;
  int unsigned cut_starts;
  int unsigned back_starts;
  int unsigned staged_drops;
  int unsigned stopped_claims;
  int unsigned ring_frees;
  int unsigned ring_discards;
  int unsigned ring_wraps;
  int unsigned ring_space_waits;
  int unsigned ring_local_aggregate_frames;
  int unsigned tv_old_hits;
  int unsigned tv_commits;
  int unsigned tv_rule_changes;
  int unsigned sv_watched_writes;
  int unsigned sv_commits;
  int unsigned sv_reclaim_frees;
  int unsigned sv_old_lookups;
  int unsigned sv_done_ok;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      fifo_full <= fifo_full + 32'(!u_fifo3.in_ready && !u_fifo4.in_ready);
      bank_deferred <= bank_deferred + 32'(u_bank.u_bank.pend_valid_q && bank_rd);
      commits <= commits + 32'(u_ver.commit_done);
      grant_settled_jobs <= grant_settled_jobs +
          32'(u_grant.settled && (u_grant.job_pending != '0));
      rr_waits <= rr_waits + 32'(u_rr.served && (u_rr.passed_q != '0));
      crr_waits <= crr_waits + 32'(u_crr.served && (u_crr.passed_q != '0));
      back_claims <= back_claims +
          32'(u_sched.settled && u_sched.claim_valid && !u_sched.claim.cut);
      slot_wraps <= slot_wraps + 32'(u_cs.acc && u_cs.acc_complete && (u_cs.acc_slot == 2'd2));
      ctx_forwards <= ctx_forwards +
          32'(u_cs.fire && u_cs.u_decide.accept && (u_cs.u_decide.hist_hit != '0));
      ctx_held <= ctx_held + 32'(u_cs.u_decide.pend_valid_q);
      queue_clears <= queue_clears + 32'(u_cs.walk_done);
      credit_waits <= credit_waits + 32'(u_cc.dec && !u_cc.dec_accept);
      cut_starts <= cut_starts + 32'(u_eo.commit_valid && !u_eo.commit_readback);
      back_starts <= back_starts + 32'(u_eo.commit_valid && u_eo.commit_readback);
      staged_drops <= staged_drops + 32'(u_eo.drop_valid);
      stopped_claims <= stopped_claims + 32'(u_eo.claim_valid && !u_eo.q_active[u_eo.rq]);
      credit_batches <= credit_batches + 32'(u_cc.d2_valid_q && (32'(u_cc.m_pend_q[u_cc.d2_qid_q]) == 2));
      ring_frees <= ring_frees + 32'(u_ring.m_pop && (32'(u_ring.m_count_q[0]) >= 2) &&
          (SpaceW'(1) < u_ring.m_lines_q[0]));
      ring_discards <= ring_discards + 32'(u_ring.discard);
      ring_wraps <= ring_wraps + 32'(u_ring.wr_valid && (u_ring.wr_line == '1));
      ring_space_waits <= ring_space_waits + 32'(u_ring.u_wr.hold_q && !u_ring.u_wr.fits);
      ring_local_aggregate_frames <= ring_local_aggregate_frames + 32'(u_ring.m_push && u_ring.u_wr.src_local_aggregate);
      tv_old_hits <= tv_old_hits + 32'(u_tv.u_acl.rd_valid_q && (u_tv.pipe_ver_q[1] !=
          u_tv.live_ver) && (u_tv.m_live_q[0] != u_tv.m_live_q[1]));
      tv_commits <= tv_commits + 32'(u_tv.commit_done);
      tv_rule_changes <= tv_rule_changes + 32'(u_tv.m_add || u_tv.m_del);
      sv_watched_writes <= sv_watched_writes + 32'(u_sv.upd_write &&
          (u_sv.u_trie.acc_bank == 3'd5) && (u_sv.u_trie.acc_addr == 4'd2));
      sv_commits <= sv_commits + 32'(u_sv.commit_done);
      sv_reclaim_frees <= sv_reclaim_frees + 32'(u_sv.u_trie.l_al_req && u_sv.reclaim_pop);
      sv_old_lookups <= sv_old_lookups + 32'(sv_lkup_valid && (sv_lkup_ver != u_sv.live_ver));
      sv_done_ok <= sv_done_ok + 32'(u_sv.done_valid && (u_sv.done_status == 2'd0));
    end
  end

  initial begin
    fifo_full = 0;
    bank_deferred = 0;
    commits = 0;
    grant_settled_jobs = 0;
    rr_waits = 0;
    crr_waits = 0;
    back_claims = 0;
    slot_wraps = 0;
    ctx_forwards = 0;
    ctx_held = 0;
    queue_clears = 0;
    credit_waits = 0;
    credit_batches = 0;
    cut_starts = 0;
    back_starts = 0;
    staged_drops = 0;
    stopped_claims = 0;
    ring_frees = 0;
    ring_discards = 0;
    ring_wraps = 0;
    ring_space_waits = 0;
    ring_local_aggregate_frames = 0;
    tv_old_hits = 0;
    tv_commits = 0;
    tv_rule_changes = 0;
    sv_watched_writes = 0;
    sv_commits = 0;
    sv_reclaim_frees = 0;
    sv_old_lookups = 0;
    sv_done_ok = 0;
    sv_cmd_valid = 1'b0;
    sv_cmd_del = 1'b0;
    sv_cmd_key = '0;
    sv_cmd_len = 4'd2;
    sv_cmd_data = 2'd0;
    tv_cmd_valid = 1'b0;
    tv_issue_valid = 1'b0;
    ring_rpl_valid = 1'b0;
    ring_local_aggregate_valid = 1'b0;
    ring_rpl = '0;
    ring_local_aggregate = '0;
    rst_ni = 1'b0;
    busy = 1'b0;
    rr_req = '0;
    crr_req = '0;
    sched_active = '1;
    fifo_in_valid = '0;
    fifo_flush = '0;
    drive();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (chance(3)) busy = !busy;
      drive();
      @(negedge clk_i);
    end

    // Reset in mid-traffic, then run again
    rst_ni = 1'b0;
    @(negedge clk_i);
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (chance(3)) busy = !busy;
      drive();
      @(negedge clk_i);
    end
    $display("activity: fifo full %0d, deferred bank writes held %0d, commits %0d,", fifo_full,
             bank_deferred, commits, " settled grant checks with jobs %0d,", grant_settled_jobs,
             " round-robin serves after a wait %0d (emit) and %0d (credit)", rr_waits, crr_waits,
             ", settled claims read back %0d,", back_claims,
             " last-slot completions %0d, forwarded contexts %0d, held write-backs %0d,",
             slot_wraps, ctx_forwards, ctx_held, " queue clears %0d,", queue_clears,
             " decisions without credit %0d, batches granted %0d,", credit_waits, credit_batches,
             " aggregate starts cut through %0d and read back %0d, staged drops %0d,", cut_starts,
             back_starts, staged_drops, " claims of a queue stopped in the claim cycle %0d",
             stopped_claims);
    $display("activity: replica frames freed after two or more copies %0d, discarded %0d,",
             ring_frees, ring_discards, " ring wraps %0d, Replicate starts held for space %0d,",
             ring_wraps, ring_space_waits, " local aggregates recorded %0d", ring_local_aggregate_frames);
    $display("activity: old-tag lookups while the versions differ on the watched rule %0d,",
             tv_old_hits, " commits with rule tables %0d, watched rule added or deleted %0d",
             tv_commits, tv_rule_changes);
    $display("activity: trie commands done %0d, writes of the watched word %0d, commits %0d,",
             sv_done_ok, sv_watched_writes, sv_commits, " blocks freed in reclaims %0d,",
             sv_reclaim_frees, " old-tag lookups %0d", sv_old_lookups);
    if (fifo_full == 0 || bank_deferred == 0 || commits == 0 || grant_settled_jobs == 0 ||
        rr_waits == 0 || crr_waits == 0 || back_claims == 0 || slot_wraps == 0 ||
        ctx_forwards == 0 || ctx_held == 0 || queue_clears == 0 || credit_waits == 0 ||
        credit_batches == 0 || cut_starts == 0 || back_starts == 0 || staged_drops == 0 ||
        stopped_claims == 0 || ring_frees == 0 || ring_discards == 0 || ring_wraps == 0 ||
        ring_space_waits == 0 || ring_local_aggregate_frames == 0 || tv_old_hits == 0 || tv_commits == 0 ||
        tv_rule_changes == 0 || sv_done_ok == 0 || sv_watched_writes == 0 || sv_commits == 0 ||
        sv_reclaim_frees == 0 || sv_old_lookups == 0) begin
      $display("FAIL formal_sim: a harness was never exercised");
      $fatal(1);
    end
    $display("PASS formal_sim");
    $finish;
  end

endmodule
