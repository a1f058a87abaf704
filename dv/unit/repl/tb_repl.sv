// Unit testbench of the replica buffer: copies, ring space, versioned groups and table ports.
module tb_repl;

  import pna_pkg::*;
  import tb_repl_pkg::*;

  localparam int MaxCyclesDefault = 200000;

  // Child table regions used by the tests
  localparam int RegionLines = 128;  // groups 0 to 7, two halves of 64 each
  localparam int LocalBase = 1024;  // local groups 8 to 11, 64 entries each
  localparam int StableBase = 1280;  // return SIDs read by the credit port
  localparam int StableLines = 64;
  localparam int SpareBase = 1600;  // written under traffic by the child_rd test
  localparam int NumRplGroups = 8;
  localparam int FirstLocalGid = 8;
  localparam int NumLocalGids = 4;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic init_busy;
  logic rpl_valid;
  logic rpl_ready;
  pna_rpl_beat_t rpl;
  logic [ReplLineW:0] local_aggregate_space;
  logic resv_valid;
  logic [5:0] resv_lines;
  logic cancel_valid;
  logic [5:0] cancel_lines;
  logic local_aggregate_valid;
  logic local_aggregate_ready;
  pna_local_aggregate_beat_t local_aggregate;
  logic local_aggregate_take_valid;
  logic local_aggregate_take_ver;
  logic out_valid;
  logic out_ready;
  pna_beat_t out;
  logic out_retire;
  logic out_ver;
  logic child_wr_valid;
  logic child_wr_ready;
  pna_child_wr_t child_wr;
  logic grp_wr_valid;
  pna_grp_wr_t grp_wr;
  logic live_ver;
  logic commit;
  logic grp_rd_valid;
  logic [GidW-1:0] grp_rd_gid;
  logic grp_rd_ver;
  pna_grp_t grp_rd;
  logic child_rd_valid;
  logic child_rd_ready;
  logic [ChildW-1:0] child_rd_idx;
  logic child_rd_rsp_valid;
  logic [SidW-1:0] child_rd_rsp;
  logic retire_valid;
  logic retire_ver;
  logic stat_valid;
  pna_stat_ev_t stat;

  pna_repl dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .init_busy_o         (init_busy),
      .rpl_valid_i         (rpl_valid),
      .rpl_ready_o         (rpl_ready),
      .rpl_i               (rpl),
      .local_aggregate_space_o        (local_aggregate_space),
      .local_aggregate_resv_valid_i   (resv_valid),
      .local_aggregate_resv_lines_i   (resv_lines),
      .local_aggregate_cancel_valid_i (cancel_valid),
      .local_aggregate_cancel_lines_i (cancel_lines),
      .local_aggregate_valid_i        (local_aggregate_valid),
      .local_aggregate_ready_o        (local_aggregate_ready),
      .local_aggregate_i              (local_aggregate),
      .local_aggregate_take_valid_o   (local_aggregate_take_valid),
      .local_aggregate_take_ver_o     (local_aggregate_take_ver),
      .out_valid_o         (out_valid),
      .out_ready_i         (out_ready),
      .out_o               (out),
      .out_retire_o        (out_retire),
      .out_ver_o           (out_ver),
      .child_wr_valid_i    (child_wr_valid),
      .child_wr_ready_o    (child_wr_ready),
      .child_wr_i          (child_wr),
      .grp_wr_valid_i      (grp_wr_valid),
      .grp_wr_i            (grp_wr),
      .live_ver_i          (live_ver),
      .commit_i            (commit),
      .grp_rd_valid_i      (grp_rd_valid),
      .grp_rd_gid_i        (grp_rd_gid),
      .grp_rd_ver_i        (grp_rd_ver),
      .grp_rd_o            (grp_rd),
      .child_rd_valid_i    (child_rd_valid),
      .child_rd_ready_o    (child_rd_ready),
      .child_rd_idx_i      (child_rd_idx),
      .child_rd_rsp_valid_o(child_rd_rsp_valid),
      .child_rd_rsp_o      (child_rd_rsp),
      .retire_valid_o      (retire_valid),
      .retire_ver_o        (retire_ver),
      .stat_valid_o        (stat_valid),
      .stat_o              (stat)
  );

  // ---------------------------------------------------------------------------
  // CLOCK, CYCLE COUNT AND FAILURE
  // ---------------------------------------------------------------------------
  // Inputs are driven at the falling edge; checks and the model run at the rising edge.
  string test_name;
  int cyc;
  int max_cycles;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  function automatic void fail(string msg);
    $display("FAIL %s: cycle %0d: %s", test_name, cyc, msg);
    $fatal(1, "FAIL %s", test_name);
  endfunction

  always @(posedge clk) begin
    if (cyc > max_cycles) begin
      $display("inflight %0d %0d, rpl_q %0d, local_aggregate_q %0d, local_aggregate_busy %0d, exp_rpl %0d, exp_local_aggregate %0d",
               inflight[0], inflight[1], rpl_q.size(), local_aggregate_q.size(), local_aggregate_busy, exp_rpl.size(),
               exp_local_aggregate.size());
      fail("watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // KNOBS
  // ---------------------------------------------------------------------------
  int out_ready_pct = 100;
  int rpl_gap_pct = 0;
  int local_aggregate_gap_pct = 0;
  int child_rd_pct = 0;
  int child_rd_lo = StableBase;
  int child_rd_hi = StableBase + StableLines - 1;
  bit ctx_random = 1'b1;
  int ctx_rd_pct = 50;  // chance of a decision read in a cycle that may take one
  bit check_idle = 1'b0;  // copy stream must not idle while a written frame waits
  bit check_space = 1'b0;  // reported space never exceeds the lines not held

  // ---------------------------------------------------------------------------
  // SCOREBOARD STATE
  // ---------------------------------------------------------------------------
  repl_model m;
  repl_frame rpl_q[$];  // waiting to be sent
  repl_frame exp_rpl[$];  // taken in, copies outstanding
  repl_frame exp_local_aggregate[$];
  repl_frame rpl_cur;  // frame whose beats are on the port
  repl_frame local_aggregate_cur;
  bit rpl_first_tb;
  bit local_aggregate_first_tb;
  int rpl_started[2];
  int local_aggregate_taken[2];  // local aggregates counted in flight per version
  int local_aggregate_take_at_commit;  // taken in the cycle of a commit pulse
  int local_aggregate_wait_from;  // cycle the first beat of the waiting aggregate was offered
  int local_aggregate_wait_max;
  int local_aggregate_wait_starts;  // Replicate frames started while the aggregate waits
  int local_aggregate_wait_starts_max;
  int local_aggregate_waits;
  bit streaming;  // background traffic runs until the directed part of a test ends
  int ctx_reads;
  int writes_at_read;  // group writes in the cycle of a decision read
  int ctx_reads_near_local_aggregate;  // decision reads within a cycle of a local aggregate start
  int last_take_cyc;
  int last_ctx_cyc;
  int rpl_in_done[2];
  int retired[2];
  int buffer_retired[2];  // retired on retire_valid_o rather than with a replica
  int inflight[2];  // frames counted in flight with this tag and not yet retired
  int no_copies[2];  // frames taken in whose group is empty
  int discarded[2];
  int stat_repl;
  int discards;
  int copies_out;
  int frames_out;
  int local_aggregate_frames_in;
  int zero_copy_frames;
  int used_lines;  // lines of frames taken in whose copies have not all left
  int resv_out;  // lines reserved and not yet used or cancelled
  int lines_written;
  int idle_violations;
  int crd_grants;
  int crd_requests;
  int frame_serial;

  typedef struct {
    logic [SidW-1:0] sid;
    int due;
  } crd_exp_t;
  crd_exp_t crd_q[$];

  // ---------------------------------------------------------------------------
  // TABLE VERSION (pna_tblmgr model)
  // ---------------------------------------------------------------------------
  // live_ver follows the model: a commit pulse in one cycle switches it in the next.
  always @(negedge clk) live_ver = m.tag();

  // ---------------------------------------------------------------------------
  // OUTPUT READY (pna_emit model)
  // ---------------------------------------------------------------------------
  always @(negedge clk) out_ready = ($urandom_range(99) < out_ready_pct);

  // ---------------------------------------------------------------------------
  // GROUP READS (pna_ctx model)
  // ---------------------------------------------------------------------------
  bit lk_req;
  bit lk_issued;
  int lk_gid;
  bit lk_ver;

  // Reads are at least two cycles apart; the address changes in the cycles between, where it must
  // be ignored.
  always @(negedge clk) begin
    int gid;
    bit may_read;
    may_read = rst_n && !init_busy && !grp_rd_valid;
    gid = ($urandom_range(3) == 0) ? $urandom_range(NumGroups - 1) : $urandom_range(15);
    grp_rd_valid = 1'b0;
    grp_rd_gid = GidW'(gid);
    grp_rd_ver = m.tag();
    if ($urandom_range(3) == 0 && m.old_read_ok(gid)) grp_rd_ver = !m.tag();
    if (may_read && lk_req && !lk_issued) begin
      grp_rd_valid = 1'b1;
      grp_rd_gid = GidW'(lk_gid);
      grp_rd_ver = lk_ver;
      lk_issued = 1'b1;
    end else if (may_read && ctx_random && $urandom_range(99) < ctx_rd_pct) begin
      grp_rd_valid = 1'b1;
    end
  end

  task automatic ctx_lookup(input int gid, input bit ver, output pna_grp_t g);
    lk_gid = gid;
    lk_ver = ver;
    lk_issued = 1'b0;
    lk_req = 1'b1;
    wait (lk_issued);
    @(posedge clk);
    @(posedge clk);
    g = grp_rd;
    lk_req = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // RETURN SID READS (pna_credit model)
  // ---------------------------------------------------------------------------
  bit crd_fire;

  always @(negedge clk) begin
    if (!rst_n) begin
      child_rd_valid = 1'b0;
    end else if (!(child_rd_valid && !crd_fire)) begin
      child_rd_valid = ($urandom_range(99) < child_rd_pct);
      child_rd_idx   = ChildW'($urandom_range(child_rd_hi, child_rd_lo));
      if (child_rd_valid) crd_requests++;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS AND MODEL UPDATE
  // ---------------------------------------------------------------------------
  bit grp_chk_valid;
  pna_grp_t grp_chk_exp;
  bytes_t out_bytes;
  bit out_in_frame;

  function automatic string grp_str(pna_grp_t g);
    return $sformatf("{base %0d, count %0d}", g.base, g.count);
  endfunction

  function automatic bit same(bytes_t a, bytes_t b);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string diff(bytes_t got, bytes_t want);
    if (got.size() != want.size())
      return $sformatf("length %0d, expected %0d", got.size(), want.size());
    foreach (got[i])
    if (got[i] != want[i]) return $sformatf("byte %0d is %02x, expected %02x", i, got[i], want[i]);
    return "equal";
  endfunction

  // Copies are computed from the child table when they are compared; the tests never rewrite a child
  // entry that a frame in the buffer still uses. A frame's last copy ends it.
  function automatic bit take_copy(ref repl_frame q[$], input bytes_t got, output bit last_copy,
                                   output bit ver);
    repl_frame f;
    last_copy = 1'b0;
    ver = 1'b0;
    if (q.size() == 0) return 1'b0;
    f = q[0];
    if (!same(got, m.copy(f.data, f.grp, f.copies.size()))) return 1'b0;
    f.copies.push_back(got);
    if (f.copies.size() == int'(f.grp.count)) begin
      void'(q.pop_front());
      frames_out++;
      last_copy = 1'b1;
      ver = f.ver;
      used_lines -= lines_of(f.data.size());
    end
    return 1'b1;
  endfunction

  // A frame retires once the emitter has sent its last replica, so that beat carries the retire tag
  // and the frame's version to the emitter, and no other beat carries the tag.
  task automatic check_output();
    bit matched;
    bit last_copy;
    bit ver;
    if (out_in_frame && !out_valid) fail("replica interrupted before its last beat");
    if (out_valid && out_ready) begin
      if (!out.last && out.len_m1 != 6'd63) fail("short beat before the last");
      if (!out.last && out_retire !== 1'b0) fail("retire tag before the last beat of a replica");
      for (int i = 0; i <= int'(out.len_m1); i++) out_bytes.push_back(out.data[8*i+:8]);
      out_in_frame = !out.last;
      if (out.last) begin
        copies_out++;
        matched = take_copy(exp_rpl, out_bytes, last_copy, ver);
        if (!matched) matched = take_copy(exp_local_aggregate, out_bytes, last_copy, ver);
        if (!matched) begin
          if (exp_rpl.size() != 0)
            fail($sformatf(
                 "replica %0d does not match Replicate frame %0d copy %0d: %s",
                 copies_out,
                 exp_rpl[0].id,
                 exp_rpl[0].copies.size(),
                 diff(
                     out_bytes, m.copy(exp_rpl[0].data, exp_rpl[0].grp, exp_rpl[0].copies.size())
                 )
                 ));
          else if (exp_local_aggregate.size() != 0)
            fail($sformatf(
                 "replica %0d does not match local aggregate %0d copy %0d: %s",
                 copies_out,
                 exp_local_aggregate[0].id,
                 exp_local_aggregate[0].copies.size(),
                 diff(
                     out_bytes, m.copy(exp_local_aggregate[0].data, exp_local_aggregate[0].grp, exp_local_aggregate[0].copies.size())
                 )
                 ));
          else fail($sformatf("unexpected replica of %0d bytes", out_bytes.size()));
        end
        if (out_retire !== last_copy)
          fail($sformatf(
               "retire tag %0b at the end of a replica, expected %0b", out_retire, last_copy));
        if (last_copy) begin
          if (out_ver !== ver)
            fail($sformatf("last replica tagged version %0b, expected %0b", out_ver, ver));
          retired[ver]++;
          inflight[ver]--;
          if (inflight[ver] < 0)
            fail($sformatf("version %0d retired more frames than it counted in", ver));
        end
        out_bytes.delete();
      end
    end
  endtask

  task automatic check_inputs();
    // A local aggregate takes the live version with its first beat
    if (local_aggregate_take_valid !== (local_aggregate_valid && local_aggregate_ready && local_aggregate_first_tb))
      fail("take pulse differs from the first beat of a local aggregate");
    if (local_aggregate_take_valid && local_aggregate_take_ver !== m.tag())
      fail($sformatf("local aggregate took version %0d, live is %0d", local_aggregate_take_ver, m.tag()));
    if (local_aggregate_valid && local_aggregate_first_tb) begin
      if (local_aggregate_wait_from < 0) begin
        local_aggregate_wait_from   = cyc;
        local_aggregate_wait_starts = 0;
      end
      if (local_aggregate_ready) begin
        if (cyc - local_aggregate_wait_from > local_aggregate_wait_max) local_aggregate_wait_max = cyc - local_aggregate_wait_from;
        if (local_aggregate_wait_starts > local_aggregate_wait_starts_max) local_aggregate_wait_starts_max = local_aggregate_wait_starts;
        local_aggregate_waits++;
        local_aggregate_wait_from = -1;
      end else if (rpl_valid && rpl_ready && rpl_first_tb) begin
        local_aggregate_wait_starts++;
      end
    end
    if (rpl_valid && rpl_ready) begin
      if (rpl_first_tb) begin
        rpl_started[rpl_cur.ver]++;
        used_lines += lines_of(rpl_cur.stated);
        if (!rpl_cur.len_err && rpl_cur.grp.count != 0) exp_rpl.push_back(rpl_cur);
      end
      rpl_first_tb = rpl.beat.last;
      if (rpl.beat.last) begin
        rpl_in_done[rpl_cur.ver]++;
        rpl_cur.in_done_cyc = cyc;
        lines_written += rpl_cur.beats();
        if (rpl_cur.len_err) begin
          discards++;
          discarded[rpl_cur.ver]++;
          used_lines -= lines_of(rpl_cur.stated);
        end else if (rpl_cur.grp.count == 0) begin
          zero_copy_frames++;
          no_copies[rpl_cur.ver]++;
          used_lines -= lines_of(rpl_cur.stated);
        end
      end
    end
    if (local_aggregate_valid && local_aggregate_ready) begin
      if (local_aggregate_first_tb) begin
        local_aggregate_cur.ver = m.tag();
        local_aggregate_cur.grp = m.live[local_aggregate_cur.gid];
        local_aggregate_frames_in++;
        local_aggregate_taken[local_aggregate_cur.ver]++;
        inflight[local_aggregate_cur.ver]++;
        if (commit) local_aggregate_take_at_commit++;
        last_take_cyc = cyc;
        if (cyc - last_ctx_cyc <= 1) ctx_reads_near_local_aggregate++;
        if (local_aggregate_cur.grp.count != 0) exp_local_aggregate.push_back(local_aggregate_cur);
      end
      used_lines++;
      resv_out--;
      local_aggregate_first_tb = local_aggregate.beat.last;
      if (local_aggregate.beat.last) begin
        local_aggregate_cur.in_done_cyc = cyc;
        lines_written += local_aggregate_cur.beats();
        if (local_aggregate_cur.grp.count == 0) begin
          zero_copy_frames++;
          no_copies[local_aggregate_cur.ver]++;
          used_lines -= local_aggregate_cur.beats();
        end
      end
    end
  endtask

  // The copy stream must run whenever a frame has been written whole for a few cycles.
  task automatic check_idle_stream();
    if (!check_idle || !out_ready || out_valid || exp_rpl.size() == 0) return;
    if (exp_rpl[0].in_done_cyc >= 0 && cyc - exp_rpl[0].in_done_cyc > 4) idle_violations++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      grp_chk_valid = 1'b0;
      crd_fire = 1'b0;
      out_in_frame = 1'b0;
      out_bytes.delete();
      crd_q.delete();
      if (cyc > 2) begin
        if (rpl_ready || local_aggregate_ready || child_wr_ready || child_rd_ready)
          fail("a ready is high in reset");
        if (out_valid || retire_valid || stat_valid || child_rd_rsp_valid)
          fail("a valid is high in reset");
      end
    end else begin
      // Answer of the last decision read, held until the next one
      if (grp_chk_valid && grp_rd !== grp_chk_exp)
        fail($sformatf("group read: %s, expected %s", grp_str(grp_rd), grp_str(grp_chk_exp)));
      if (grp_rd_valid) begin
        grp_chk_valid = 1'b1;
        grp_chk_exp   = m.read(grp_rd_gid, grp_rd_ver);
        ctx_reads++;
        last_ctx_cyc = cyc;
        if (cyc - last_take_cyc == 1) ctx_reads_near_local_aggregate++;
      end

      // Return SID reads
      crd_fire = child_rd_valid && child_rd_ready;
      if (crd_fire) begin
        crd_q.push_back('{sid: m.child[child_rd_idx], due: cyc + 2});
        crd_grants++;
      end
      if (child_rd_rsp_valid) begin
        if (crd_q.size() == 0) fail("child read response without a request");
        if (crd_q[0].due != cyc)
          fail($sformatf("child read response at cycle %0d, due at %0d", cyc, crd_q[0].due));
        if (child_rd_rsp !== crd_q[0].sid) fail("child read response carries the wrong SID");
        void'(crd_q.pop_front());
      end
      if (crd_q.size() != 0 && crd_q[0].due < cyc) fail("child read response missing");

      if (check_space) check_space_bound();
      check_output();
      check_inputs();
      check_idle_stream();
      if (resv_valid) resv_out += int'(resv_lines);
      if (cancel_valid) resv_out -= int'(cancel_lines);

      // Retirement of frames without replicas, and statistics
      if (retire_valid) begin
        retired[retire_ver]++;
        buffer_retired[retire_ver]++;
        inflight[retire_ver]--;
        if (buffer_retired[retire_ver] > no_copies[retire_ver] + discarded[retire_ver])
          fail($sformatf(
               "version %0d retired more frames without replicas than were taken in", retire_ver));
        if (inflight[retire_ver] < 0)
          fail($sformatf("version %0d retired more frames than it counted in", retire_ver));
      end
      if (stat_valid) begin
        if (stat.id != CntReplFrames || stat.qid_valid) fail("unexpected statistics event");
        stat_repl++;
        if (stat_repl > rpl_started[0] + rpl_started[1]) fail("ReplFrames counted too often");
      end

      // Table writes take effect at this edge
      if (child_wr_valid && child_wr_ready) m.child[child_wr.idx] = child_wr.sid;
      if (grp_wr_valid) m.grp_write(grp_wr.gid, grp_wr.grp);
      if (grp_wr_valid && grp_rd_valid) writes_at_read++;
      if (commit) m.commit();
    end
  end

  // ---------------------------------------------------------------------------
  // REPLICATE FRAMES (pna_parse model)
  // ---------------------------------------------------------------------------
  int rpl_beat_idx;
  bit rpl_sender_skip;  // the beat on the port was driven by the reset sequence

  function automatic pna_beat_t beat_of(bytes_t data, int b);
    pna_beat_t beat;
    int len;
    len = data.size() - 64 * b;
    if (len > 64) len = 64;
    beat.data = '0;
    for (int i = 0; i < len; i++) beat.data[8*i+:8] = data[64*b+i];
    beat.len_m1 = 6'(len - 1);
    beat.last   = (64 * (b + 1) >= data.size());
    return beat;
  endfunction

  initial begin
    rpl_valid = 1'b0;
    rpl = '0;
    rpl_beat_idx = 0;
    rpl_sender_skip = 1'b0;
    forever begin
      @(negedge clk);
      if (rpl_sender_skip) begin
        rpl_sender_skip = 1'b0;
      end else if (!rst_n || rpl_q.size() == 0 || ($urandom_range(99) < rpl_gap_pct)) begin
        rpl_valid = 1'b0;
        if (!rst_n) rpl_beat_idx = 0;
      end else begin
        repl_frame f;
        f = rpl_q[0];
        if (rpl_beat_idx == 0) rpl_cur = f;
        rpl_valid = 1'b1;
        rpl.beat = beat_of(f.data, rpl_beat_idx);
        rpl.ver = f.ver;
        rpl.gid = GidW'(f.gid);
        rpl.grp = f.grp;
        rpl.frame_bytes = LenW'(f.stated);
        rpl.len_err = rpl.beat.last && f.len_err;
        do @(posedge clk); while (!rpl_ready && rst_n);
        if (rst_n) begin
          rpl_beat_idx++;
          if (rpl.beat.last) begin
            void'(rpl_q.pop_front());
            rpl_beat_idx = 0;
          end
        end
      end
    end
  end

  // Replicate frame looked up in the live version of the model
  function automatic repl_frame make_rpl(int gid, int bytes, int stated = -1, bit len_err = 1'b0);
    repl_frame f;
    bit ver;
    ver = m.tag();
    f = new(
        random_bytes(
            bytes
        ),
        (stated < 0) ? bytes : stated,
        len_err,
        1'b1,
        ver,
        gid,
        m.read(
            gid, ver
        )
    );
    f.id = frame_serial++;
    inflight[ver]++;
    return f;
  endfunction

  task automatic queue_rpl(repl_frame f);
    rpl_q.push_back(f);
  endtask

  // ---------------------------------------------------------------------------
  // LOCAL AGGREGATES (pna_emit model)
  // ---------------------------------------------------------------------------
  typedef struct {
    repl_frame f;
    int extra;  // lines reserved above the frame, cancelled at its first beat
    bit drop;  // reservation cancelled whole, no frame
    int delay;  // cycles from the reservation to the first beat
  } local_aggregate_job_t;
  local_aggregate_job_t local_aggregate_q[$];
  bit local_aggregate_busy;

  initial begin
    resv_valid = 1'b0;
    cancel_valid = 1'b0;
    local_aggregate_valid = 1'b0;
    resv_lines = '0;
    cancel_lines = '0;
    local_aggregate = '0;
    local_aggregate_busy = 1'b0;
    forever begin
      @(negedge clk);
      resv_valid   = 1'b0;
      cancel_valid = 1'b0;
      if (rst_n && local_aggregate_q.size() != 0) begin
        local_aggregate_job_t job;
        int need;
        int nb;
        bit aborted;
        job = local_aggregate_q.pop_front();
        local_aggregate_busy = 1'b1;
        nb = job.f.beats();
        need = nb + job.extra;
        aborted = 1'b0;
        while (rst_n && int'(local_aggregate_space) < need) @(negedge clk);
        if (rst_n) begin
          resv_valid = 1'b1;
          resv_lines = 6'(need);
          for (int d = 0; d <= job.delay && rst_n; d++) begin
            @(negedge clk);
            resv_valid = 1'b0;
          end
          if (job.drop) begin
            cancel_valid = 1'b1;
            cancel_lines = 6'(need);
          end else begin
            if (job.extra != 0 && rst_n) begin
              cancel_valid = 1'b1;
              cancel_lines = 6'(job.extra);
              @(negedge clk);
              cancel_valid = 1'b0;
            end
            for (int b = 0; b < nb && rst_n; b++) begin
              if (b != 0) @(negedge clk);
              while (rst_n && $urandom_range(
                  99
              ) < local_aggregate_gap_pct) begin
                local_aggregate_valid = 1'b0;
                @(negedge clk);
              end
              if (b == 0) local_aggregate_cur = job.f;
              local_aggregate_valid = rst_n;
              local_aggregate.beat  = beat_of(job.f.data, b);
              local_aggregate.gid   = GidW'(job.f.gid);
              do @(posedge clk); while (!local_aggregate_ready && rst_n);
            end
            @(negedge clk);
            local_aggregate_valid   = 1'b0;
            cancel_valid = 1'b0;
          end
        end
        local_aggregate_busy = 1'b0;
      end
      if (!rst_n) local_aggregate_valid = 1'b0;
    end
  end

  function automatic local_aggregate_job_t make_local_aggregate(int gid, int bytes, int extra = 0, bit drop = 1'b0,
                                          int delay = 0);
    local_aggregate_job_t job;
    job.f = new(random_bytes(bytes), bytes, 1'b0, 1'b0, 1'b0, gid, '0);
    job.f.id = frame_serial++;
    job.extra = extra;
    job.drop = drop;
    job.delay = delay;
    return job;
  endfunction

  // ---------------------------------------------------------------------------
  // TABLE WRITES (pna_tblmgr model)
  // ---------------------------------------------------------------------------
  task automatic child_write(int idx, logic [SidW-1:0] sid);
    @(negedge clk);
    child_wr_valid = 1'b1;
    child_wr.idx   = ChildW'(idx);
    child_wr.sid   = sid;
    do @(posedge clk); while (!child_wr_ready);
    @(negedge clk);
    child_wr_valid = 1'b0;
  endtask

  task automatic group_write(int gid, int base, int count);
    @(negedge clk);
    while (!child_wr_ready) @(negedge clk);
    grp_wr_valid = 1'b1;
    grp_wr.gid = GidW'(gid);
    grp_wr.grp.base = ChildW'(base);
    grp_wr.grp.count = ChildCntW'(count);
    @(negedge clk);
    grp_wr_valid = 1'b0;
  endtask

  task automatic group_set(int gid, int base, int count);
    for (int i = 0; i < count; i++) child_write(base + i, random_sid());
    group_write(gid, base, count);
  endtask

  // pna_tblmgr posts a group_set only after its last child write has left the buffer, so a commit
  // never comes while child_wr_ready is low.
  task automatic commit_tables();
    @(negedge clk);
    while (!child_wr_ready) @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
  endtask

  // Waits until every frame looked up in the previous version has retired, as pna_tblmgr does
  // before it posts the commit result.
  task automatic commit_and_drain();
    bit old;
    commit_tables();
    old = !m.tag();
    while (inflight[old] != 0) @(posedge clk);
  endtask

  // Region half of group g that its live entry does not use
  function automatic int free_half(int gid);
    int base;
    base = gid * RegionLines;
    if (m.live[gid].count != 0 && int'(m.live[gid].base) == base) return base + RegionLines / 2;
    return base;
  endfunction

  // Half of local group g's 64 entries that its live entry does not use
  function automatic int free_local(int gid);
    int base;
    base = LocalBase + 64 * (gid - FirstLocalGid);
    if (m.live[gid].count != 0 && int'(m.live[gid].base) == base) return base + 32;
    return base;
  endfunction

  // A group write followed by a commit in the next cycle, the closest that pna_tblmgr can place them
  task automatic group_set_commit(int gid, int base, int count);
    bit old;
    for (int i = 0; i < count; i++) child_write(base + i, random_sid());
    @(negedge clk);
    while (!child_wr_ready) @(negedge clk);
    grp_wr_valid = 1'b1;
    grp_wr.gid = GidW'(gid);
    grp_wr.grp.base = ChildW'(base);
    grp_wr.grp.count = ChildCntW'(count);
    @(negedge clk);
    grp_wr_valid = 1'b0;
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    old = !m.tag();
    while (inflight[old] != 0) @(posedge clk);
  endtask

  task automatic setup_groups(int max_count = 8, bit with_local = 1'b1);
    for (int g = 0; g < NumRplGroups; g++) group_set(g, free_half(g), $urandom_range(max_count, 1));
    if (with_local) begin
      for (int g = 0; g < NumLocalGids; g++)
      group_set(FirstLocalGid + g, LocalBase + 64 * g, (g == NumLocalGids - 1) ? 0 : $urandom_range(
                6, 1));
    end
    for (int i = StableBase; i < StableBase + StableLines; i++) child_write(i, random_sid());
    commit_and_drain();
  endtask

  // ---------------------------------------------------------------------------
  // TEST HELPERS
  // ---------------------------------------------------------------------------
  function automatic int pick_gid();
    int gid;
    for (int tries = 0; tries < 64; tries++) begin
      gid = $urandom_range(NumRplGroups - 1);
      if (m.live[gid].count != 0) return gid;
    end
    return -1;
  endfunction

  // The group table is written empty after reset; the table manager and the decision stage wait for it.
  task automatic wait_init();
    int waited;
    waited = 0;
    while (init_busy !== 1'b0) begin
      @(posedge clk);
      if (++waited > 2 * NumGroups + 8) fail("the group table walk did not end");
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_drained(int limit = 100000);
    int start;
    start = cyc;
    while (rpl_q.size() != 0 || local_aggregate_q.size() != 0 || local_aggregate_busy || exp_rpl.size() != 0 ||
           exp_local_aggregate.size() != 0 || out_valid) begin
      @(posedge clk);
      if (cyc - start > limit) fail("traffic did not drain");
    end
    wait_cycles(20);
  endtask

  task automatic finish_test();
    wait_drained();
    if (out_in_frame || out_valid) fail("replica output not idle at the end");
    if (int'(local_aggregate_space) != BufferLines)
      fail($sformatf("buffer space %0d at the end, expected %0d", local_aggregate_space, BufferLines));
    for (int v = 0; v < 2; v++) begin
      if (retired[v] != rpl_in_done[v] + local_aggregate_taken[v])
        fail($sformatf(
             "version %0d: %0d frames retired, %0d Replicate frames and %0d local aggregates taken in",
             v,
             retired[v],
             rpl_in_done[v],
             local_aggregate_taken[v]
             ));
      if (inflight[v] != 0) fail($sformatf("version %0d: %0d frames not retired", v, inflight[v]));
    end
    if (stat_repl != rpl_started[0] + rpl_started[1])
      fail($sformatf(
           "ReplFrames counted %0d, expected %0d", stat_repl, rpl_started[0] + rpl_started[1]));
    if (crd_q.size() != 0) fail("child read responses outstanding");
    if (idle_violations != 0)
      fail($sformatf("copy stream idle for %0d cycles with a frame waiting", idle_violations));
    $display(
        "frames %0d, local %0d, without copies %0d, discarded %0d, replicas %0d, lines written %0d",
        rpl_started[0] + rpl_started[1], local_aggregate_frames_in, zero_copy_frames, discards, copies_out,
        lines_written);
    $display("PASS %s", test_name);
    $finish;
  endtask

  task automatic reset_state();
    rpl_q.delete();
    exp_rpl.delete();
    exp_local_aggregate.delete();
    local_aggregate_q.delete();
    rpl_first_tb  = 1'b1;
    local_aggregate_first_tb = 1'b1;
    for (int v = 0; v < 2; v++) begin
      rpl_started[v] = 0;
      rpl_in_done[v] = 0;
      local_aggregate_taken[v] = 0;
      retired[v] = 0;
      buffer_retired[v] = 0;
      inflight[v] = 0;
      no_copies[v] = 0;
      discarded[v] = 0;
    end
    stat_repl = 0;
    local_aggregate_wait_from = -1;
    used_lines = 0;
    resv_out = 0;
    m.reset();
  endtask

  // Reset released at a falling edge; first_frame, when given, is on the port in the first cycle
  // after it, together with a child write.
  task automatic apply_reset(int cycles, repl_frame first_frame = null, int child_idx = -1);
    @(negedge clk);
    rst_n = 1'b0;
    child_wr_valid = 1'b0;
    grp_wr_valid = 1'b0;
    commit = 1'b0;
    repeat (cycles) @(negedge clk);
    reset_state();
    rst_n = 1'b1;
    if (child_idx >= 0) begin
      child_wr_valid = 1'b1;
      child_wr.idx   = ChildW'(child_idx);
      child_wr.sid   = random_sid();
    end
    if (first_frame != null) begin
      inflight[first_frame.ver]++;
      rpl_q.push_back(first_frame);
      rpl_cur = first_frame;
      rpl_beat_idx = 0;
      rpl_valid = 1'b1;
      rpl.beat = beat_of(first_frame.data, 0);
      rpl.ver = first_frame.ver;
      rpl.gid = GidW'(first_frame.gid);
      rpl.grp = first_frame.grp;
      rpl.frame_bytes = LenW'(first_frame.stated);
      rpl.len_err = 1'b0;
      rpl_sender_skip = 1'b1;
    end
  endtask

  // Lines that the unit may still hand out: every frame taken in holds its lines until its copies
  // have left, and reservations hold theirs.
  function automatic void check_space_bound();
    int bound;
    bound = BufferLines - used_lines - resv_out;
    if (bound < 0) bound = 0;
    if (int'(local_aggregate_space) > bound)
      fail($sformatf("buffer space %0d reported, at most %0d free", local_aggregate_space, bound));
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Copies and DA rewrite against the model, with random output backpressure
  task automatic test_copies();
    setup_groups(16, 1'b0);
    group_set(0, free_half(0), 64);
    commit_and_drain();
    out_ready_pct = 60;
    rpl_gap_pct   = 20;
    for (int i = 0; i < 120; i++) begin
      int bytes;
      case ($urandom_range(
          3
      ))
        0: bytes = 64 * $urandom_range(40, 2);
        1: bytes = $urandom_range(128, 65);
        default: bytes = $urandom_range(2560, 65);
      endcase
      queue_rpl(make_rpl((i % 10 == 0) ? 0 : pick_gid(), bytes));
    end

    // A frame whose group is empty leaves no copy, frees its lines and retires
    for (int i = 0; i < 6; i++) begin
      repl_frame f;
      f = make_rpl(pick_gid(), $urandom_range(700, 65));
      f.grp.count = 0;
      queue_rpl(f);
      queue_rpl(make_rpl(pick_gid(), $urandom_range(700, 65)));
    end
    finish_test();
  endtask

  // Many odd-sized frames so that the ring wraps several times, then a frame of the whole buffer
  task automatic test_wrap();
    setup_groups(3, 1'b0);
    out_ready_pct = 80;
    for (int i = 0; i < 300; i++) queue_rpl(make_rpl(pick_gid(), 64 * $urandom_range(13, 3) - 5));
    wait_drained();
    if (lines_written < 3 * BufferLines) fail("the ring did not wrap");
    queue_rpl(make_rpl(pick_gid(), BufferLines * 64));
    for (int i = 0; i < 20; i++) queue_rpl(make_rpl(pick_gid(), 64 * $urandom_range(13, 3) - 5));
    queue_rpl(make_rpl(pick_gid(), BufferLines * 64 - 3));
    for (int i = 0; i < 20; i++) queue_rpl(make_rpl(pick_gid(), 64 * $urandom_range(13, 3) - 5));
    finish_test();
  endtask

  // Backpressure when the buffer is full, with and without a reservation, and the largest frame
  task automatic test_full();
    int waited;
    setup_groups(2, 1'b1);

    // Twenty-five frames of twenty lines fit, the twenty-sixth waits
    out_ready_pct = 0;
    for (int i = 0; i < 30; i++) queue_rpl(make_rpl(pick_gid(), 20 * 64));
    check_space = 1'b1;
    wait_cycles(3000);
    if (rpl_started[0] + rpl_started[1] != 25)
      fail($sformatf("%0d frames of 20 lines taken in, expected 25", rpl_started[0] + rpl_started[1]
           ));
    if (!rpl_valid || rpl_ready) fail("the frame that does not fit is not held");
    check_space   = 1'b0;
    out_ready_pct = 100;
    wait_drained();

    // A reservation of 35 lines leaves room for twenty-three frames, and the aggregate still enters
    out_ready_pct = 0;
    check_space   = 1'b1;
    local_aggregate_q.push_back(make_local_aggregate(FirstLocalGid, 35 * 64 - 17, 0, 1'b0, 2000));
    wait (resv_out != 0);
    for (int i = 0; i < 30; i++) queue_rpl(make_rpl(pick_gid(), 20 * 64));
    wait_cycles(1500);
    if (rpl_started[0] + rpl_started[1] != 30 + 23)
      fail($sformatf(
           "%0d frames taken in beside the reservation, expected 23",
           rpl_started[0] + rpl_started[1] - 30
           ));
    waited = 0;
    while (local_aggregate_busy) begin
      @(posedge clk);
      if (++waited > 5000) fail("the reserved aggregate was not taken in");
    end
    check_space   = 1'b0;
    out_ready_pct = 100;
    wait_drained();

    // The largest frame waits until the buffer is empty; the frame before it is longer than the
    // output FIFO, so it stays in the buffer while the output is stopped.
    out_ready_pct = 0;
    queue_rpl(make_rpl(pick_gid(), 5 * 64));
    queue_rpl(make_rpl(pick_gid(), BufferLines * 64));
    wait_cycles(2000);
    if (rpl_started[0] + rpl_started[1] != 30 + 30 + 1)
      fail($sformatf(
           "%0d frames taken in, expected 61: the largest frame entered a used buffer",
           rpl_started[0] + rpl_started[1]
           ));
    out_ready_pct = 100;
    finish_test();
  endtask

  // Local aggregates with reservations, partial and whole cancels, interleaved with ingress frames
  task automatic test_local_aggregate();
    setup_groups(6, 1'b1);
    out_ready_pct = 70;
    rpl_gap_pct   = 30;
    local_aggregate_gap_pct  = 10;
    fork
      begin
        for (int i = 0; i < 150; i++) begin
          queue_rpl(make_rpl(pick_gid(), $urandom_range(1024, 65)));
          while (rpl_q.size() > 2) @(posedge clk);
        end
      end
      begin
        for (int i = 0; i < 80; i++) begin
          int beats;
          beats = $urandom_range(35, 2);
          local_aggregate_q.push_back(make_local_aggregate(
                           FirstLocalGid + $urandom_range(
                               NumLocalGids - 1
                           ),
                           64 * beats - $urandom_range(
                               63
                           ),
                           $urandom_range(
                               1
                           ),
                           ($urandom_range(
                               4
                           ) == 0),
                           $urandom_range(
                               30)
                           ));
          while (local_aggregate_q.size() > 1) @(posedge clk);
        end
      end
    join

    // Two-beat aggregates back to back: the last beat meets the group read's data
    local_aggregate_gap_pct = 0;
    for (int i = 0; i < 12; i++) begin
      local_aggregate_q.push_back(make_local_aggregate(FirstLocalGid + (i % 3), $urandom_range(128, 65), 0, 1'b0, 0));
      while (local_aggregate_q.size() > 1) @(posedge clk);
    end
    finish_test();
  endtask

  // A group is rewritten and committed while a frame is part way through its copies; the frame
  // keeps its entry, and frames looked up later use the new one.
  task automatic test_version();
    pna_grp_t g;
    repl_frame f1;
    repl_frame f2;
    repl_frame f3;
    repl_frame f4;
    bit old_tag;
    setup_groups(4, 1'b0);
    group_set(5, 5 * RegionLines, 16);
    commit_and_drain();

    // F1 looked up through the decision port and copied slowly
    out_ready_pct = 25;
    ctx_lookup(5, m.tag(), g);
    if (g.count != 16) fail("group 5 not live before the change");
    f1 = new(random_bytes(300), 300, 1'b0, 1'b1, m.tag(), 5, g);
    f1.id = frame_serial++;
    inflight[m.tag()]++;
    queue_rpl(f1);
    while (exp_rpl.size() == 0 || exp_rpl[0] != f1 || f1.copies.size() < 4) @(posedge clk);

    // New children in unused entries, the pending entry, and F2 still in the live version
    for (int i = 0; i < 8; i++) child_write(5 * RegionLines + 64 + i, random_sid());
    group_write(5, 5 * RegionLines + 64, 8);
    ctx_lookup(5, m.tag(), g);
    if (g.count != 16) fail("pending group entry visible before the commit");
    f2 = new(random_bytes(200), 200, 1'b0, 1'b1, m.tag(), 5, g);
    f2.id = frame_serial++;
    inflight[m.tag()]++;
    if (f1.copies.size() >= 16) fail("F1 finished before the commit; slow the output");
    old_tag = m.tag();
    commit_tables();
    queue_rpl(f2);

    // F3 in the new version; the previous version still reads the old entry
    ctx_lookup(5, m.tag(), g);
    if (g.count != 8 || int'(g.base) != 5 * RegionLines + 64) fail("commit did not switch group 5");
    f3 = new(random_bytes(260), 260, 1'b0, 1'b1, m.tag(), 5, g);
    f3.id = frame_serial++;
    inflight[m.tag()]++;
    queue_rpl(f3);
    ctx_lookup(5, old_tag, g);
    if (g.count != 16) fail("the previous version lost group 5 before its frames left");
    if (f1.copies.size() >= 16) fail("F1 finished before the commit took effect");

    // Drain the old version, then reuse its children for another group
    out_ready_pct = 100;
    while (inflight[old_tag] != 0) @(posedge clk);
    if (exp_rpl.size() != 0 && (exp_rpl[0] == f1 || exp_rpl[0] == f2))
      fail("old version retired before its copies were read");
    group_set(6, 5 * RegionLines, 4);
    commit_and_drain();
    ctx_lookup(6, m.tag(), g);
    f4 = new(random_bytes(150), 150, 1'b0, 1'b1, m.tag(), 6, g);
    f4.id = frame_serial++;
    inflight[m.tag()]++;
    queue_rpl(f4);
    for (int i = 0; i < 40; i++) queue_rpl(make_rpl(pick_gid(), $urandom_range(600, 65)));
    finish_test();
  endtask

  // Length errors: shorter, longer and beyond the allocation, including an overrun into the oldest frame
  task automatic test_len_err();
    setup_groups(4, 1'b0);
    out_ready_pct = 80;
    for (int i = 0; i < 150; i++) begin
      int bytes;
      bytes = $urandom_range(1200, 65);
      case ($urandom_range(
          5
      ))
        0: queue_rpl(make_rpl(pick_gid(), bytes, bytes + $urandom_range(40, 1), 1'b1));
        1: queue_rpl(make_rpl(pick_gid(), bytes, bytes + 64 * $urandom_range(6, 1), 1'b1));
        2: queue_rpl(make_rpl(pick_gid(), bytes + 64 * $urandom_range(6, 1), bytes, 1'b1));
        default: queue_rpl(make_rpl(pick_gid(), bytes));
      endcase
    end
    wait_drained();

    // Beats past a short allocation would wrap onto the oldest frame if they were written
    out_ready_pct = 0;
    for (int i = 0; i < 25; i++) queue_rpl(make_rpl(pick_gid(), 20 * 64));
    queue_rpl(make_rpl(pick_gid(), 40 * 64, 2 * 64, 1'b1));
    queue_rpl(make_rpl(pick_gid(), 5 * 64));
    wait_cycles(2000);
    out_ready_pct = 100;
    finish_test();
  endtask

  // The copy writer's beat count saturates on a frame of more than 2,047 beats, all but two of them past
  // its stated length, between whole frames
  task automatic test_long();
    setup_groups(4, 1'b0);
    out_ready_pct = 80;
    queue_rpl(make_rpl(pick_gid(), 5 * 64));
    queue_rpl(make_rpl(pick_gid(), 2100 * 64 + 17, 2 * 64, 1'b1));
    queue_rpl(make_rpl(pick_gid(), 7 * 64));
    wait_drained();
    finish_test();
  endtask

  // Return SID reads every cycle under copy traffic that reads the child table every other cycle
  task automatic test_child_rd();
    int start;
    int grants0;
    setup_groups(16, 1'b0);
    child_rd_pct = 100;
    fork
      for (int i = 0; i < 200; i++) begin
        queue_rpl(make_rpl(pick_gid(), 2 * 64 - $urandom_range(40)));
        while (rpl_q.size() > 2) @(posedge clk);
      end
      for (int i = 0; i < 300; i++) child_write(SpareBase + $urandom_range(300), random_sid());
      begin
        wait_cycles(200);
        start   = cyc;
        grants0 = crd_grants;
        wait_cycles(2000);
        if ((crd_grants - grants0) * 100 < 15 * (cyc - start))
          fail($sformatf(
               "child reads starved: %0d grants in %0d cycles", crd_grants - grants0, cyc - start));
      end
    join
    child_rd_pct = 0;
    finish_test();
  endtask

  // The copy stream runs at one beat per cycle while the writer fills the other bank
  task automatic test_throughput();
    int start;
    setup_groups(4, 1'b0);
    check_idle = 1'b1;
    start = cyc;
    for (int i = 0; i < 300; i++) queue_rpl(make_rpl(pick_gid(), $urandom_range(600, 65)));
    wait_drained();
    $display("copy stream busy for %0d replicas in %0d cycles", copies_out, cyc - start);
    finish_test();
  endtask

  // Everything at once: table changes with commits, errors, local aggregates and credit reads
  task automatic test_random();
    setup_groups(12, 1'b1);
    out_ready_pct = 75;
    rpl_gap_pct   = 15;
    local_aggregate_gap_pct  = 5;
    child_rd_pct  = 30;
    fork
      for (int i = 0; i < 500; i++) begin
        int bytes;
        int gid;
        bytes = $urandom_range(1500, 65);
        gid   = pick_gid();
        case ($urandom_range(
            9
        ))
          0: queue_rpl(make_rpl(gid, bytes, bytes + $urandom_range(100, 1), 1'b1));
          1: queue_rpl(make_rpl(gid, bytes + 64, bytes, 1'b1));
          default: queue_rpl(make_rpl(gid, bytes));
        endcase
        while (rpl_q.size() > 3) @(posedge clk);
      end
      for (int i = 0; i < 120; i++) begin
        local_aggregate_q.push_back(make_local_aggregate(
                         FirstLocalGid + $urandom_range(
                             NumLocalGids - 1
                         ),
                         $urandom_range(
                             35 * 64, 65
                         ),
                         $urandom_range(
                             1
                         ),
                         ($urandom_range(
                             5
                         ) == 0),
                         $urandom_range(
                             20)
                         ));
        while (local_aggregate_q.size() > 1) @(posedge clk);
      end
      for (int i = 0; i < 12; i++) begin
        int gid;
        wait_cycles($urandom_range(800, 200));
        gid = $urandom_range(NumRplGroups - 1);
        group_set(gid, free_half(gid), $urandom_range(16, 1));
        if ($urandom_range(1)) begin
          gid = (gid + 1) % NumRplGroups;
          group_set(gid, free_half(gid), $urandom_range(16, 1));
        end
        commit_and_drain();
      end
    join
    child_rd_pct = 0;
    finish_test();
  endtask

  // Decision reads every other cycle against local aggregates starting back to back, group writes
  // that meet a decision read, and commits in the cycle after the write
  task automatic test_grp_share();
    setup_groups(8, 1'b1);
    out_ready_pct = 80;
    ctx_rd_pct = 100;
    fork
      for (int i = 0; i < 160; i++) begin
        int gid;
        int bytes;
        gid   = FirstLocalGid + $urandom_range(NumLocalGids - 1);
        bytes = (i % 4 == 0) ? $urandom_range(640, 129) : $urandom_range(128, 65);
        local_aggregate_q.push_back(make_local_aggregate(gid, bytes, 0, 1'b0, 0));
        while (local_aggregate_q.size() > 1) @(posedge clk);
      end
      for (int i = 0; i < 120; i++) begin
        queue_rpl(make_rpl(pick_gid(), $urandom_range(400, 65)));
        while (rpl_q.size() > 2) @(posedge clk);
      end
      for (int i = 0; i < 16; i++) begin
        int gid;
        wait_cycles($urandom_range(120, 20));
        ctx_rd_pct = (i % 3 == 2) ? 50 : 100;
        if (i % 2 == 0) begin
          gid = FirstLocalGid + $urandom_range(NumLocalGids - 2);
          group_set_commit(gid, free_local(gid), $urandom_range(6, 1));
        end else begin
          gid = $urandom_range(NumRplGroups - 1);
          group_set_commit(gid, free_half(gid), $urandom_range(8, 1));
        end
      end
    join
    ctx_rd_pct = 50;
    $display(
        "decision reads %0d, %0d of them within a cycle of a local aggregate's start, %0d group writes in a read cycle",
        ctx_reads, ctx_reads_near_local_aggregate, writes_at_read);
    if (ctx_reads_near_local_aggregate < 50) fail("decision reads seldom met a local aggregate's group read");
    if (writes_at_read < 2) fail("too few group writes met a decision read");
    finish_test();
  endtask

  // Group changes and commits while local aggregates and Replicate frames wait in the buffer. A
  // commit is placed around the first beat of a local aggregate, so that some take the version in
  // the cycle of the commit pulse; each frame must reach exactly the children of its version.
  task automatic test_local_aggregate_version();
    setup_groups(6, 1'b1);
    out_ready_pct = 35;
    rpl_gap_pct = 20;
    local_aggregate_gap_pct = 5;
    ctx_rd_pct = 100;
    streaming = 1'b1;
    fork
      while (streaming) begin
        int gid;
        int bytes;
        gid   = FirstLocalGid + $urandom_range(NumLocalGids - 1);
        bytes = $urandom_range(640, 65);
        local_aggregate_q.push_back(make_local_aggregate(gid, bytes, 0, 1'b0, $urandom_range(3)));
        while (local_aggregate_q.size() > 1) @(posedge clk);
      end
      while (streaming) begin
        queue_rpl(make_rpl(pick_gid(), $urandom_range(700, 65)));
        while (rpl_q.size() > 2) @(posedge clk);
      end
      begin
        for (int i = 0; i < 40; i++) begin
          int gid;
          int mode;
          bit old;
          wait_cycles($urandom_range(60, 5));
          gid = FirstLocalGid + $urandom_range(NumLocalGids - 1);
          group_set(gid, free_local(gid), $urandom_range(8, 0));
          if ($urandom_range(1)) begin
            gid = $urandom_range(NumRplGroups - 1);
            group_set(gid, free_half(gid), $urandom_range(8, 1));
          end
          // Commit in the cycle a local aggregate starts (its ready is known at the falling edge,
          // because the grant is registered), in the cycle after, or when its first beat is seen
          mode = $urandom_range(2);
          @(negedge clk);
          while (!(local_aggregate_valid && local_aggregate_first_tb && (local_aggregate_ready || mode == 2))) @(negedge clk);
          if (mode == 1) @(negedge clk);
          commit = 1'b1;
          @(negedge clk);
          commit = 1'b0;
          old = !m.tag();
          while (inflight[old] != 0) @(posedge clk);
        end
        streaming = 1'b0;
      end
    join
    $display("%0d local aggregates, %0d of them taken in the cycle of a commit", local_aggregate_frames_in,
             local_aggregate_take_at_commit);
    if (local_aggregate_take_at_commit < 5) fail("too few local aggregates met a commit");
    finish_test();
  endtask

  // Replicate frames back to back while local aggregates wait. Two copies per frame at 70% output
  // ready keep the buffer near full, so both sources wait for space and want the next start at once.
  // The writer must alternate: a local aggregate lets at most one Replicate frame start ahead of it,
  // and so waits at most for two frames written and one frame's copies.
  localparam int TurnMaxBeats = 16;
  localparam int TurnWaitBound = 8 * TurnMaxBeats;

  task automatic test_local_aggregate_turn();
    setup_groups(2, 1'b1);
    group_set(FirstLocalGid, free_local(FirstLocalGid), 2);
    commit_and_drain();
    out_ready_pct = 70;
    rpl_gap_pct = 0;
    local_aggregate_gap_pct = 0;
    streaming = 1'b1;
    fork
      while (streaming) begin
        queue_rpl(make_rpl(pick_gid(), 64 * $urandom_range(TurnMaxBeats, 8) - $urandom_range(63)));
        while (rpl_q.size() > 2) @(posedge clk);
      end
      begin
        wait_cycles(50);
        for (int i = 0; i < 60; i++) begin
          local_aggregate_q.push_back(make_local_aggregate(FirstLocalGid, 64 * $urandom_range(8, 2), 0, 1'b0, 0));
          while (local_aggregate_q.size() != 0 || local_aggregate_busy) @(posedge clk);
          if (rpl_q.size() == 0) fail("the Replicate stream ran dry");
        end
        streaming = 1'b0;
      end
    join
    $display("local aggregates waited at most %0d cycles and %0d Replicate frames (%0d waits)",
             local_aggregate_wait_max, local_aggregate_wait_starts_max, local_aggregate_waits);
    if (local_aggregate_wait_starts_max > 1)
      fail($sformatf(
           "%0d Replicate frames started while a local aggregate waited", local_aggregate_wait_starts_max));
    if (local_aggregate_wait_max > TurnWaitBound)
      fail($sformatf("a local aggregate waited %0d cycles, bound %0d", local_aggregate_wait_max, TurnWaitBound
           ));
    finish_test();
  endtask

  // Reset in mid-traffic, then accesses in the first cycle after it
  task automatic test_reset();
    repl_frame f;
    pna_grp_t  g;
    setup_groups(6, 1'b1);
    out_ready_pct = 70;
    child_rd_pct  = 30;
    for (int i = 0; i < 40; i++) queue_rpl(make_rpl(pick_gid(), $urandom_range(1500, 65)));
    for (int i = 0; i < 10; i++)
      local_aggregate_q.push_back(make_local_aggregate(FirstLocalGid, $urandom_range(35 * 64, 65), 1, 1'b0, 5));
    wait_cycles(400 + $urandom_range(400));
    if (copies_out == 0 || rpl_q.size() == 0) fail("reset did not land in mid-traffic");
    child_rd_pct = 0;
    g.base = 7;
    g.count = 1;
    f = new(random_bytes(200), 200, 1'b0, 1'b1, 1'b0, 0, g);
    f.id = frame_serial++;
    apply_reset(5, f, 7);
    do @(posedge clk); while (!child_wr_ready);
    @(negedge clk);
    child_wr_valid = 1'b0;
    if (m.live[0].count != 0) fail("model not cleared");
    wait_init();
    wait_drained();
    setup_groups(6, 1'b1);
    child_rd_pct = 30;
    for (int i = 0; i < 40; i++) queue_rpl(make_rpl(pick_gid(), $urandom_range(1500, 65)));
    for (int i = 0; i < 10; i++)
      local_aggregate_q.push_back(make_local_aggregate(FirstLocalGid, $urandom_range(35 * 64, 65), 1, 1'b0, 5));
    child_rd_pct = 0;
    finish_test();
  endtask

  // Local aggregates of an empty group fill the record FIFO behind a frame with 64 children, and
  // Replicate frames that fail their length check wait behind them. When the output resumes, the empty
  // frames retire one a cycle while the discards retire beside them. Every frame taken in must retire
  // exactly once.
  int retire_backlog_max;

  always @(posedge clk) begin
    int backlog;
    backlog = (inflight[0] + inflight[1]) - (rpl_q.size() + exp_rpl.size() + exp_local_aggregate.size());
    if (rst_n && backlog > retire_backlog_max) retire_backlog_max = backlog;
  end

  task automatic test_retire_burst();
    int empty_gid;
    setup_groups(2, 1'b1);
    empty_gid = FirstLocalGid + NumLocalGids - 1;
    if (m.live[empty_gid].count != 0) fail("local group without children not set up");
    group_set(0, free_half(0), 64);
    commit_and_drain();

    out_ready_pct = 0;
    queue_rpl(make_rpl(0, 4 * 64));
    while (rpl_q.size() != 0) @(posedge clk);
    for (int i = 0; i < 32; i++) begin
      local_aggregate_q.push_back(make_local_aggregate(empty_gid, 2 * 64 - $urandom_range(40), 0, 1'b0, 0));
      while (local_aggregate_q.size() != 0 || local_aggregate_busy) @(posedge clk);
    end
    for (int i = 0; i < 24; i++) begin
      int bytes;
      bytes = $urandom_range(128, 90);
      queue_rpl(make_rpl(pick_gid(), bytes, bytes - $urandom_range(20, 1), 1'b1));
    end
    wait_cycles(50);
    if (rpl_started[0] + rpl_started[1] != 1) fail("a Replicate frame started with the record FIFO full");
    out_ready_pct = 100;
    wait_drained();
    $display("frames taken in and not yet retired peaked at %0d", retire_backlog_max);
    finish_test();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    m = new();
    reset_state();
    frame_serial = 0;
    copies_out = 0;
    frames_out = 0;
    discards = 0;
    lines_written = 0;
    local_aggregate_frames_in = 0;
    zero_copy_frames = 0;
    idle_violations = 0;
    crd_grants = 0;
    crd_requests = 0;
    lk_req = 1'b0;
    lk_issued = 1'b0;
    local_aggregate_take_at_commit = 0;
    local_aggregate_wait_max = 0;
    local_aggregate_wait_starts_max = 0;
    local_aggregate_waits = 0;
    ctx_reads = 0;
    writes_at_read = 0;
    ctx_reads_near_local_aggregate = 0;
    last_take_cyc = -10;
    last_ctx_cyc = -10;
    retire_backlog_max = 0;
    grp_rd_valid = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "copies";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MaxCyclesDefault;
    rst_n = 1'b0;
    child_wr_valid = 1'b0;
    child_wr = '0;
    grp_wr_valid = 1'b0;
    grp_wr = '0;
    commit = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_init();
    case (test_name)
      "copies": test_copies();
      "wrap": test_wrap();
      "full": test_full();
      "local_aggregate": test_local_aggregate();
      "version": test_version();
      "len_err": test_len_err();
      "long": test_long();
      "child_rd": test_child_rd();
      "throughput": test_throughput();
      "random": test_random();
      "reset": test_reset();
      "grp_share": test_grp_share();
      "local_aggregate_version": test_local_aggregate_version();
      "local_aggregate_turn": test_local_aggregate_turn();
      "retire_burst": test_retire_burst();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  end

endmodule
