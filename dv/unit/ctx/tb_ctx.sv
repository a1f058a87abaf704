// Unit testbench of pna_ctx: drives lookups, header checks and SID results, checks every decision.
module tb_ctx;

  import pna_pkg::*;
  import tb_ctx_pkg::*;

  localparam int unsigned NumQueues = TbNumQueues;
  localparam int unsigned PoolLines = TbPoolLines;
  localparam int unsigned MaxFanin = TbMaxFanin;
  localparam int unsigned DecBudget = 17;  // cycles from lookup to decision
  localparam longint unsigned Watchdog = 400_000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  logic                          init_busy;
  logic                          lkup_valid;
  pna_lkup_req_t                 lkup;
  logic                          hdr_valid;
  pna_hdr_info_t                 hdr;
  logic                          lpm_valid;
  pna_lpm_res_t                  lpm;
  logic                          acl_valid;
  pna_acl_res_t                  acl;
  logic                          dec_valid;
  pna_decision_t                 dec;
  logic          [     QidW-1:0] g_rd_qid;
  logic          [  CreditW-1:0] g_rd;
  logic                          grp_rd_valid;
  logic          [     GidW-1:0] grp_rd_gid;
  logic                          grp_rd_ver;
  pna_grp_t                      grp_rd;
  logic                          acc_done_valid;
  pna_acc_done_t                 acc_done;
  logic                          agg_tx_busy;
  logic          [     QidW-1:0] agg_tx_qid;
  logic                          qcmd_valid;
  logic                          qcmd_ready;
  pna_qcmd_t                     qcmd;
  logic                          qcmd_done_valid;
  pna_status_e                   qcmd_done_status;
  logic                          queue_event_valid;
  pna_queue_event_t                      queue_event;
  logic          [NumQueues-1:0] q_active;
  logic                          latch_ev;
  logic                          stat_valid;
  pna_stat_ev_t                  stat;

  pna_ctx #(
      .NumQueues(NumQueues),
      .PoolLines(PoolLines),
      .MaxFanin (MaxFanin)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_busy_o       (init_busy),
      .lkup_valid_i      (lkup_valid),
      .lkup_i            (lkup),
      .hdr_valid_i       (hdr_valid),
      .hdr_i             (hdr),
      .lpm_valid_i       (lpm_valid),
      .lpm_i             (lpm),
      .acl_valid_i       (acl_valid),
      .acl_i             (acl),
      .dec_valid_o       (dec_valid),
      .dec_o             (dec),
      .g_rd_qid_o        (g_rd_qid),
      .g_rd_i            (g_rd),
      .grp_rd_valid_o    (grp_rd_valid),
      .grp_rd_gid_o      (grp_rd_gid),
      .grp_rd_ver_o      (grp_rd_ver),
      .grp_rd_i          (grp_rd),
      .late_latch_valid_i(1'b0),
      .late_latch_qid_i  ('0),
      .acc_done_valid_i  (acc_done_valid),
      .acc_done_i        (acc_done),
      .agg_tx_busy_i     (agg_tx_busy),
      .agg_tx_qid_i      (agg_tx_qid),
      .qcmd_valid_i      (qcmd_valid),
      .qcmd_ready_o      (qcmd_ready),
      .qcmd_i            (qcmd),
      .qcmd_done_valid_o (qcmd_done_valid),
      .qcmd_done_status_o(qcmd_done_status),
      .queue_event_valid_o       (queue_event_valid),
      .queue_event_o             (queue_event),
      .q_active_o        (q_active),
      .latch_ev_o        (latch_ev),
      .stat_valid_o      (stat_valid),
      .stat_o            (stat)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT STATE
  // ---------------------------------------------------------------------------
  ctx_model model = new();
  ctx_stim  stim = new(model);

  typedef struct {
    int     qid;
    bit     len_err;
    longint t_release;
  } acc_t;

  typedef struct {
    longint t;
    pkt_t   p;
  } sched_t;

  pkt_t flight_q[$];  // looked up, decision not yet seen
  sched_t hdr_q[$];
  sched_t lpm_q[$];
  acc_t acc_q[$];
  pna_status_e done_q[$];
  longint done_t_q[$];
  pna_queue_event_t queue_event_q[$];

  string test_name;
  longint cyc;
  longint next_lkup;
  longint last_hdr_t;
  longint last_lpm_t;
  longint last_acc_t;
  int gap_min;
  int gap_max;
  int lpm_min;
  int acc_min;
  int acc_max;
  bit lpm_hold;
  bit acc_hold;
  int errors;
  int decisions;
  int lookups;
  int grp_reads;
  int latch_pulses;
  int max_latency;
  int fwd_b2b;  // accepted contributions whose producer had one decided two cycles earlier
  int class_seen[pna_err_e];
  int last_acc_ctx;
  longint last_acc_dec_t;
  longint last_dec_t;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cyc, msg);
    if (errors > 10) begin
      $display("FAIL %s: %s", test_name, msg);
      $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE LOOP
  // ---------------------------------------------------------------------------
  // Inputs are driven for the cycle that starts at this edge; outputs read here belong to the
  // cycle that just ended.
  always @(posedge clk) begin
    check_outputs();
    drive_inputs();
    cyc++;
    if (cyc > Watchdog) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cyc);
      $fatal(1, "watchdog");
    end
  end

  task automatic check_outputs();
    longint t = cyc - 1;
    if (!rst_n) return;

    if (stat_valid && !dec_valid) fail("statistics event without a decision");

    if (dec_valid) begin
      pkt_t   p;
      exp_t   e;
      longint bound;
      if (flight_q.size() == 0) begin
        fail("decision without a lookup");
        return;
      end
      p = flight_q.pop_front();
      e = model.decide(p, t);
      decisions++;
      check_decision(p, e);

      // Latency: 17 cycles after the lookup, or later only if an input came late or the
      // previous decision was late (decisions are at least two cycles apart)
      bound = p.t_lkup + DecBudget;
      if (p.t_hdr + 3 > bound) bound = p.t_hdr + 3;
      if (p.t_lpm + 2 > bound) bound = p.t_lpm + 2;
      if (last_dec_t + 2 > bound) bound = last_dec_t + 2;
      last_dec_t = t;
      if (t > bound) begin
        fail($sformatf(
             "pkt %0d decided at %0d, lookup %0d hdr %0d lpm %0d",
             p.id,
             t,
             p.t_lkup,
             p.t_hdr,
             p.t_lpm
             ));
      end
      if (p.t_hdr <= p.t_lkup + 5 && p.t_lpm <= p.t_lkup + 15 && t - p.t_lkup > max_latency) begin
        max_latency = int'(t - p.t_lkup);
      end

      if (e.steer == SteerAccum) begin
        acc_t a;
        int ctx = int'(model.cfg[p.qid].ctx_base) + p.pid;
        longint rel = cyc + longint'($urandom_range(acc_max, acc_min));
        if (rel <= last_acc_t) rel = last_acc_t + 1;
        last_acc_t  = rel;
        a.qid       = p.qid;
        a.len_err   = p.acc_len_err;
        a.t_release = rel;
        acc_q.push_back(a);
        if (ctx == last_acc_ctx && t - last_acc_dec_t <= 2) fwd_b2b++;
        last_acc_ctx   = ctx;
        last_acc_dec_t = t;
        if (e.complete) model.slot_freed(p.qid);
      end
    end

    if (latch_ev) latch_pulses++;
    if (grp_rd_valid) grp_reads++;

    if (qcmd_valid && qcmd_ready && int'(qcmd.qid) < NumQueues) begin
      if ((qcmd.kind == QcmdOpen) != model.is_open[qcmd.qid]
          && !(qcmd.kind == QcmdReplay && model.replay_refused(int'(qcmd.qid), int'(qcmd.epoch))))
      begin
        model.mark_busy(int'(qcmd.qid), t);
      end
    end

    if (qcmd_done_valid) begin
      done_q.push_back(qcmd_done_status);
      done_t_q.push_back(t);
    end
    if (queue_event_valid) begin
      queue_event_q.push_back(queue_event);
    end
  endtask

  task automatic check_decision(pkt_t p, exp_t e);
    string tag = $sformatf(
        "pkt %0d (q %0d pid %0d seq %0d behav %0d)", p.id, p.qid, p.pid, p.seq, p.behav
    );
    if (p.want_err >= 0 && int'(e.err) != p.want_err) begin
      fail($sformatf(
           "%s: test expects class %0d but the model gives %s", tag, p.want_err, e.err.name()));
    end
    class_seen[e.err] = class_seen.exists(e.err) ? class_seen[e.err] + 1 : 1;
    if (dec.steer != e.steer || dec.err != e.err) begin
      fail($sformatf(
           "%s: steer %s err %s, expected %s %s",
           tag,
           dec.steer.name(),
           dec.err.name(),
           e.steer.name(),
           e.err.name()
           ));
      return;
    end
    if (dec.qid_valid != e.qid_valid || (e.qid_valid && int'(dec.qid) != e.qid)) begin
      fail($sformatf(
           "%s: qid %0d/%0d, expected %0d/%0d", tag, dec.qid, dec.qid_valid, e.qid, e.qid_valid));
    end
    if (e.steer == SteerAccum) begin
      if (int'(dec.slot) != e.slot || int'(dec.slot_line) != e.slot_line
          || int'(dec.guard_line) != e.guard_line || int'(dec.lines) != e.lines
          || dec.first != e.first || dec.complete != e.complete || dec.op != e.op
          || dec.typ != e.typ || dec.sat != e.sat) begin
        fail($sformatf(
             "%s: slot %0d line %0d guard %0d lines %0d first %0d complete %0d, expected %0d %0d %0d %0d %0d %0d",
             tag,
             dec.slot,
             dec.slot_line,
             dec.guard_line,
             dec.lines,
             dec.first,
             dec.complete,
             e.slot,
             e.slot_line,
             e.guard_line,
             e.lines,
             e.first,
             e.complete
             ));
      end
    end
    if (e.steer == SteerRepl && (int'(dec.gid) != e.gid || dec.grp != e.grp)) begin
      fail($sformatf(
           "%s: group %0d %0d/%0d, expected %0d %0d/%0d",
           tag,
           dec.gid,
           dec.grp.base,
           dec.grp.count,
           e.gid,
           e.grp.base,
           e.grp.count
           ));
    end

    // One statistics event per drop or accepted contribution, none otherwise
    if (e.steer == SteerAccum || e.steer == SteerDrop) begin
      pna_cnt_e id;
      unique case (e.err)
        ErrMalformed: id = CntErrMalformed;
        ErrUnmatched: id = CntErrUnmatched;
        ErrAclDeny:   id = CntErrAclDeny;
        ErrInactive:  id = CntErrInactive;
        ErrStale:     id = CntErrStale;
        ErrLength:    id = CntErrLength;
        ErrSeq:       id = CntErrSeq;
        ErrNoCredit:  id = CntErrNoCredit;
        default:      id = CntContribOk;
      endcase
      if (!stat_valid || stat.id != id || stat.qid_valid != e.qid_valid
          || (e.qid_valid && int'(stat.qid) != e.qid)) begin
        fail($sformatf(
             "%s: statistics %0d %s q %0d/%0d, expected %s q %0d/%0d",
             tag,
             stat_valid,
             stat.id.name(),
             stat.qid,
             stat.qid_valid,
             id.name(),
             e.qid,
             e.qid_valid
             ));
      end
    end else if (stat_valid) begin
      fail($sformatf("%s: statistics event for steer %s", tag, e.steer.name()));
    end
  endtask

  task automatic drive_inputs();
    lkup_valid     <= 1'b0;
    hdr_valid      <= 1'b0;
    lpm_valid      <= 1'b0;
    acl_valid      <= 1'b0;
    acc_done_valid <= 1'b0;
    g_rd           <= model.g[g_rd_qid];
    // The group entry is answered only after a valid read and held until the next one
    if (grp_rd_valid) grp_rd <= model.grp[grp_rd_ver][grp_rd_gid];
    if (!rst_n || init_busy) return;

    // Lookup
    if (stim.pending.size() != 0 && cyc >= next_lkup) begin
      pkt_t   p = stim.pending.pop_front();
      sched_t s;
      int     hd = (p.hdr_delay >= 0) ? p.hdr_delay : $urandom_range(5, 0);
      int     ld = $urandom_range(15, lpm_min);
      p.t_lkup = cyc;
      lookups++;
      lkup_valid  <= 1'b1;
      lkup.da     <= {64'hfc00_000a_0001_0017, 8'(p.qid), 6'(p.pid), 16'(p.seq), 34'h0};
      lkup.sa_pfx <= p.sa;
      lkup.tag    <= 16'(p.tag);
      lkup.ver    <= p.ver;
      s.t = cyc + hd;
      if (s.t <= last_hdr_t) s.t = last_hdr_t + 1;
      last_hdr_t = s.t;
      s.p = p;
      hdr_q.push_back(s);
      s.t = cyc + ld;
      if (s.t <= last_lpm_t) s.t = last_lpm_t + 1;
      last_lpm_t = s.t;
      lpm_q.push_back(s);
      flight_q.push_back(p);
      next_lkup = cyc + $urandom_range(gap_max, gap_min);
    end

    // Header checks
    if (hdr_q.size() != 0 && hdr_q[0].t <= cyc) begin
      sched_t s = hdr_q.pop_front();
      hdr_valid     <= 1'b1;
      hdr.malformed <= s.p.malformed;
      hdr.da_match  <= s.p.da_match;
      hdr.sl_zero   <= s.p.sl_zero;
      hdr.hdr_bytes <= 8'(s.p.hdr_bytes);
      hdr.pay_bytes <= 16'(s.p.pay_bytes);
      set_time(s.p.id, 0);
    end

    // SID results, held while a held packet is at the front
    if (lpm_q.size() != 0 && lpm_q[0].t <= cyc && !(lpm_hold && lpm_q[0].p.hold_lpm)) begin
      sched_t s = lpm_q.pop_front();
      lpm_valid <= 1'b1;
      lpm.hit   <= s.p.hit;
      lpm.behav <= s.p.behav;
      acl_valid <= 1'b1;
      acl.match <= s.p.acl_match;
      acl.permit <= s.p.acl_match && s.p.acl_permit;
      acl.rule <= 8'($urandom);
      set_time(s.p.id, 1);
    end

    // Contributions leave the accumulator in order
    if (!acc_hold && acc_q.size() != 0 && acc_q[0].t_release <= cyc) begin
      acc_t a = acc_q.pop_front();
      acc_done_valid   <= 1'b1;
      acc_done.qid     <= 8'(a.qid);
      acc_done.len_err <= a.len_err;
      if (a.len_err) model.latch(a.qid);
    end
  endtask

  function automatic void set_time(int id, bit is_lpm);
    foreach (flight_q[i]) begin
      if (flight_q[i].id == id) begin
        if (is_lpm) flight_q[i].t_lpm = cyc;
        else flight_q[i].t_hdr = cyc;
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // TEST HELPERS
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_decided();
    while (stim.pending.size() != 0 || flight_q.size() != 0) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic wait_quiet();
    wait_decided();
    while (acc_q.size() != 0) @(posedge clk);
    wait_cycles(3);
  endtask

  // Queue commands go through one server process, so a test call site stays small
  typedef struct {
    pna_qcmd_kind_e kind;
    int             q;
    int             epoch;
    pna_qcfg_t      cfg;
  } cmd_t;

  cmd_t        cmd_req_q[$];
  pna_status_e cmd_rsp_q[$];

  task automatic queue_cmd(pna_qcmd_kind_e kind, int q, int epoch, pna_qcfg_t cfg,
                           output pna_status_e status);
    cmd_t c;
    c.kind  = kind;
    c.q     = q;
    c.epoch = epoch;
    c.cfg   = cfg;
    cmd_req_q.push_back(c);
    while (cmd_rsp_q.size() == 0) @(posedge clk);
    status = cmd_rsp_q.pop_front();
  endtask

  // A reset in the middle of a command abandons it; the caller then sees StatusBadOpcode, which
  // pna_ctx never returns.
  bit cmd_abort;

  initial begin
    forever begin
      cmd_t        c;
      pna_status_e status;
      int          queue_event_before;
      while (cmd_req_q.size() == 0) @(posedge clk);
      c          = cmd_req_q[0];
      queue_event_before = queue_event_q.size();
      @(posedge clk);
      qcmd_valid <= 1'b1;
      qcmd.kind  <= c.kind;
      qcmd.qid   <= 8'(c.q);
      qcmd.epoch <= 16'(c.epoch);
      qcmd.cfg   <= c.cfg;
      do @(posedge clk); while (!qcmd_ready && !cmd_abort);
      qcmd_valid <= 1'b0;
      while (done_q.size() == 0 && !cmd_abort) @(posedge clk);
      if (cmd_abort) begin
        status = StatusBadOpcode;
      end else begin
        status = done_q.pop_front();
        void'(done_t_q.pop_front());
        if (status == StatusOk) begin
          if (queue_event_q.size() != queue_event_before + 1) begin
            fail($sformatf(
                 "command %s q %0d: %0d queue events", c.kind.name(), c.q, queue_event_q.size() - queue_event_before
                 ));
          end else begin
            check_event(c.kind, c.q, c.epoch, c.cfg, queue_event_q.pop_back());
          end
          unique case (c.kind)
            QcmdOpen:   model.open(c.q, c.cfg);
            QcmdReplay: model.replay(c.q, c.epoch);
            default:    model.close(c.q);
          endcase
        end else begin
          model.busy[c.q] = 1'b0;
          if (queue_event_q.size() != queue_event_before) fail("rejected command sent a queue event");
        end
      end
      void'(cmd_req_q.pop_front());
      cmd_rsp_q.push_back(status);
    end
  end

  function automatic void check_event(pna_qcmd_kind_e kind, int q, int epoch, pna_qcfg_t cfg,
                                      pna_queue_event_t ev);
    pna_qcfg_t want;
    pna_queue_event_kind_e want_kind;
    unique case (kind)
      QcmdOpen: begin
        want      = cfg;
        want_kind = QueueEventOpen;
      end
      QcmdReplay: begin
        want       = model.cfg[q];
        want.epoch = 16'(epoch);
        want_kind  = QueueEventReplay;
      end
      default: begin
        want      = model.cfg[q];
        want_kind = QueueEventClose;
      end
    endcase
    if (ev.kind != want_kind || int'(ev.qid) != q || (kind != QcmdClose && ev.cfg != want)) begin
      fail($sformatf(
           "queue event %s q %0d epoch %0d, expected %s q %0d epoch %0d",
           ev.kind.name(),
           ev.qid,
           ev.cfg.epoch,
           want_kind.name(),
           q,
           want.epoch
           ));
    end
  endfunction

  task automatic expect_status(pna_qcmd_kind_e kind, int q, int epoch, pna_qcfg_t cfg,
                               pna_status_e want);
    pna_status_e st;
    queue_cmd(kind, q, epoch, cfg, st);
    if (st != want)
      fail($sformatf("%s q %0d: status %s, expected %s", kind.name(), q, st.name(), want.name()));
  endtask

  task automatic check_active();
    for (int q = 0; q < NumQueues; q++) begin
      if (q_active[q] != model.active(q)) begin
        fail($sformatf("q_active[%0d] = %0d, expected %0d", q, q_active[q], model.active(q)));
      end
    end
    if (latch_pulses != model.latch_events) begin
      fail($sformatf("%0d latch events, expected %0d", latch_pulses, model.latch_events));
    end
  endtask

  // Queue placement: disjoint lines, contexts and guard entries
  int next_line;
  int next_ctx;
  int next_guard;

  function automatic pna_qcfg_t place(pna_qcfg_t c);
    int lines = int'(c.slots) * (3 + int'(c.lines));
    if (next_line + lines > int'(PoolLines)) next_line = 0;
    if (next_ctx + int'(c.fanin) > int'(NumCtx)) next_ctx = 0;
    if (next_guard + int'(c.slots) * int'(c.lines) > 1024) next_guard = 0;
    c.line_base  = 12'(next_line);
    c.ctx_base   = 12'(next_ctx);
    c.guard_base = 10'(next_guard);
    next_line    = (next_line + lines + 3) / 4 * 4;
    next_ctx     = next_ctx + int'(c.fanin);
    next_guard   = next_guard + int'(c.slots) * int'(c.lines);
    return c;
  endfunction

  function automatic pna_qcfg_t random_cfg(int max_lines);
    pna_qcfg_t c = cfg_default();
    c.fanin        = 7'($urandom_range(MaxFanin, 1));
    c.slots        = 9'($urandom_range(256, 2));
    c.lines        = 6'($urandom_range(max_lines, 1));
    c.op           = pna_op_e'($urandom_range(5, 0));
    c.typ          = pna_type_e'($urandom_range(3, 0));
    c.sat          = c.op == OpSum && $urandom_range(1, 0) == 1;
    c.epoch        = 16'($urandom);
    c.dest         = pna_dest_e'($urandom_range(2, 0));
    c.credit_batch = 8'($urandom_range(int'(c.slots) / 2, 1));
    c.up_prefix    = {$urandom, $urandom};
    c.up_plen      = 7'($urandom_range(64, 0));
    c.ret_base     = 11'($urandom_range(1024, 0));
    c.local_gid    = 8'($urandom);
    return place(c);
  endfunction

  // Forget everything in flight, as the DUT does at reset
  function automatic void forget_state();
    model = new();
    stim  = new(model);
    flight_q.delete();
    hdr_q.delete();
    lpm_q.delete();
    acc_q.delete();
    done_q.delete();
    done_t_q.delete();
    queue_event_q.delete();
    last_hdr_t   = cyc;
    last_lpm_t   = cyc;
    last_acc_t   = cyc;
    last_dec_t   = cyc;
    last_acc_ctx = -1;
    latch_pulses = 0;
    lpm_hold     = 1'b0;
    acc_hold     = 1'b0;
    agg_tx_busy  = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  `include "tb_ctx_tests.svh"

  initial begin
    rst_n          = 1'b0;
    lkup_valid     = 1'b0;
    lkup           = '0;
    hdr_valid      = 1'b0;
    hdr            = '0;
    lpm_valid      = 1'b0;
    lpm            = '0;
    acl_valid      = 1'b0;
    acl            = '0;
    acc_done_valid = 1'b0;
    acc_done       = '0;
    agg_tx_busy    = 1'b0;
    agg_tx_qid     = '0;
    qcmd_valid     = 1'b0;
    qcmd           = '0;
    g_rd           = '0;
    grp_rd         = '0;
    cyc            = 0;
    next_lkup      = 0;
    last_hdr_t     = 0;
    last_lpm_t     = 0;
    last_acc_t     = 0;
    gap_min        = 2;
    gap_max        = 6;
    lpm_min        = 6;
    acc_min        = 4;
    acc_max        = 40;
    lpm_hold       = 1'b0;
    acc_hold       = 1'b0;
    cmd_abort      = 1'b0;
    errors         = 0;
    decisions      = 0;
    lookups        = 0;
    grp_reads      = 0;
    latch_pulses   = 0;
    max_latency    = 0;
    fwd_b2b        = 0;
    last_acc_ctx   = -1;
    last_acc_dec_t = 0;
    last_dec_t     = 0;
    next_line      = 0;
    next_ctx       = 0;
    next_guard     = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (init_busy) @(posedge clk);

    unique case (test_name)
      "checks":      test_checks();
      "b2b":         test_b2b();
      "queue_cmds":  test_queue_cmds();
      "replay_race": test_replay_race();
      "replay_epoch": test_replay_epoch();
      "random":      test_random();
      "reset":       test_reset();
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1, "unknown test");
      end
    endcase

    wait_quiet();
    check_active();
    if (flight_q.size() != 0 || stim.pending.size() != 0) fail("packets left without a decision");
    if (max_latency > int'(DecBudget)) fail($sformatf("latency %0d cycles", max_latency));
    if (test_name != "reset" && grp_reads != lookups) begin
      fail($sformatf("%0d group reads for %0d lookups", grp_reads, lookups));
    end
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $display("decisions %0d, longest on-time latency %0d cycles, back-to-back forwards %0d",
             decisions, max_latency, fwd_b2b);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
