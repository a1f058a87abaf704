// Unit testbench of the frame intake, header parser and ingress FIFO.
module tb_parse;

  import pna_pkg::*;
  import parse_tb_pkg::*;

  // A stall comes at most this many cycles after the output buffer was last full
  localparam int StallLag = 2;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  logic                          init_done;
  logic          [    DataW-1:0] s_tdata;
  logic          [BeatBytes-1:0] s_tkeep;
  logic                          s_tlast;
  logic                          s_tvalid;
  logic                          s_tready;
  logic                          live_ver;
  logic                          lkup_valid;
  pna_lkup_req_t                 lkup;
  logic                          hdr_valid;
  pna_hdr_info_t                 hdr;
  logic                          dec_valid;
  pna_decision_t                 dec;
  logic                          acc_valid;
  pna_acc_beat_t                 acc;
  logic                          cmpl_rel_valid;
  pna_cmpl_rel_t                 cmpl_rel;
  logic                          cmpl_len_valid;
  logic                          cmpl_len_ok;
  logic                          pass_valid;
  logic                          pass_ready;
  pna_beat_t                     pass_beat;
  logic                          pass_retire;
  logic                          pass_ver;
  logic                          rpl_valid;
  logic                          rpl_ready;
  pna_rpl_beat_t                 rpl_beat;
  logic                          credit_intake_valid;
  pna_credit_intake_t                      credit_intake;
  logic                          late_latch_valid;
  logic        [       QidW-1:0] late_latch_qid;
  logic                          retire_valid;
  logic                          retire_ver;
  logic                          stat_in_valid;
  pna_stat_ev_t                  stat_in;
  logic                          stat_rel_valid;
  pna_stat_ev_t                  stat_rel;

  pna_parse dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_i       (init_done),
      .s_axis_tdata_i    (s_tdata),
      .s_axis_tkeep_i    (s_tkeep),
      .s_axis_tlast_i    (s_tlast),
      .s_axis_tvalid_i   (s_tvalid),
      .s_axis_tready_o   (s_tready),
      .live_ver_i        (live_ver),
      .lkup_valid_o      (lkup_valid),
      .lkup_o            (lkup),
      .hdr_valid_o       (hdr_valid),
      .hdr_o             (hdr),
      .dec_valid_i       (dec_valid),
      .dec_i             (dec),
      .acc_valid_o       (acc_valid),
      .acc_o             (acc),
      .cmpl_rel_valid_o  (cmpl_rel_valid),
      .cmpl_rel_o        (cmpl_rel),
      .cmpl_len_valid_o  (cmpl_len_valid),
      .cmpl_len_ok_o     (cmpl_len_ok),
      .pass_valid_o      (pass_valid),
      .pass_ready_i      (pass_ready),
      .pass_o            (pass_beat),
      .pass_retire_o     (pass_retire),
      .pass_ver_o        (pass_ver),
      .rpl_valid_o       (rpl_valid),
      .rpl_ready_i       (rpl_ready),
      .rpl_o             (rpl_beat),
      .credit_intake_valid_o       (credit_intake_valid),
      .credit_intake_o             (credit_intake),
      .late_latch_valid_o(late_latch_valid),
      .late_latch_qid_o  (late_latch_qid),
      .retire_valid_o    (retire_valid),
      .retire_ver_o      (retire_ver),
      .stat_in_valid_o   (stat_in_valid),
      .stat_in_o         (stat_in),
      .stat_rel_valid_o  (stat_rel_valid),
      .stat_rel_o        (stat_rel)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // TEST STATE
  // ---------------------------------------------------------------------------
  string test_name;
  int    cycle;
  int    max_cycles;
  int    frame_count;
  Frame  probe_frame;  // first frame after a reset

  // Knobs, in percent
  int    gap_pct;
  int    pass_ready_pct;
  int    rpl_ready_pct;
  int    ver_toggle_pct;
  int    dec_min;
  int    dec_max;

  // Stall patterns of the consumers, and how often each stall case came up
  stall_e  stall_pattern;
  StallGen pass_stall;
  StallGen rpl_stall;
  bit      dec_short;  // alternate decisions: the next one comes at the earliest
  int      pass_taken;
  int      rpl_taken;
  int      pass_stalls[3];  // stall cycles by beat index 0, 1, 2 and later
  int      rpl_stalls[3];
  int      dec_late;  // frames that waited 30 cycles or more for their decision

  // Frames
  int    next_id;
  Frame  tx_q[$];
  Frame  cur;
  int    cur_beat;
  bit    presenting;
  bit    in_reset;

  // Expectations, in order per port
  Frame  lkup_q[$];
  Frame  hdr_q[$];
  Frame  pass_q[$];
  Frame  rpl_q[$];
  Frame  acc_q[$];
  Frame  credit_intake_q[$];
  Frame  late_q[$];
  Frame  retire_q[$];
  Frame  stat_q[$];
  Frame  rel_q[$];
  Frame  len_q[$];

  // Decision model
  Frame  dec_q[$];
  int    dec_due[$];
  int    last_due;

  // Per-port positions and counters
  int    pass_pos;
  int    rpl_pos;
  int    acc_pos;
  int    acc_prev_cycle;
  int    last_lkup_cycle;
  int    frames_started;
  int    stat_in_count;
  int    stall_cycles;  // tvalid high and tready low after init
  int    accepted_beats;
  int    first_ready_cycle;
  int    init_cycle;

  // Coverage of release timing
  int    cut_through;  // accumulator frames released before their last beat was in
  int    len_same;  // cmpl_len in the cycle of cmpl_rel
  int    rel_skipped;  // completing frames with a bad verdict at release, not announced
  int    len_late;  // cmpl_len after cmpl_rel

  // Measured delays
  int    release_delay_min;  // decision to first accumulator beat
  int    hdr_delay_max;  // header's last beat accepted to header report
  int    fifo_max;  // ingress FIFO occupancy
  int    outbuf_max;  // output buffer RAM occupancy
  int    outbuf_beats_max;  // beats in the output buffer: RAM and skid
  int    outbuf_full_cycle;  // last cycle in which the output buffer had no room
  int    stall_lag_max;  // cycles from a full output buffer to a stall
  bit    check_stall_cause;

  function automatic void fail(string msg);
    $display("FAIL %s: cycle %0d: %s", test_name, cycle, msg);
    $fatal(1, "FAIL %s", test_name);
  endfunction

  function automatic int roll();
    return $urandom_range(99, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // EXPECTATIONS
  // ---------------------------------------------------------------------------
  function automatic void clear_expectations();
    lkup_q.delete();
    hdr_q.delete();
    pass_q.delete();
    rpl_q.delete();
    acc_q.delete();
    credit_intake_q.delete();
    late_q.delete();
    retire_q.delete();
    stat_q.delete();
    rel_q.delete();
    len_q.delete();
    dec_q.delete();
    dec_due.delete();
    pass_pos   = 0;
    rpl_pos    = 0;
    acc_pos    = 0;
    last_due   = 0;
    cur        = null;
    cur_beat   = 0;
    presenting = 1'b0;
  endfunction

  function automatic void frame_started(Frame f);
    f.steer = f.lkup ? f.dec.steer : SteerPass;
    frames_started++;
    if (f.lkup) begin
      lkup_q.push_back(f);
      hdr_q.push_back(f);
    end
    unique case (f.steer)
      SteerPass: pass_q.push_back(f);
      SteerAccum: begin
        acc_q.push_back(f);
        if (f.dec.complete) begin
          rel_q.push_back(f);
          len_q.push_back(f);
        end
      end
      SteerRepl: rpl_q.push_back(f);
      SteerCredit: credit_intake_q.push_back(f);
      default: ;
    endcase
    if (f.lkup && f.len_err && f.steer == SteerAccum) late_q.push_back(f);
    // Looked-up pass-through frames retire downstream, from the version on their last beat
    if (f.lkup && !(f.steer inside {SteerPass, SteerRepl})) retire_q.push_back(f);
    if (f.lkup && f.len_err && (f.steer inside {SteerAccum, SteerCredit, SteerRepl})) begin
      stat_q.push_back(f);
    end
  endfunction

  function automatic bit all_done();
    return (tx_q.size() == 0) && (cur == null) && (lkup_q.size() == 0) && (hdr_q.size() == 0) &&
           (pass_q.size() == 0) && (rpl_q.size() == 0) && (acc_q.size() == 0) &&
           (credit_intake_q.size() == 0) && (retire_q.size() == 0) && (stat_q.size() == 0) &&
           (rel_q.size() == 0) && (len_q.size() == 0) && (dec_q.size() == 0) &&
           (late_q.size() == 0);
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  function automatic void drive_beat(Frame f, int b);
    int n;
    n = f.len - 64 * b;
    if (n > 64) n = 64;
    for (int j = 0; j < 64; j++) begin
      s_tdata[8*j+:8] = (j < n) ? f.data[64*b+j] : 8'($urandom);
      s_tkeep[j]      = (j < n);
    end
    s_tlast = (64 * (b + 1) >= f.len);
  endfunction

  task automatic drive_inputs();
    if (stall_pattern == StallRandom) begin
      pass_ready = (roll() < pass_ready_pct);
      rpl_ready  = (roll() < rpl_ready_pct);
    end else begin
      pass_ready = pass_stall.next(cycle, pass_valid, pass_pos, pass_taken);
      rpl_ready  = rpl_stall.next(cycle, rpl_valid, rpl_pos, rpl_taken);
    end
    if (roll() < ver_toggle_pct) live_ver = !live_ver;

    // Decisions in lookup order, each when due
    dec_valid = 1'b0;
    dec       = pna_decision_t'({$urandom, $urandom, $urandom});  // garbage while not valid
    if (dec_q.size() != 0 && dec_due[0] <= cycle) begin
      dec_valid          = 1'b1;
      dec                = dec_q[0].dec;
      dec_q[0].dec_cycle = cycle;
      if (cycle - dec_q[0].beat_cycle[0] >= 30) dec_late++;
      void'(dec_q.pop_front());
      void'(dec_due.pop_front());
    end

    // Ingress beat, held until accepted
    if (!presenting && !in_reset) begin
      if (cur == null && tx_q.size() != 0) begin
        cur      = tx_q.pop_front();
        cur_beat = 0;
      end
      if (cur != null && roll() >= gap_pct) presenting = 1'b1;
    end
    if (presenting) begin
      s_tvalid = 1'b1;
      drive_beat(cur, cur_beat);
    end else begin
      s_tvalid = 1'b0;
      s_tlast  = 1'($urandom);
      s_tkeep  = '1;
      for (int j = 0; j < 16; j++) s_tdata[32*j+:32] = $urandom;
    end
  endtask

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  task automatic check_input();
    if (!init_done && s_tready) fail("tready high before init_done");
    if (s_tvalid && !s_tready && init_done && cycle > init_cycle + 1) begin
      stall_cycles++;
      if (cycle - outbuf_full_cycle > stall_lag_max) stall_lag_max = cycle - outbuf_full_cycle;
      if (check_stall_cause && cycle - outbuf_full_cycle > StallLag)
        fail($sformatf("input held %0d cycles after a full buffer", cycle - outbuf_full_cycle));
    end
    if (s_tready && first_ready_cycle < 0) first_ready_cycle = cycle;
    if (s_tvalid && s_tready) begin
      accepted_beats++;
      cur.beat_cycle.push_back(cycle);
      if (cur_beat == 0) frame_started(cur);
      cur_beat++;
      presenting = 1'b0;
      if (cur_beat == cur.beats()) cur = null;
    end
  endtask

  task automatic check_lookup();
    Frame f;
    int   delay;
    int   due;
    if (!lkup_valid) return;
    if (lkup_q.size() == 0) fail("lookup for a frame that is not looked up");
    f = lkup_q.pop_front();
    if (cycle != f.beat_cycle[0] + 1) begin
      fail($sformatf(
           "frame %0d lookup at cycle %0d, first beat at %0d", f.id, cycle, f.beat_cycle[0]));
    end
    if (last_lkup_cycle == cycle - 1) fail("lookups in consecutive cycles");
    last_lkup_cycle = cycle;
    for (int i = 0; i < 16; i++) begin
      if (lkup.da[127-8*i-:8] != f.data[38+i])
        fail($sformatf("frame %0d lookup DA byte %0d", f.id, i));
    end
    for (int i = 0; i < 8; i++) begin
      if (lkup.sa_pfx[63-8*i-:8] != f.data[22+i])
        fail($sformatf("frame %0d lookup SA byte %0d", f.id, i));
    end
    if (lkup.tag != {f.data[60], f.data[61]}) fail($sformatf("frame %0d lookup tag", f.id));
    if (lkup.ver != live_ver) fail($sformatf("frame %0d lookup version", f.id));
    f.ver        = lkup.ver;
    f.lkup_cycle = cycle;

    // Decision in order, after a random delay
    if (stall_pattern == StallRandom) delay = $urandom_range(dec_max, dec_min);
    else delay = stalled_delay();
    due          = cycle + delay;
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    dec_q.push_back(f);
    dec_due.push_back(due);
  endtask

  task automatic check_header();
    Frame f;
    if (!hdr_valid) return;
    if (hdr_q.size() == 0) fail("header report without a lookup");
    f = hdr_q.pop_front();
    if (f.lkup_cycle >= cycle) fail($sformatf("frame %0d header report before its lookup", f.id));
    // A header over 192 bytes may be reported as soon as its size is known
    if (f.beat_cycle.size() <= f.hdr_end_beat) begin
      if (f.h <= 192) fail($sformatf("frame %0d header report early", f.id));
    end else begin
      if (cycle - f.beat_cycle[f.hdr_end_beat] > hdr_delay_max) begin
        hdr_delay_max = cycle - f.beat_cycle[f.hdr_end_beat];
      end
    end
    if (f.beat_cycle.size() > f.hdr_end_beat && cycle > f.beat_cycle[f.hdr_end_beat] + 2) begin
      fail($sformatf(
           "frame %0d header report at %0d, header done at %0d",
           f.id,
           cycle,
           f.beat_cycle[f.hdr_end_beat]
           ));
    end
    if (hdr.malformed != f.malformed) begin
      fail($sformatf(
           "frame %0d malformed %0b, expected %0b (checks 0x%0h)",
           f.id,
           hdr.malformed,
           f.malformed,
           f.bad_mask
           ));
    end
    if (!f.malformed) begin
      if (hdr.da_match != f.da_match) fail($sformatf("frame %0d da_match %0b", f.id, hdr.da_match));
      if (hdr.sl_zero != f.sl_zero) fail($sformatf("frame %0d sl_zero %0b", f.id, hdr.sl_zero));
      if (int'(hdr.hdr_bytes) != f.h)
        fail($sformatf("frame %0d hdr_bytes %0d", f.id, hdr.hdr_bytes));
      if (int'(hdr.pay_bytes) != f.pay_bytes) begin
        fail($sformatf("frame %0d pay_bytes %0d, expected %0d", f.id, hdr.pay_bytes, f.pay_bytes));
      end
    end
  endtask

  function automatic void check_fields(Frame f, pna_acc_beat_t b);
    if (b.first != f.dec.first || b.complete != f.dec.complete || b.op != f.dec.op ||
        b.typ != f.dec.typ || b.sat != f.dec.sat || b.qid != f.dec.qid || b.slot != f.dec.slot) begin
      fail($sformatf("frame %0d acc beat %0d decision fields", f.id, acc_pos));
    end
  endfunction

  task automatic check_acc();
    Frame f;
    int   hb;
    int   k;
    int   pos;
    int   data_beats;
    bit   exp_wr;
    if (!acc_valid) return;
    if (acc_q.size() == 0) fail("accumulator beat without a frame");
    f  = acc_q[0];
    hb = f.hdr_beats();
    check_fields(f, acc);
    // A completing frame is announced with its first accumulator beat, unless its length verdict is
    // already bad by then. Such a frame gets neither cmpl_rel nor cmpl_len.
    if (acc_pos == 0 && f.dec.complete && !f.rel_seen) begin
      if (!f.len_err || rel_q.size() == 0 || rel_q[0].id != f.id || len_q.size() == 0 ||
          len_q[0].id != f.id)
        fail($sformatf("frame %0d first acc beat before cmpl_rel", f.id));
      void'(rel_q.pop_front());
      void'(len_q.pop_front());
      rel_skipped++;
    end
    if (acc_pos == 0 && f.beat_cycle.size() < f.beats()) cut_through++;
    if (acc_pos == 0 && (release_delay_min < 0 || cycle - f.dec_cycle < release_delay_min)) begin
      release_delay_min = cycle - f.dec_cycle;
    end
    if (acc_pos < hb) begin
      if (!acc.hdr || int'(acc.idx_hdr) != acc_pos)
        fail($sformatf("frame %0d header beat %0d", f.id, acc_pos));
      if (acc.line != LineW'(int'(f.dec.slot_line) + acc_pos))
        fail($sformatf("frame %0d header line", f.id));
      if (acc.wr != f.dec.complete) fail($sformatf("frame %0d header wr", f.id));
      for (int j = 0; j < 64; j++) begin
        pos = 64 * acc_pos + j;
        if (pos < f.len && acc.data[8*j+:8] != f.data[pos]) begin
          fail($sformatf(
               "frame %0d header beat %0d byte %0d: %02h, expected %02h",
               f.id,
               acc_pos,
               j,
               acc.data[8*j+:8],
               f.data[pos]
               ));
        end
      end
    end else begin
      k      = acc_pos - hb;
      exp_wr = (k < int'(f.dec.lines)) && (64 * k < f.pay_bytes);
      if (acc.hdr) fail($sformatf("frame %0d data beat %0d marked header", f.id, k));
      // Past the slot's lines a beat is never written, and nothing reads its index
      if (k < int'(f.dec.lines) && int'(acc.idx_data) != k)
        fail($sformatf("frame %0d idx_data %0d", f.id, acc.idx_data));
      if (acc.line != LineW'(int'(f.dec.slot_line) + HdrLines + k)) begin
        fail($sformatf("frame %0d data beat %0d line %0d", f.id, k, acc.line));
      end
      if (acc.guard != GuardW'(int'(f.dec.guard_line) + k))
        fail($sformatf("frame %0d data beat %0d guard", f.id, k));
      if (acc.wr != exp_wr) begin
        fail($sformatf("frame %0d data beat %0d wr %0b, expected %0b", f.id, k, acc.wr, exp_wr));
      end
      for (int j = 0; j < 64; j++) begin
        pos = f.h + 64 * k + j;
        if (pos < f.len && acc.data[8*j+:8] != f.data[pos]) begin
          fail($sformatf(
               "frame %0d data beat %0d byte %0d: %02h, expected %02h",
               f.id,
               k,
               j,
               acc.data[8*j+:8],
               f.data[pos]
               ));
        end
      end
    end
    // Once the last beat is written (one cycle after it is accepted) the rest of the
    // frame leaves on consecutive cycles: written + 1 read, + 1 head, + 1 register.
    if (acc_pos > 0 && cycle != acc_prev_cycle + 1 && f.beat_cycle.size() == f.beats() &&
        cycle >= f.beat_cycle[f.beats()-1] + 5) begin
      fail($sformatf(
           "frame %0d acc beats not consecutive after its tail was in (%0d, %0d)",
           f.id,
           acc_prev_cycle,
           cycle
           ));
    end
    acc_prev_cycle = cycle;
    acc_pos++;
    if (acc.last) begin
      if (acc.len_err != f.len_err) fail($sformatf("frame %0d acc len_err %0b", f.id, acc.len_err));
      data_beats = acc_pos - hb;
      if (!f.len_err) begin
        if (data_beats != int'(f.dec.lines))
          fail($sformatf("frame %0d has %0d data beats", f.id, data_beats));
      end else if (data_beats > (f.len - f.h + 63) / 64 || data_beats < (f.len - f.h) / 64) begin
        fail($sformatf("frame %0d short or long frame has %0d data beats", f.id, data_beats));
      end
      void'(acc_q.pop_front());
      acc_pos = 0;
    end else begin
      if (acc.len_err) fail($sformatf("frame %0d len_err before the last beat", f.id));
      if (acc_pos >= f.beats() + 1) fail($sformatf("frame %0d too many acc beats", f.id));
    end
  endtask

  task automatic check_release_events();
    Frame f;
    if (cmpl_rel_valid) begin
      if (rel_q.size() == 0) fail("cmpl_rel without a completing frame");
      f = rel_q.pop_front();
      if (cmpl_rel.qid != f.dec.qid || cmpl_rel.slot != f.dec.slot)
        fail($sformatf("frame %0d cmpl_rel", f.id));
      f.rel_seen  = 1'b1;
      f.rel_cycle = cycle;
    end
    if (cmpl_len_valid) begin
      if (len_q.size() == 0) fail("cmpl_len without a completing frame");
      f = len_q.pop_front();
      if (!f.rel_seen) fail($sformatf("frame %0d cmpl_len before cmpl_rel", f.id));
      if (f.rel_cycle == cycle) len_same++;
      else len_late++;
      if (cmpl_len_ok != !f.len_err)
        fail($sformatf("frame %0d cmpl_len_ok %0b", f.id, cmpl_len_ok));
    end
  endtask

  function automatic void check_raw(Frame f, pna_beat_t b, int pos, string port);
    int n;
    n = f.len - 64 * pos;
    if (n > 64) n = 64;
    if (n <= 0) fail($sformatf("frame %0d %s beat %0d past the end", f.id, port, pos));
    if (b.last != (64 * (pos + 1) >= f.len))
      fail($sformatf("frame %0d %s beat %0d last %0b (%0d bytes)", f.id, port, pos, b.last, f.len));
    if (int'(b.len_m1) != n - 1)
      fail($sformatf(
           "frame %0d %s beat %0d len_m1 %0d, expected %0d", f.id, port, pos, b.len_m1, n - 1));
    for (int j = 0; j < n; j++) begin
      if (b.data[8*j+:8] != f.data[64*pos+j])
        fail($sformatf(
             "frame %0d %s beat %0d byte %0d: %02h, expected %02h",
             f.id,
             port,
             pos,
             j,
             b.data[8*j+:8],
             f.data[64*pos+j]
             ));
    end
  endfunction

  task automatic check_outputs();
    Frame f;
    if (pass_valid && !pass_ready) pass_stalls[(pass_pos > 2) ? 2 : pass_pos]++;
    if (rpl_valid && !rpl_ready) rpl_stalls[(rpl_pos > 2) ? 2 : rpl_pos]++;
    if (pass_valid && pass_ready) pass_taken++;
    if (rpl_valid && rpl_ready) rpl_taken++;
    if (pass_valid && pass_ready) begin
      if (pass_q.size() == 0) fail("pass-through beat without a frame");
      f = pass_q[0];
      check_raw(f, pass_beat, pass_pos, "pass");
      if (pass_retire != (pass_beat.last && f.lkup))
        fail($sformatf("frame %0d pass retire tag on beat %0d", f.id, pass_pos));
      if (pass_retire && pass_ver != f.ver) fail($sformatf("frame %0d pass retire version", f.id));
      pass_pos++;
      if (pass_beat.last) begin
        void'(pass_q.pop_front());
        pass_pos = 0;
      end
    end
    if (rpl_valid && rpl_ready) begin
      if (rpl_q.size() == 0) fail("replica beat without a frame");
      f = rpl_q[0];
      check_raw(f, rpl_beat.beat, rpl_pos, "rpl");
      if (rpl_beat.ver != f.ver || rpl_beat.gid != f.dec.gid || rpl_beat.grp != f.dec.grp) begin
        fail($sformatf("frame %0d rpl fields", f.id));
      end
      if (int'(rpl_beat.frame_bytes) != ((f.stated > 65535) ? 65535 : f.stated)) begin
        fail($sformatf("frame %0d rpl frame_bytes %0d", f.id, rpl_beat.frame_bytes));
      end
      if (rpl_beat.len_err != (rpl_beat.beat.last && f.len_err))
        fail($sformatf("frame %0d rpl len_err", f.id));
      rpl_pos++;
      if (rpl_beat.beat.last) begin
        void'(rpl_q.pop_front());
        rpl_pos = 0;
      end
    end
    // The late latch of an accepted contribution comes by the end of its release at the latest
    if (late_latch_valid) begin
      if (late_q.size() == 0) fail("late latch without a contribution");
      f = late_q.pop_front();
      if (late_latch_qid != f.dec.qid)
        fail($sformatf("frame %0d late latch of queue %0d", f.id, late_latch_qid));
    end
    if (credit_intake_valid) begin
      if (credit_intake_q.size() == 0) fail("credit record without a frame");
      f = credit_intake_q.pop_front();
      if (credit_intake.qid != f.dec.qid || credit_intake.len_err != f.len_err)
        fail($sformatf(
             "frame %0d credit_intake qid %0d len_err %0b, expected %0d %0b",
             f.id,
             credit_intake.qid,
             credit_intake.len_err,
             f.dec.qid,
             f.len_err
             ));
      if (f.len >= f.h + 8) begin
        if (credit_intake.rec_qid != {f.data[f.h], f.data[f.h+1]} || credit_intake.rec_epoch != {f.data[f.h+2], f.data[f.h+3]} ||
            credit_intake.rec_count != {f.data[f.h+4], f.data[f.h+5], f.data[f.h+6], f.data[f.h+7]} ||
            credit_intake.tag_ok != ({f.data[f.h+2], f.data[f.h+3]} == {f.data[60], f.data[61]})) begin
          fail($sformatf(
               "frame %0d credit record %h %h %h", f.id, credit_intake.rec_qid, credit_intake.rec_epoch, credit_intake.rec_count
               ));
        end
      end
    end
    if (retire_valid) begin
      if (retire_q.size() == 0) fail("retire without a frame");
      f = retire_q.pop_front();
      if (retire_ver != f.ver) fail($sformatf("frame %0d retire version", f.id));
      if (f.beat_cycle.size() != f.beats())
        fail($sformatf("frame %0d retired before its last beat", f.id));
    end
    if (stat_in_valid) begin
      if (stat_in.id != CntFramesIn || stat_in.qid_valid) fail("stat_in event");
      stat_in_count++;
    end
    if (stat_rel_valid) begin
      if (stat_q.size() == 0) fail("late length error without a frame");
      f = stat_q.pop_front();
      if (stat_rel.id != CntErrLength) fail($sformatf("frame %0d stat id", f.id));
      if (stat_rel.qid_valid != (f.steer != SteerRepl))
        fail($sformatf("frame %0d stat qid_valid", f.id));
      if (stat_rel.qid_valid && stat_rel.qid != f.dec.qid)
        fail($sformatf("frame %0d stat qid", f.id));
    end
  endtask

  // A beat on offer stays on offer, unchanged, until it is taken. Bytes past its length may change.
  bit            pass_waited;
  bit            rpl_waited;
  pna_beat_t     pass_held;
  logic          pass_held_retire;
  logic          pass_held_ver;
  pna_rpl_beat_t rpl_held;

  function automatic bit same_beat(pna_beat_t a, pna_beat_t b);
    if (a.last !== b.last || a.len_m1 !== b.len_m1) return 1'b0;
    for (int j = 0; j <= int'(b.len_m1); j++) begin
      if (a.data[8*j+:8] !== b.data[8*j+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_holds();
    if (pass_waited) begin
      if (!pass_valid) fail($sformatf("pass-through valid withdrawn at beat %0d", pass_pos));
      if (!same_beat(pass_beat, pass_held) || pass_retire !== pass_held_retire ||
          (pass_retire && pass_ver !== pass_held_ver))
        fail($sformatf("pass-through beat %0d changed while it waited for ready", pass_pos));
    end
    if (rpl_waited) begin
      if (!rpl_valid) fail($sformatf("replica valid withdrawn at beat %0d", rpl_pos));
      if (!same_beat(rpl_beat.beat, rpl_held.beat) || rpl_beat.ver !== rpl_held.ver ||
          rpl_beat.gid !== rpl_held.gid || rpl_beat.grp !== rpl_held.grp ||
          rpl_beat.frame_bytes !== rpl_held.frame_bytes || rpl_beat.len_err !== rpl_held.len_err)
        fail($sformatf("replica beat %0d changed while it waited for ready", rpl_pos));
    end
    pass_waited      = pass_valid && !pass_ready;
    pass_held        = pass_beat;
    pass_held_retire = pass_retire;
    pass_held_ver    = pass_ver;
    rpl_waited       = rpl_valid && !rpl_ready;
    rpl_held         = rpl_beat;
  endtask

  // ---------------------------------------------------------------------------
  // CYCLE LOOP
  // ---------------------------------------------------------------------------
  always begin
    @(negedge clk);
    drive_inputs();
    #1;
    if (rst_n) begin
      check_holds();
      check_input();
      check_release_events();
      check_lookup();
      check_header();
      check_acc();
      check_outputs();
    end else begin
      pass_waited = 1'b0;
      rpl_waited  = 1'b0;
      if (s_tready || lkup_valid || hdr_valid || acc_valid || pass_valid || rpl_valid || credit_intake_valid ||
          retire_valid || cmpl_rel_valid || cmpl_len_valid || stat_in_valid || stat_rel_valid) begin
        fail("output active in reset");
      end
    end
    // Occupancy probes for the sizing report and the stall cause
    if (int'(dut.count_q) > fifo_max) fifo_max = int'(dut.count_q);
    if (int'(dut.u_release.u_out.count_q) > outbuf_max)
      outbuf_max = int'(dut.u_release.u_out.count_q);
    begin
      int beats;
      beats = int'(dut.u_release.u_out.count_q) + int'(dut.u_release.u_out.u_skid.full_q[0]) +
          int'(dut.u_release.u_out.u_skid.full_q[1]);
      if (beats > outbuf_beats_max) outbuf_beats_max = beats;
    end
    if (!dut.u_release.u_out.in_ready_o) outbuf_full_cycle = cycle;
    cycle++;
    if (cycle > max_cycles) fail("watchdog expired");
  end

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  function automatic Frame make(bytes_t data);
    Frame f;
    f = new(next_id, data);
    next_id++;
    return f;
  endfunction

  function automatic void set_dec(Frame f, pna_steer_e steer);
    f.dec            = '0;
    f.dec.steer      = steer;
    f.dec.qid        = 8'($urandom);
    f.dec.qid_valid  = 1'b1;
    f.dec.slot       = 8'($urandom);
    f.dec.slot_line  = 12'($urandom);
    f.dec.guard_line = 10'($urandom);
    f.dec.lines      = LinesW'(f.pay_bytes / 64);
    f.dec.first      = 1'($urandom);
    f.dec.complete   = 1'($urandom);
    f.dec.op         = pna_op_e'($urandom_range(5, 0));
    f.dec.typ        = pna_type_e'($urandom_range(3, 0));
    f.dec.sat        = (f.dec.op == OpSum) ? 1'($urandom) : 1'b0;
    f.dec.gid        = 8'($urandom);
    f.dec.grp.base   = 11'($urandom);
    f.dec.grp.count  = 7'($urandom_range(64, 1));
  endfunction

  function automatic void send(Frame f);
    tx_q.push_back(f);
  endfunction

  // A well-formed contribution: segments, TLV words and payload lines
  function automatic Frame contribution(int segments, int tlv_words, int lines, pna_steer_e steer);
    FrameCfg c;
    Frame    f;
    c = new();
    c.sl = $urandom_range(segments - 1, 0);
    c.set_segments(segments, tlv_words);
    c.pay_len = 64 * lines;
    f = make(build_frame(c));
    set_dec(f, steer);
    return f;
  endfunction

  // Any SRH frame at random, well formed or not
  function automatic Frame random_frame();
    FrameCfg c;
    Frame    f;
    int      kind;
    int      segments;
    kind = roll();
    c    = new();
    if (kind < 15) begin
      f = make(build_other($urandom_range(4, 0), $urandom_range(300, 1)));
      set_dec(f, SteerPass);
      return f;
    end
    segments = $urandom_range(8, 1);
    c.sl     = $urandom_range(segments - 1, 0);
    c.set_segments(segments, $urandom_range(16 - 2 * segments, 0));
    c.pay_len = 64 * $urandom_range(8, 1);
    if (kind < 30) c.pay_len = 16;
    if (kind >= 90) c.len_delta = $urandom_range(80, 0) - 40;
    if (kind >= 95) c.hel = $urandom_range(20, 0);
    f = make(build_frame(c));
    set_dec(f, pna_steer_e'($urandom_range(4, 0)));
    if (f.malformed) f.dec.steer = SteerDrop;
    if (f.dec.steer == SteerAccum && f.pay_bytes % 64 != 0) f.dec.steer = SteerPass;
    return f;
  endfunction

  // Any frame of any kind: every steer and header size, payloads of 1 to 32 lines, non-SRH frames
  // up to 1,600 bytes, some cut or padded past their stated length, some malformed
  function automatic Frame any_frame();
    FrameCfg c;
    Frame    f;
    int      kind;
    int      segments;
    kind = roll();
    if (kind < 15) begin
      f = make(build_other($urandom_range(4, 0),
                           (roll() < 70) ? $urandom_range(200, 1) : $urandom_range(1600, 1)));
      set_dec(f, SteerPass);
      return f;
    end
    c        = new();
    segments = $urandom_range(8, 1);
    c.sl     = $urandom_range(segments - 1, 0);
    c.set_segments(segments, $urandom_range(16 - 2 * segments, 0));
    c.pay_len = 64 * ((roll() < 75) ? $urandom_range(4, 1) : $urandom_range(32, 5));
    if (kind < 30) c.pay_len = 16;
    if (kind >= 90) c.len_delta = $urandom_range(160, 0) - 80;
    if (kind >= 96) c.hel = $urandom_range(20, 0);
    f = make(build_frame(c));
    set_dec(f, pna_steer_e'($urandom_range(4, 0)));
    if (f.malformed) f.dec.steer = SteerDrop;
    if (f.dec.steer == SteerAccum && f.pay_bytes % 64 != 0) f.dec.steer = SteerPass;
    return f;
  endfunction

  // Decision delay under a stall pattern. A late decision holds the frame at the head of the
  // ingress FIFO, so the decisions follow the pattern of the pass-through consumer.
  function automatic int stalled_delay();
    int delay;
    delay = $urandom_range(dec_max, dec_min);
    unique case (pass_stall.active)
      StallLong: if (roll() < 8) delay = $urandom_range(100, 30);
      StallBubble: if (roll() < 30) delay++;
      StallAlternate: begin
        dec_short = !dec_short;
        delay     = dec_short ? dec_min : dec_max;
      end
      default: ;
    endcase
    return delay;
  endfunction

  task automatic run_cycles(int n);
    repeat (n) @(negedge clk);
    #2;
  endtask

  task automatic wait_done(int tail_cycles);
    while (!all_done()) run_cycles(1);
    run_cycles(tail_cycles);
    if (!all_done()) fail("output after the expected frames");
  endtask

  // With wait_beat, a frame is presented before init ends and the task returns once
  // the first ready cycle has been seen.
  task automatic reset_dut(int init_delay, bit wait_beat);
    @(negedge clk);
    #2;
    rst_n     = 1'b0;
    init_done = 1'b0;
    in_reset  = 1'b1;
    clear_expectations();
    frames_started    = 0;
    stat_in_count     = 0;
    first_ready_cycle = -1;
    run_cycles(3);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    if (wait_beat) begin
      probe_frame = contribution(2, 2, 2, SteerAccum);
      send(probe_frame);
      gap_pct = 0;
    end
    run_cycles(init_delay);
    init_done  = 1'b1;
    init_cycle = cycle;
    if (wait_beat) begin
      while (first_ready_cycle < 0) run_cycles(1);
      run_cycles(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // One frame for one malformed check, or for a header field
  function automatic Frame hdr_case(int hel, int last_entry, int sl, bit da_is_seg, int pay_len,
                                    int plen_delta, int total_len, int expect_mask,
                                    int da_flip = -1);
    FrameCfg c;
    Frame    f;
    c            = new();
    c.da_flip    = da_flip;
    c.hel        = hel;
    c.last_entry = last_entry;
    c.sl         = sl;
    c.da_is_seg  = da_is_seg;
    c.pay_len    = pay_len;
    c.plen_delta = plen_delta;
    c.total_len  = total_len;
    f            = make(build_frame(c));
    if (!f.lkup) fail($sformatf("case frame %0d is not looked up", f.id));
    if (f.bad_mask != expect_mask) begin
      fail($sformatf(
           "case frame %0d fails checks 0x%0h, intended 0x%0h", f.id, f.bad_mask, expect_mask));
    end
    set_dec(f, f.malformed ? SteerDrop : SteerPass);
    return f;
  endfunction

  task automatic test_malformed();
    // Well formed, then each check alone
    send(hdr_case(4, 1, 1, 1, 64, 0, -1, 0));
    send(hdr_case(18, 8, 1, 1, 64, 0, -1, BadLastEntry | BadHdrSize));  // 9 segments need H > 192
    send(hdr_case(16, 8, 1, 1, 64, 0, -1, BadLastEntry | BadSrhSize));  // or a short SRH
    send(hdr_case(6, 2, 3, 1, 64, 0, -1, BadSl));
    send(hdr_case(7, 3, 1, 1, 64, 0, -1, BadSrhSize));
    send(hdr_case(1, 0, 0, 1, 64, 0, -1, BadSrhSize));  // H = 70
    send(hdr_case(0, 0, 0, 1, 64, 0, -1, BadSrhSize));  // H = 62, header in one beat
    send(hdr_case(17, 1, 1, 1, 64, 0, -1, BadHdrSize));
    send(hdr_case(4, 1, 1, 1, 0, -8, -1, BadPlen));
    send(hdr_case(4, 1, 1, 1, 0, -40, -1, BadPlen));
    send(hdr_case(4, 1, 1, 1, 64, 0, 93, BadShort));  // H = 94
    send(hdr_case(10, 2, 1, 1, 64, 0, 100, BadShort));  // H = 142, ends in beat 1
    send(hdr_case(10, 2, 1, 1, 64, 0, 141, BadShort));  // ends one byte short in beat 2
    send(hdr_case(10, 2, 1, 1, 64, 0, 142, 0));  // ends exactly at H
    send(hdr_case(16, 7, 7, 1, 64, 0, 65, BadShort));  // smallest looked-up frame
    // DA against every segment position, matching and differing in each byte
    for (int sl = 0; sl < 8; sl++) begin
      send(hdr_case(16, 7, sl, 1, 64, 0, -1, 0));
      for (int b = 0; b < 16; b++) send(hdr_case(16, 7, sl, 0, 64, 0, -1, 0, b));
    end
    for (int sl = 0; sl < 3; sl++) begin
      send(hdr_case(2 * (sl + 1), sl, sl, 1, 128, 0, -1, 0));
      send(hdr_case(2 * (sl + 1), sl, sl, 0, 128, 0, -1, 0));
    end
    wait_done(50);
  endtask

  task automatic test_length();
    int deltas[] = '{1, 63, 64, 100, -1, -63, -64, -200};
    pna_steer_e steers[3] = '{SteerAccum, SteerCredit, SteerRepl};
    foreach (deltas[i]) begin
      for (int s = 0; s < 3; s++) begin
        FrameCfg c;
        Frame    f;
        c = new();
        c.set_segments($urandom_range(4, 1), $urandom_range(6, 0));
        c.sl        = 0;
        c.pay_len   = (steers[s] == SteerCredit) ? 16 : 256;
        c.len_delta = deltas[i];
        f           = make(build_frame(c));
        set_dec(f, steers[s]);
        f.dec.complete = 1'b1;
        if (!f.len_err) fail($sformatf("length case frame %0d", f.id));
        // A credit frame cut before byte H is malformed and dropped, not a length case
        if (!f.malformed) send(f);
      end
    end
    // Ends exactly at H, and a long tail past a short stated length
    begin
      FrameCfg c;
      Frame    f;
      c = new();
      c.set_segments(2, 3);
      c.pay_len = 128;
      c.len_delta = -128;
      f = make(build_frame(c));
      set_dec(f, SteerAccum);
      f.dec.complete = 1'b1;
      send(f);
      c = new();
      c.set_segments(1, 0);
      c.pay_len = 64;
      c.len_delta = 64 * 20 + 5;
      f = make(build_frame(c));
      set_dec(f, SteerAccum);
      send(f);
    end
    // A stated length past 65,535 bytes saturates the replica frame size
    begin
      FrameCfg c;
      Frame    f;
      c = new();
      c.set_segments(2, 0);
      c.pay_len    = 128;
      c.plen_delta = 65535 - 40 - 128;
      f = make(build_frame(c));
      set_dec(f, SteerRepl);
      if (f.stated <= 65535) fail("saturation case");
      send(f);
    end
    // References with the right length
    repeat (6) send(contribution($urandom_range(8, 1), 0, $urandom_range(4, 1), SteerAccum));
    wait_done(50);
  endtask

  // The release's data-line index saturates on a contribution with a 140-line tail, and the intake's
  // beat index on frames of more than 2,048 beats
  task automatic test_long();
    FrameCfg c;
    Frame    f;
    c = new();
    c.set_segments(1, 0);
    c.pay_len   = 64;
    c.len_delta = 64 * 140 + 5;
    f = make(build_frame(c));
    set_dec(f, SteerAccum);
    send(f);
    f = make(build_other(0, 64 * 2100 + 9));
    set_dec(f, SteerPass);
    send(f);
    c = new();
    c.set_segments(2, 0);
    c.pay_len   = 128;
    c.len_delta = 64 * 2100;
    f = make(build_frame(c));
    set_dec(f, SteerRepl);
    send(f);
    repeat (4) send(contribution($urandom_range(8, 1), 0, $urandom_range(4, 1), SteerAccum));
    wait_done(50);
  endtask

  task automatic test_passthru();
    for (int len = 1; len <= 64; len++) begin
      FrameCfg c;
      Frame    f;
      c = new();
      c.total_len = len;
      f = make(build_frame(c));
      set_dec(f, SteerPass);
      if (f.lkup) fail("one-beat frame looked up");
      send(f);
    end
    for (int i = 0; i < 120; i++) begin
      Frame f;
      f = make(build_other(i % 4, $urandom_range(400, 1)));
      set_dec(f, SteerPass);
      if (f.lkup) fail("non-SRH frame looked up");
      send(f);
    end
    wait_done(50);
  endtask

  task automatic test_hdrbeats();
    for (int rep = 0; rep < 3; rep++) begin
      // one beat: H = 62
      send(hdr_case(0, 0, 0, 1, 64, 0, -1, BadSrhSize));
      // two and three beats, with TLVs
      for (int hel = 2; hel <= 16; hel++) begin
        int segs;
        segs = $urandom_range((hel / 2 > 8) ? 8 : hel / 2, 1);
        begin
          FrameCfg c;
          Frame    f;
          c = new();
          c.sl = $urandom_range(segs - 1, 0);
          c.set_segments(segs, hel - 2 * segs);
          c.da_is_seg = (roll() < 80);
          c.pay_len = 64 * $urandom_range(3, 1);
          f = make(build_frame(c));
          if (f.h != 62 + 8 * hel || f.malformed) fail("header case");
          set_dec(f, SteerAccum);
          send(f);
        end
      end
    end
    wait_done(50);
  endtask

  task automatic test_realign();
    int line_set[] = '{1, 2, 3, 7, 32};
    for (int hel = 2; hel <= 16; hel++) begin
      foreach (line_set[i]) begin
        int   segs;
        Frame f;
        segs = $urandom_range((hel / 2 > 8) ? 8 : hel / 2, 1);
        f = contribution(segs, hel - 2 * segs, line_set[i], SteerAccum);
        if (f.h != 62 + 8 * hel) fail("realign case");
        send(f);
      end
    end
    wait_done(50);
  endtask

  task automatic test_credit();
    for (int hel = 2; hel <= 16; hel++) begin
      repeat (2) begin
        FrameCfg c;
        Frame    f;
        int      segs;
        c    = new();
        segs = (hel == 2) ? 1 : $urandom_range((hel / 2 > 8) ? 8 : hel / 2, 1);
        c.set_segments(segs, hel - 2 * segs);
        c.sl      = $urandom_range(segs - 1, 0);
        c.pay_len = 16;
        f         = make(build_frame(c));
        set_dec(f, SteerCredit);
        send(f);
      end
    end
    // Credit packet layout: one segment, hdr ext len 2, 94 bytes
    repeat (10) begin
      FrameCfg c;
      Frame    f;
      c = new();
      c.set_segments(1, 0);
      c.sl      = 0;
      c.pay_len = 16;
      f         = make(build_frame(c));
      if (f.len != 94) fail("credit packet length");
      set_dec(f, SteerCredit);
      send(f);
    end
    wait_done(50);
  endtask

  task automatic test_steer(int frames, bit need_cut_through);
    repeat (frames) send(random_frame());
    wait_done(100);
    if (need_cut_through && (cut_through == 0 || len_same == 0 || len_late == 0)) begin
      fail($sformatf(
           "release timing not covered: cut-through %0d, cmpl_len same %0d, later %0d",
           cut_through,
           len_same,
           len_late
           ));
    end
  endtask

  task automatic test_backpressure();
    int stalls_before;
    // Pass-through blocked: the FIFO fills and the input stops
    pass_ready_pct = 0;
    gap_pct        = 0;
    for (int i = 0; i < 60; i++) begin
      Frame f;
      f = (i % 3 == 0) ? contribution(2, 1, 4, SteerAccum) : random_frame();
      if (i % 3 == 1) set_dec(f, SteerPass);
      send(f);
    end
    run_cycles(400);
    if (stall_cycles == 0) fail("input never back-pressured with the output blocked");
    if (fifo_max < int'(pna_parse_pkg::FifoDepth) - 2)
      fail($sformatf("ingress FIFO filled to %0d beats only", fifo_max));
    if (outbuf_max != int'(pna_parse_pkg::OutDepth))
      fail($sformatf("output buffer filled to %0d beats only", outbuf_max));
    // 32 beats in the RAM and two in the skid
    if (outbuf_beats_max != 34)
      fail($sformatf("output buffer held at most %0d beats, not 34", outbuf_beats_max));
    stalls_before  = stall_cycles;
    pass_ready_pct = 100;
    wait_done(20);
    // Replica buffer blocked
    rpl_ready_pct = 0;
    for (int i = 0; i < 40; i++)
      send(contribution(3, 0, $urandom_range(6, 1), (i % 2) ? SteerRepl : SteerAccum));
    run_cycles(300);
    if (stall_cycles == stalls_before)
      fail("input never back-pressured with the replica buffer blocked");
    rpl_ready_pct = 100;
    wait_done(20);
    // Random readiness on both
    pass_ready_pct = 30;
    rpl_ready_pct  = 30;
    repeat (150) send(random_frame());
    wait_done(50);
  endtask

  // Pass-through and Replicate frames wait in the output buffer, and the frames behind them leave
  task automatic test_outbuf();
    int held;
    gap_pct           = 0;
    dec_min           = 17;
    dec_max           = 17;
    check_stall_cause = 1'b1;

    // Both targets blocked, and fewer waiting beats than the buffer holds: no stall
    pass_ready_pct    = 0;
    rpl_ready_pct     = 0;
    held              = 0;
    for (int i = 0; i < 80; i++) begin
      Frame f;
      if (i % 3 == 0 && held + 3 <= int'(pna_parse_pkg::OutDepth)) begin
        f = contribution(1, 0, 1, (i % 2 == 0) ? SteerPass : SteerRepl);
        held += f.beats();
      end else begin
        f = contribution($urandom_range(4, 1), 0, $urandom_range(4, 1),
                         (i % 4 == 1) ? SteerDrop : SteerAccum);
      end
      send(f);
    end
    for (int c = 0; c < 2000 && (tx_q.size() != 0 || cur != null); c++) run_cycles(1);
    run_cycles(40);
    if (stall_cycles != 0)
      fail($sformatf("input held %0d cycles with %0d beats waiting", stall_cycles, held));
    if (acc_q.size() != 0) fail("contributions held behind waiting frames");

    // More waiting beats than the buffer holds: the input is held
    repeat (20) send(contribution(1, 0, 1, SteerPass));
    repeat (20) send(contribution(2, 0, 2, SteerAccum));
    run_cycles(300);
    if (stall_cycles == 0) fail("input never held with the output buffer full");
    pass_ready_pct = 100;
    rpl_ready_pct  = 100;
    wait_done(50);

    // Random traffic at full rate with slow targets: every stall follows a full output buffer
    pass_ready_pct = 40;
    rpl_ready_pct  = 40;
    repeat (frame_count) send(random_frame());
    wait_done(50);
    $display(
        "OUTBUF stall_cycles=%0d stall_lag_max=%0d outbuf_max=%0d outbuf_beats_max=%0d fifo_max=%0d",
        stall_cycles, stall_lag_max, outbuf_max, outbuf_beats_max, fifo_max);
  endtask

  task automatic test_spacing();
    gap_pct = 0;
    for (int i = 0; i < 200; i++) begin
      FrameCfg c;
      Frame    f;
      c = new();
      if (i % 2 == 0) begin
        c.set_segments(1, 0);
        c.sl      = 0;
        c.pay_len = 16;  // 94 bytes, two beats
      end else begin
        c.set_segments(2, 0);
        c.sl      = 1;
        c.pay_len = 64;  // 174 bytes, three beats
      end
      f = make(build_frame(c));
      set_dec(f, (i % 4 == 0) ? SteerCredit : SteerDrop);
      send(f);
    end
    wait_done(50);
    if (stall_cycles != 0) fail($sformatf("input stalled %0d cycles at full rate", stall_cycles));
  endtask

  task automatic test_reset();
    for (int r = 0; r < 6; r++) begin
      int   cut_at;
      Frame f;
      repeat (30) send(random_frame());
      cut_at = $urandom_range(150, 5);
      // Reset when a frame is part way in
      run_cycles(cut_at);
      while (!(cur != null && cur_beat > 0)) begin
        if (tx_q.size() == 0) send(contribution(4, 0, 4, SteerAccum));
        run_cycles(1);
      end
      tx_q.delete();
      reset_dut($urandom_range(20, 2), 1'b1);
      // The first beat of a frame waits at the input when init ends
      if (first_ready_cycle != init_cycle) fail("tready did not rise right after init_done");
      f = probe_frame;
      if (f.beat_cycle.size() == 0 || f.beat_cycle[0] != init_cycle) begin
        fail("first beat after init not accepted at once");
      end
      gap_pct = 20;
      repeat (20) send(random_frame());
      wait_done(30);
    end
  endtask

  // Every consumer stalled in one pattern while frames of every kind flow. The monitors check every
  // beat once, in order, with its data and sideband.
  task automatic test_stall();
    bit need_pos[3];
    repeat (frame_count) send(any_frame());
    wait_done(100);
    $display("STALL %s pass stalls %0d/%0d/%0d, replica stalls %0d/%0d/%0d, late decisions %0d,",
             stall_pattern.name(), pass_stalls[0], pass_stalls[1], pass_stalls[2],
             rpl_stalls[0], rpl_stalls[1], rpl_stalls[2], dec_late);
    $display("STALL fifo_max=%0d outbuf_max=%0d outbuf_beats_max=%0d input stalls %0d", fifo_max,
             outbuf_max, outbuf_beats_max, stall_cycles);
    // Stalls at the beats the pattern aims at, on both consumers
    need_pos = '{1'b1, 1'b1, 1'b1};
    if (stall_pattern == StallBoundary) need_pos = '{1'b1, 1'b0, 1'b0};
    if (stall_pattern == StallBeat1) need_pos = '{1'b0, 1'b1, 1'b0};
    // A long stall starts at random, and few of them start at a second beat
    if (stall_pattern == StallLong) need_pos = '{1'b1, 1'b0, 1'b1};
    for (int i = 0; i < 3; i++) begin
      if (need_pos[i] && (pass_stalls[i] == 0 || rpl_stalls[i] == 0))
        fail($sformatf("no stall at beat index %0d on both consumers", i));
    end
    if (stall_pattern inside {StallLong, StallMix} && dec_late == 0)
      fail("no frame waited long for its decision");
    if (outbuf_max == 0) fail("output buffer RAM never used");
  endtask

  task automatic test_intake();
    // Contributions of 512 bytes at full rate, decisions at the budget limit
    gap_pct        = 0;
    pass_ready_pct = 100;
    dec_min        = 17;
    dec_max        = 17;
    for (int i = 0; i < 200; i++) begin
      send(contribution($urandom_range(4, 1), $urandom_range(4, 0), 8, SteerAccum));
      if (i % 10 == 0) send(contribution(1, 0, 1, SteerPass));
    end
    wait_done(50);
    if (stall_cycles != 0) fail($sformatf("input stalled %0d cycles at full rate", stall_cycles));
    $display("INTAKE accepted_beats=%0d stall_cycles=%0d fifo_max=%0d", accepted_beats,
             stall_cycles, fifo_max);
    if (release_delay_min != 1)
      fail($sformatf("decision to first acc beat %0d cycles", release_delay_min));
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "steer";
    max_cycles        = 200000;
    gap_pct           = 20;
    pass_ready_pct    = 80;
    rpl_ready_pct     = 80;
    ver_toggle_pct    = 2;
    dec_min           = 1;
    dec_max           = 17;
    next_id           = 0;
    cycle             = 0;
    last_lkup_cycle   = -10;
    stall_cycles      = 0;
    release_delay_min = -1;
    hdr_delay_max     = 0;
    fifo_max          = 0;
    outbuf_max        = 0;
    outbuf_beats_max  = 0;
    outbuf_full_cycle = -1000;
    stall_lag_max     = 0;
    check_stall_cause = 1'b0;
    frames_started    = 0;
    stat_in_count     = 0;
    cut_through       = 0;
    len_same          = 0;
    rel_skipped       = 0;
    len_late          = 0;
    accepted_beats    = 0;
    init_cycle        = 0;
    first_ready_cycle = -1;
    stall_pattern     = StallRandom;
    dec_short         = 1'b0;
    pass_waited       = 1'b0;
    rpl_waited        = 1'b0;
    pass_taken        = 0;
    rpl_taken         = 0;
    pass_stalls       = '{0, 0, 0};
    rpl_stalls        = '{0, 0, 0};
    dec_late          = 0;
    live_ver          = 1'b0;
    rst_n             = 1'b0;
    init_done         = 1'b0;
    in_reset          = 1'b1;
    s_tvalid          = 1'b0;
    dec_valid         = 1'b0;
    pass_ready        = 1'b0;
    rpl_ready         = 1'b0;
    clear_expectations();
    run_cycles(4);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    run_cycles(5);
    init_done   = 1'b1;
    init_cycle  = cycle;

    frame_count = 1500;
    void'($value$plusargs("frames=%d", frame_count));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("pass_ready=%d", pass_ready_pct));
    void'($value$plusargs("rpl_ready=%d", rpl_ready_pct));
    void'($value$plusargs("dec_min=%d", dec_min));
    void'($value$plusargs("dec_max=%d", dec_max));
    begin
      string name;
      stall_pattern = StallRandom;
      if ($value$plusargs("stall=%s", name)) begin
        stall_pattern = stall_from_name(name);
        if (stall_pattern == StallRandom) fail($sformatf("unknown stall pattern %s", name));
      end
    end
    pass_stall = new(stall_pattern);
    rpl_stall  = new(stall_pattern);

    unique case (test_name)
      "malformed":    test_malformed();
      "length":       test_length();
      "long":         test_long();
      "passthru":     test_passthru();
      "hdrbeats":     test_hdrbeats();
      "realign":      test_realign();
      "credit":       test_credit();
      "steer": begin
        // At full input rate the release runs behind the decisions, so cut-through needs gaps
        test_steer(frame_count, gap_pct > 0 && pass_ready_pct >= 50 && rpl_ready_pct >= 50);
      end
      "backpressure": test_backpressure();
      "spacing":      test_spacing();
      "reset":        test_reset();
      "slowdec": begin
        dec_min = 20;
        dec_max = 60;
        gap_pct = 0;
        test_steer(frame_count, 1'b0);
      end
      "intake":       test_intake();
      "outbuf":       test_outbuf();
      "stall":        test_stall();
      default:        fail("unknown test");
    endcase

    if (stat_in_count != frames_started)
      fail($sformatf("FramesIn %0d for %0d frames", stat_in_count, frames_started));
    $display("LATENCY decision_to_acc_min=%0d header_report_max=%0d", release_delay_min,
             hdr_delay_max);
    $display(
        "PASS %s (%0d frames, %0d cycles, cut-through %0d, cmpl_len same %0d later %0d, unannounced %0d)",
        test_name, frames_started, cycle, cut_through, len_same, len_late, rel_skipped);
    $finish;
  end

endmodule
