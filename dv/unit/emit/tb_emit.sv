// Unit testbench of the output stage: aggregates, credit packets, replicas and pass-through.
module tb_emit;

  import pna_pkg::*;
  import emit_tb_pkg::*;

  localparam int NQ = 16;
  localparam int PL = 4096;
  localparam int ReplCap = 512;
  localparam int MaxCycles = 400000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic init_done;
  logic [DataW-1:0] m_tdata;
  logic [BeatBytes-1:0] m_tkeep;
  logic m_tlast;
  logic m_tvalid;
  logic m_tready;
  logic pass_valid;
  logic pass_ready;
  pna_beat_t pass_beat;
  logic pass_retire;
  logic pass_ver;
  logic rpl_valid;
  logic rpl_ready;
  pna_beat_t rpl_beat;
  logic rpl_retire;
  logic rpl_ver;
  logic credit_packet_valid;
  logic credit_packet_ready;
  pna_credit_packet_t credit_packet;
  pna_regs_t regs;
  logic rel_valid;
  pna_cmpl_rel_t rel;
  logic len_valid;
  logic len_ok;
  logic fwd_valid;
  pna_acc_fwd_t fwd;
  logic cmpl_valid;
  pna_acc_cmpl_t cmpl;
  logic readback_req_valid;
  logic readback_req_ready;
  logic [LineW-1:0] readback_req_line;
  logic readback_rsp_valid;
  logic [DataW-1:0] readback_rsp;
  logic queue_event_valid;
  pna_queue_event_t queue_event;
  logic [NQ-1:0] q_active;
  logic agg_busy;
  logic [QidW-1:0] agg_busy_qid;
  logic [NQ-1:0] parent_credit_avail;
  logic take_valid;
  logic [QidW-1:0] take_qid;
  logic free_valid;
  logic [QidW-1:0] free_qid;
  logic [ReplLineW:0] local_aggregate_space;
  logic resv_valid;
  logic [5:0] resv_lines;
  logic cancel_valid;
  logic [5:0] cancel_lines;
  logic local_aggregate_valid;
  logic local_aggregate_ready;
  pna_local_aggregate_beat_t local_aggregate;
  logic retire_valid;
  logic retire_ver;
  logic stat_valid;
  pna_stat_ev_t stat;

  pna_emit #(
      .NumQueues(NQ),
      .PoolLines(PL)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .init_done_i        (init_done),
      .m_axis_tdata_o     (m_tdata),
      .m_axis_tkeep_o     (m_tkeep),
      .m_axis_tlast_o     (m_tlast),
      .m_axis_tvalid_o    (m_tvalid),
      .m_axis_tready_i    (m_tready),
      .pass_valid_i       (pass_valid),
      .pass_ready_o       (pass_ready),
      .pass_i             (pass_beat),
      .pass_retire_i      (pass_retire),
      .pass_ver_i         (pass_ver),
      .rpl_valid_i        (rpl_valid),
      .rpl_ready_o        (rpl_ready),
      .rpl_i              (rpl_beat),
      .rpl_retire_i       (rpl_retire),
      .rpl_ver_i          (rpl_ver),
      .credit_packet_valid_i       (credit_packet_valid),
      .credit_packet_ready_o       (credit_packet_ready),
      .credit_packet_i             (credit_packet),
      .regs_i             (regs),
      .cmpl_rel_valid_i   (rel_valid),
      .cmpl_rel_i         (rel),
      .cmpl_len_valid_i   (len_valid),
      .cmpl_len_ok_i      (len_ok),
      .fwd_valid_i        (fwd_valid),
      .fwd_i              (fwd),
      .cmpl_valid_i       (cmpl_valid),
      .cmpl_i             (cmpl),
      .readback_req_valid_o     (readback_req_valid),
      .readback_req_ready_i     (readback_req_ready),
      .readback_req_line_o      (readback_req_line),
      .readback_rsp_valid_i     (readback_rsp_valid),
      .readback_rsp_i           (readback_rsp),
      .queue_event_valid_i        (queue_event_valid),
      .queue_event_i              (queue_event),
      .q_active_i         (q_active),
      .agg_tx_busy_o      (agg_busy),
      .agg_tx_qid_o       (agg_busy_qid),
      .parent_credit_avail_i      (parent_credit_avail),
      .parent_credit_take_valid_o (take_valid),
      .parent_credit_take_qid_o   (take_qid),
      .slot_free_valid_o  (free_valid),
      .slot_free_qid_o    (free_qid),
      .local_aggregate_space_i       (local_aggregate_space),
      .local_aggregate_resv_valid_o  (resv_valid),
      .local_aggregate_resv_lines_o  (resv_lines),
      .local_aggregate_cancel_valid_o(cancel_valid),
      .local_aggregate_cancel_lines_o(cancel_lines),
      .local_aggregate_valid_o       (local_aggregate_valid),
      .local_aggregate_ready_i       (local_aggregate_ready),
      .local_aggregate_o             (local_aggregate),
      .retire_valid_o     (retire_valid),
      .retire_ver_o       (retire_ver),
      .stat_valid_o       (stat_valid),
      .stat_o             (stat)
  );

  // ---------------------------------------------------------------------------
  // CLOCK, CYCLE COUNT AND FAILURE
  // ---------------------------------------------------------------------------
  string test_name;
  int cyc;

  // The reset falls before the first clock edge so that every flop is reset from its random value
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  function automatic void fail(string msg);
    $display("FAIL %s: cycle %0d: %s", test_name, cyc, msg);
    $fatal(1, "FAIL %s", test_name);
  endfunction

  always @(posedge clk) begin
    if (cyc > MaxCycles) fail("watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // KNOBS
  // ---------------------------------------------------------------------------
  int m_ready_pct = 100;
  int pass_valid_pct = 100;
  int rpl_gap_pct = 0;
  int readback_ready_pct = 100;
  int local_aggregate_ready_pct = 100;
  int hdr_lat = 4;  // accumulator forwarding latency of header lines
  int fwd_lat = 4;  // and of data lines
  int len_delay_max = 0;  // cycles from release to the length verdict
  int cmpl_delay = 2;  // cycles from the last forwarded line to the completion
  int acc_gap_max = 0;  // idle accumulator cycles between completing contributions
  int local_aggregate_hold = 20;  // cycles a local aggregate occupies the replica buffer

  // Stall patterns of m_axis and of the local aggregate port; random at the rates above by default
  stall_e stall_pattern = StallRandom;
  StallGen out_stall;
  StallGen local_aggregate_stall;
  int out_taken = 0;
  int local_aggregate_taken = 0;
  int out_stalls[4][3];  // m_axis stall cycles by class (aggregate, pass, replica, credit) and beat
  int local_aggregate_stalls[3];
  int stall_cycles = 8000;  // cycles of each traffic phase of the stall test

  // ---------------------------------------------------------------------------
  // QUEUES OF THE TESTBENCH
  // ---------------------------------------------------------------------------
  bit q_open[NQ];
  pna_dest_e q_dest[NQ];
  int q_slots[NQ];
  int q_lines[NQ];
  int q_base[NQ];
  int q_gid[NQ];
  int q_next_slot[NQ];
  int q_inflight[NQ];  // completed and not yet freed
  bit q_act[NQ];
  int serial;

  exp_frame agg_exp[NQ][$];
  exp_frame local_aggregate_exp[NQ][$];
  bytes_t pass_exp[$];
  int pass_tag_exp[$];  // version of a looked-up pass-through frame, -1 for one not looked up
  bytes_t rpl_exp[$];
  int rpl_tag_exp[$];  // version of a frame whose last replica this is, -1 for an earlier replica
  pna_credit_packet_t credit_packet_exp[$];

  int agg_sent[NQ];
  int local_aggregate_sent[NQ];
  int takes[NQ];
  int frees[NQ];
  int pass_sent;
  int pass_lkup_sent;  // looked-up pass-through frames that left
  int rpl_last_sent;  // last replicas of a frame that left
  int retired;
  int rpl_sent;
  int credit_packet_sent;
  int stat_cnt[NumCnt][NQ + 1];  // index NQ holds events without a queue
  int last_latency;
  int last_need_gap;
  int frame_starts[$];  // class marker of each frame start, in order
  bit record_starts = 1'b0;

  // ---------------------------------------------------------------------------
  // QUEUE STATE (pna_ctx model)
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    for (int q = 0; q < NQ; q++) q_active[q] <= q_act[q];
  end

  // Queue events are driven by one process; the test waits until its event has been presented.
  typedef struct {
    pna_queue_event_kind_e kind;
    int q;
  } queue_event_req_t;

  queue_event_req_t queue_event_req_q[$];
  int queue_event_posted;
  int queue_event_done;

  always @(negedge clk) begin
    if (queue_event_req_q.size() > 0) begin
      queue_event_req_t  r;
      pna_qcfg_t cfg;
      r = queue_event_req_q.pop_front();
      cfg = '0;
      cfg.slots = SlotsW'(q_slots[r.q]);
      cfg.lines = LinesW'(q_lines[r.q]);
      cfg.dest = q_dest[r.q];
      cfg.line_base = LineW'(q_base[r.q]);
      cfg.local_gid = GidW'(q_gid[r.q]);
      queue_event_valid = 1'b1;
      queue_event = '{kind: r.kind, qid: QidW'(r.q), cfg: cfg};
      queue_event_done++;
    end else begin
      queue_event_valid = 1'b0;
    end
  end

  task automatic send_queue_event(pna_queue_event_kind_e kind, int q);
    int id;
    queue_event_req_q.push_back('{kind: kind, q: q});
    id = ++queue_event_posted;
    while (queue_event_done < id) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic open_queue(int q, pna_dest_e dest, int slots, int lines, int base, int gid = 0);
    q_dest[q] = dest;
    q_slots[q] = slots;
    q_lines[q] = lines;
    q_base[q] = base;
    q_gid[q] = gid;
    q_next_slot[q] = 0;
    q_inflight[q] = 0;
    q_open[q] = 1'b1;
    agg_exp[q].delete();
    local_aggregate_exp[q].delete();
    send_queue_event(QueueEventOpen, q);
    q_act[q] = 1'b1;
  endtask

  // Replay: the queue is made inactive, drained of a started aggregate, then restarted.
  task automatic replay_queue(int q, int up_credits);
    q_act[q] = 1'b0;
    repeat (2) @(negedge clk);
    while (agg_busy && (agg_busy_qid == QidW'(q))) @(negedge clk);
    send_queue_event(QueueEventReplay, q);
    q_next_slot[q] = 0;
    q_inflight[q]  = 0;
    foreach (agg_exp[q][i]) begin
      if (!agg_exp[q][i].forbidden)
        fail($sformatf("queue %0d replayed with slot %0d unsent", q, agg_exp[q][i].slot));
    end
    agg_exp[q].delete();
    local_aggregate_exp[q].delete();
    parent_credit[q] = up_credits;
    q_act[q] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // ACCUMULATOR MODEL
  // ---------------------------------------------------------------------------
  // Completing contributions are planned as timed events: release, length verdict, forwarded
  // lines (header lines 0 to hc-1, data lines from index 3) and the completion. Accumulator beats
  // issue on consecutive cycles once the verdict is in, every other cycle before it.
  typedef struct packed {
    logic [QidW-1:0]  qid;
    logic [SlotW-1:0] slot;
  } rel_ev_t;

  rel_ev_t rel_at[int];
  bit len_at[int];
  pna_acc_fwd_t fwd_at[int];
  int fwd_line_at[int];
  pna_acc_cmpl_t cmpl_at[int];
  int latch_at[int];
  logic [DataW-1:0] pool[int];
  int next_acc_free;
  int last_rel;
  int last_len;
  int last_fwd;
  int last_cmpl;

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Returns the release cycle; need_cycle gets the cycle by which the lines of the first two
  // output beats and data line 0 have been forwarded, and the verdict is in.
  function automatic int plan(int q, int slot, bytes_t hdr, bytes_t pay, bit ok, output int need);
    int hc;
    int nl;
    int nb;
    int base;
    int rel_c;
    int len_c;
    int t;
    int acc[];
    int ft[];
    int cmpl_c;
    bit fits;
    hc   = (hdr.size() + 63) / 64;
    nl   = pay.size() / 64;
    nb   = hc + nl;
    acc  = new[nb];
    ft   = new[nb];
    base = max2(max2(cyc + 2, next_acc_free), last_rel + 2);
    forever begin
      rel_c = base;
      len_c = max2(rel_c + $urandom_range(0, len_delay_max), last_len + 1);
      t = rel_c;
      for (int j = 0; j < nb; j++) begin
        acc[j] = t;
        t += (t + 1 >= len_c) ? 1 : 2;
      end
      fits = 1'b1;
      for (int j = 0; j < nb; j++) begin
        ft[j] = acc[j] + ((j < hc) ? hdr_lat : fwd_lat);
        if (ft[j] <= ((j == 0) ? last_fwd : ft[j-1])) fits = 1'b0;
      end
      if (fits) break;
      base++;
    end
    cmpl_c = max2(ft[nb-1] + cmpl_delay, last_cmpl + 1);

    rel_at[rel_c] = '{qid: QidW'(q), slot: SlotW'(slot)};
    len_at[len_c] = ok;
    for (int j = 0; j < nb; j++) begin
      pna_acc_fwd_t f;
      int idx;
      idx = (j < hc) ? j : HdrLines + (j - hc);
      f.idx = 6'(idx);
      f.qid = QidW'(q);
      f.slot = SlotW'(slot);
      f.last = (j == nb - 1);
      f.data = (j < hc) ? line_of(hdr, j) : line_of(pay, j - hc);
      fwd_at[ft[j]] = f;
      fwd_line_at[ft[j]] = q_base[q] + slot * (HdrLines + q_lines[q]) + idx;
    end
    cmpl_at[cmpl_c] = '{qid: QidW'(q), slot: SlotW'(slot), ok: ok};
    if (!ok) latch_at[cmpl_c+2] = q;

    need = max2(max2(ft[hc-1], ft[hc]), len_c);
    last_rel = rel_c;
    last_len = len_c;
    last_fwd = ft[nb-1];
    last_cmpl = cmpl_c;
    next_acc_free = acc[nb-1] + 1 + $urandom_range(0, acc_gap_max);
    return rel_c;
  endfunction

  always @(posedge clk) begin
    int n;
    n = cyc + 1;
    if (!rst_n) begin
      rel_valid  <= 1'b0;
      len_valid  <= 1'b0;
      fwd_valid  <= 1'b0;
      cmpl_valid <= 1'b0;
    end else begin
      rel_valid <= rel_at.exists(n);
      if (rel_at.exists(n)) begin
        rel <= '{qid: rel_at[n].qid, slot: rel_at[n].slot};
        rel_at.delete(n);
      end
      len_valid <= len_at.exists(n);
      if (len_at.exists(n)) begin
        len_ok <= len_at[n];
        len_at.delete(n);
      end
      fwd_valid <= fwd_at.exists(n);
      if (fwd_at.exists(n)) begin
        fwd <= fwd_at[n];
        pool[fwd_line_at[n]] = fwd_at[n].data;
        fwd_at.delete(n);
        fwd_line_at.delete(n);
      end
      cmpl_valid <= cmpl_at.exists(n);
      if (cmpl_at.exists(n)) begin
        cmpl <= cmpl_at[n];
        cmpl_at.delete(n);
      end
      if (latch_at.exists(n)) begin
        q_act[latch_at[n]] = 1'b0;
        latch_at.delete(n);
      end
    end
  end

  // Read-back: accepted when a bank cycle is free, answered exactly two cycles later
  logic [DataW-1:0] readback_due[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      readback_rsp_valid <= 1'b0;
      readback_req_ready <= 1'b0;
      readback_due.delete();
    end else begin
      if (readback_req_valid && readback_req_ready) begin
        // A header of two lines leaves the slot's third header line stale; it reads as noise.
        readback_due[cyc+2] = pool.exists(int'(readback_req_line)) ? pool[int'(readback_req_line)] : {16{$urandom()}};
      end
      readback_rsp_valid <= readback_due.exists(cyc + 1);
      if (readback_due.exists(cyc + 1)) begin
        readback_rsp <= readback_due[cyc+1];
        readback_due.delete(cyc + 1);
      end
      readback_req_ready <= ($urandom_range(0, 99) < readback_ready_pct);
    end
  end

  // Completing contribution of queue q in its next slot. The test process only queues the request;
  // one worker builds and plans it, which keeps the simulator's code small.
  typedef struct {
    int q;
    bit ok;
    int ext;
    int le;
    int sl;
  } cmpl_req_t;

  cmpl_req_t cmpl_req_q[$];
  int cmpl_req_posted;
  int cmpl_req_done;

  task automatic complete(int q, bit ok = 1'b1, int ext = -1, int le = -1, int sl = -1);
    int id;
    while (q_inflight[q] >= q_slots[q]) @(negedge clk);
    q_inflight[q]++;
    cmpl_req_q.push_back('{q: q, ok: ok, ext: ext, le: le, sl: sl});
    id = ++cmpl_req_posted;
    while (cmpl_req_done < id) @(negedge clk);
  endtask

  function automatic void build_completion(cmpl_req_t r);
    bytes_t hdr;
    bytes_t pay;
    exp_frame e;
    int slot;
    int maxle;
    int need;
    int q;
    q = r.q;
    if (r.ext < 0) r.ext = $urandom_range(4, 16);
    maxle = (r.ext - 2) / 2;
    if (maxle > 7) maxle = 7;
    if (r.le < 0) r.le = $urandom_range(1, maxle);
    if (r.sl < 0) r.sl = $urandom_range(1, r.le);
    slot = q_next_slot[q];
    q_next_slot[q] = (slot + 1) % q_slots[q];
    hdr = reduce_header(q, slot, serial++, r.ext, r.le, r.sl, 64 * q_lines[q]);
    pay = rand_bytes(64 * q_lines[q]);
    e = new;
    e.bytes = aggregate_frame(hdr, pay);
    e.slot = slot;
    e.forbidden = !r.ok;
    e.gid = q_gid[q];
    e.rel_cycle = plan(q, slot, hdr, pay, r.ok, need);
    e.need_cycle = need;
    if (q_dest[q] == DestLocal) local_aggregate_exp[q].push_back(e);
    else agg_exp[q].push_back(e);
  endfunction

  always @(negedge clk) begin
    while (cmpl_req_q.size() > 0) begin
      build_completion(cmpl_req_q.pop_front());
      cmpl_req_done++;
    end
  end

  // ---------------------------------------------------------------------------
  // PARENT CREDITS (pna_credit model)
  // ---------------------------------------------------------------------------
  int parent_credit[NQ];

  always @(posedge clk) begin
    if (rst_n && take_valid) begin
      if (parent_credit[take_qid] <= 0)
        fail($sformatf("credit taken from queue %0d without one", take_qid));
      parent_credit[take_qid]--;
      takes[take_qid]++;
    end
    for (int q = 0; q < NQ; q++) parent_credit_avail[q] <= (parent_credit[q] > 0);
  end

  always @(posedge clk) begin
    if (rst_n && free_valid) begin
      frees[free_qid]++;
      q_inflight[free_qid]--;
      if (q_inflight[free_qid] < 0)
        fail($sformatf("queue %0d freed more slots than completed", free_qid));
    end
  end

  // ---------------------------------------------------------------------------
  // REPLICA BUFFER (pna_repl model for local aggregates)
  // ---------------------------------------------------------------------------
  int local_aggregate_resv_out;
  int local_aggregate_used;
  int local_aggregate_free_at[int];
  bytes_t local_aggregate_frame;

  always @(posedge clk) begin
    if (!rst_n) begin
      local_aggregate_resv_out = 0;
      local_aggregate_used = 0;
      local_aggregate_free_at.delete();
      local_aggregate_frame.delete();
      local_aggregate_ready <= 1'b0;
      local_aggregate_space <= '0;
    end else begin
      if (resv_valid) local_aggregate_resv_out += int'(resv_lines);
      if (cancel_valid) local_aggregate_resv_out -= int'(cancel_lines);
      if (local_aggregate_resv_out < 0) fail("replica reservations went negative");
      if (local_aggregate_valid && local_aggregate_ready) begin
        for (int i = 0; i <= int'(local_aggregate.beat.len_m1); i++)
        local_aggregate_frame.push_back(local_aggregate.beat.data[8*i+:8]);
        if (!local_aggregate.beat.last && (local_aggregate.beat.len_m1 != 6'd63))
          fail("short local beat before the last");
        if (local_aggregate.beat.last) begin
          int lines;
          lines = num_beats(local_aggregate_frame);
          local_aggregate_resv_out -= lines;
          if (local_aggregate_resv_out < 0) fail("local aggregate larger than its reservation");
          local_aggregate_used += lines;
          local_aggregate_free_at[cyc+local_aggregate_hold] += lines;
          check_local(local_aggregate_frame, int'(local_aggregate.gid));
          local_aggregate_frame.delete();
        end
      end
      if (local_aggregate_free_at.exists(cyc)) begin
        local_aggregate_used -= local_aggregate_free_at[cyc];
        local_aggregate_free_at.delete(cyc);
      end
      local_aggregate_space <= (ReplLineW + 1)'(ReplCap - local_aggregate_resv_out - local_aggregate_used);
      if (local_aggregate_valid && !local_aggregate_ready)
        local_aggregate_stalls[(local_aggregate_frame.size() >= 128) ? 2 : local_aggregate_frame.size() / 64]++;
      if (local_aggregate_valid && local_aggregate_ready) local_aggregate_taken++;
      if (stall_pattern == StallRandom) local_aggregate_ready <= ($urandom_range(0, 99) < local_aggregate_ready_pct);
      else
        local_aggregate_ready <= local_aggregate_stall.next(
            cyc, local_aggregate_valid && !local_aggregate_ready, local_aggregate_frame.size() / 64, local_aggregate_taken
        );
    end
  end

  function automatic void check_local(bytes_t f, int gid);
    int q;
    exp_frame e;
    int d;
    if (f[6] != MarkAgg) fail("local frame without the aggregate marker");
    q = int'(f[7]);
    if (q >= NQ || local_aggregate_exp[q].size() == 0)
      fail($sformatf("unexpected local aggregate of queue %0d", q));
    e = local_aggregate_exp[q].pop_front();
    if (e.forbidden)
      fail($sformatf("queue %0d slot %0d left although its completion failed", q, e.slot));
    d = first_diff(f, e.bytes);
    if (d >= 0)
      fail($sformatf(
           "local aggregate q%0d slot %0d differs at %s (len %0d/%0d)",
           q,
           e.slot,
           diff_text(f, e.bytes, d),
           f.size(),
           e.bytes.size()
           ));
    if (gid != e.gid) fail($sformatf("local aggregate gid %0d, expected %0d", gid, e.gid));
    local_aggregate_sent[q]++;
  endfunction

  // ---------------------------------------------------------------------------
  // SOURCES
  // ---------------------------------------------------------------------------
  bytes_t pass_q[$];
  int pass_tag_q[$];
  bytes_t rpl_q[$];
  int rpl_tag_q[$];
  pna_credit_packet_t credit_packet_q[$];
  int pass_idx;
  int rpl_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_valid <= 1'b0;
      pass_idx = 0;
    end else begin
      if (pass_valid && pass_ready) begin
        pass_idx++;
        if (pass_beat.last) begin
          void'(pass_q.pop_front());
          void'(pass_tag_q.pop_front());
          pass_idx = 0;
        end
      end
      if (!(pass_valid && !pass_ready)) begin
        if (pass_q.size() > 0 && ($urandom_range(0, 99) < pass_valid_pct)) begin
          pna_beat_t b;
          b = beat_of(pass_q[0], pass_idx);
          pass_valid  <= 1'b1;
          pass_beat   <= b;
          // The version is only meaningful with the retire tag
          pass_retire <= b.last && (pass_tag_q[0] >= 0);
          pass_ver    <= (b.last && (pass_tag_q[0] >= 0)) ? 1'(pass_tag_q[0]) : 1'($urandom);
        end else begin
          pass_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rpl_valid <= 1'b0;
      rpl_idx = 0;
    end else begin
      if (rpl_valid && rpl_ready) begin
        rpl_idx++;
        if (rpl_beat.last) begin
          void'(rpl_q.pop_front());
          void'(rpl_tag_q.pop_front());
          rpl_idx = 0;
        end
      end
      if (!(rpl_valid && !rpl_ready)) begin
        // Replicas have no gap inside a frame
        if (rpl_q.size() > 0 && (rpl_idx > 0 || $urandom_range(0, 99) >= rpl_gap_pct)) begin
          pna_beat_t b;
          b = beat_of(rpl_q[0], rpl_idx);
          rpl_valid  <= 1'b1;
          rpl_beat   <= b;
          // The version is only meaningful with the retire tag
          rpl_retire <= b.last && (rpl_tag_q[0] >= 0);
          rpl_ver    <= (b.last && (rpl_tag_q[0] >= 0)) ? 1'(rpl_tag_q[0]) : 1'($urandom);
        end else begin
          rpl_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_packet_valid <= 1'b0;
    end else begin
      if (credit_packet_valid && credit_packet_ready) void'(credit_packet_q.pop_front());
      if (!(credit_packet_valid && !credit_packet_ready)) begin
        credit_packet_valid <= (credit_packet_q.size() > 0);
        if (credit_packet_q.size() > 0) credit_packet <= credit_packet_q[0];
      end
    end
  end

  task automatic add_pass(int len = -1);
    bytes_t f;
    int tag;
    if (len < 0) len = $urandom_range(14, 300);
    f = rand_bytes(len);
    f[6] = MarkPass;
    tag = ($urandom_range(0, 1) != 0) ? $urandom_range(0, 1) : -1;
    pass_q.push_back(f);
    pass_tag_q.push_back(tag);
    pass_exp.push_back(f);
    pass_tag_exp.push_back(tag);
  endtask

  task automatic add_rpl(int len = -1);
    bytes_t f;
    int tag;
    if (len < 0) len = $urandom_range(64, 400);
    f = rand_bytes(len);
    f[6] = MarkRepl;
    tag = ($urandom_range(0, 1) != 0) ? $urandom_range(0, 1) : -1;
    rpl_q.push_back(f);
    rpl_tag_q.push_back(tag);
    rpl_exp.push_back(f);
    rpl_tag_exp.push_back(tag);
  endtask

  task automatic add_credit_packet(int q);
    pna_credit_packet_t c;
    c.ret_sid = {$urandom(), $urandom(), $urandom(), $urandom()};
    c.qid = QidW'(q);
    c.epoch = 16'($urandom());
    c.count = 16'($urandom_range(1, 128));
    credit_packet_q.push_back(c);
    credit_packet_exp.push_back(c);
  endtask

  // ---------------------------------------------------------------------------
  // EGRESS MONITOR AND SCOREBOARD
  // ---------------------------------------------------------------------------
  bytes_t mon_frame;
  bit mon_started;
  int mon_first_cycle;

  // A looked-up pass-through frame, and a replicated frame at its last replica, retires in the cycle
  // after that frame's last beat is taken on m_axis.
  bit retire_exp;
  bit retire_exp_ver;

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_frame.delete();
      mon_started = 1'b0;
      retire_exp = 1'b0;
      m_tready <= 1'b0;
    end else begin
      if (retire_valid != retire_exp) begin
        fail($sformatf("retire %0d, expected %0d after the last m_axis beat", retire_valid, retire_exp));
      end
      if (retire_valid && (retire_ver != retire_exp_ver)) fail("retire version");
      if (retire_valid) retired++;
      retire_exp = 1'b0;
      if (m_tvalid && !mon_started) begin
        mon_started = 1'b1;
        mon_first_cycle = cyc;
      end
      if (m_tvalid && m_tready) begin
        int len;
        len = 0;
        for (int i = 0; i < BeatBytes; i++) begin
          if (m_tkeep[i]) len = i + 1;
        end
        for (int i = 0; i < BeatBytes; i++) begin
          if (m_tkeep[i] != (i < len)) fail("tkeep is not a contiguous low mask");
        end
        if (!m_tlast && len != BeatBytes) fail("short beat before the last");
        if (len == 0) fail("beat without bytes");
        for (int i = 0; i < len; i++) mon_frame.push_back(m_tdata[8*i+:8]);
        if (m_tlast) begin
          check_frame(mon_frame, mon_first_cycle);
          mon_frame.delete();
          mon_started = 1'b0;
        end
      end
      if (m_tvalid && !m_tready) begin
        byte unsigned mark;
        int cls;
        mark = (mon_frame.size() == 0) ? m_tdata[55:48] : mon_frame[6];
        cls  = (mark == MarkAgg) ? 0 : (mark == MarkPass) ? 1 : (mark == MarkRepl) ? 2 : 3;
        out_stalls[cls][(mon_frame.size() >= 128) ? 2 : mon_frame.size() / 64]++;
      end
      if (m_tvalid && m_tready) out_taken++;
      if (stall_pattern == StallRandom) m_tready <= ($urandom_range(0, 99) < m_ready_pct);
      else
        m_tready <= out_stall.next(cyc, m_tvalid && !m_tready, mon_frame.size() / 64, out_taken);
    end
  end

  // Nothing leaves in reset or before the initialization walk ends.
  always @(posedge clk) begin
    if ((!rst_n || !init_done) && m_tvalid) fail("m_axis valid in reset or before init_done");
    if ((!rst_n || !init_done) && (pass_valid && pass_ready))
      fail("pass-through beat taken before init_done");
  end

  // A beat on offer stays on offer, unchanged, until it is taken (m_axis and the local aggregate
  // port). Bytes past the keep mask may change.
  logic prev_m_wait;
  logic [DataW-1:0] prev_m_data;
  logic [BeatBytes-1:0] prev_m_keep;
  logic prev_m_last;
  logic prev_l_wait;
  pna_local_aggregate_beat_t prev_local_aggregate;

  function automatic bit same_bytes(logic [DataW-1:0] a, logic [DataW-1:0] b,
                                    logic [BeatBytes-1:0] keep);
    for (int i = 0; i < BeatBytes; i++) begin
      if (keep[i] && a[8*i+:8] !== b[8*i+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [BeatBytes-1:0] keep_of(logic [5:0] len_m1);
    logic [BeatBytes-1:0] k;
    for (int i = 0; i < BeatBytes; i++) k[i] = (i <= int'(len_m1));
    return k;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_m_wait <= 1'b0;
      prev_l_wait <= 1'b0;
    end else begin
      if (prev_m_wait) begin
        if (!m_tvalid) fail("m_axis valid withdrawn before its beat was taken");
        if (m_tkeep !== prev_m_keep || m_tlast !== prev_m_last ||
            !same_bytes(m_tdata, prev_m_data, prev_m_keep))
          fail("m_axis beat changed while it waited for ready");
      end
      if (prev_l_wait) begin
        if (!local_aggregate_valid) fail("local aggregate valid withdrawn before its beat was taken");
        if (local_aggregate.gid !== prev_local_aggregate.gid || local_aggregate.beat.last !== prev_local_aggregate.beat.last ||
            local_aggregate.beat.len_m1 !== prev_local_aggregate.beat.len_m1 ||
            !same_bytes(local_aggregate.beat.data, prev_local_aggregate.beat.data, keep_of(prev_local_aggregate.beat.len_m1)))
          fail("local aggregate beat changed while it waited for ready");
      end
      prev_m_wait <= m_tvalid && !m_tready;
      prev_m_data <= m_tdata;
      prev_m_keep <= m_tkeep;
      prev_m_last <= m_tlast;
      prev_l_wait <= local_aggregate_valid && !local_aggregate_ready;
      prev_local_aggregate   <= local_aggregate;
    end
  end

  // A drain waits on the transmit state, so an aggregate shows its queue there from its first beat on
  // m_axis until its last beat has been taken.
  always @(posedge clk) begin
    if (rst_n && m_tvalid) begin
      byte unsigned mark;
      byte unsigned qid;
      mark = (mon_frame.size() == 0) ? m_tdata[55:48] : mon_frame[6];
      qid  = (mon_frame.size() == 0) ? m_tdata[63:56] : mon_frame[7];
      if ((mark == MarkAgg) && !(agg_busy && (agg_busy_qid == QidW'(qid))))
        fail($sformatf("aggregate of queue %0d on m_axis without its transmit state", qid));
    end
  end

  // Generated frames leave without gaps: once the first beat is out, tvalid stays high.
  always @(posedge clk) begin
    if (rst_n && mon_started && !m_tvalid && mon_frame.size() > 6) begin
      if (mon_frame[6] != MarkPass) fail("gap inside a generated frame");
    end
  end

  function automatic void check_frame(bytes_t f, int first_cycle);
    int d;
    exp_frame e;
    int q;
    if (f.size() < 7) fail("frame too short to classify");
    if (record_starts) frame_starts.push_back(int'(f[6]));
    unique case (f[6])
      MarkAgg: begin
        q = int'(f[7]);
        if (q >= NQ || agg_exp[q].size() == 0)
          fail($sformatf("unexpected aggregate of queue %0d", q));
        e = agg_exp[q].pop_front();
        if (e.forbidden) fail($sformatf("queue %0d slot %0d left although it must not", q, e.slot));
        if (int'(f[8]) != e.slot)
          fail($sformatf("queue %0d sent slot %0d, expected slot %0d", q, f[8], e.slot));
        d = first_diff(f, e.bytes);
        if (d >= 0)
          fail($sformatf(
               "aggregate q%0d slot %0d, started in cycle %0d, differs at %s (len %0d/%0d)",
               q,
               e.slot,
               first_cycle,
               diff_text(f, e.bytes, d),
               f.size(),
               e.bytes.size()
               ));
        agg_sent[q]++;
        last_latency  = first_cycle - e.rel_cycle;
        last_need_gap = first_cycle - e.need_cycle;
      end
      MarkPass: begin
        if (pass_exp.size() == 0) fail("unexpected pass-through frame");
        d = first_diff(f, pass_exp[0]);
        if (d >= 0)
          fail($sformatf("pass-through frame differs at %s", diff_text(f, pass_exp[0], d)));
        void'(pass_exp.pop_front());
        pass_sent++;
        if (pass_tag_exp[0] >= 0) begin
          retire_exp = 1'b1;
          retire_exp_ver = 1'(pass_tag_exp[0]);
          pass_lkup_sent++;
        end
        void'(pass_tag_exp.pop_front());
      end
      MarkRepl: begin
        if (rpl_exp.size() == 0) fail("unexpected replica");
        d = first_diff(f, rpl_exp[0]);
        if (d >= 0) fail($sformatf("replica differs at %s", diff_text(f, rpl_exp[0], d)));
        void'(rpl_exp.pop_front());
        rpl_sent++;
        if (rpl_tag_exp[0] >= 0) begin
          retire_exp = 1'b1;
          retire_exp_ver = 1'(rpl_tag_exp[0]);
          rpl_last_sent++;
        end
        void'(rpl_tag_exp.pop_front());
      end
      MarkCredit: begin
        if (credit_packet_exp.size() == 0) fail("unexpected credit packet");
        d = first_diff(f, credit_frame(credit_packet_exp[0], regs));
        if (d >= 0)
          fail($sformatf(
               "credit packet differs at %s", diff_text(f, credit_frame(credit_packet_exp[0], regs), d)));
        void'(credit_packet_exp.pop_front());
        credit_packet_sent++;
      end
      default: fail($sformatf("frame of unknown class %02x", f[6]));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // PRIORITY AT FRAME BOUNDARIES
  // ---------------------------------------------------------------------------
  // A frame may start only when no source of higher priority offers one (credit packets,
  // aggregates, replicas, pass-through). The aggregate source's offer is internal, and it holds off
  // replicas and pass-through frames from its second cycle on.
  bit pass_mid;
  bit rpl_mid;
  bit credit_packet_mid;
  bit agg_waited;

  always @(posedge clk) agg_waited <= rst_n && dut.agg_valid && !dut.agg_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_mid = 1'b0;
      rpl_mid  = 1'b0;
      credit_packet_mid = 1'b0;
    end else begin
      if (pass_valid && pass_ready && !pass_mid) begin
        if (credit_packet_valid || (dut.agg_valid && agg_waited) || rpl_valid)
          fail("pass-through frame started over a higher class");
      end
      if (rpl_valid && rpl_ready && !rpl_mid) begin
        if (credit_packet_valid || (dut.agg_valid && agg_waited)) fail("replica started over a higher class");
      end
      if (dut.agg_valid && dut.agg_ready && dut.beat_first) begin
        if (credit_packet_valid && !credit_packet_mid) fail("aggregate started over a credit packet");
      end
      if (pass_valid && pass_ready) pass_mid = !pass_beat.last;
      if (rpl_valid && rpl_ready) rpl_mid = !rpl_beat.last;
      if (credit_packet_valid && dut.cred_ready) credit_packet_mid = !credit_packet_mid;
    end
  end

  // ---------------------------------------------------------------------------
  // SCENARIO COUNTS
  // ---------------------------------------------------------------------------
  // How often the scenarios a test aims at really happened (observed inside the unit).
  int n_cut = 0;
  int n_back = 0;
  int n_order_block = 0;
  int n_drop = 0;
  int n_stall_in_frame = 0;
  int n_cut_stall = 0;
  int n_upd_fwd = 0;
  int n_claim_fwd = 0;
  int n_commit_held = 0;
  int n_inc_held = 0;
  int n_queue_event_update = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_sched.upd_valid_q && dut.u_sched.wr_prev_valid_q &&
          (dut.u_sched.wr_prev_qid_q == dut.u_sched.upd_qid_q))
        n_upd_fwd++;
      if (dut.u_sched.rd_valid_q && dut.u_sched.wr_prev_valid_q &&
          (dut.u_sched.wr_prev_qid_q == dut.u_sched.rd_qid_q))
        n_claim_fwd++;
      if (dut.u_sched.commit_hold_valid_q) n_commit_held++;
      if (dut.u_sched.inc_hold_valid_q) n_inc_held++;
      if (queue_event_valid && ((dut.u_sched.inc_hold_valid_q && (dut.u_sched.inc_hold_qid_q == queue_event.qid[3:0])) ||
                        (dut.u_sched.upd_valid_q && (dut.u_sched.upd_qid_q == queue_event.qid[3:0])) ||
                        (dut.u_sched.ready_inc && (dut.u_sched.cmpl_q == queue_event.qid[3:0]))))
        n_queue_event_update++;
      if (dut.u_sched.cut_ok) n_cut++;
      if (dut.u_sched.back_ok) n_back++;
      if (dut.u_sched.queue_ok && dut.u_sched.credit_ok && !dut.u_sched.claim_queue_event &&
          dut.u_sched.rd_cut_q && (dut.u_sched.rd_slot_q != dut.u_sched.next_slot))
        n_order_block++;
      if (dut.u_ctl.drop) n_drop++;
      if (dut.agg_valid && !dut.agg_ready && !dut.beat_first) n_stall_in_frame++;
      if (dut.u_ctl.alloc_q && dut.u_ctl.cut_q && dut.agg_valid && !dut.agg_ready) n_cut_stall++;
    end
  end

  // ---------------------------------------------------------------------------
  // STATISTICS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && stat_valid) begin
      stat_cnt[stat.id][stat.qid_valid?int'(stat.qid) : NQ]++;
    end
  end

  function automatic int stat_q(pna_cnt_e id, int q);
    return stat_cnt[id][q];
  endfunction

  // ---------------------------------------------------------------------------
  // TEST HELPERS
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Everything expected has been seen (failed slots excepted)
  bit all_sent;

  always @(negedge clk) begin
    bit done;
    done = (pass_exp.size() == 0) && (rpl_exp.size() == 0) && (credit_packet_exp.size() == 0);
    for (int q = 0; q < NQ; q++) begin
      foreach (agg_exp[q][i]) if (!agg_exp[q][i].forbidden) done = 1'b0;
      foreach (local_aggregate_exp[q][i]) if (!local_aggregate_exp[q][i].forbidden) done = 1'b0;
    end
    all_sent = done;
  end

  int drain_deadline = -1;

  task automatic drain(int limit = 20000);
    drain_deadline = cyc + limit;
    @(negedge clk);
    while (!all_sent) @(negedge clk);
    drain_deadline = -1;
    wait_cycles(40);
  endtask

  always @(negedge clk) begin
    if (drain_deadline >= 0 && cyc > drain_deadline) begin
      for (int q = 0; q < NQ; q++) begin
        if (agg_exp[q].size() > 0)
          $display(
              "  queue %0d: %0d aggregates left, next slot %0d",
              q,
              agg_exp[q].size(),
              agg_exp[q][0].slot
          );
        if (local_aggregate_exp[q].size() > 0)
          $display("  queue %0d: %0d local aggregates left", q, local_aggregate_exp[q].size());
      end
      fail($sformatf(
           "drain timed out: pass %0d, replica %0d, credit %0d left",
           pass_exp.size(),
           rpl_exp.size(),
           credit_packet_exp.size()
           ));
    end
  end

  // Every frame sent is counted once; a slot is freed once per aggregate that left; every parent
  // credit taken was used by an aggregate that left or one dropped before it started.
  task automatic check_counts();
    for (int q = 0; q < NQ; q++) begin
      if (stat_q(CntAggSent, q) != agg_sent[q])
        fail($sformatf(
             "AggSent of queue %0d is %0d, %0d aggregates seen",
             q,
             stat_q(
                 CntAggSent, q
             ),
             agg_sent[q]
             ));
      if (stat_q(CntLocalAgg, q) != local_aggregate_sent[q])
        fail($sformatf(
             "LocalAgg of queue %0d is %0d, %0d seen", q, stat_q(CntLocalAgg, q), local_aggregate_sent[q]));
      if (frees[q] != agg_sent[q] + local_aggregate_sent[q])
        fail($sformatf(
             "queue %0d freed %0d slots for %0d aggregates", q, frees[q], agg_sent[q] + local_aggregate_sent[q]
             ));
      if (q_dest[q] == DestUp && takes[q] != agg_sent[q] + stat_q(CntAggDropped, q))
        fail($sformatf(
             "queue %0d took %0d credits for %0d sent and %0d dropped",
             q,
             takes[q],
             agg_sent[q],
             stat_q(
                 CntAggDropped, q
             )
             ));
      if (q_dest[q] != DestUp && takes[q] != 0)
        fail($sformatf("queue %0d without parent took credit", q));
    end
    if (stat_q(CntPassThrough, NQ) != pass_sent) fail("PassThrough count differs");
    if (retired != pass_lkup_sent + rpl_last_sent)
      fail($sformatf("%0d retires for %0d looked-up pass-through frames and %0d last replicas",
                     retired, pass_lkup_sent, rpl_last_sent));
    if (stat_q(CntReplicaSent, NQ) != rpl_sent) fail("ReplicaSent count differs");
    if (local_aggregate_resv_out != 0) fail($sformatf("%0d replica lines still reserved", local_aggregate_resv_out));
    begin
      int c;
      c = 0;
      for (int q = 0; q < NQ; q++) c += stat_q(CntCreditSent, q);
      if (c != credit_packet_sent) fail($sformatf("CreditSent %0d, %0d credit packets seen", c, credit_packet_sent));
    end
  endtask

  task automatic clear_tb();
    for (int q = 0; q < NQ; q++) begin
      q_open[q] = 1'b0;
      q_act[q] = 1'b0;
      q_dest[q] = DestSink;
      q_slots[q] = 1;
      q_lines[q] = 1;
      q_base[q] = 0;
      q_gid[q] = 0;
      q_next_slot[q] = 0;
      q_inflight[q] = 0;
      agg_exp[q].delete();
      local_aggregate_exp[q].delete();
      agg_sent[q] = 0;
      local_aggregate_sent[q] = 0;
      takes[q] = 0;
      frees[q] = 0;
      parent_credit[q] = 0;
    end
    for (int i = 0; i < NumCnt; i++) for (int q = 0; q <= NQ; q++) stat_cnt[i][q] = 0;
    pass_exp.delete();
    pass_tag_exp.delete();
    rpl_exp.delete();
    rpl_tag_exp.delete();
    credit_packet_exp.delete();
    pass_q.delete();
    pass_tag_q.delete();
    rpl_q.delete();
    rpl_tag_q.delete();
    credit_packet_q.delete();
    pass_sent = 0;
    pass_lkup_sent = 0;
    rpl_last_sent = 0;
    retired = 0;
    rpl_sent  = 0;
    credit_packet_sent = 0;
    rel_at.delete();
    len_at.delete();
    fwd_at.delete();
    fwd_line_at.delete();
    cmpl_at.delete();
    latch_at.delete();
    next_acc_free = 0;
    last_rel = -10;
    last_len = -10;
    last_fwd = -10;
    last_cmpl = -10;
  endtask

  task automatic do_reset(int init_delay = 5);
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    clear_tb();
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(init_delay);
    init_done = 1'b1;
    wait_cycles(2);
  endtask

  `include "tb_emit_tests.svh"

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b1;
    init_done = 1'b0;
    #2 rst_n = 1'b0;
    regs = '{
        src_addr: 128'h2001_0db8_0000_0001_0000_0000_0000_0001,
        eth_dst: 48'h02_00_00_00_00_01,
        eth_src: {MarkCredit, 40'h00_00_00_00_02},
        hop_limit: 8'd64
    };
    cyc = 0;
    serial = 0;
    cmpl_req_posted = 0;
    cmpl_req_done = 0;
    queue_event_posted = 0;
    queue_event_done = 0;
    clear_tb();
    if (!$value$plusargs("test=%s", test_name)) test_name = "pack_cut";
    void'($value$plusargs("fwd_lat=%d", fwd_lat));
    void'($value$plusargs("hdr_lat=%d", hdr_lat));
    begin
      string name;
      if ($value$plusargs("stall=%s", name)) begin
        stall_pattern = stall_from_name(name);
        if (stall_pattern == StallRandom) fail($sformatf("unknown stall pattern %s", name));
      end
    end
    void'($value$plusargs("cycles=%d", stall_cycles));
    out_stall  = new(stall_pattern);
    local_aggregate_stall = new(stall_pattern);
    do_reset();
    run_test(test_name);
    check_counts();
    $display("COVER cut_through=%0d read_back=%0d order_block=%0d drop=%0d stall_in_frame=%0d",
             n_cut, n_back, n_order_block, n_drop, n_stall_in_frame);
    $display(
        "PASS %s (%0d cycles, %0d aggregates, %0d local, %0d pass, %0d replicas, %0d retired, %0d credits)",
        test_name, cyc, sum(agg_sent), sum(local_aggregate_sent), pass_sent, rpl_sent, retired, credit_packet_sent);
    $finish;
  end

  function automatic int sum(int a[NQ]);
    int s;
    s = 0;
    foreach (a[i]) s += a[i];
    return s;
  endfunction

endmodule
