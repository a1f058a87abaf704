// Unit testbench of the accumulator against an exact slot model.
module tb_accum;
  import pna_pkg::*;
  import tb_accum_pkg::*;

  localparam int unsigned PoolLines = 1024;
  localparam int ReadbackMaxWait = 400;  // cycles a read-back may wait for a free bank cycle
  localparam int FwdLatency = 4;  // acc beat in to its forwarded line out
  localparam int FwdLatencyLimit = 6;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                      clk;
  logic                      rst_n;
  logic                      acc_valid;
  pna_acc_beat_t             acc;
  logic                      fwd_valid;
  pna_acc_fwd_t              fwd;
  logic                      cmpl_valid;
  pna_acc_cmpl_t             cmpl;
  logic                      done_valid;
  pna_acc_done_t             done;
  logic                      readback_req_valid;
  logic                      readback_req_ready;
  logic          [LineW-1:0] readback_req_line;
  logic                      readback_rsp_valid;
  logic          [DataW-1:0] readback_rsp;

  pna_accum #(
      .PoolLines(PoolLines)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .acc_valid_i         (acc_valid),
      .acc_i               (acc),
      .fwd_valid_o         (fwd_valid),
      .fwd_o               (fwd),
      .cmpl_valid_o        (cmpl_valid),
      .cmpl_o              (cmpl),
      .done_valid_o        (done_valid),
      .done_o              (done),
      .readback_req_valid_i(readback_req_valid),
      .readback_req_ready_o(readback_req_ready),
      .readback_req_line_i (readback_req_line),
      .readback_rsp_valid_o(readback_rsp_valid),
      .readback_rsp_o      (readback_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // TEST STATE
  // ---------------------------------------------------------------------------
  string      test_name;
  longint     cycle;
  longint     max_cycles;
  int         gap_pct;
  bit         verbose;

  queue_model qm          [int];
  line_t      img         [int];  // expected pool word of every readable line
  int         readback_out[int];  // read-backs queued or in flight per line
  bit         frozen      [int];  // lines that filler reads may pick besides complete slots

  drive_t     drv_q       [$];
  fwd_exp_t   fwd_exp_q   [$];
  longint     fwd_entry_q [$];
  cmpl_exp_t  cmpl_exp_q  [$];
  bit         readout_q   [$];  // read back the slot when its completion arrives
  done_exp_t  done_exp_q  [$];

  typedef struct {
    int     line;
    int     qid;
    int     slot;
    bit     frees_slot;
    bit     nocheck;     // line content undefined, check only the handshake
    longint not_before;
    longint issued;
  } readback_req_t;

  typedef struct {
    int     line;
    line_t  expected;
    longint accepted;
    int     qid;
    int     slot;
    bit     frees_slot;
    bit     nocheck;
  } readback_fly_t;

  readback_req_t readback_fifo          [$];
  readback_req_t readback_probe_q       [$];
  readback_fly_t readback_fly           [$];
  bit            readback_cur_valid;
  bit            readback_cur_probe;
  readback_req_t readback_cur;
  bit            readback_filler;
  int            readback_filler_pct;

  // On-demand traffic
  bit            gen_enabled;
  int            gen_left;
  int            gen_readout_pct;
  int            gen_err_pct;
  longint        starved;
  bit            gen_started;

  // Reset in mid-traffic
  longint        reset_at;
  int            reset_len;
  longint        reset_checked;

  // Statistics
  longint        beats_in;
  longint        readback_done;
  longint        readback_wait_max;
  longint        readback_req_cycles;
  longint        cov_pool_fwd;
  longint        cov_guard_fwd;
  longint        cov_deferred;
  longint        cov_readback_stage_fwd;
  longint        agg_count;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic void fail(string msg);
    $display("FAIL %s: %s (cycle %0d)", test_name, msg, cycle);
    $fatal(1, "FAIL %s: %s", test_name, msg);
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic line_t rand_bytes();
    line_t data;
    for (int i = 0; i < DataW / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function automatic longint rand_lane(pna_type_e typ);
    longint span = lane_max(typ) - lane_min(typ) + 1;
    case ($urandom % 8)
      0: return lane_max(typ);
      1: return lane_min(typ);
      2: return 0;
      3: return lane_max(typ) - longint'($urandom % 4);
      4: return lane_min(typ) + longint'($urandom % 4);
      5: return longint'($urandom % 200) - 100;
      default: return lane_min(typ) + longint'({$urandom, $urandom} % span);
    endcase
  endfunction

  function automatic line_t rand_payload(pna_type_e typ);
    line_t data = '0;
    for (int i = 0; i < lane_count(typ); i++) begin
      longint value = rand_lane(typ);
      if (!lane_signed(typ) && value < 0) value = -value;
      data = lane_put(data, i, typ, value);
    end
    return data;
  endfunction

  function automatic pna_acc_beat_t rand_beat();
    bit [$bits(pna_acc_beat_t)-1:0] bits;
    for (int i = 0; i < $bits(pna_acc_beat_t); i += 32) bits[i+:32] = $urandom;
    return pna_acc_beat_t'(bits);
  endfunction

  function automatic line_t fill_line(pna_type_e typ, longint value);
    line_t data = '0;
    for (int i = 0; i < lane_count(typ); i++) data = lane_put(data, i, typ, value);
    return data;
  endfunction

  function automatic bit signed_sat(queue_model q);
    return q.op == OpSum && q.sat && lane_signed(q.typ);
  endfunction

  function automatic queue_model add_queue(int qid, int fanin, int slots, int lines, pna_op_e op,
                                           pna_type_e typ, bit sat, int line_base, int guard_base);
    queue_model q = new(qid, fanin, slots, lines, op, typ, sat, line_base, guard_base);
    if (line_base + q.span() > PoolLines) fail($sformatf("queue %0d does not fit the pool", qid));
    if (signed_sat(q) && guard_base + slots * lines > GuardLines) fail("guard entries exhausted");
    qm[qid] = q;
    return q;
  endfunction

  function automatic void drop_slot_lines(queue_model q, int slot);
    for (int l = 0; l < HdrLines + q.lines; l++) begin
      if (img.exists(q.slot_line(slot) + l)) img.delete(q.slot_line(slot) + l);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // CONTRIBUTION
  // ---------------------------------------------------------------------------
  // Builds the beats of one contribution as the ingress FIFO releases them, updates the model and
  // queues the expected forwarded lines and events.
  task automatic send(queue_model q, int slot, line_t payload[], int hdr_beats = 2,
                      int extra_beats = 0, int missing_beats = 0, bit bad_length = 0,
                      bit readout = 1, int gaps = -1, bit probe = 0);
    bit            first = (q.count[slot] == 0);
    bit            complete = (q.count[slot] == q.fanin - 1);
    int            data_beats = q.lines - missing_beats + extra_beats;
    bit            len_err = bad_length || (missing_beats != 0) || (extra_beats != 0);
    int            total = hdr_beats + data_beats;
    pna_acc_beat_t beat;
    drive_t        item;
    int            pct = (gaps < 0) ? gap_pct : gaps;
    line_t         hdr_data                                                           [HdrLines];

    if (!(q.state[slot] inside {SlotFree, SlotFilling})) fail("contribution into a busy slot");
    if (verbose) begin
      $display(
          "%0d: q%0d s%0d first %0d complete %0d hdr %0d extra %0d missing %0d bad %0d readout %0d",
          cycle, q.qid, slot, first, complete, hdr_beats, extra_beats, missing_beats, bad_length,
          readout);
    end
    if (first) drop_slot_lines(q, slot);

    // model
    for (int k = 0; k < q.lines && k < data_beats; k++) q.combine(slot, k, payload[k], first);

    beat = '0;
    beat.first = first;
    beat.complete = complete;
    beat.op = q.op;
    beat.typ = q.typ;
    beat.sat = q.sat;
    beat.qid = QidW'(q.qid);
    beat.slot = SlotW'(slot);

    for (int i = 0; i < total; i++) begin
      bit is_hdr = (i < hdr_beats);
      int k = i - hdr_beats;
      beat.hdr = is_hdr;
      beat.last = (i == total - 1);
      beat.len_err = beat.last && len_err;
      if (is_hdr) begin
        hdr_data[i] = rand_bytes();
        beat.data = hdr_data[i];
        beat.line = LineW'(q.slot_line(slot) + i);
        beat.guard = GuardW'(q.guard_line(slot));
        beat.idx_hdr = 2'(i);
        beat.idx_data = '0;
        beat.wr = complete;
      end else begin
        beat.data = (k < q.lines) ? payload[k] : rand_bytes();
        beat.line = LineW'(q.slot_line(slot) + HdrLines + k);
        beat.guard = GuardW'(q.guard_line(slot) + k);
        beat.idx_hdr = '0;
        beat.idx_data = LinesW'(k);
        beat.wr = (k < q.lines);
      end

      if (complete && beat.wr) begin
        fwd_exp_t e;
        e.data = is_hdr ? hdr_data[i] : q.result(slot, k);
        e.idx  = is_hdr ? i : HdrLines + k;
        e.last = beat.last;
        e.qid  = q.qid;
        e.slot = slot;
        fwd_exp_q.push_back(e);
        if (readout || (probe && beat.last)) img[int'(beat.line)] = e.data;
      end

      while (int'($urandom % 100) < pct) begin
        item.gap   = 1'b1;
        item.probe = 1'b0;
        drv_q.push_back(item);
      end
      item.gap   = 1'b0;
      item.beat  = beat;
      item.probe = probe && beat.last;
      drv_q.push_back(item);
    end

    begin
      done_exp_t d;
      d.qid = q.qid;
      d.len_err = len_err;
      done_exp_q.push_back(d);
    end

    if (complete) begin
      cmpl_exp_t c;
      c.qid  = q.qid;
      c.slot = slot;
      c.ok   = !len_err;
      cmpl_exp_q.push_back(c);
      readout_q.push_back(readout && !len_err);
      q.count[slot] = 0;
      q.hdr_beats[slot] = hdr_beats;
      for (int k = 0; k < q.lines; k++) q.written[slot][k] = (k < data_beats);
      q.state[slot] = (readout && !len_err) ? SlotCompleting : SlotFree;
      if (!readout) agg_count++;
    end else begin
      q.count[slot]++;
      q.state[slot] = SlotFilling;
    end

    // A length error latches the queue, and its replay clears the slot counts, so the next
    // contribution to every open slot is a first arrival again
    if (len_err) begin
      for (int s = 0; s < q.slots; s++) begin
        if (q.state[s] inside {SlotFree, SlotFilling}) begin
          q.count[s] = 0;
          q.state[s] = SlotFree;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // READ-BACK AGENT
  // ---------------------------------------------------------------------------
  function automatic void readback_push(int line, int qid, int slot, bit frees_slot);
    readback_req_t r;
    r.line = line;
    r.qid = qid;
    r.slot = slot;
    r.frees_slot = frees_slot;
    r.nocheck = 0;
    r.not_before = cycle;
    r.issued = cycle;
    readback_fifo.push_back(r);
    readback_out[line] = readback_out.exists(line) ? readback_out[line] + 1 : 1;
  endfunction

  function automatic void start_readout(queue_model q, int slot);
    int lines[$];
    for (int i = 0; i < q.hdr_beats[slot]; i++) lines.push_back(q.slot_line(slot) + i);
    for (int k = 0; k < q.lines; k++) begin
      if (q.written[slot][k]) lines.push_back(q.slot_line(slot) + HdrLines + k);
    end
    foreach (lines[i]) readback_push(lines[i], q.qid, slot, i == lines.size() - 1);
    q.state[slot] = SlotReading;
  endfunction

  function automatic bit filler_pick(output int line);
    int cand[$];
    foreach (qm[id]) begin
      queue_model q = qm[id];
      for (int s = 0; s < q.slots; s++) begin
        if (q.state[s] == SlotReading) begin
          for (int l = 0; l < HdrLines + q.lines; l++) begin
            if (img.exists(q.slot_line(s) + l)) cand.push_back(q.slot_line(s) + l);
          end
        end
      end
    end
    foreach (frozen[l]) cand.push_back(l);
    if (cand.size() == 0) return 0;
    line = cand[$urandom%cand.size()];
    return 1;
  endfunction

  function automatic void readback_step();
    // response
    if (readback_rsp_valid === 1'b1) begin
      readback_fly_t f;
      if (readback_fly.size() == 0) fail("read-back response without a request");
      f = readback_fly.pop_front();
      if (f.accepted + 2 != cycle - 1) fail("read-back response not two cycles after acceptance");
      if (!f.nocheck && readback_rsp !== f.expected) begin
        fail($sformatf("read-back of line %0d: got %h expected %h", f.line, readback_rsp, f.expected
             ));
      end
      readback_out[f.line]--;
      readback_done++;
      if (f.frees_slot) qm[f.qid].state[f.slot] = SlotReleasing;
    end else if (readback_fly.size() != 0 && readback_fly[0].accepted + 2 < cycle - 1) begin
      fail("read-back response missing");
    end

    // acceptance
    if (readback_cur_valid && readback_req_ready === 1'b1) begin
      readback_fly_t f;
      longint wait_cycles = cycle - 1 - readback_cur.issued;
      if (!readback_cur.nocheck && !img.exists(readback_cur.line)) begin
        fail($sformatf("read-back of undefined line %0d", readback_cur.line));
      end
      f.line = readback_cur.line;
      f.expected = readback_cur.nocheck ? '0 : img[readback_cur.line];
      f.nocheck = readback_cur.nocheck;
      f.accepted = cycle - 1;
      f.qid = readback_cur.qid;
      f.slot = readback_cur.slot;
      f.frees_slot = readback_cur.frees_slot;
      readback_fly.push_back(f);
      if (wait_cycles > readback_wait_max) readback_wait_max = wait_cycles;
      if (readback_cur_probe) void'(readback_probe_q.pop_front());
      else void'(readback_fifo.pop_front());
      readback_cur_valid = 1'b0;
    end
    if (readback_cur_valid && cycle - 1 - readback_cur.issued > ReadbackMaxWait)
      fail("read-back starved");

    // next request
    if (readback_fifo.size() == 0 && readback_filler && int'($urandom % 100) < readback_filler_pct) begin
      int line;
      if (filler_pick(line)) readback_push(line, -1, -1, 1'b0);
    end
    readback_cur_valid = 1'b0;
    readback_cur_probe = 1'b0;
    if (readback_probe_q.size() != 0 && readback_probe_q[0].not_before <= cycle) begin
      readback_cur = readback_probe_q[0];
      readback_cur_valid = 1'b1;
      readback_cur_probe = 1'b1;
    end else if (readback_fifo.size() != 0) begin
      readback_cur = readback_fifo[0];
      readback_cur_valid = 1'b1;
    end
    if (readback_cur_valid) readback_req_cycles++;
    readback_req_valid <= readback_cur_valid;
    readback_req_line  <= readback_cur_valid ? LineW'(readback_cur.line) : LineW'($urandom);
  endfunction

  // Frees read slots once no read-back of their lines is left
  function automatic void release_step();
    foreach (qm[id]) begin
      queue_model q = qm[id];
      for (int s = 0; s < q.slots; s++) begin
        if (q.state[s] == SlotReleasing && !q.hold[s]) begin
          bit busy = 0;
          for (int l = 0; l < HdrLines + q.lines; l++) begin
            int line = q.slot_line(s) + l;
            if (readback_out.exists(line) && readback_out[line] != 0) busy = 1;
          end
          if (!busy) begin
            drop_slot_lines(q, s);
            q.state[s] = SlotFree;
            agg_count++;
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  function automatic void monitor_step();
    if (fwd_valid === 1'b1) begin
      fwd_exp_t e;
      longint   entry;
      if (fwd_exp_q.size() == 0) fail("unexpected forwarded line");
      e = fwd_exp_q.pop_front();
      entry = fwd_entry_q.pop_front();
      if (fwd.data !== e.data || int'(fwd.idx) != e.idx || fwd.last !== e.last
          || int'(fwd.qid) != e.qid || int'(fwd.slot) != e.slot) begin
        $display("expected q%0d s%0d idx %0d last %0d data %h", e.qid, e.slot, e.idx, e.last,
                 e.data);
        fail($sformatf(
             "forwarded line q%0d s%0d idx %0d last %0d data %h",
             fwd.qid,
             fwd.slot,
             fwd.idx,
             fwd.last,
             fwd.data
             ));
      end
      if (cycle - 1 - entry != FwdLatency || cycle - 1 - entry > FwdLatencyLimit) begin
        fail($sformatf("forwarded line %0d cycles after its beat", cycle - 1 - entry));
      end
    end

    if (cmpl_valid === 1'b1) begin
      cmpl_exp_t e;
      bit        readout;
      if (cmpl_exp_q.size() == 0) fail("unexpected completion");
      e = cmpl_exp_q.pop_front();
      readout = readout_q.pop_front();
      if (int'(cmpl.qid) != e.qid || int'(cmpl.slot) != e.slot || cmpl.ok !== e.ok) begin
        fail($sformatf(
             "completion q%0d s%0d ok %0d, expected q%0d s%0d ok %0d",
             cmpl.qid,
             cmpl.slot,
             cmpl.ok,
             e.qid,
             e.slot,
             e.ok
             ));
      end
      if (readout) begin
        if (qm[e.qid].state[e.slot] != SlotCompleting) fail("completion of a slot not completing");
        start_readout(qm[e.qid], e.slot);
      end
    end

    if (done_valid === 1'b1) begin
      done_exp_t e;
      if (done_exp_q.size() == 0) fail("unexpected done event");
      e = done_exp_q.pop_front();
      if (int'(done.qid) != e.qid || done.len_err !== e.len_err) begin
        fail($sformatf(
             "done q%0d len_err %0d, expected q%0d len_err %0d",
             done.qid,
             done.len_err,
             e.qid,
             e.len_err
             ));
      end
    end
  endfunction

  // Internal events that the directed tests must reach
  function automatic void coverage_step();
    for (int b = 0; b < 2; b++) begin
      bit pool_pend = (b == 0) ? dut.g_bank[0].u_pool.pend_valid_q
          : dut.g_bank[1].u_pool.pend_valid_q;
      bit pool_hit = (b == 0)
          ? (dut.g_bank[0].u_pool.pend_addr_q == dut.g_bank[0].u_pool.rd_addr_q)
          : (dut.g_bank[1].u_pool.pend_addr_q == dut.g_bank[1].u_pool.rd_addr_q);
      bit guard_pend = (b == 0) ? dut.g_bank[0].u_guard.pend_valid_q
          : dut.g_bank[1].u_guard.pend_valid_q;
      bit guard_hit = (b == 0)
          ? (dut.g_bank[0].u_guard.pend_addr_q == dut.g_bank[0].u_guard.rd_addr_q)
          : (dut.g_bank[1].u_guard.pend_addr_q == dut.g_bank[1].u_guard.rd_addr_q);
      bit s2_pool = dut.s2_valid_q && !dut.s2_q.hdr && dut.s2_q.wr && !dut.s2_q.first
          && (dut.s2_q.line[0] == b[0]);
      bit s2_guard = s2_pool && dut.s2_q.sat && dut.s2_q.op == OpSum
          && (dut.s2_q.typ inside {TypeS32, TypeS16}) && (dut.s2_q.guard[0] == b[0]);
      if (s2_pool && pool_pend && pool_hit) cov_pool_fwd++;
      if (s2_guard && guard_pend && guard_hit) cov_guard_fwd++;
    end
    if (dut.g_bank[0].u_pool.pend_load || dut.g_bank[1].u_pool.pend_load) cov_deferred++;
    if (dut.readback1_valid_q && dut.s4_pool_wr && dut.s4_q.line == dut.readback1_line_q)
      cov_readback_stage_fwd++;
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  function automatic void drive_step();
    drive_t item;
    if (drv_q.size() == 0 || drv_q[0].gap) begin
      if (drv_q.size() != 0) void'(drv_q.pop_front());
      acc_valid <= 1'b0;
      acc <= rand_beat();
      return;
    end
    item = drv_q.pop_front();
    acc_valid <= 1'b1;
    acc <= item.beat;
    beats_in++;
    if (item.beat.complete && item.beat.wr) fwd_entry_q.push_back(cycle);
    if (item.probe) begin
      readback_req_t r;
      r.line = int'(item.beat.line);
      r.qid = -1;
      r.slot = -1;
      r.frees_slot = 0;
      r.nocheck = 0;
      r.not_before = cycle + 3;  // the beat is then in the operate stage
      r.issued = cycle + 3;
      readback_probe_q.push_back(r);
      readback_out[r.line] = readback_out.exists(r.line) ? readback_out[r.line] + 1 : 1;
    end
  endfunction

  // On-demand contribution for the stream and random tests
  function automatic bit pick_slot(output queue_model q, output int slot);
    queue_model cand_q[$];
    int         cand_s[$];
    foreach (qm[id]) begin
      for (int s = 0; s < qm[id].slots; s++) begin
        if (qm[id].state[s] inside {SlotFree, SlotFilling}) begin
          cand_q.push_back(qm[id]);
          cand_s.push_back(s);
        end
      end
    end
    if (cand_q.size() == 0) return 0;
    begin
      int i = $urandom % cand_q.size();
      q = cand_q[i];
      slot = cand_s[i];
    end
    return 1;
  endfunction

  task automatic gen_step();
    queue_model q;
    int         slot;
    line_t      payload     [];
    int         extra = 0;
    int         missing = 0;
    bit         bad = 0;
    if (!gen_enabled || gen_left == 0 || drv_q.size() > 1) return;
    if (!pick_slot(q, slot)) begin
      if (gen_started) starved++;
      return;
    end
    gen_started = 1;
    payload = new[q.lines];
    foreach (payload[k]) payload[k] = rand_payload(q.typ);
    if (int'($urandom % 100) < gen_err_pct) begin
      case ($urandom % 3)
        0: extra = urange(1, 3);
        1: missing = urange(1, q.lines);
        default: bad = 1;
      endcase
    end
    // A beat in the first cycle after reset
    send(q, slot, payload, urange(2, 3), extra, missing, bad,
         int'($urandom % 100) < gen_readout_pct, (cycle == reset_at + reset_len) ? 0 : -1);
    gen_left--;
  endtask

  // Reset in the middle of traffic: everything in flight is lost, the pool keeps no meaning and
  // every slot starts again from a first arrival
  function automatic void reset_step();
    if (cycle == reset_at) begin
      rst_n <= 1'b0;
      drv_q.delete();
      fwd_exp_q.delete();
      fwd_entry_q.delete();
      cmpl_exp_q.delete();
      readout_q.delete();
      done_exp_q.delete();
      readback_fifo.delete();
      readback_probe_q.delete();
      readback_fly.delete();
      readback_out.delete();
      img.delete();
      frozen.delete();
      readback_cur_valid = 0;
      foreach (qm[id]) begin
        for (int s = 0; s < qm[id].slots; s++) begin
          qm[id].state[s] = SlotFree;
          qm[id].count[s] = 0;
          qm[id].hold[s]  = 0;
        end
      end
    end else begin
      if (fwd_valid !== 1'b0 || cmpl_valid !== 1'b0 || done_valid !== 1'b0
          || readback_rsp_valid !== 1'b0 || readback_req_ready !== 1'b0) begin
        fail("an output is active or a read-back is taken during reset");
      end
      reset_checked++;
    end

    // Beats and read-backs keep coming while the engine is in reset
    acc_valid <= 1'b1;
    acc <= rand_beat();
    readback_req_valid <= 1'b1;
    readback_req_line <= LineW'($urandom % PoolLines);

    // The first cycle after reset carries a beat and a read-back
    if (cycle == reset_at + reset_len - 1) begin
      readback_req_t r;
      r.line = $urandom % PoolLines;
      r.qid = -1;
      r.slot = -1;
      r.frees_slot = 0;
      r.nocheck = 1;
      r.not_before = cycle + 1;
      r.issued = cycle + 1;
      readback_fifo.push_back(r);
      readback_out[r.line] = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // MAIN LOOP
  // ---------------------------------------------------------------------------
  initial begin
    acc_valid = 1'b0;
    readback_req_valid = 1'b0;
    readback_req_line = '0;
    acc = '0;
    rst_n = 1'b0;
    cycle = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle >= reset_at && cycle < reset_at + reset_len) begin
        reset_step();
        continue;
      end
      if (cycle == reset_at + reset_len) rst_n <= 1'b1;
      monitor_step();
      readback_step();
      release_step();
      coverage_step();
      gen_step();
      drive_step();
      if (cycle > max_cycles) begin
        $display("drive %0d fwd %0d cmpl %0d done %0d readback %0d/%0d/%0d gen %0d", drv_q.size(),
                 fwd_exp_q.size(), cmpl_exp_q.size(), done_exp_q.size(), readback_fifo.size(),
                 readback_probe_q.size(), readback_fly.size(), gen_left);
        foreach (qm[id]) begin
          for (int s = 0; s < qm[id].slots; s++) begin
            if (qm[id].state[s] != SlotFree) begin
              $display("queue %0d slot %0d: %s count %0d", id, s, qm[id].state[s].name(),
                       qm[id].count[s]);
            end
          end
        end
        fail("watchdog: test did not finish");
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Waits until every beat is out and every expected event and read-back is seen
  task automatic drain();
    int quiet = 0;
    while (quiet < 20) begin
      bit busy = 0;
      @(posedge clk);
      if (drv_q.size() != 0 || fwd_exp_q.size() != 0 || cmpl_exp_q.size() != 0
          || done_exp_q.size() != 0 || readback_fifo.size() != 0 || readback_probe_q.size() != 0
          || readback_fly.size() != 0 || readback_cur_valid || (gen_enabled && gen_left != 0))
        busy = 1;
      foreach (qm[id]) begin
        for (int s = 0; s < qm[id].slots; s++) begin
          if (qm[id].state[s] inside {SlotCompleting, SlotReading, SlotReleasing}) busy = 1;
        end
      end
      quiet = busy ? 0 : quiet + 1;
    end
  endtask

  task automatic wait_slot_free(queue_model q, int slot);
    while (!(q.state[slot] inside {SlotFree, SlotFilling})) @(posedge clk);
  endtask

  task automatic wait_beats_out();
    while (drv_q.size() != 0) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  typedef struct {
    pna_op_e   op;
    pna_type_e typ;
    bit        sat;
  } combo_t;

  function automatic void all_combos(ref combo_t list[$]);
    pna_op_e   ops  [6] = '{OpSum, OpMin, OpMax, OpAnd, OpOr, OpXor};
    pna_type_e types[4] = '{TypeS32, TypeU32, TypeS16, TypeU16};
    foreach (ops[o]) begin
      foreach (types[t]) begin
        combo_t c;
        c.op  = ops[o];
        c.typ = types[t];
        c.sat = 0;
        list.push_back(c);
        if (ops[o] == OpSum) begin
          c.sat = 1;
          list.push_back(c);
        end
      end
    end
  endfunction

  // Lines of one producer in the order tests: every lane at the maximum, every lane at the
  // minimum, extremes that cross the range in the middle of the sum, and random values
  function automatic line_t order_line(pna_type_e typ, int producer, int k);
    line_t data = '0;
    case (k)
      0: data = fill_line(typ, lane_max(typ));
      1: data = fill_line(typ, lane_min(typ));
      2: begin
        for (int i = 0; i < lane_count(typ); i++) begin
          longint value;
          case (i % 4)
            0: value = (producer % 2 == 0) ? lane_max(typ) : lane_min(typ);
            1: value = (producer < 32) ? lane_max(typ) : lane_min(typ);
            2: value = (producer % 3 == 0) ? lane_max(typ) : lane_min(typ) + producer;
            default: value = (producer < 40) ? lane_max(typ) - producer : lane_min(typ);
          endcase
          data = lane_put(data, i, typ, value);
        end
      end
      default: begin
        longint span = lane_max(typ) - lane_min(typ) + 1;
        for (int i = 0; i < lane_count(typ); i++) begin
          data = lane_put(data, i, typ, lane_min(typ) + longint'({$urandom, $urandom} % span));
        end
      end
    endcase
    return data;
  endfunction

  // Every op and type at fan-in 64; each slot takes the same 64 contributions in its own order
  task automatic test_order();
    localparam int Fanin = 64;
    localparam int Perms = 3;
    localparam int Lines = 4;
    combo_t     combos         [$];
    queue_model q              [$];
    line_t      payload        [int];  // (combination, producer, line)
    int         perm           [int];  // (combination, slot, position)
    int         next           [int];  // (combination, slot)
    int         line_base = 0;
    int         guard_base = 0;
    int         remaining;

    all_combos(combos);
    foreach (combos[c]) begin
      queue_model qq = add_queue(
          c, Fanin, Perms, Lines, combos[c].op, combos[c].typ, combos[c].sat, line_base, guard_base
      );
      q.push_back(qq);
      line_base += qq.span();
      if (signed_sat(qq)) guard_base += Perms * Lines;
      for (int p = 0; p < Fanin; p++) begin
        for (int k = 0; k < Lines; k++)
        payload[(c*Fanin+p)*Lines+k] = order_line(combos[c].typ, p, k);
      end
      for (int s = 0; s < Perms; s++) begin
        int base = (c * Perms + s) * Fanin;
        for (int p = 0; p < Fanin; p++) perm[base+p] = p;
        for (int p = Fanin - 1; p > 0; p--) begin
          int j = $urandom % (p + 1);
          int t = perm[base+p];
          perm[base+p] = perm[base+j];
          perm[base+j] = t;
        end
        next[c*Perms+s] = 0;
      end
    end

    // Contributions of every slot of every queue, interleaved at random
    remaining = combos.size() * Perms * Fanin;
    while (remaining > 0) begin
      int    c = $urandom % combos.size();
      int    s = $urandom % Perms;
      int    n = next[c*Perms+s];
      line_t data[];
      if (n == Fanin) continue;
      data = new[Lines];
      for (int k = 0; k < Lines; k++) begin
        data[k] = payload[(c*Fanin+perm[(c*Perms+s)*Fanin+n])*Lines+k];
      end
      send(q[c], s, data, urange(2, 3));
      next[c*Perms+s] = n + 1;
      remaining--;
      while (drv_q.size() > 64) @(posedge clk);
    end
    drain();
    if (agg_count != combos.size() * Perms) fail("not every slot completed");
    $display("order: %0d combinations, %0d aggregates, %0d read-backs", combos.size(), agg_count,
             readback_done);
  endtask

  // Back-to-back contributions into one line, fan-in 1 refills and read-back forwarding
  task automatic test_same_line();
    combo_t combos         [$];
    int     line_base = 0;
    int     guard_base = 0;
    all_combos(combos);

    // Two header beats and no gap put the same line three, four or five cycles apart
    foreach (combos[c]) begin
      for (int lines = 1; lines <= 3; lines++) begin
        queue_model q = add_queue(
            3 * c + lines - 1,
            8,
            2,
            lines,
            combos[c].op,
            combos[c].typ,
            combos[c].sat,
            line_base,
            guard_base
        );
        line_base += q.span();
        if (signed_sat(q)) guard_base += 2 * lines;
        for (int round = 0; round < 2; round++) begin
          for (int s = 0; s < 2; s++) begin
            wait_slot_free(q, s);
            for (int n = 0; n < q.fanin; n++) begin
              line_t data[] = new[lines];
              foreach (data[k]) data[k] = rand_payload(q.typ);
              send(q, s, data, 2, 0, 0, 0, 1, 0);
            end
          end
        end
      end
    end
    drain();

    // Fan-in 1 and 2 with the slot refilled at once: a first arrival writes the line that the
    // previous contribution wrote three cycles earlier, and the next one reads it back
    line_base  = 0;
    guard_base = 0;
    qm.delete();
    foreach (combos[c]) begin
      queue_model q = add_queue(
          100 + c,
          1 + c % 2,
          2,
          1,
          combos[c].op,
          combos[c].typ,
          combos[c].sat,
          line_base,
          guard_base
      );
      line_base += q.span();
      if (signed_sat(q)) guard_base += 2;
      for (int n = 0; n < 24; n++) begin
        line_t data[] = new[1];
        data[0] = rand_payload(q.typ);
        send(q, (q.fanin == 1 && n == 23) ? 1 : 0, data, 2, 0, 0, 0, n >= 22, 0);
      end
    end
    drain();

    // Read-back of a line while its completing beat is in the operate stage
    qm.delete();
    begin
      queue_model q = add_queue(7, 2, 2, 2, OpSum, TypeS32, 1'b1, 0, 0);
      for (int n = 0; n < 8; n++) begin
        line_t data[] = new[2];
        foreach (data[k]) data[k] = rand_payload(q.typ);
        send(q, 0, data, 3, 0, 0, 0, 0, 0, n % 2 == 1);
        wait_beats_out();
        wait_cycles(8);
      end
    end
    drain();
    if (cov_pool_fwd == 0) fail("no pool read was forwarded from a deferred write");
    if (cov_guard_fwd == 0) fail("no guard read was forwarded from a deferred write");
    if (cov_readback_stage_fwd == 0) fail("no read-back was forwarded from the write stage");
    $display("same_line: pool forwards %0d, guard forwards %0d, read-back forwards %0d",
             cov_pool_fwd, cov_guard_fwd, cov_readback_stage_fwd);
  endtask

  // Full-rate payload stream of interleaved queues with a read-back requested every cycle
  task automatic test_stream();
    pna_type_e types[4] = '{TypeS32, TypeU32, TypeS16, TypeU16};
    int line_base = 0;
    int guard_base = 0;
    for (int i = 0; i < 16; i++) begin
      pna_op_e    op = (i < 8) ? OpSum : pna_op_e'(urange(0, 5));
      pna_type_e  typ = types[i%4];
      bit         sat = (op == OpSum) && (i % 8 < 4);
      queue_model q = add_queue(i, 8, 4, 8, op, typ, sat, line_base, guard_base);
      line_base += q.span();
      if (signed_sat(q)) guard_base += 4 * 8;
    end
    // A held queue gives the filler reads lines that are always readable
    begin
      queue_model z = add_queue(16, 2, 2, 8, OpXor, TypeU32, 1'b0, line_base, 0);
      for (int s = 0; s < 2; s++) begin
        z.hold[s] = 1;
        for (int n = 0; n < 2; n++) begin
          line_t data[] = new[8];
          foreach (data[k]) data[k] = rand_payload(z.typ);
          send(z, s, data, 3);
        end
      end
      while (z.state[0] != SlotReleasing || z.state[1] != SlotReleasing) @(posedge clk);
      foreach (img[l]) frozen[l] = 1;
      agg_count = 0;
    end
    gap_pct = 0;
    readback_filler = 1;
    readback_filler_pct = 100;
    gen_readout_pct = 100;
    gen_err_pct = 0;
    gen_left = 2400;
    gen_enabled = 1;
    begin
      longint start = cycle;
      longint beats0 = beats_in;
      longint requests0;
      while (agg_count == 0) @(posedge clk);
      requests0 = readback_req_cycles;
      begin
        longint window = cycle;
        while (gen_left != 0) @(posedge clk);
        wait_beats_out();
        window = cycle - window;
        if (readback_req_cycles - requests0 < window - 2) begin
          fail($sformatf(
               "read-back requested in %0d of %0d cycles", readback_req_cycles - requests0, window
               ));
        end
        $display("stream: read-back requested in %0d of %0d cycles after the first aggregate",
                 readback_req_cycles - requests0, window);
      end
      if (starved != 0) fail($sformatf("payload stream ran dry for %0d cycles", starved));
      if (beats_in - beats0 < cycle - start - 4) fail("payload stream was not at full rate");
      $display("stream: %0d beats in %0d cycles", beats_in - beats0, cycle - start);
    end
    frozen.delete();
    qm[16].hold = '{0, 0};
    drain();
    if (cov_deferred == 0) fail("no write was deferred");
    $display("stream: %0d aggregates, %0d read-backs, longest read-back wait %0d cycles",
             agg_count, readback_done, readback_wait_max);
  endtask

  // A contribution longer than stated into the last slot of a queue leaves the next queue alone
  task automatic test_overlong();
    queue_model a = add_queue(1, 3, 2, 2, OpSum, TypeS32, 1'b1, 100, 0);
    queue_model b = add_queue(
        2, 2, 2, 4, OpSum, TypeS16, 1'b1, a.line_base + a.span(), a.guard_base + a.slots * a.lines
    );
    line_t data[];
    line_t saved[int];

    // Neighbour: slot 0 complete and held, slot 1 half filled
    b.hold[0] = 1;
    for (int n = 0; n < 2; n++) begin
      data = new[4];
      foreach (data[k]) data[k] = rand_payload(b.typ);
      send(b, 0, data, 3);
    end
    data = new[4];
    foreach (data[k]) data[k] = rand_payload(b.typ);
    send(b, 1, data, 2);
    while (b.state[0] != SlotReleasing) @(posedge clk);
    foreach (img[l]) begin
      if (l >= b.slot_line(0) && l < b.slot_line(1)) begin
        saved[l]  = img[l];
        frozen[l] = 1;
      end
    end
    if (saved.size() != HdrLines + b.lines) fail("neighbour slot is not fully written");
    readback_filler = 1;
    readback_filler_pct = 50;

    // Over-long contributions into the queue's last slot run 8 beats into the neighbour: a
    // completing one, then a first arrival after the replay
    for (int n = 0; n < 4; n++) begin
      data = new[2];
      foreach (data[k]) data[k] = rand_payload(a.typ);
      send(a, 1, data, urange(2, 3), (n >= 2) ? 8 : 0);
    end
    // A short completing contribution
    for (int n = 0; n < 3; n++) begin
      data = new[2];
      foreach (data[k]) data[k] = rand_payload(a.typ);
      send(a, 0, data, 2, 0, (n == 2) ? 1 : 0);
    end
    wait_beats_out();
    wait_cycles(20);

    // Neighbour lines read back unchanged, then its half-filled slot completes correctly
    readback_filler = 0;
    foreach (saved[l]) begin
      if (img[l] !== saved[l]) fail("neighbour expectation changed");
      readback_push(l, -1, -1, 0);
    end
    data = new[4];
    foreach (data[k]) data[k] = rand_payload(b.typ);
    send(b, 1, data, 3);
    frozen.delete();
    b.hold[0] = 0;
    drain();
    $display("overlong: neighbour lines unchanged, %0d read-backs", readback_done);
  endtask

  function automatic void random_queues();
    pna_op_e ops[6] = '{OpSum, OpMin, OpMax, OpAnd, OpOr, OpXor};
    pna_type_e types[4] = '{TypeS32, TypeU32, TypeS16, TypeU16};
    int fanins[8] = '{1, 2, 3, 8, 16, 64, 5, 2};
    int line_options[8] = '{1, 2, 3, 4, 8, 8, 16, 32};
    int line_base = 0;
    int guard_base = 0;
    for (int i = 0; i < 12; i++) begin
      pna_op_e    op = ops[$urandom%6];
      pna_type_e  typ = types[$urandom%4];
      bit         sat = (op == OpSum) && ($urandom % 2 == 1);
      int         lines = line_options[$urandom%8];
      int         slots = urange(2, 4);
      queue_model q;
      if (sat && lane_signed(typ) && guard_base + slots * lines > GuardLines) sat = 0;
      if (line_base + slots * (HdrLines + lines) > PoolLines) lines = 1;
      if (line_base + slots * (HdrLines + lines) > PoolLines) break;
      q = add_queue(i, fanins[$urandom%8], slots, lines, op, typ, sat, line_base, guard_base);
      if (verbose) begin
        $display("queue %0d: fanin %0d slots %0d lines %0d %s lines %0d guard %0d", i, q.fanin,
                 q.slots, q.lines, combo_name(op, typ, sat), line_base, guard_base);
      end
      line_base += q.span() + urange(0, 3);
      if (signed_sat(q)) guard_base += slots * lines;
    end
  endfunction

  // Random queues, gaps, length errors, refills and read-backs
  task automatic test_random();
    random_queues();
    readback_filler = 1;
    readback_filler_pct = 30;
    gen_readout_pct = 70;
    gen_err_pct = 4;
    gen_left = 3000;
    gen_enabled = 1;
    drain();
    $display("random: %0d queues, %0d beats, %0d aggregates, %0d read-backs, %0d deferred writes",
             qm.size(), beats_in, agg_count, readback_done, cov_deferred);
  endtask

  // Reset asserted in the middle of random traffic, with a beat and a read-back in the first
  // cycle after it ends
  task automatic test_reset();
    random_queues();
    readback_filler = 1;
    readback_filler_pct = 50;
    gen_readout_pct = 70;
    gen_err_pct = 2;
    gen_left = 3000;
    gen_enabled = 1;
    while (gen_left > 1500) @(posedge clk);
    reset_len = 5;
    reset_at  = cycle + 2 + $urandom % 7;
    while (cycle < reset_at + reset_len) @(posedge clk);
    drain();
    if (reset_checked != reset_len - 1) fail("reset window was not checked");
    $display("reset: %0d beats, %0d aggregates, %0d read-backs", beats_in, agg_count,
             readback_done);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 300000;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    void'($urandom(seed));
    readback_filler = 0;
    readback_filler_pct = 0;
    gen_enabled = 0;
    reset_at = -100;
    reset_len = 0;
    wait (rst_n === 1'b1);
    wait_cycles(2);
    case (test_name)
      "order": test_order();
      "same_line": test_same_line();
      "stream": test_stream();
      "overlong": test_overlong();
      "random": test_random();
      "reset": test_reset();
      default: fail("unknown test");
    endcase
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
