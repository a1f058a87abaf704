// Directed and random tests of pna_ctx, included in tb_ctx.

// ---------------------------------------------------------------------------
// EVERY CHECK ALONE AND IN PAIRS
// ---------------------------------------------------------------------------
task automatic test_checks();
  pna_qcfg_t c;
  pna_qcfg_t sink;
  pkt_t      p;
  int        q = 5;
  int        qs = 6;  // sink destination
  int        epoch = 7;

  model.grp[0][9] = '{base: 11'd100, count: 7'd3};
  model.grp[1][9] = '{base: 11'd200, count: 7'd5};
  model.grp[0][10] = '{base: 11'd40, count: 7'd2};
  model.grp[1][10] = '{base: 11'd0, count: 7'd0};

  c = cfg_default();
  c.fanin = 4;
  c.slots = 8;
  c.lines = 2;
  c.epoch = 16'(epoch);
  c.up_plen = 48;
  c = place(c);
  expect_status(QcmdOpen, q, 0, c, StatusOk);
  sink = cfg_default();
  sink.dest = DestSink;
  sink = place(sink);
  expect_status(QcmdOpen, qs, 0, sink, StatusOk);

  // REDUCE, one failing check at a time in the order of the specification
  stim.expect_class(stim.reduce(q, 0, 0), ErrNone);
  p = stim.reduce(q, 0, 1);
  p.malformed = 1'b1;
  stim.expect_class(p, ErrMalformed);
  p = stim.reduce(q, 0, 1);
  p.da_match = 1'b0;
  stim.expect_class(p, ErrMalformed);
  p = stim.reduce(q, 0, 1);
  p.sl_zero = 1'b1;
  stim.expect_class(p, ErrMalformed);
  p = pkt_default();
  p.qid = 210;
  stim.expect_class(p, ErrAclDeny);
  p = pkt_default();
  p.qid = 255;
  stim.expect_class(p, ErrAclDeny);
  p = pkt_default();
  p.qid = 7;
  stim.expect_class(p, ErrInactive);
  p = stim.reduce(q, 4, 0);
  stim.expect_class(p, ErrAclDeny);
  p = stim.reduce(q, 63, 0);
  stim.expect_class(p, ErrAclDeny);
  p = stim.reduce(q, 0, 1);
  p.tag = epoch + 1;
  stim.expect_class(p, ErrStale);
  stim.expect_class(stim.reduce(q, 0, 1), ErrNone);
  stim.expect_class(stim.reduce(q, 1, 0), ErrNone);

  // ACL verdict: no live match and a denying first match, before the queue state checks
  p = stim.reduce(q, 1, 1);
  p.acl_match = 1'b0;
  stim.expect_class(p, ErrAclDeny);
  p = stim.reduce(q, 1, 1);
  p.acl_permit = 1'b0;
  stim.expect_class(p, ErrAclDeny);
  p = stim.reduce(q, 1, 1);
  p.acl_match = 1'b0;
  p.tag = 0;
  p.pay_bytes = 1;
  stim.expect_class(p, ErrAclDeny);
  p = pkt_default();
  p.qid = 7;
  p.acl_permit = 1'b0;
  stim.expect_class(p, ErrAclDeny);
  p = pkt_default();
  p.qid = 220;
  p.acl_match = 1'b0;
  stim.expect_class(p, ErrAclDeny);
  p = stim.reduce(q, 1, 1);
  p.acl_match = 1'b0;
  p.malformed = 1'b1;
  stim.expect_class(p, ErrMalformed);
  p = stim.reduce(q, 7, 1);
  stim.expect_class(p, ErrAclDeny);
  stim.expect_class(stim.reduce(q, 1, 1), ErrNone);

  // Two failures at once: the earlier check wins
  p = pkt_default();
  p.qid = 230;
  p.malformed = 1'b1;
  stim.expect_class(p, ErrMalformed);
  p = pkt_default();
  p.qid = 7;
  p.pid = 63;
  p.da_match = 1'b0;
  stim.expect_class(p, ErrMalformed);
  p = pkt_default();
  p.qid = 7;
  p.pid = 63;
  stim.expect_class(p, ErrInactive);
  p = pkt_default();
  p.qid = 7;
  p.pay_bytes = 1;
  p.tag = 99;
  stim.expect_class(p, ErrInactive);
  p = stim.reduce(q, 5, 1);
  p.tag = 0;
  stim.expect_class(p, ErrAclDeny);
  p = stim.reduce(q, 2, 0);
  p.tag = 0;
  p.pay_bytes = 64;
  stim.expect_class(p, ErrStale);
  p = stim.reduce(q, 2, 5);
  p.tag = 0;
  stim.expect_class(p, ErrStale);
  wait_quiet();

  // Length latches the queue; a latched queue drops as inactive after the pid check
  p = stim.reduce(q, 2, 0);
  p.pay_bytes = 64;
  stim.expect_class(p, ErrLength);
  stim.expect_class(stim.reduce(q, 2, 0), ErrInactive);
  p = stim.reduce(q, 9, 0);
  stim.expect_class(p, ErrAclDeny);
  p = stim.reduce(q, 2, 0);
  p.tag = 0;
  stim.expect_class(p, ErrInactive);
  p = stim.reduce(q, 2, 0);
  p.malformed = 1'b1;
  stim.expect_class(p, ErrMalformed);
  p = stim.credit(q);
  stim.expect_class(p, ErrInactive);
  wait_quiet();
  check_active();
  if (q_active[q]) fail("latched queue still active");
  epoch = 11;
  expect_status(QcmdReplay, q, epoch, '0, StatusOk);
  stim.restart(q);

  // Length and sequence together: length wins
  stim.expect_class(stim.reduce(q, 1, 0), ErrNone);
  p = stim.reduce(q, 1, 5);
  p.pay_bytes = 192;
  stim.expect_class(p, ErrLength);
  wait_quiet();
  check_active();
  epoch = 12;
  expect_status(QcmdReplay, q, epoch, '0, StatusOk);

  // Sequence gap, then sequence and credit together
  stim.expect_class(stim.reduce(q, 3, 0), ErrNone);
  stim.expect_class(stim.reduce(q, 3, 2), ErrSeq);
  stim.expect_class(stim.reduce(q, 3, 1), ErrInactive);
  wait_quiet();
  check_active();
  epoch = 13;
  expect_status(QcmdReplay, q, epoch, '0, StatusOk);
  stim.expect_class(stim.reduce(q, 3, 8), ErrSeq);
  wait_quiet();
  epoch = 14;
  expect_status(QcmdReplay, q, epoch, '0, StatusOk);
  // A repeated sequence number is a sequence error too
  stim.expect_class(stim.reduce(q, 0, 0), ErrNone);
  stim.expect_class(stim.reduce(q, 0, 0), ErrSeq);
  wait_quiet();
  epoch = 15;
  expect_status(QcmdReplay, q, epoch, '0, StatusOk);

  // Without credit: G stays at slots (8) while producer 0 uses them all
  for (int s = 0; s < 8; s++) stim.expect_class(stim.reduce(q, 0, s), ErrNone);
  stim.expect_class(stim.reduce(q, 0, 8), ErrNoCredit);
  stim.expect_class(stim.reduce(q, 1, 0), ErrInactive);
  wait_quiet();
  check_active();
  epoch = 16;
  expect_status(QcmdReplay, q, epoch, '0, StatusOk);

  // Length error found at tlast latches the queue when the contribution leaves the accumulator
  p = stim.reduce(q, 2, 0);
  p.acc_len_err = 1'b1;
  stim.expect_class(p, ErrNone);
  wait_quiet();
  check_active();
  if (q_active[q]) fail("queue not latched by a late length error");
  stim.expect_class(stim.reduce(q, 2, 1), ErrInactive);
  wait_quiet();
  epoch = 17;
  expect_status(QcmdReplay, q, epoch, '0, StatusOk);

  // CREDIT
  stim.expect_class(stim.credit(q), ErrNone);
  p = stim.credit(q);
  p.malformed = 1'b1;
  stim.expect_class(p, ErrMalformed);
  p = stim.credit(q);
  p.da_match = 1'b0;
  stim.expect_class(p, ErrMalformed);
  p = stim.credit(q);
  p.sl_zero = 1'b0;
  stim.expect_class(p, ErrNone);
  p = pkt_default();
  p.behav = BehavCredit;
  p.qid = 222;
  p.pay_bytes = 16;
  stim.expect_class(p, ErrAclDeny);
  p = stim.credit(qs);
  stim.expect_class(p, ErrAclDeny);
  p = pkt_default();
  p.behav = BehavCredit;
  p.qid = 7;
  p.pay_bytes = 16;
  p.sl_zero = 1'b1;
  stim.expect_class(p, ErrInactive);
  p = stim.credit(q);
  p.tag = 3;
  stim.expect_class(p, ErrStale);
  p = stim.credit(q);
  p.sa[16] = ~p.sa[16];
  stim.expect_class(p, ErrAclDeny);
  p = stim.credit(q);
  p.sa[15:0] = ~p.sa[15:0];
  stim.expect_class(p, ErrNone);
  p = stim.credit(q);
  p.pay_bytes = 32;
  stim.expect_class(p, ErrLength);
  p = stim.credit(qs);
  p.tag = 3;
  stim.expect_class(p, ErrAclDeny);
  p = stim.credit(q);
  p.tag = 3;
  p.sa = ~p.sa;
  stim.expect_class(p, ErrStale);
  p = stim.credit(q);
  p.sa = ~p.sa;
  p.pay_bytes = 0;
  stim.expect_class(p, ErrAclDeny);
  p = stim.credit(q);
  p.malformed = 1'b1;
  p.qid = 222;
  stim.expect_class(p, ErrMalformed);
  // CREDIT frames do not use the ACL verdict
  p = stim.credit(q);
  p.acl_match = 1'b0;
  stim.expect_class(p, ErrNone);
  wait_quiet();
  // A credit frame length error does not latch the queue
  check_active();

  // REPLICATE and LOCATOR
  stim.expect_class(stim.replicate(9, 0), ErrNone);
  stim.expect_class(stim.replicate(9, 1), ErrNone);
  stim.expect_class(stim.replicate(10, 0), ErrNone);
  stim.expect_class(stim.replicate(10, 1), ErrUnmatched);
  stim.expect_class(stim.replicate(11, 0), ErrUnmatched);
  p = stim.replicate(9, 0);
  p.malformed = 1'b1;
  stim.expect_class(p, ErrMalformed);
  p = stim.replicate(9, 1);
  p.acl_match = 1'b0;
  stim.expect_class(p, ErrNone);
  p = stim.replicate(9, 0);
  p.acl_permit = 1'b0;
  stim.expect_class(p, ErrNone);
  p = stim.replicate(9, 0);
  p.da_match = 1'b0;
  p.sl_zero = 1'b1;
  stim.expect_class(p, ErrNone);
  p = stim.replicate(9, 0);
  p.hdr_bytes = 192;
  p.pay_bytes = 32577;
  stim.expect_class(p, ErrLength);
  p = stim.replicate(9, 0);
  p.hdr_bytes = 192;
  p.pay_bytes = 32576;
  stim.expect_class(p, ErrNone);
  p = stim.replicate(10, 1);
  p.malformed = 1'b1;
  stim.expect_class(p, ErrMalformed);
  p = stim.replicate(10, 1);
  p.pay_bytes = 40000;
  stim.expect_class(p, ErrUnmatched);
  p = pkt_default();
  p.behav = BehavLocator;
  p.qid = q;
  stim.expect_class(p, ErrUnmatched);
  p = pkt_default();
  p.behav = BehavLocator;
  p.malformed = 1'b1;
  stim.expect_class(p, ErrUnmatched);
  p = stim.reduce(q, 0, 0);
  p.hit = 1'b0;
  p.malformed = 1'b1;
  stim.expect_class(p, ErrNone);
  p = stim.credit(q);
  p.hit = 1'b0;
  stim.expect_class(p, ErrNone);
  stim.expect_class(stim.reduce(q, 0, 0), ErrNone);
  wait_quiet();

  // Errors of every class were seen
  for (int k = int'(ErrNone); k <= int'(ErrNoCredit); k++) begin
    if (!class_seen.exists(pna_err_e'(k))) fail($sformatf("class %0d never seen", k));
  end
endtask

// ---------------------------------------------------------------------------
// BACK-TO-BACK CONTRIBUTIONS FROM ONE PRODUCER
// ---------------------------------------------------------------------------
// One producer runs ahead at the full lookup rate while the others lag, so each of its
// contributions is decided while the previous one is still being written back.
task automatic b2b_queue(int q, int fanin, int slots, int lines, int rounds);
  pna_qcfg_t c = cfg_default();
  c.fanin = 7'(fanin);
  c.slots = 9'(slots);
  c.lines = 6'(lines);
  c.credit_batch = 1;
  c = place(c);
  expect_status(QcmdOpen, q, 0, c, StatusOk);
  stim.restart(q);

  // Producer 0 sends a run of contributions, then the others catch up one by one
  for (int r = 0; r < rounds; r++) begin
    int run = $urandom_range(slots, 2);
    for (int k = 0; k < run; k++) begin
      if (stim.next_seq(q, 0) < int'(model.g[q])) stim.send_next(q, 0);
    end
    wait_decided();
    for (int p = 1; p < fanin; p++) begin
      while (stim.next_seq(
          q, p
      ) < stim.next_seq(
          q, 0
      )) begin
        stim.send_next(q, p);
        if ($urandom_range(3, 0) == 0 && stim.next_seq(q, 0) < int'(model.g[q]))
          stim.send_next(q, 0);
      end
    end
    wait_decided();
  end

  // Random interleaving biased to one producer
  for (int n = 0; n < 40 * fanin; n++) begin
    int p = stim.pick_producer(q, 0);
    if (p < 0) begin
      wait_decided();
      continue;
    end
    stim.send_next(q, p);
    if (stim.pending.size() > 4) wait_cycles(4);
  end
  wait_quiet();
endtask

task automatic test_b2b();
  gap_min = 2;
  gap_max = 2;
  lpm_min = 15;
  b2b_queue(20, 2, 8, 1, 6);
  b2b_queue(21, 3, 5, 3, 6);
  b2b_queue(22, 2, 2, 1, 4);
  b2b_queue(23, 1, 3, 2, 2);
  gap_max = 3;
  lpm_min = 4;
  b2b_queue(24, 3, 7, 1, 6);
  if (fwd_b2b < 20) fail($sformatf("only %0d back-to-back contributions of one producer", fwd_b2b));
endtask

// ---------------------------------------------------------------------------
// OPEN, CLOSE, REPLAY AND REOPEN WITH CONTRIBUTIONS IN FLIGHT
// ---------------------------------------------------------------------------
bit cmd_running;

task automatic queue_cmd_bg(pna_qcmd_kind_e kind, int q, int epoch, pna_qcfg_t cfg);
  cmd_running = 1'b1;
  fork
    begin
      pna_status_e st;
      queue_cmd(kind, q, epoch, cfg, st);
      if (st != StatusOk && !cmd_abort) begin
        fail($sformatf("%s q %0d: status %s", kind.name(), q, st.name()));
      end
      cmd_running = 1'b0;
    end
  join_none
endtask

task automatic test_queue_cmds();
  pna_qcfg_t c3;
  pna_qcfg_t c4;
  pna_qcfg_t c5;
  pkt_t      p;
  int        q3 = 3;
  int        q4 = 4;

  // First open after reset, on SRAM that holds random contents
  c3 = cfg_default();
  c3.fanin = 3;
  c3.slots = 4;
  c3.lines = 2;
  c3.epoch = 100;
  c3 = place(c3);
  expect_status(QcmdOpen, q3, 0, c3, StatusOk);
  c4 = cfg_default();
  c4.fanin = 64;
  c4.slots = 256;
  c4.lines = 1;
  c4.epoch = 200;
  c4.credit_batch = 16;
  c4 = place(c4);
  expect_status(QcmdOpen, q4, 0, c4, StatusOk);
  stim.restart(q3);
  stim.restart(q4);
  for (int s = 0; s < 4; s++) for (int pid = 0; pid < 3; pid++) stim.send_next(q3, pid);
  for (int s = 0; s < 3; s++) for (int pid = 0; pid < 64; pid++) stim.send_next(q4, pid);
  wait_quiet();
  check_active();

  // Statuses
  expect_status(QcmdOpen, q3, 0, c3, StatusQueueBusy);
  expect_status(QcmdClose, 40, 0, '0, StatusQueueClosed);
  expect_status(QcmdReplay, 40, 5, '0, StatusQueueClosed);

  // Close with contributions in the accumulator and an aggregate on the output
  for (int pid = 0; pid < 3; pid++) stim.send_next(q3, pid);
  stim.send_next(q3, 0);
  wait_decided();
  acc_hold    = 1'b1;
  agg_tx_busy = 1'b1;
  agg_tx_qid  = 8'(q3);
  wait_cycles(50);
  queue_cmd_bg(QcmdClose, q3, 0, '0);
  wait_cycles(20);
  if (q_active[q3]) fail("closing queue still active");
  for (int pid = 0; pid < 3; pid++) begin
    p = stim.reduce(q3, pid, stim.next_seq(q3, pid));
    stim.expect_class(p, ErrInactive);
  end
  p = stim.reduce(q3, 7, 0);
  stim.expect_class(p, ErrAclDeny);
  wait_decided();
  wait_cycles(100);
  if (!cmd_running) fail("close finished with contributions in the accumulator");
  if (qcmd_ready) fail("command ready during a drain");
  acc_hold = 1'b0;
  while (acc_q.size() != 0) @(posedge clk);
  wait_cycles(50);
  if (!cmd_running) fail("close finished with an aggregate on the output");
  // Another queue's aggregate does not hold the drain
  agg_tx_qid = 8'(q4);
  wait_cycles(30);
  if (cmd_running) fail("close held by another queue's aggregate");
  agg_tx_busy = 1'b0;
  while (cmd_running) @(posedge clk);
  check_active();
  stim.expect_class(stim.reduce(q3, 0, 0), ErrInactive);
  p = stim.credit(q3);
  stim.expect_class(p, ErrInactive);
  wait_quiet();

  // Reopen on the same resources with another shape
  c5 = c3;
  c5.fanin = 2;
  c5.slots = 6;
  c5.lines = 1;
  c5.epoch = 101;
  c5.op    = OpMax;
  c5.typ   = TypeU16;
  expect_status(QcmdOpen, q3, 0, c5, StatusOk);
  stim.restart(q3);
  stim.expect_class(stim.reduce(q3, 2, 0), ErrAclDeny);
  for (int s = 0; s < 7; s++) for (int pid = 0; pid < 2; pid++) stim.send_next(q3, pid);
  wait_quiet();
  check_active();

  // Replay with contributions in flight
  stim.send_next(q3, 0);
  stim.send_next(q3, 1);
  stim.send_next(q3, 0);
  wait_decided();
  acc_hold = 1'b1;
  queue_cmd_bg(QcmdReplay, q3, 300, '0);
  wait_cycles(10);
  p = stim.reduce(q3, 1, stim.next_seq(q3, 1));
  stim.expect_class(p, ErrInactive);
  p = stim.reduce(q3, 0, 0);
  p.tag = 300;
  stim.expect_class(p, ErrInactive);
  wait_decided();
  wait_cycles(60);
  if (!cmd_running) fail("replay finished with contributions in the accumulator");
  acc_hold = 1'b0;
  while (cmd_running) @(posedge clk);
  stim.restart(q3);
  p = stim.reduce(q3, 0, 0);
  p.tag = 101;
  stim.expect_class(p, ErrStale);
  for (int s = 0; s < 5; s++) for (int pid = 0; pid < 2; pid++) stim.send_next(q3, pid);
  wait_quiet();
  check_active();

  // A second command waits for the first one's drain
  for (int pid = 0; pid < 64; pid++) stim.send_next(q4, pid);
  wait_decided();
  acc_hold = 1'b1;
  queue_cmd_bg(QcmdClose, q4, 0, '0);
  wait_cycles(30);
  if (qcmd_ready) fail("second command could start during a drain");
  acc_hold = 1'b0;
  while (cmd_running) @(posedge clk);

  // Replay and close of a latched queue
  p = stim.reduce(q3, 0, 9);
  stim.expect_class(p, ErrSeq);
  wait_quiet();
  check_active();
  expect_status(QcmdReplay, q3, 301, '0, StatusOk);
  stim.restart(q3);
  stim.send_next(q3, 1);
  p = stim.reduce(q3, 0, 0);
  p.pay_bytes = 0;
  stim.expect_class(p, ErrLength);
  wait_quiet();
  expect_status(QcmdClose, q3, 0, '0, StatusOk);
  expect_status(QcmdClose, q3, 0, '0, StatusQueueClosed);

  // Open the closed queue's resources for another queue, and reopen both
  c4.fanin = 5;
  c4.slots = 3;
  c4.epoch = 1;
  expect_status(QcmdOpen, 199, 0, c4, StatusOk);
  expect_status(QcmdOpen, q3, 0, c3, StatusOk);
  stim.restart(199);
  stim.restart(q3);
  for (int s = 0; s < 4; s++) begin
    for (int pid = 0; pid < 5; pid++) stim.send_next(199, pid);
    for (int pid = 0; pid < 3; pid++) stim.send_next(q3, pid);
  end
  wait_quiet();
  check_active();
endtask

// ---------------------------------------------------------------------------
// READS STARTED BEFORE THE LAST STATE WRITE OF A REPLAY OR OPEN
// ---------------------------------------------------------------------------
task automatic test_replay_race();
  pna_qcfg_t c;
  pkt_t      p;
  int        q = 8;
  int        qn = 9;

  c = cfg_default();
  c.fanin = 4;
  c.slots = 256;
  c.lines = 1;
  c.epoch = 50;
  c = place(c);
  expect_status(QcmdOpen, q, 0, c, StatusOk);
  stim.restart(q);
  for (int s = 0; s < 3; s++) for (int pid = 0; pid < 4; pid++) stim.send_next(q, pid);
  wait_quiet();

  // Old-epoch contributions looked up before the replay, decided after its last write
  lpm_hold = 1'b1;
  for (int pid = 0; pid < 4; pid++) begin
    p = stim.reduce(q, pid, stim.next_seq(q, pid));
    p.hold_lpm = 1'b1;
    stim.expect_class(p, ErrInactive);
  end
  while (stim.pending.size() != 0) @(posedge clk);
  wait_cycles(20);
  queue_cmd_bg(QcmdReplay, q, 51, '0);
  while (queue_event_q.size() == 0) @(posedge clk);

  // New-epoch contributions looked up during the clearing walk
  for (int pid = 0; pid < 4; pid++) begin
    p = stim.reduce(q, pid, 0);
    p.tag = 51;
    stim.expect_class(p, ErrInactive);
  end
  while (stim.pending.size() != 0) @(posedge clk);
  wait_cycles(600);
  if (!cmd_running) fail("replay finished before the lookups ahead of its last write were decided");
  lpm_hold = 1'b0;
  while (cmd_running) @(posedge clk);
  if (flight_q.size() != 0) fail("replay result posted before older lookups were decided");
  stim.restart(q);
  for (int s = 0; s < 3; s++) for (int pid = 0; pid < 4; pid++) stim.send_next(q, pid);
  p = stim.reduce(q, 0, 3);
  p.tag = 50;
  stim.expect_class(p, ErrStale);
  wait_quiet();
  check_active();

  // The same race on a first open
  c = cfg_default();
  c.fanin = 2;
  c.slots = 200;
  c.lines = 2;
  c.epoch = 9;
  c = place(c);
  lpm_hold = 1'b1;
  for (int pid = 0; pid < 2; pid++) begin
    p = pkt_default();
    p.qid = qn;
    p.pid = pid;
    p.tag = 9;
    p.pay_bytes = 128;
    p.hold_lpm = 1'b1;
    stim.expect_class(p, ErrInactive);
  end
  while (stim.pending.size() != 0) @(posedge clk);
  queue_cmd_bg(QcmdOpen, qn, 0, c);
  wait_cycles(500);
  if (!cmd_running) fail("open finished before the lookups ahead of its last write were decided");
  lpm_hold = 1'b0;
  while (cmd_running) @(posedge clk);
  stim.restart(qn);
  for (int s = 0; s < 4; s++) for (int pid = 0; pid < 2; pid++) stim.send_next(qn, pid);

  // Lookups right after the replay write at the full rate, with a short SID latency
  gap_min = 2;
  gap_max = 2;
  lpm_min = 4;
  for (int k = 0; k < 3; k++) begin
    wait_quiet();
    queue_cmd_bg(QcmdReplay, qn, 20 + k, '0);
    while (queue_event_q.size() == 0) @(posedge clk);
    for (int pid = 0; pid < 2; pid++) begin
      p = stim.reduce(qn, pid, 0);
      p.tag = 20 + k;
      stim.expect_class(p, ErrInactive);
    end
    while (cmd_running) @(posedge clk);
    stim.restart(qn);
    for (int s = 0; s < 2; s++) for (int pid = 0; pid < 2; pid++) stim.send_next(qn, pid);
  end
  wait_quiet();
  check_active();
endtask

// ---------------------------------------------------------------------------
// RANDOM TRAFFIC OVER MANY QUEUES
// ---------------------------------------------------------------------------
// Each queue owns a fixed region (16 slots of up to 4 data lines and 64 contexts, or 4 slots of
// one line in the small build), so any shape opened in it never overlaps another queue.
localparam int RegionSlots = (PoolLines >= 4096) ? 16 : 4;
localparam int RegionLines = (PoolLines >= 4096) ? 4 : 1;
localparam int RegionStride = RegionSlots * (3 + RegionLines);
localparam int RandomQueues = (NumQueues >= 48) ? 24 : NumQueues / 2;

int rq[$];

function automatic pna_qcfg_t region_cfg(int k);
  pna_qcfg_t c = cfg_default();
  c.fanin        = 7'($urandom_range(MaxFanin, 1));
  c.slots        = 9'($urandom_range(RegionSlots, 2));
  c.lines        = 6'($urandom_range(RegionLines, 1));
  c.op           = pna_op_e'($urandom_range(5, 0));
  c.typ          = pna_type_e'($urandom_range(3, 0));
  c.sat          = c.op == OpSum && $urandom_range(1, 0) == 1;
  c.epoch        = 16'($urandom);
  c.dest         = pna_dest_e'($urandom_range(2, 0));
  c.credit_batch = 8'($urandom_range(int'(c.slots) / 2, 1));
  c.up_prefix    = {$urandom, $urandom};
  c.up_plen      = 7'($urandom_range(64, 0));
  c.line_base    = 12'(k * RegionStride);
  c.ctx_base     = 12'(k * 64);
  c.guard_base   = 10'(k * 40);
  return c;
endfunction

task automatic random_noise();
  pkt_t p;
  int   q = rq[$urandom_range(rq.size()-1, 0)];
  int   kind = $urandom_range(11, 0);
  p = stim.reduce(q, 0, stim.next_seq(q, 0));
  unique case (kind)
    0: p.malformed = 1'b1;
    1: p.sl_zero = 1'b1;
    2: p.tag = p.tag + 1;
    3: begin
      if (model.cfg[q].fanin < 64) p.pid = $urandom_range(63, int'(model.cfg[q].fanin));
      else p.malformed = 1'b1;
    end
    4: p.qid = $urandom_range(255, NumQueues);
    5: begin
      p.qid = $urandom_range(NumQueues - 1, 0);
      p.pid = 0;
    end
    6: p.hit = 1'b0;
    7: p.behav = BehavLocator;
    8: p = stim.replicate($urandom_range(255, 0), 1'($urandom));
    9: begin
      p = stim.credit(q);
      if ($urandom_range(1, 0) == 0) p.sa = {$urandom, $urandom};
    end
    10: p = stim.credit($urandom_range(NumQueues - 1, 0));
    default: p.da_match = 1'b0;
  endcase
  stim.send(p);
endtask

task automatic test_random();
  int rounds = 6;
  for (int g = 0; g < NumGroups; g++) begin
    model.grp[0][g] = '{base: 11'($urandom), count: 7'($urandom_range(64, 0))};
    model.grp[1][g] = '{base: 11'($urandom), count: 7'($urandom_range(64, 0))};
  end
  while (rq.size() < RandomQueues) begin
    int q = $urandom_range(NumQueues - 1, 0);
    bit dup = 1'b0;
    foreach (rq[i]) if (rq[i] == q) dup = 1'b1;
    if (!dup) rq.push_back(q);
  end
  foreach (rq[k]) begin
    expect_status(QcmdOpen, rq[k], 0, region_cfg(k), StatusOk);
    stim.restart(rq[k]);
  end

  for (int r = 0; r < rounds; r++) begin
    gap_min = 2;
    gap_max = (r % 2 == 0) ? 2 : 5;
    lpm_min = (r % 3 == 0) ? 15 : 4;
    for (int n = 0; n < 3000; n++) begin
      int q = rq[$urandom_range(rq.size()-1, 0)];
      int roll = $urandom_range(999, 0);
      if (roll < 120) begin
        random_noise();
      end else if (roll < 124) begin
        // Latching error: a gap in one producer's sequence or a wrong length
        pkt_t p = stim.reduce(q, 0, stim.next_seq(q, 0) + 1);
        if (roll < 122) p.pay_bytes = p.pay_bytes + 64;
        stim.send(p);
      end else begin
        int pid = stim.pick_producer(q, 0);
        if (pid >= 0) stim.send_next(q, pid);
      end
      while (stim.pending.size() > 8) @(posedge clk);
    end
    wait_quiet();
    check_active();

    // Replay latched queues, and reshape or replay a few others
    foreach (rq[k]) begin
      int q = rq[k];
      int roll = $urandom_range(9, 0);
      if (model.latched[q] || roll == 0) begin
        expect_status(QcmdReplay, q, (int'(model.cfg[q].epoch) + $urandom_range(65535, 1)) % 65536,
                      '0, StatusOk);
        stim.restart(q);
      end else if (roll == 1) begin
        expect_status(QcmdClose, q, 0, '0, StatusOk);
        expect_status(QcmdOpen, q, 0, region_cfg(k), StatusOk);
        stim.restart(q);
      end
    end
    check_active();
  end
  $display(
      "classes: none %0d malformed %0d unmatched %0d acl %0d inactive %0d stale %0d length %0d seq %0d credit %0d",
      class_seen[ErrNone], class_seen[ErrMalformed], class_seen[ErrUnmatched],
      class_seen[ErrAclDeny], class_seen[ErrInactive], class_seen[ErrStale], class_seen[ErrLength],
      class_seen[ErrSeq], class_seen[ErrNoCredit]);
endtask

// ---------------------------------------------------------------------------
// RESET IN THE MIDDLE OF TRAFFIC AND OF A DRAIN
// ---------------------------------------------------------------------------
task automatic check_in_reset(string when);
  if (dec_valid || stat_valid || qcmd_ready || qcmd_done_valid || queue_event_valid || latch_ev
      || q_active != '0 || !init_busy) begin
    fail($sformatf(
         "%s: outputs not quiet (dec %0d stat %0d ready %0d done %0d queue_event %0d active %0d)",
         when,
         dec_valid,
         stat_valid,
         qcmd_ready,
         qcmd_done_valid,
         queue_event_valid,
         q_active != '0
         ));
  end
endtask

task automatic test_reset();
  pna_qcfg_t        c;
  pna_queue_event_t ev;
  int               q = 30;
  int               init_cycles = 0;

  for (int k = 0; k < 6; k++) begin
    rq.push_back(10 + k);
    expect_status(QcmdOpen, 10 + k, 0, region_cfg(k), StatusOk);
    stim.restart(10 + k);
  end
  gap_min = 2;
  gap_max = 3;
  for (int n = 0; n < 600; n++) begin
    int qq = rq[$urandom_range(rq.size()-1, 0)];
    int pid = stim.pick_producer(qq, -1);
    if ($urandom_range(9, 0) == 0) random_noise();
    else if (pid >= 0) stim.send_next(qq, pid);
  end
  wait_cycles(200);
  acc_hold = 1'b1;
  queue_cmd_bg(QcmdReplay, 10, 77, '0);
  wait_cycles(150);
  if (!cmd_running || stim.pending.size() == 0) fail("reset does not meet a drain and traffic");

  // Asynchronous reset in the middle of a cycle
  @(posedge clk);
  #3 rst_n = 1'b0;
  cmd_abort = 1'b1;
  #1 check_in_reset("at reset");
  repeat (4) @(posedge clk);
  check_in_reset("in reset");
  forget_state();
  while (cmd_running) @(posedge clk);
  cmd_abort = 1'b0;
  check_in_reset("before release");

  // A command presented in the first cycle after the reset ends waits for the initialization
  c = cfg_default();
  c.fanin = 3;
  c.slots = 5;
  c.lines = 2;
  c.ctx_base = 12'(10 * 64);
  c.line_base = 12'(3000);
  @(posedge clk);
  rst_n      <= 1'b1;
  qcmd_valid <= 1'b1;
  qcmd.kind  <= QcmdOpen;
  qcmd.qid   <= 8'(q);
  qcmd.epoch <= '0;
  qcmd.cfg   <= c;
  do begin
    @(posedge clk);
    if (init_busy) init_cycles++;
    if (qcmd_ready && init_busy) fail("command accepted during initialization");
  end while (!qcmd_ready);
  qcmd_valid <= 1'b0;
  if (init_cycles < int'(NumQueues)) fail($sformatf("initialization took %0d cycles", init_cycles));
  while (done_q.size() == 0) @(posedge clk);
  if (done_q.pop_front() != StatusOk) fail("open after reset rejected");
  void'(done_t_q.pop_front());
  if (queue_event_q.size() != 1) fail("open after reset: no queue event");
  else begin
    ev = queue_event_q.pop_front();
    if (ev.kind != QueueEventOpen || int'(ev.qid) != q || ev.cfg != c)
      fail("open after reset: event");
  end
  model.open(q, c);

  // Queues open before the reset are closed now; the new one starts clean
  check_active();
  for (int pid = 0; pid < 3; pid++) stim.expect_class(stim.reduce(10, pid, 0), ErrInactive);
  for (int s = 0; s < 6; s++) begin
    for (int pid = 0; pid < 3; pid++) stim.send_next(q, pid);
  end
  wait_quiet();
endtask

// ---------------------------------------------------------------------------
// REPLAY TO THE CURRENT EPOCH
// ---------------------------------------------------------------------------
// Refused with BAD_PARAM while contributions of that epoch are still in flight, without a drain
// and without touching the queue.
task automatic test_replay_epoch();
  pna_qcfg_t   c;
  pkt_t        p;
  pna_status_e st;
  longint      t0;
  int          q = 12;

  c = cfg_default();
  c.fanin = 3;
  c.slots = 16;
  c.lines = 2;
  c.epoch = 30;
  c = place(c);
  expect_status(QcmdOpen, q, 0, c, StatusOk);
  stim.restart(q);

  // Accepted contributions held in the accumulator and lookups held before the decision
  acc_hold = 1'b1;
  for (int s = 0; s < 2; s++) for (int pid = 0; pid < 3; pid++) stim.send_next(q, pid);
  wait_decided();
  lpm_hold = 1'b1;
  for (int pid = 0; pid < 3; pid++) begin
    p = stim.reduce(q, pid, stim.next_seq(q, pid));
    p.hold_lpm = 1'b1;
    stim.expect_class(p, ErrNone);
    stim.prod_seq[q*64+pid] = stim.next_seq(q, pid) + 1;
  end
  while (stim.pending.size() != 0) @(posedge clk);
  wait_cycles(4);

  t0 = cyc;
  queue_cmd(QcmdReplay, q, 30, '0, st);
  if (st != StatusBadParam) fail($sformatf("replay to the current epoch: status %s", st.name()));
  if (cyc - t0 > 20) fail($sformatf("refused replay took %0d cycles", cyc - t0));
  check_active();
  if (!q_active[q]) fail("refused replay made the queue inactive");

  // The held contributions are still taken at the old epoch
  wait_cycles(30);
  lpm_hold = 1'b0;
  acc_hold = 1'b0;
  wait_quiet();
  for (int pid = 0; pid < 3; pid++) stim.send_next(q, pid);
  wait_quiet();
  check_active();

  // A new epoch is taken, and the same one again is refused
  expect_status(QcmdReplay, q, 31, '0, StatusOk);
  stim.restart(q);
  for (int pid = 0; pid < 3; pid++) stim.send_next(q, pid);
  wait_quiet();
  expect_status(QcmdReplay, q, 31, '0, StatusBadParam);
  for (int pid = 0; pid < 3; pid++) stim.send_next(q, pid);
  wait_quiet();
  check_active();

  // A latched queue is refused too, and stays latched
  p = stim.reduce(q, 0, stim.next_seq(q, 0) + 3);
  stim.expect_class(p, ErrSeq);
  wait_quiet();
  expect_status(QcmdReplay, q, 31, '0, StatusBadParam);
  check_active();
  if (q_active[q]) fail("refused replay cleared the latch");
  expect_status(QcmdReplay, q, 32, '0, StatusOk);
  stim.restart(q);

  // A closed queue gives QUEUE_CLOSED whatever the epoch
  expect_status(QcmdClose, q, 0, '0, StatusOk);
  expect_status(QcmdReplay, q, 32, '0, StatusQueueClosed);
  expect_status(QcmdReplay, q, 0, '0, StatusQueueClosed);
  check_active();
endtask
