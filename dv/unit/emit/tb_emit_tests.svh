// Tests of the emit unit testbench, included in tb_emit.

// ---------------------------------------------------------------------------
// PACKING
// ---------------------------------------------------------------------------
// Every legal header length (94 to 190 bytes, two and three header lines) with 1 to 32 data
// lines, cut through from the forwarded lines.
task automatic test_pack_cut();
  for (int l = 1; l <= 32; l++) begin
    open_queue(0, DestSink, 4, l, 0);
    for (int ext = 4; ext <= 16; ext++) complete(0, 1'b1, ext);
    drain();
  end
  // Every Segments Left with the longest segment list
  open_queue(0, DestSink, 4, 3, 0);
  for (int sl = 1; sl <= 7; sl++) complete(0, 1'b1, 16, 7, sl);
  drain();
endtask

// The same frames read back from the pool: parent credits arrive after the slots completed.
task automatic test_pack_readback();
  for (int l = 1; l <= 32; l++) begin
    open_queue(0, DestUp, 16, l, 0);
    for (int ext = 4; ext <= 16; ext++) complete(0, 1'b1, ext);
    while (cyc <= last_rel + 2) @(negedge clk);
    wait_cycles(2);
    if (agg_sent[0] != (l - 1) * 13) fail("aggregate left without a parent credit");
    parent_credit[0] = 13;
    drain();
  end
  if (n_cut != 0) fail("an aggregate without credit was staged");
endtask

// ---------------------------------------------------------------------------
// RANDOM TRAFFIC
// ---------------------------------------------------------------------------
task automatic random_traffic(int cycles, int gen_pct, int credit_pct = 3);
  for (int t = 0; t < cycles; t++) begin
    @(negedge clk);
    if ((next_acc_free - cyc < 12) && ($urandom_range(0, 99) < gen_pct)) begin
      int q;
      q = $urandom_range(0, 4);
      if (q_open[q] && q_act[q] && (q_inflight[q] < q_slots[q])) complete(q);
    end
    if ($urandom_range(0, 99) < 4 && pass_q.size() < 8) add_pass();
    if ($urandom_range(0, 99) < 2 && rpl_q.size() < 4) add_rpl();
    if ($urandom_range(0, 99) < 2 && credit_packet_q.size() < 4) add_credit_packet($urandom_range(0, NQ - 1));
    if ($urandom_range(0, 99) < credit_pct) parent_credit[1]++;
    if ($urandom_range(0, 99) < credit_pct) parent_credit[3]++;
  end
endtask

task automatic open_mix();
  open_queue(0, DestSink, 8, $urandom_range(1, 8), 0);
  open_queue(1, DestUp, 8, 8, 300);
  open_queue(2, DestLocal, 4, 4, 400, 5);
  open_queue(3, DestUp, 16, 1, 500);
  open_queue(4, DestSink, 2, 32, 600);
endtask

task automatic test_mix();
  m_ready_pct = 70;
  pass_valid_pct = 80;
  rpl_gap_pct = 30;
  readback_ready_pct = 60;
  local_aggregate_ready_pct = 70;
  len_delay_max = 6;
  acc_gap_max = 6;
  open_mix();
  random_traffic(16000, 40);
  // A lighter phase, in which the buffer is often idle when a slot completes
  parent_credit[1] += 1000;
  parent_credit[3] += 1000;
  random_traffic(6000, 3, 0);
  parent_credit[1] += 1000;
  parent_credit[3] += 1000;
  drain(40000);
  if (n_cut == 0 || n_back == 0 || n_stall_in_frame == 0)
    fail($sformatf(
         "mix missed a path: cut-through %0d, read-back %0d, stall in frame %0d",
         n_cut,
         n_back,
         n_stall_in_frame
         ));
endtask

// ---------------------------------------------------------------------------
// ARBITRATION
// ---------------------------------------------------------------------------
// With every class waiting at once, frames start in the order credit, aggregate, replica and
// pass-through; within a class they keep their order.
task automatic test_priority();
  int want[$];
  open_queue(0, DestSink, 4, 2, 0);
  @(negedge clk);
  init_done = 1'b0;
  for (int i = 0; i < 3; i++) add_credit_packet(i);
  for (int i = 0; i < 2; i++) add_pass();
  for (int i = 0; i < 2; i++) add_rpl();
  complete(0);
  begin
    int t;
    t = 0;
    while (!dut.agg_valid) begin
      @(negedge clk);
      if (++t > 200) fail("aggregate never offered");
    end
  end
  wait_cycles(3);
  record_starts = 1'b1;
  init_done = 1'b1;
  drain();
  want = '{MarkCredit, MarkCredit, MarkCredit, MarkAgg, MarkRepl, MarkRepl, MarkPass, MarkPass};
  if (frame_starts.size() != want.size()) fail("wrong number of frames");
  foreach (want[i]) begin
    if (frame_starts[i] != want[i])
      fail($sformatf("frame %0d is class %02x, expected %02x", i, frame_starts[i], want[i]));
  end
  // Several aggregates and credit packets interleaved under random backpressure
  record_starts = 1'b0;
  m_ready_pct   = 40;
  for (int i = 0; i < 20; i++) begin
    add_credit_packet(i % NQ);
    complete(0);
    add_rpl();
    add_pass();
  end
  drain();
endtask

// Random backpressure on m_axis with long aggregates in flight
task automatic test_backpressure();
  m_ready_pct = 30;
  pass_valid_pct = 90;
  open_queue(0, DestSink, 4, 32, 0);
  open_queue(1, DestSink, 8, 1, 200);
  for (int i = 0; i < 40; i++) begin
    complete(i % 2);
    if (i % 3 == 0) add_pass();
    if (i % 5 == 0) add_rpl();
  end
  drain();
  m_ready_pct = 5;
  for (int i = 0; i < 12; i++) complete(0);
  drain();
  if (n_stall_in_frame == 0) fail("no stall inside an aggregate");
endtask

// ---------------------------------------------------------------------------
// SECOND REVIEW CASES
// ---------------------------------------------------------------------------
// Case 2: slot s waits for a parent credit; the credit arrives and slot s+1 is released a few
// cycles later. Slot s+1 must not cut through ahead of slot s.
task automatic test_slot_order();
  open_queue(0, DestUp, 8, 4, 0);
  readback_ready_pct = 70;
  for (int off = 0; off < 16; off++) begin
    complete(0);
    while (cyc <= last_cmpl + 1) @(negedge clk);
    parent_credit[0] += 2;
    wait_cycles(off);
    complete(0);
    drain();
  end
  // Back-to-back releases of one queue with credit held: the second waits for the first
  parent_credit[0] = 100;
  for (int i = 0; i < 24; i++) complete(0);
  drain();
  if (n_order_block == 0) fail("no release found an older slot unsent");
endtask

// Case 1: an aggregate released while a slow pass-through frame holds m_axis, and a slow
// pass-through frame that starts while the aggregate is still filling. Neither blocks the other.
task automatic test_pass_deadlock();
  open_queue(0, DestSink, 4, 2, 0);
  pass_valid_pct = 25;
  add_pass(1500);
  while (!pass_mid) @(negedge clk);
  complete(0);
  add_pass(200);
  drain(8000);
  complete(0);
  add_pass(1500);
  add_pass(100);
  complete(0);
  drain(8000);
  pass_valid_pct = 100;
endtask

// ---------------------------------------------------------------------------
// DESIGN REVIEW FINDING 7
// ---------------------------------------------------------------------------
// Queue 0's aggregate is staged behind a long credit burst when the queue latches. It is dropped,
// the buffer frees, the other queues go on, and after the replay queue 0 emits again.
task automatic test_latch_staged();
  int t;
  open_queue(0, DestUp, 4, 8, 0);
  open_queue(1, DestSink, 4, 4, 100);
  open_queue(2, DestSink, 4, 2, 200);
  parent_credit[0] = 10;
  for (int i = 0; i < 40; i++) add_credit_packet(3);
  while (!credit_packet_valid) @(negedge clk);
  complete(0);
  agg_exp[0][$].forbidden = 1'b1;
  t = 0;
  while (!(dut.u_ctl.alloc_q && dut.u_ctl.cut_q && (dut.u_ctl.qid_q == 0))) begin
    @(negedge clk);
    if (++t > 100) fail("aggregate of queue 0 was not staged");
  end
  complete(1);
  complete(2);
  complete(1);
  wait_cycles(4);
  if (dut.u_ctl.started_q) fail("staged aggregate started under the credit burst");
  q_act[0] = 1'b0;
  wait_cycles(10);
  if (stat_q(CntAggDropped, 0) != 1) fail("dropped aggregate not counted");
  drain();
  replay_queue(0, 10);
  for (int i = 0; i < 6; i++) complete(0);
  complete(1);
  drain();
  if (stat_q(CntAggDropped, 0) != 1) fail("AggDropped changed after the replay");
  if (n_drop != 1) fail("expected exactly one drop");
endtask

// The same with queue_close: the close drops the staged aggregate, and the queue reopens.
task automatic test_close_staged();
  int t;
  open_queue(0, DestUp, 4, 8, 0);
  open_queue(1, DestSink, 4, 4, 100);
  parent_credit[0] = 10;
  for (int i = 0; i < 30; i++) add_credit_packet(3);
  while (!credit_packet_valid) @(negedge clk);
  complete(0);
  agg_exp[0][$].forbidden = 1'b1;
  t = 0;
  while (!(dut.u_ctl.alloc_q && dut.u_ctl.cut_q && (dut.u_ctl.qid_q == 0))) begin
    @(negedge clk);
    if (++t > 100) fail("aggregate of queue 0 was not staged");
  end
  while (cyc <= last_cmpl + 1) @(negedge clk);
  complete(1);
  // As in pna_ctx, the queue is inactive for the drain before its close event.
  q_act[0] = 1'b0;
  wait_cycles(4);
  send_queue_event(QueueEventClose, 0);
  q_open[0] = 1'b0;
  agg_exp[0].delete();
  wait_cycles(4);
  if (stat_q(CntAggDropped, 0) != 1) fail("aggregate dropped at close not counted");
  drain();
  open_queue(0, DestUp, 4, 3, 0);
  parent_credit[0] = 5;
  for (int i = 0; i < 5; i++) complete(0);
  drain();
endtask

// A slot refilled as soon as it is freed, while its previous aggregate is still leaving under
// heavy backpressure: the next round's forwarded lines must not land in the old aggregate.
task automatic test_refill();
  open_queue(0, DestSink, 2, 8, 0);
  open_queue(1, DestUp, 2, 1, 100);
  parent_credit[1] = 1000;
  m_ready_pct = 10;
  for (int i = 0; i < 24; i++) begin
    complete(0);
    complete(1);
  end
  drain(40000);
endtask

// ---------------------------------------------------------------------------
// QUEUE STATE UPDATES
// ---------------------------------------------------------------------------
// Completions, read-back starts and releases of one queue are brought together cycle by cycle: two
// slots wait for credit, the credit comes, and a third slot is released at a swept offset. Then
// back-to-back slots of one queue put a completion's state write in the cycle of the next release.
task automatic test_state_updates();
  open_queue(0, DestUp, 8, 1, 0);
  open_queue(1, DestSink, 4, 1, 100);
  for (int off = 0; off < 40; off++) begin
    complete(0);
    complete(0);
    while (cyc <= last_cmpl + 1) @(negedge clk);
    parent_credit[0] += 3;
    wait_cycles(off / 2);
    if (off % 2 == 1) complete(1);
    complete(0);
    drain();
  end
  parent_credit[0] += 48;
  for (int i = 0; i < 48; i++) complete(0);
  drain();
  $display("COVER update_forward=%0d claim_forward=%0d start_held=%0d completion_held=%0d",
           n_upd_fwd, n_claim_fwd, n_commit_held, n_inc_held);
  if (n_upd_fwd == 0) fail("no state update met the write of the cycle before");
  if (n_claim_fwd == 0) fail("no claim read met a state write of its queue");
  if (n_commit_held == 0) fail("no start waited behind a release");
  if (n_inc_held == 0) fail("no completion waited behind a release or a start");
endtask

// A replay whose queue event meets the state update of the queue's last completion, at offsets swept
// around it. The update must be dropped: afterwards the queue starts from an empty ready count, and
// only the slots completed after the replay are sent.
task automatic test_queue_event_update();
  open_queue(0, DestUp, 8, 1, 0);
  open_queue(1, DestSink, 4, 1, 100);
  for (int off = 0; off < 8; off++) begin
    parent_credit[0] = 0;
    complete(0);
    agg_exp[0][$].forbidden = 1'b1;
    while (cyc <= last_rel + 1) @(negedge clk);
    q_act[0] = 1'b0;
    while (cyc < last_cmpl + off - 4) @(negedge clk);
    replay_queue(0, 0);
    parent_credit[0] = 2;
    complete(0);
    complete(0);
    drain();
  end
  $display("COVER queue_event_update=%0d", n_queue_event_update);
  if (n_queue_event_update == 0) fail("no queue event met a state update of its queue");
endtask

// ---------------------------------------------------------------------------
// PARENT CREDITS AT ZERO
// ---------------------------------------------------------------------------
// Every slot of queue 0 completes with no parent credit; queue 1 keeps emitting; each credit then
// releases exactly one aggregate, in slot order.
task automatic test_zero_credit();
  open_queue(0, DestUp, 8, 2, 0);
  open_queue(1, DestSink, 4, 2, 100);
  readback_ready_pct = 80;
  for (int i = 0; i < 8; i++) begin
    complete(0);
    complete(1);
  end
  for (int i = 0; i < 8; i++) complete(1);
  while (agg_exp[1].size() > 0) @(negedge clk);
  wait_cycles(50);
  if (agg_sent[0] != 0) fail("aggregate left with no parent credit");
  if (q_inflight[0] != 8) fail("slots of queue 0 freed without emission");
  for (int k = 1; k <= 8; k++) begin
    int t;
    parent_credit[0] += 1;
    t = 0;
    while (agg_sent[0] < k) begin
      @(negedge clk);
      if (++t > 500) fail($sformatf("credit %0d released no aggregate", k));
    end
    wait_cycles(60);
    if (agg_sent[0] != k) fail($sformatf("%0d aggregates for %0d credits", agg_sent[0], k));
  end
  // The freed slots fill again
  parent_credit[0] += 4;
  for (int i = 0; i < 4; i++) complete(0);
  drain();
endtask

// ---------------------------------------------------------------------------
// CUT-THROUGH LATENCY
// ---------------------------------------------------------------------------
// Idle output, credit held. The first beat must follow the forwarding of the last line it needs
// (the lines of beats 0 and 1 and data line 0, and the verdict) by one cycle.
task automatic measure(int q, int ext, int lines);
  open_queue(q, q_dest[q], 4, lines, 0);
  complete(q, 1'b1, ext);
  drain();
  $display("LATENCY hdr=%0d lines=%0d fwd_lat=%0d release_to_first=%0d need_to_first=%0d",
           62 + 8 * ext, lines, fwd_lat, last_latency, last_need_gap);
  // The lines come from a verdict that was in at the release; a late verdict may add up to one
  // forwarding latency, in which beats issued before it are still on their way.
  if (len_delay_max == 0 && last_need_gap != 1)
    fail($sformatf("first beat %0d cycles after its lines, expected 1", last_need_gap));
  if (last_need_gap < 1 || last_need_gap > 6)
    fail($sformatf("first beat %0d cycles after its lines and verdict", last_need_gap));
endtask

task automatic test_latency();
  q_dest[0] = DestSink;
  measure(0, 4, 1);
  measure(0, 16, 1);
  measure(0, 4, 8);
  measure(0, 10, 32);
  q_dest[1] = DestUp;
  parent_credit[1]  = 8;
  measure(1, 4, 1);
  measure(1, 16, 8);
  // A verdict that arrives late holds the start until it is in
  len_delay_max = 12;
  for (int i = 0; i < 4; i++) measure(0, 4, 1);
  for (int i = 0; i < 4; i++) measure(0, 10, 6);
endtask

// ---------------------------------------------------------------------------
// LOCAL DESTINATION
// ---------------------------------------------------------------------------
task automatic test_local();
  open_queue(2, DestLocal, 4, 4, 0, 7);
  open_queue(5, DestLocal, 8, 32, 200, 9);
  open_queue(0, DestSink, 4, 2, 600);
  local_aggregate_ready_pct = 60;
  m_ready_pct = 80;
  for (int i = 0; i < 30; i++) begin
    complete(2);
    complete(0);
    if (i % 4 == 0) add_pass();
  end
  drain();
  // A nearly full replica buffer holds local aggregates until space frees
  local_aggregate_hold = 400;
  for (int i = 0; i < 24; i++) begin
    complete(5);
    if (i % 2 == 0) complete(0);
  end
  drain(40000);
endtask

// ---------------------------------------------------------------------------
// LENGTH ERROR OF THE COMPLETING CONTRIBUTION
// ---------------------------------------------------------------------------
task automatic test_len_error();
  open_queue(0, DestSink, 8, 4, 0);
  open_queue(1, DestSink, 4, 16, 200);
  len_delay_max = 10;
  for (int round = 0; round < 4; round++) begin
    complete(0);
    complete(0);
    drain();
    // Round 1 and 3 keep the buffer busy so the failing slot waits in the pool.
    if (round % 2 == 1) begin
      m_ready_pct = 20;
      complete(1);
    end
    complete(0, 1'b0);
    complete(0);
    agg_exp[0][$].forbidden = 1'b1;
    while (q_act[0]) @(negedge clk);
    m_ready_pct = 100;
    drain();
    wait_cycles(50);
    replay_queue(0, 0);
  end
  for (int i = 0; i < 6; i++) complete(0);
  drain();
endtask

// A replay while the queue's aggregate is stopped on m_axis with its last beat in the output stage:
// the queue event must wait until the aggregate has left.
task automatic test_replay_on_output();
  open_queue(0, DestSink, 4, 1, 0);
  open_queue(1, DestSink, 4, 2, 100);
  for (int round = 0; round < 4; round++) begin
    m_ready_pct = 100;
    while (m_tvalid) @(negedge clk);
    complete(round % 2, 1'b1, 4 + round);
    while (!(m_tvalid && m_tready)) @(negedge clk);
    m_ready_pct = 0;
    fork
      replay_queue(round % 2, 0);
      begin
        wait_cycles(30);
        m_ready_pct = 100;
      end
    join
    drain();
  end
  for (int i = 0; i < 4; i++) complete(0);
  drain();
endtask

// ---------------------------------------------------------------------------
// RESET IN MID-TRAFFIC
// ---------------------------------------------------------------------------
task automatic test_reset_mid();
  m_ready_pct = 80;
  readback_ready_pct = 70;
  local_aggregate_ready_pct = 70;
  open_mix();
  random_traffic(1500, 40);
  while (!(m_tvalid && !m_tlast)) @(negedge clk);
  do_reset(20);
  // A beat offered in the first cycle after reset waits for init_done
  @(negedge clk);
  rst_n = 1'b0;
  init_done = 1'b0;
  clear_tb();
  wait_cycles(3);
  rst_n = 1'b1;
  add_pass(100);
  wait_cycles(10);
  if (pass_sent != 0 || pass_exp.size() != 1) fail("pass-through frame moved before init_done");
  init_done = 1'b1;
  open_mix();
  random_traffic(4000, 40);
  parent_credit[1] += 1000;
  parent_credit[3] += 1000;
  drain(40000);
endtask

// ---------------------------------------------------------------------------
// STALLED OUTPUT
// ---------------------------------------------------------------------------
// m_axis and the local aggregate port stalled in one pattern while every class flows: aggregates
// cut through and read back, local aggregates, replicas, pass-through frames and credit packets.
// The scoreboard checks every frame byte for byte, in order per class.
function automatic bit aggregates_out();
  for (int q = 0; q < NQ; q++) begin
    if (agg_exp[q].size() != 0 || local_aggregate_exp[q].size() != 0) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic test_stall(int cycles);
  bit need_pos[3];
  string cls_name[4] = '{"aggregate", "pass-through", "replica", "credit"};
  readback_ready_pct   = 70;
  pass_valid_pct = 90;
  rpl_gap_pct    = 20;
  len_delay_max  = 6;
  acc_gap_max    = 6;
  open_mix();

  // Every class waiting for m_axis, aggregates mostly read back
  random_traffic(cycles, 40);
  parent_credit[1] += 1000;
  parent_credit[3] += 1000;
  drain(40000);

  // Light traffic, in which half the completions wait until every aggregate has left, so that
  // they find the emit buffer idle and cut through
  for (int t = 0; t < cycles; t++) begin
    @(negedge clk);
    if ((next_acc_free - cyc < 12) && ($urandom_range(0, 99) < 3)) begin
      int q;
      q = $urandom_range(0, 4);
      if ($urandom_range(0, 1) == 0) begin
        while (!aggregates_out()) begin
          @(negedge clk);
          t++;
        end
      end
      if (q_open[q] && q_act[q] && (q_inflight[q] < q_slots[q])) complete(q);
    end
    if ($urandom_range(0, 199) == 0) add_pass();
    if ($urandom_range(0, 199) == 0) add_rpl();
    if ($urandom_range(0, 199) == 0) add_credit_packet($urandom_range(0, NQ - 1));
  end
  parent_credit[1] += 1000;
  parent_credit[3] += 1000;
  drain(40000);

  $display("STALL %s m_axis stalls by beat 0/1/2+: aggregate %0d/%0d/%0d pass %0d/%0d/%0d",
           stall_pattern.name(), out_stalls[0][0], out_stalls[0][1], out_stalls[0][2],
           out_stalls[1][0], out_stalls[1][1], out_stalls[1][2]);
  $display("STALL replica %0d/%0d/%0d credit %0d/%0d/%0d local %0d/%0d/%0d", out_stalls[2][0],
           out_stalls[2][1], out_stalls[2][2], out_stalls[3][0], out_stalls[3][1],
           out_stalls[3][2], local_aggregate_stalls[0], local_aggregate_stalls[1], local_aggregate_stalls[2]);

  // Stalls at the beats the pattern aims at, in every class; a credit packet has two beats
  need_pos = '{1'b1, 1'b1, 1'b1};
  if (stall_pattern == StallBoundary) need_pos = '{1'b1, 1'b0, 1'b0};
  if (stall_pattern == StallBeat1) need_pos = '{1'b0, 1'b1, 1'b0};
  // A long stall starts at random, and few of them start at a second beat
  if (stall_pattern == StallLong) need_pos = '{1'b1, 1'b0, 1'b1};
  for (int c = 0; c < 4; c++) begin
    for (int i = 0; i < 3; i++) begin
      if (need_pos[i] && !(c == 3 && i == 2) && out_stalls[c][i] == 0)
        fail($sformatf("no %s frame stalled at beat index %0d", cls_name[c], i));
    end
  end
  // Local aggregates are few, so a long stall need not meet one past its first beat
  if (stall_pattern == StallLong) need_pos = '{1'b1, 1'b0, 1'b0};
  for (int i = 0; i < 3; i++) begin
    if (need_pos[i] && local_aggregate_stalls[i] == 0)
      fail($sformatf("no local aggregate stalled at beat index %0d", i));
  end
  $display("COVER stalls in cut-through aggregates %0d", n_cut_stall);
  if (n_cut < 10 || n_back < 10) fail("too few aggregates cut through or read back");
endtask

// ---------------------------------------------------------------------------
// DISPATCH
// ---------------------------------------------------------------------------
task automatic run_test(string name);
  unique case (name)
    "pack_cut":      test_pack_cut();
    "pack_readback": test_pack_readback();
    "mix":           test_mix();
    "priority":      test_priority();
    "backpressure":  test_backpressure();
    "slot_order":    test_slot_order();
    "pass_deadlock": test_pass_deadlock();
    "latch_staged":  test_latch_staged();
    "close_staged":  test_close_staged();
    "zero_credit":   test_zero_credit();
    "refill":        test_refill();
    "state_updates": test_state_updates();
    "queue_event_update":    test_queue_event_update();
    "latency":       test_latency();
    "local":         test_local();
    "len_error":     test_len_error();
    "replay_on_output": test_replay_on_output();
    "reset_mid":     test_reset_mid();
    "stall":         test_stall(stall_cycles);
    default:         fail($sformatf("unknown test %s", name));
  endcase
endtask
