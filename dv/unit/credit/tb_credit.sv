// Unit testbench of pna_credit, checked cycle by cycle against the reference model.
module tb_credit;

  import pna_pkg::*;
  import credit_model_pkg::*;

  localparam int unsigned NQ = 256;
  localparam int unsigned Watchdog = 400000;

  // DUT PORTS
  logic                             clk_i;
  logic                             rst_ni;
  logic                             queue_event_valid;
  pna_queue_event_t                 queue_event;
  logic               [   QidW-1:0] g_rd_qid;
  logic               [CreditW-1:0] g_rd;
  logic                             slot_free_valid;
  logic               [   QidW-1:0] slot_free_qid;
  logic               [     NQ-1:0] parent_credit_avail;
  logic                             parent_credit_take_valid;
  logic               [   QidW-1:0] parent_credit_take_qid;
  logic                             credit_intake_valid;
  pna_credit_intake_t               credit_intake;
  logic                             child_rd_valid;
  logic                             child_rd_ready;
  logic               [ ChildW-1:0] child_rd_idx;
  logic                             child_rd_rsp_valid;
  logic               [   SidW-1:0] child_rd_rsp;
  logic                             credit_packet_valid;
  logic                             credit_packet_ready;
  pna_credit_packet_t               credit_packet;
  logic                             stat_valid;
  pna_stat_ev_t                     stat;

  pna_credit #(
      .NumQueues(NQ)
  ) dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .queue_event_valid_i       (queue_event_valid),
      .queue_event_i             (queue_event),
      .g_rd_qid_i                (g_rd_qid),
      .g_rd_o                    (g_rd),
      .slot_free_valid_i         (slot_free_valid),
      .slot_free_qid_i           (slot_free_qid),
      .parent_credit_avail_o     (parent_credit_avail),
      .parent_credit_take_valid_i(parent_credit_take_valid),
      .parent_credit_take_qid_i  (parent_credit_take_qid),
      .credit_intake_valid_i     (credit_intake_valid),
      .credit_intake_i           (credit_intake),
      .child_rd_valid_o          (child_rd_valid),
      .child_rd_ready_i          (child_rd_ready),
      .child_rd_idx_o            (child_rd_idx),
      .child_rd_rsp_valid_i      (child_rd_rsp_valid),
      .child_rd_rsp_i            (child_rd_rsp),
      .credit_packet_valid_o     (credit_packet_valid),
      .credit_packet_ready_i     (credit_packet_ready),
      .credit_packet_o           (credit_packet),
      .stat_valid_o              (stat_valid),
      .stat_o                    (stat)
  );

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  // ENVIRONMENT STATE
  typedef struct {
    rec_t r;
    bit   hit;  // a queue_event of its queue came while the record was waiting
  } pend_rec_t;

  typedef struct {
    int unsigned due;
    int unsigned idx;
  } child_rsp_t;

  credit_model m;
  bit late_queue_event_valid;  // queue_event of the previous cycle
  pna_queue_event_t late_queue_event;
  string test_name;
  int unsigned cyc;
  int unsigned seed;
  int unsigned last_change[NQ];
  int unsigned last_credit_intake;
  pend_rec_t recs[$];
  child_rsp_t child_q[$];

  bit obs_credit_packet_valid;
  pna_credit_packet_t obs_credit_packet;
  bit obs_child_valid;
  int unsigned obs_child_idx;

  int unsigned g_focus[$];  // queues that g_rd reads most of the time
  int unsigned p_credit_packet_ready;  // percent
  int unsigned p_child_ready;
  int unsigned g_checks;
  int unsigned avail_checks;
  int unsigned stat_checks;
  int unsigned credit_in_seen;
  int unsigned stale_seen;
  int unsigned takes;

  function automatic void fail(string why);
    $display("FAIL %s: %s (cycle %0d)", test_name, why, cyc);
    $fatal(1, "FAIL %s", test_name);
  endfunction

  function automatic int unsigned urand(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // INPUT DEFAULTS
  task automatic idle_inputs();
    queue_event_valid        = 1'b0;
    queue_event              = '0;
    slot_free_valid          = 1'b0;
    slot_free_qid            = '0;
    parent_credit_take_valid = 1'b0;
    parent_credit_take_qid   = '0;
    credit_intake_valid      = 1'b0;
    credit_intake            = '0;
  endtask

  // ONE CYCLE
  // Inputs set before the call are applied in this cycle; the outputs after the clock edge are checked
  // against the model updated with those inputs.
  task automatic cycle();
    bit                 a_queue_event_valid;
    pna_queue_event_t   a_queue_event;
    bit                 a_free;
    int unsigned        a_free_q;
    bit                 a_take;
    int unsigned        a_take_q;
    bit                 a_credit_intake;
    pna_credit_intake_t a_credit_intake_v;
    int unsigned        a_g_q;
    bit                 xfer;
    pna_credit_packet_t xfer_pkt;
    bit                 grant;
    int unsigned        grant_idx;
    bit                 keep_head;

    a_queue_event_valid = queue_event_valid;
    a_queue_event       = queue_event;
    a_free              = slot_free_valid;
    a_free_q            = slot_free_qid;
    a_take              = parent_credit_take_valid;
    a_take_q            = parent_credit_take_qid;
    a_credit_intake     = credit_intake_valid;
    a_credit_intake_v   = credit_intake;
    a_g_q               = g_rd_qid;
    xfer                = obs_credit_packet_valid && credit_packet_ready;
    xfer_pkt            = obs_credit_packet;
    grant               = obs_child_valid && child_rd_ready;
    grant_idx           = obs_child_idx;

    @(posedge clk_i);
    @(negedge clk_i);

    // g_rd returns G as it stood in the cycle of the read, checked once the queue has settled
    if (m.open[a_g_q] && (cyc >= last_change[a_g_q] + 8)) begin
      g_checks++;
      if (g_rd != CreditW'(m.g[a_g_q])) begin
        fail($sformatf("g_rd of queue %0d is %0d, model %0d", a_g_q, g_rd, m.g[a_g_q]));
      end
    end

    // credit packet handed over
    if (xfer) begin
      int unsigned q;
      credit_packet_exp_t e;
      q = xfer_pkt.qid;
      if (m.exp_pkts[q].size() == 0) begin
        fail($sformatf("credit packet for queue %0d that the model does not expect", q));
      end
      e = m.exp_pkts[q].pop_front();
      m.pkts_seen++;
      if (xfer_pkt.ret_sid != e.ret_sid || xfer_pkt.epoch != e.epoch || xfer_pkt.count != e.count) begin
        fail($sformatf(
             "credit packet of queue %0d: sid %h epoch %0d count %0d, model sid %h epoch %0d count %0d",
             q,
             xfer_pkt.ret_sid,
             xfer_pkt.epoch,
             xfer_pkt.count,
             e.ret_sid,
             e.epoch,
             e.count
             ));
      end
    end

    // child table read granted: the response comes two cycles later
    if (grant) begin
      child_rsp_t c;
      c.due = cyc + 2;
      c.idx = grant_idx;
      child_q.push_back(c);
    end

    // The counters take a queue_event one cycle after it: every waiting record of its queue is still counted
    // but adds nothing, and the queue_event overrides the take and the add of its queue in that cycle.
    if (late_queue_event_valid) begin
      foreach (recs[i]) begin
        if (recs[i].r.qid == late_queue_event.qid) recs[i].hit = 1'b1;
      end
    end

    if (a_take) begin
      if (m.parent_credit[a_take_q] == 0)
        fail($sformatf("take of queue %0d at zero parent credits", a_take_q));
      m.take(a_take_q);
      takes++;
    end

    if (stat_valid) begin
      pend_rec_t pr;
      bit ok;
      stat_checks++;
      if (recs.size() == 0) fail("statistics event without a credit record");
      pr = recs.pop_front();
      ok = m.rec_ok(pr.r);
      if (!stat.qid_valid || stat.qid != QidW'(pr.r.qid)) begin
        fail($sformatf("statistics event for queue %0d, record of queue %0d", stat.qid, pr.r.qid));
      end
      if (ok && stat.id != CntCreditIn)
        fail($sformatf("record of queue %0d not accepted", pr.r.qid));
      if (!ok && stat.id != CntErrStale)
        fail($sformatf("stale record of queue %0d accepted", pr.r.qid));
      if (ok) begin
        if (!pr.hit && m.rec_live(pr.r)) m.add(pr.r.qid, pr.r.rec_count);
        credit_in_seen++;
      end else begin
        stale_seen++;
      end
    end

    if (late_queue_event_valid) begin
      m.queue_event_state(late_queue_event.kind, late_queue_event.qid, late_queue_event.cfg);
      last_change[late_queue_event.qid] = cyc;
    end

    // a free in the cycle of its queue's queue_event or the cycle after belongs to the discarded state
    if (a_free && !(a_queue_event_valid && a_queue_event.qid == QidW'(a_free_q))
        && !(late_queue_event_valid && late_queue_event.qid == QidW'(a_free_q))) begin
      m.slot_free(a_free_q);
      last_change[a_free_q] = cyc;
    end

    // jobs are cancelled in the cycle of the queue_event
    if (a_queue_event_valid) begin
      keep_head = obs_credit_packet_valid && !xfer && (obs_credit_packet.qid == a_queue_event.qid);
      m.queue_event_cancel(a_queue_event.qid, keep_head);
      last_change[a_queue_event.qid] = cyc;
    end
    late_queue_event_valid = a_queue_event_valid;
    late_queue_event       = a_queue_event;

    if (a_credit_intake && !a_credit_intake_v.len_err) begin
      pend_rec_t pr;
      pr.r.qid       = a_credit_intake_v.qid;
      pr.r.rec_qid   = a_credit_intake_v.rec_qid;
      pr.r.rec_epoch = a_credit_intake_v.rec_epoch;
      pr.r.rec_count = a_credit_intake_v.rec_count;
      pr.r.tag_ok    = a_credit_intake_v.tag_ok;
      pr.hit         = 1'b0;
      recs.push_back(pr);
    end

    // parent credit availability is exact in every cycle
    avail_checks++;
    for (int unsigned q = 0; q < NQ; q++) begin
      if (parent_credit_avail[q] != (m.parent_credit[q] != 0)) begin
        fail($sformatf(
             "parent_credit_avail[%0d] is %0b, model parent credits %0d",
             q,
             parent_credit_avail[q],
             m.parent_credit[q]
             ));
      end
    end

    if (cyc > Watchdog) fail("watchdog expired");
    cyc++;

    // outputs seen by the next cycle's inputs
    obs_credit_packet_valid = credit_packet_valid;
    obs_credit_packet       = credit_packet;
    obs_child_valid         = child_rd_valid;
    obs_child_idx           = child_rd_idx;

    idle_inputs();
    credit_packet_ready = chance(p_credit_packet_ready);
    child_rd_ready      = chance(p_child_ready);
    g_rd_qid            = QidW'($urandom % NQ);
    if (g_focus.size() > 0 && chance(70)) g_rd_qid = QidW'(g_focus[$urandom%g_focus.size()]);
    child_rd_rsp_valid = 1'b0;
    child_rd_rsp       = '0;
    if (child_q.size() > 0 && child_q[0].due == cyc) begin
      child_rsp_t c;
      c = child_q.pop_front();
      child_rd_rsp_valid = 1'b1;
      child_rd_rsp = child_sid(c.idx);
    end
  endtask

  task automatic cycles(int unsigned n);
    repeat (n) cycle();
  endtask

  // STIMULUS HELPERS
  function automatic pna_qcfg_t random_cfg(int unsigned epoch);
    pna_qcfg_t c;
    c = '0;
    c.slots = SlotsW'(urand(2, 256));
    c.fanin = FaninW'(chance(20) ? urand(1, 2) : urand(1, 64));
    c.credit_batch = CbatchW'(urand(1, c.slots / 2));
    c.epoch = EpochW'(epoch);
    c.dest = DestUp;
    c.up_credits = CreditW'(chance(30) ? urand(0, 3) : urand(0, 65535));
    c.ret_base = ChildW'(urand(0, NumChildren - c.fanin));
    return c;
  endfunction

  task automatic set_queue_event(pna_queue_event_kind_e kind, int unsigned q, pna_qcfg_t c);
    queue_event_valid = 1'b1;
    queue_event.kind  = kind;
    queue_event.qid   = QidW'(q);
    queue_event.cfg   = c;
  endtask

  task automatic open_queue(int unsigned q, pna_qcfg_t c);
    set_queue_event(QueueEventOpen, q, c);
    cycle();
  endtask

  // A record may be sent only every other cycle, as a credit frame has at least two beats.
  function automatic bit credit_intake_allowed();
    return cyc >= last_credit_intake + 2;
  endfunction

  task automatic set_credit_intake(int unsigned q, int unsigned rec_qid, int unsigned rec_epoch,
                                   longint unsigned count, bit len_err);
    credit_intake_valid     = 1'b1;
    credit_intake.qid       = QidW'(q);
    credit_intake.rec_qid   = 16'(rec_qid);
    credit_intake.rec_epoch = EpochW'(rec_epoch);
    credit_intake.rec_count = 32'(count);
    // The frame passed its decision, so its Tag was the live epoch. A record to a closed queue stands
    // for a frame whose Tag does not match its record.
    credit_intake.tag_ok    = m.open[q] && (EpochW'(rec_epoch) == EpochW'(m.epoch[q]));
    credit_intake.len_err   = len_err;
    last_credit_intake      = cyc;
  endtask

  // Grants waiting to be sent per queue stay within slots / credit_batch batches, as the protocol bounds them.
  function automatic bit may_free(int unsigned q);
    return m.open[q] && ((m.exp_pkts[q].size() / m.fanin[q] + 1) * m.batch[q] <= m.slots[q])
        && (m.exp_pkts[q].size() < m.fanin[q] * 4);
  endfunction

  task automatic drain(int unsigned limit);
    int unsigned start;
    start = cyc;
    p_credit_packet_ready = 100;
    p_child_ready = 100;
    while ((m.outstanding() > 0 || recs.size() > 0) && (cyc < start + limit)) cycle();
    cycles(8);
    if (m.outstanding() > 0) fail($sformatf("%0d credit packets never sent", m.outstanding()));
    if (recs.size() > 0) fail($sformatf("%0d credit records never checked", recs.size()));
    if (credit_packet_valid) fail("credit packet presented after the drain");
  endtask

  // TESTS
  // Grants coalesced into batches for every producer, with random output and child-table stalls.
  task automatic test_grants();
    int unsigned qs[$];
    for (int unsigned i = 0; i < 24; i++) begin
      int unsigned q;
      q = (i == 0) ? NQ - 1 : urand(0, NQ - 2);
      if (!m.open[q]) begin
        open_queue(q, random_cfg(urand(0, 65535)));
        qs.push_back(q);
      end
    end
    p_credit_packet_ready = 60;
    p_child_ready = 70;
    repeat (30000) begin
      if (chance(35)) begin
        int unsigned q;
        q = qs[$urandom%qs.size()];
        if (may_free(q)) begin
          slot_free_valid = 1'b1;
          slot_free_qid   = QidW'(q);
        end
      end
      cycle();
    end
    drain(20000);
  endtask

  // G read-back: every queue opened with its own slot count, then freed in bursts.
  task automatic test_g_readback();
    pna_qcfg_t c;
    for (int unsigned q = 0; q < NQ; q++) begin
      c = random_cfg(q);
      c.fanin = 1;
      open_queue(q, c);
    end
    p_credit_packet_ready = 100;
    p_child_ready = 100;
    repeat (6000) begin
      if (chance(50)) begin
        int unsigned q;
        q = urand(0, NQ - 1);
        if (may_free(q)) begin
          slot_free_valid = 1'b1;
          slot_free_qid   = QidW'(q);
        end
      end
      cycle();
    end
    drain(20000);
    if (g_checks < 1000) fail($sformatf("only %0d G read-backs checked", g_checks));
  endtask

  // Parent credits: takes in consecutive cycles, adds with saturation, records that fail their checks.
  task automatic test_parent();
    int unsigned qs [$];
    int unsigned ups[6] = '{0, 1, 2, 3, 65534, 65535};
    pna_qcfg_t   c;
    for (int unsigned i = 0; i < 6; i++) begin
      c = random_cfg(100 + i);
      c.up_credits = CreditW'(ups[i]);
      open_queue(10 + i, c);
      qs.push_back(10 + i);
    end

    // three takes in a row on a queue with three credits
    parent_credit_take_valid = 1'b1;
    parent_credit_take_qid   = 13;
    cycle();
    parent_credit_take_valid = 1'b1;
    parent_credit_take_qid   = 13;
    cycle();
    if (!parent_credit_avail[13]) fail("queue 13 lost availability with one credit left");
    parent_credit_take_valid = 1'b1;
    parent_credit_take_qid   = 13;
    cycle();
    if (parent_credit_avail[13]) fail("queue 13 available at zero parent credits");

    // takes on different queues in consecutive cycles
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned order[4] = '{11, 12, 12, 14};
      parent_credit_take_valid = 1'b1;
      parent_credit_take_qid   = QidW'(order[i]);
      if (!parent_credit_avail[parent_credit_take_qid]) fail("consecutive takes ran out early");
      cycle();
    end

    p_credit_packet_ready = 100;
    p_child_ready = 100;
    repeat (6000) begin
      int unsigned q;
      q = qs[$urandom%qs.size()];
      if (chance(45) && parent_credit_avail[q]) begin
        parent_credit_take_valid = 1'b1;
        parent_credit_take_qid   = QidW'(q);
      end
      if (chance(40) && credit_intake_allowed()) begin
        int unsigned cq;
        longint unsigned count;
        cq = qs[$urandom%qs.size()];
        case ($urandom % 8)
          0: count = 0;
          1: count = urand(65530, 65535);
          2: count = 64'(urand(65536, 32'h7fff_ffff)) * 2;
          3: count = 1;
          default: count = urand(1, 8);
        endcase
        case ($urandom % 10)
          0: set_credit_intake(cq, cq + 1, m.epoch[cq], count, 1'b0);
          1: set_credit_intake(cq, cq, m.epoch[cq] ^ 1, count, 1'b0);
          2: set_credit_intake(cq, cq, m.epoch[cq], count, 1'b1);
          default: set_credit_intake(cq, cq, m.epoch[cq], count, 1'b0);
        endcase
      end
      cycle();
    end
    drain(2000);
    if (credit_in_seen < 500 || stale_seen < 100) begin
      fail($sformatf("too few records: %0d accepted, %0d stale", credit_in_seen, stale_seen));
    end
  endtask

  // Jobs of many queues behind a stalled credit_packet_ready; nothing may be lost.
  task automatic test_stall();
    int unsigned qs[$];
    int unsigned frees[NQ];
    for (int unsigned i = 0; i < 64; i++) begin
      int unsigned q;
      q = (i * 4 + 1) % NQ;
      open_queue(q, random_cfg(urand(0, 65535)));
      qs.push_back(q);
      frees[q] = 0;
    end
    p_credit_packet_ready = 0;
    p_child_ready = 50;
    repeat (5000) begin
      int unsigned q;
      q = qs[$urandom%qs.size()];
      if (chance(60) && frees[q] < 2 * m.batch[q]) begin
        slot_free_valid = 1'b1;
        slot_free_qid   = QidW'(q);
        frees[q]++;
      end
      cycle();
    end
    if (m.pkts_seen != 0) fail("credit packet sent while credit_packet_ready was low");
    if (m.outstanding() < 200)
      fail($sformatf("only %0d packets waiting behind the stall", m.outstanding()));
    p_credit_packet_ready = 50;
    drain(60000);
  endtask

  // A replay or close in the middle of a job cancels the rest of it; the packet presented still goes.
  task automatic test_replay();
    pna_qcfg_t   c;
    int unsigned epoch;
    int unsigned q;
    q = 7;
    epoch = 40;
    c = random_cfg(epoch);
    c.fanin = 8;
    c.credit_batch = 1;
    c.slots = 16;
    c.ret_base = 100;
    open_queue(q, c);
    // a second queue keeps granting throughout
    open_queue(200, random_cfg(9));
    for (int unsigned round = 0; round < 60; round++) begin
      int unsigned wait_cycles;
      p_credit_packet_ready = urand(20, 100);
      p_child_ready = urand(30, 100);
      slot_free_valid = 1'b1;
      slot_free_qid = QidW'(q);
      cycle();
      wait_cycles = urand(0, 24);
      for (int unsigned i = 0; i < wait_cycles; i++) begin
        if (chance(30) && may_free(200)) begin
          slot_free_valid = 1'b1;
          slot_free_qid   = 200;
        end
        cycle();
      end
      epoch++;
      c.epoch = EpochW'(epoch);
      if (round % 5 == 4) begin
        set_queue_event(QueueEventClose, q, c);
        if (chance(50)) begin
          slot_free_valid = 1'b1;
          slot_free_qid   = QidW'(q);
        end
        cycle();
        cycles(urand(0, 6));
        open_queue(q, c);
      end else begin
        set_queue_event(QueueEventReplay, q, c);
        if (chance(30)) begin
          slot_free_valid = 1'b1;
          slot_free_qid   = QidW'(q);
        end
        cycle();
      end
      cycles(urand(0, 4));
    end

    // Close or replay while a queue of fan-in 1 still has batches waiting, so that the queue_event meets the
    // job service at every step of taking a batch.
    q = 9;
    c = random_cfg(epoch);
    c.fanin = 1;
    c.credit_batch = 1;
    c.slots = 64;
    open_queue(q, c);
    p_credit_packet_ready = 100;
    p_child_ready = 100;
    for (int unsigned round = 0; round < 80; round++) begin
      for (int unsigned i = 0; i < 5; i++) begin
        slot_free_valid = 1'b1;
        slot_free_qid   = QidW'(q);
        cycle();
      end
      cycles(urand(0, 16));
      epoch++;
      c.epoch = EpochW'(epoch);
      if (chance(50)) begin
        set_queue_event(QueueEventClose, q, c);
        cycle();
        cycles(urand(0, 12));
        open_queue(q, c);
      end else begin
        set_queue_event(QueueEventReplay, q, c);
        cycle();
      end
      cycles(urand(0, 3));
    end
    drain(20000);
    if (m.pkts_cancelled == 0) fail("no credit packet was cancelled");
  endtask

  // Record checks one at a time against an open and a closed queue.
  task automatic test_intake();
    pna_qcfg_t c;
    c = random_cfg(1234);
    c.up_credits = 5;
    open_queue(30, c);
    c = random_cfg(77);
    c.up_credits = 65530;
    open_queue(31, c);
    cycles(2);
    set_credit_intake(30, 30, 1234, 3, 1'b0);  // accepted
    cycles(4);
    set_credit_intake(30, 31, 1234, 3, 1'b0);  // record qid differs
    cycles(4);
    set_credit_intake(30, 30, 1233, 3, 1'b0);  // record epoch differs
    cycles(4);
    set_credit_intake(30, 30, 1234, 3, 1'b1);  // late length error: no event
    cycles(4);
    set_credit_intake(31, 31, 77, 100, 1'b0);  // saturates
    cycles(4);
    set_credit_intake(30, 30, 1234, 32'h0001_0005, 1'b0);  // count above the counter range
    cycles(4);
    set_credit_intake(30, 30, 1234, 0, 1'b0);
    cycles(4);
    set_credit_intake(40, 40, 0, 9, 1'b0);  // closed queue
    cycles(4);
    // a replay between the record and its check
    set_credit_intake(31, 31, 77, 1, 1'b0);
    cycle();
    c.epoch = 78;
    set_queue_event(QueueEventReplay, 31, c);
    cycle();
    cycles(4);
    set_credit_intake(31, 31, 78, 2, 1'b0);
    cycles(4);
    // back-to-back records, every other cycle
    for (int unsigned i = 0; i < 40; i++) begin
      set_credit_intake(30 + i % 2, 30 + i % 2, (i % 2) ? 78 : 1234, i, 1'b0);
      cycles(2);
    end
    drain(200);
    if (stat_checks != 49) fail($sformatf("%0d statistics events, expected 49", stat_checks));
  endtask

  // Everything at once, with opens, replays and closes of a pool of queues.
  task automatic test_random();
    int unsigned pool [ $];
    int unsigned epoch[NQ];
    for (int unsigned i = 0; i < 32; i++) begin
      pool.push_back(urand(0, NQ - 1));
    end
    p_credit_packet_ready = 70;
    p_child_ready = 70;
    repeat (60000) begin
      int unsigned q;
      q = pool[$urandom%pool.size()];
      if (chance(2)) begin
        pna_qcfg_t c;
        epoch[q]++;
        c = random_cfg(epoch[q]);
        if (!m.open[q]) set_queue_event(QueueEventOpen, q, c);
        else if (chance(70)) begin
          c.fanin = FaninW'(m.fanin[q]);
          c.ret_base = ChildW'(m.ret_base[q]);
          set_queue_event(QueueEventReplay, q, c);
        end else set_queue_event(QueueEventClose, q, c);
      end
      q = pool[$urandom%pool.size()];
      if (chance(30) && may_free(q)) begin
        slot_free_valid = 1'b1;
        slot_free_qid   = QidW'(q);
      end
      q = pool[$urandom%pool.size()];
      // the emitter takes no credit of a queue around its queue_event, as the queue is inactive then
      if (chance(
              30
          ) && parent_credit_avail[q] && !(queue_event_valid && queue_event.qid == QidW'(q)) &&
              !(late_queue_event_valid && late_queue_event.qid == QidW'(q))) begin
        parent_credit_take_valid = 1'b1;
        parent_credit_take_qid   = QidW'(q);
      end
      if (chance(30) && credit_intake_allowed()) begin
        q = pool[$urandom%pool.size()];
        set_credit_intake(q, q, chance(85) ? m.epoch[q] : urand(0, 65535), urand(0, 20), chance(5));
      end
      cycle();
    end
    drain(30000);
  endtask

  // Records every other cycle, as back-to-back two-beat CREDIT frames give them, while opens of other
  // queues write the configuration memory at a spacing of nine cycles. No record may be lost.
  task automatic test_intake_queue_event();
    pna_qcfg_t   c;
    int unsigned sent;
    c = random_cfg(900);
    c.up_credits = 10;
    open_queue(30, c);
    cycles(2);
    sent = 0;
    for (int unsigned i = 0; i < 120; i++) begin
      set_credit_intake(30, 30, 900, 1, 1'b0);
      sent++;
      if (i % 9 == 4) set_queue_event(QueueEventOpen, 100 + i / 9, random_cfg(i));
      cycle();
      if (i % 9 == 8) set_queue_event(QueueEventOpen, 140 + i / 9, random_cfg(i));
      cycle();
    end
    drain(400);
    if (stat_checks != sent) fail($sformatf("%0d records checked, %0d sent", stat_checks, sent));
  endtask

  // Back-to-back frees of one queue, and records of one queue every other cycle under takes in every
  // cycle, so that every forwarding path of the grant and parent-credit pipelines is used.
  task automatic test_burst();
    int unsigned qs[4] = '{3, 4, 250, 251};
    pna_qcfg_t   c;
    for (int unsigned i = 0; i < 4; i++) begin
      c = random_cfg(500 + i);
      c.fanin = FaninW'(1 + i % 2);
      c.slots = 256;
      c.credit_batch = CbatchW'(1 + i);
      c.up_credits = CreditW'(i < 2 ? 4 : 65533);
      open_queue(qs[i], c);
      g_focus.push_back(qs[i]);
    end
    p_credit_packet_ready = 100;
    p_child_ready = 100;
    repeat (400) begin
      int unsigned q;
      int unsigned run;
      q   = qs[$urandom%4];
      run = urand(1, 8);
      for (int unsigned i = 0; i < run; i++) begin
        if (may_free(q)) begin
          slot_free_valid = 1'b1;
          slot_free_qid   = QidW'(q);
        end
        cycle();
      end
      cycles(urand(0, 2));
    end
    repeat (3000) begin
      int unsigned q;
      q = qs[$urandom%4];
      if (parent_credit_avail[q] && chance(80)) begin
        parent_credit_take_valid = 1'b1;
        parent_credit_take_qid   = QidW'(q);
      end
      if (credit_intake_allowed() && chance(70)) begin
        set_credit_intake(q, q, m.epoch[q], urand(0, 3), 1'b0);
      end
      cycle();
    end
    drain(20000);
  endtask

  // Updates of one queue in consecutive cycles from every source (free, batch take, parent-credit
  // take and add, queue event), so that each forwarding path of the count memories is used. A
  // neighbour queue is updated in the same cycles.
  task automatic test_forward();
    int unsigned qs[2] = '{5, 6};
    int unsigned epoch;
    pna_qcfg_t c;
    epoch = 900;
    for (int unsigned i = 0; i < 2; i++) begin
      g_focus.push_back(qs[i]);
    end
    p_credit_packet_ready = 100;
    p_child_ready = 100;
    for (int unsigned round = 0; round < 120; round++) begin
      int unsigned q;
      int unsigned run;
      q = qs[round%2];
      epoch++;
      c = random_cfg(epoch);
      c.fanin = FaninW'(1 + round % 3);
      c.slots = 256;
      c.credit_batch = CbatchW'(1 + round % 4);
      c.up_credits = CreditW'(1 + round % 6);

      // queue event with a free of its queue in the next cycle, and for a replay in the same cycle
      // too, both discarded
      if (m.open[q] && (round % 3 == 0)) begin
        set_queue_event(QueueEventReplay, q, c);
        slot_free_valid = 1'b1;
        slot_free_qid   = QidW'(q);
      end else if (m.open[q] && (round % 3 == 1)) begin
        set_queue_event(QueueEventClose, q, c);
        cycle();
        set_queue_event(QueueEventOpen, q, c);
      end else set_queue_event(QueueEventOpen, q, c);
      cycle();
      slot_free_valid = 1'b1;
      slot_free_qid   = QidW'(q);
      cycle();

      // frees, takes and records of the queue in consecutive cycles
      run = urand(4, 12);
      for (int unsigned i = 0; i < run; i++) begin
        if (may_free(q)) begin
          slot_free_valid = 1'b1;
          slot_free_qid   = QidW'(q);
        end
        if (parent_credit_avail[q] && chance(75)) begin
          parent_credit_take_valid = 1'b1;
          parent_credit_take_qid   = QidW'(q);
        end
        if (credit_intake_allowed()) set_credit_intake(q, q, m.epoch[q], urand(0, 2), 1'b0);
        cycle();
      end

      // the same on both queues, alternating every cycle
      run = urand(2, 8);
      for (int unsigned i = 0; i < run; i++) begin
        int unsigned r;
        r = qs[i%2];
        if (m.open[r] && may_free(r)) begin
          slot_free_valid = 1'b1;
          slot_free_qid   = QidW'(r);
        end
        if (m.open[r] && parent_credit_avail[r]) begin
          parent_credit_take_valid = 1'b1;
          parent_credit_take_qid   = QidW'(r);
        end
        if (credit_intake_allowed() && m.open[qs[(i+1)%2]]) begin
          set_credit_intake(qs[(i+1)%2], qs[(i+1)%2], m.epoch[qs[(i+1)%2]], urand(0, 3), 1'b0);
        end
        cycle();
      end
      cycles(urand(0, 3));
    end
    drain(20000);
    if (m.pkts_cancelled == 0) fail("no credit packet was cancelled");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "grants";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m = new(NQ);
    cyc = 0;
    last_credit_intake = 0;
    g_checks = 0;
    avail_checks = 0;
    stat_checks = 0;
    credit_in_seen = 0;
    stale_seen = 0;
    takes = 0;
    for (int unsigned q = 0; q < NQ; q++) last_change[q] = 0;
    obs_credit_packet_valid = 1'b0;
    late_queue_event_valid = 1'b0;
    obs_child_valid = 1'b0;
    p_credit_packet_ready = 100;
    p_child_ready = 100;
    idle_inputs();
    g_rd_qid = '0;
    credit_packet_ready = 1'b0;
    child_rd_ready = 1'b0;
    child_rd_rsp_valid = 1'b0;
    child_rd_rsp = '0;
    rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    cycle();

    case (test_name)
      "grants":             test_grants();
      "g_readback":         test_g_readback();
      "parent":             test_parent();
      "stall":              test_stall();
      "replay":             test_replay();
      "intake":             test_intake();
      "random":             test_random();
      "burst":              test_burst();
      "forward":            test_forward();
      "intake_queue_event": test_intake_queue_event();
      default:              fail("unknown test");
    endcase

    $display(
        "credit %s: %0d cycles, %0d packets granted, %0d sent, %0d cancelled, %0d G checks, %0d records (%0d accepted), %0d takes",
        test_name, cyc, m.pkts_granted, m.pkts_seen, m.pkts_cancelled, g_checks, stat_checks,
        credit_in_seen, takes);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
