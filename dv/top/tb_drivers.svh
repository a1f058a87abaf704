typedef class tb_env;

// AXI4-STREAM INGRESS DRIVER
class tb_axis_driver;
  virtual pna_tb_if vif;
  tb_env env;
  tb_in_frame cur;
  int beat = 0;
  bit valid = 0;
  int gap_pct = 0;  // chance of an idle cycle before each beat
  int idle_pct = 0;  // chance of an idle cycle between frames
  longint unsigned offered = 0;  // cycles with tvalid high
  longint unsigned accepted = 0;
  longint unsigned stalled = 0;
  longint unsigned frames = 0;  // first beats accepted while stalls are counted
  longint unsigned stall_run = 0;  // cycles since the last beat taken while a beat is offered
  longint unsigned beats_taken = 0;
  longint unsigned frame_ends[$];  // beats_taken at the last beat of each recent frame
  bit count_stalls = 0;
  int next_index = 0;

  function int beats_of(tb_in_frame f);
    return (f.frame.size() + BeatBytes - 1) / BeatBytes;
  endfunction

  // frames that ended within the last n beats taken
  function int frames_within(int n);
    int count = 0;
    foreach (frame_ends[i]) if (frame_ends[i] + n > beats_taken) count++;
    return count;
  endfunction

  function bit idle();
    return cur == null;
  endfunction

  function void reset();
    cur   = null;
    beat  = 0;
    valid = 0;
    vif.s_tvalid <= 1'b0;
  endfunction

  // sample the handshake of the cycle that ends now
  function void sample (longint unsigned cycle);
    if (vif.s_tvalid !== 1'b1) return;
    if (vif.s_tready === 1'b1) stall_run = 0;
    else stall_run++;
    if (count_stalls) begin
      offered++;
      if (vif.s_tready === 1'b1) accepted++;
      else stalled++;
    end
    if (vif.s_tready !== 1'b1) return;
    if (beat == 0) begin
      if (count_stalls) frames++;
      cur.first_cycle = cycle;
      env.model.count(CntFramesIn);
    end
    beat++;
    beats_taken++;
    valid = 0;
    if (beat == beats_of(cur)) begin
      frame_ends.push_back(beats_taken);
      if (frame_ends.size() > 256) void'(frame_ends.pop_front());
      cur.last_cycle = cycle;
      env.frame_accepted(cur);
      cur  = null;
      beat = 0;
    end
  endfunction

  function void drive(tb_rng rng);
    logic [DataW-1:0] data;
    logic [BeatBytes-1:0] keep;
    int n;
    if (valid) return;  // held until accepted
    if (cur == null) begin
      if (idle_pct > 0 && rng.chance(idle_pct)) begin
        vif.s_tvalid <= 1'b0;
        return;
      end
      cur = env.next_frame();
      if (cur == null) begin
        vif.s_tvalid <= 1'b0;
        return;
      end
      cur.index = next_index++;
      beat = 0;
    end
    if (gap_pct > 0 && rng.chance(gap_pct)) begin
      vif.s_tvalid <= 1'b0;
      return;
    end
    data = '0;
    keep = '0;
    n = cur.frame.size() - beat * BeatBytes;
    if (n > BeatBytes) n = BeatBytes;
    for (int i = 0; i < n; i++) begin
      data[8*i+:8] = cur.frame[beat*BeatBytes+i];
      keep[i] = 1'b1;
    end
    // bytes past the frame carry noise to catch a design that reads them
    for (int i = n; i < BeatBytes; i++) data[8*i+:8] = rng.next8();
    vif.s_tdata  <= data;
    vif.s_tkeep  <= keep;
    vif.s_tlast  <= (beat == beats_of(cur) - 1);
    vif.s_tvalid <= 1'b1;
    valid = 1;
  endfunction
endclass

// AXI4-STREAM EGRESS MONITOR WITH BACKPRESSURE
typedef enum int {
  StallRandom,  // tready high in ready_pct of the cycles
  StallLong,  // runs of ready cycles between stalls of 30 to 1,500 cycles
  StallBubble,  // one cycle low every 2 to 13 cycles
  StallAlternate,  // high and low in turn
  StallBoundary,  // low while beat 0 of a frame is presented, 1 to hold_max cycles
  StallBeat1,  // the same at beat 1
  StallMixed  // each of the above in turn, for 300 to 3,000 cycles
} stall_mode_e;

class tb_axis_monitor;
  virtual pna_tb_if vif;
  tb_env env;
  bytes_t frame;
  bit in_frame = 0;
  bit gap = 0;
  longint unsigned first_cycle;
  int ready_pct = 100;  // chance that tready is high in a cycle
  bit prev_stall = 0;
  logic [DataW-1:0] prev_data;
  logic [BeatBytes-1:0] prev_keep;
  logic prev_last;
  longint unsigned beats = 0;
  longint unsigned last_beat_cycle = 0;
  int frames = 0;

  // stall patterns, where ready_pct alone does not set tready
  stall_mode_e stall_mode = StallRandom;
  int stop_at = -1;  // tready low from the next time this beat of a frame is due (0 a boundary) on
  bit stopped = 0;
  int hold_max = 6;  // longest stall at a boundary or at beat 1, now and then much longer
  int run_left = 0;  // ready cycles before the next long stall
  int stall_left = 0;
  int mode_left = 0;  // cycles before the mixed pattern picks another
  stall_mode_e mixed_mode = StallRandom;
  bit armed = 1;
  int hold = 0;
  int held = 0;
  bit toggle = 0;

  // what the stalls hit
  longint unsigned stall_cycles = 0;  // tvalid high and tready low
  longint unsigned stall_at_first = 0;  // beat 0 presented and not taken
  longint unsigned stall_at_second = 0;
  longint unsigned stall_at_last = 0;
  bit next_stalled = 0;
  bit frame_stalled = 0;  // the frame now taken was stalled at some beat
  longint unsigned beat_cycles[$];  // cycle of each beat of the frame now taken

  function void reset();
    frame.delete();
    in_frame = 0;
    gap = 0;
    prev_stall = 0;
    armed = 1;
    next_stalled = 0;
  endfunction

  function void sample (longint unsigned cycle);
    logic v = vif.m_tvalid;
    logic r = vif.m_tready;
    if (v === 1'b1 && r !== 1'b1) begin
      int pos = in_frame ? frame.size() / BeatBytes : 0;
      stall_cycles++;
      held++;
      next_stalled = 1;
      if (pos == 0) stall_at_first++;
      if (pos == 1) stall_at_second++;
      if (vif.m_tlast === 1'b1) stall_at_last++;
    end
    if (prev_stall) begin
      if (v !== 1'b1) env.error("m_axis: tvalid dropped before the handshake");
      else if (vif.m_tdata !== prev_data || vif.m_tkeep !== prev_keep || vif.m_tlast !== prev_last)
        env.error("m_axis: beat changed while stalled");
    end
    if (v === 1'b1 && (^vif.m_tkeep === 1'bx || vif.m_tlast === 1'bx))
      env.error("m_axis: tkeep or tlast unknown while tvalid");
    prev_stall = (v === 1'b1) && (r !== 1'b1);
    prev_data  = vif.m_tdata;
    prev_keep  = vif.m_tkeep;
    prev_last  = vif.m_tlast;
    if (v !== 1'b1) begin
      if (in_frame) gap = 1;
      return;
    end
    if (v === 1'b1 && r !== 1'b1 && in_frame) return;
    if (r !== 1'b1) return;
    // handshake
    if (!in_frame) begin
      in_frame = 1;
      gap = 0;
      first_cycle = cycle;
      frame.delete();
      beat_cycles.delete();
      frame_stalled = 0;
    end
    if (next_stalled) frame_stalled = 1;
    next_stalled = 0;
    beat_cycles.push_back(cycle);
    beats++;
    last_beat_cycle = cycle;
    if (vif.m_tlast !== 1'b1 && vif.m_tkeep !== '1)
      env.error("m_axis: partial tkeep on a beat that is not last");
    begin
      bit ended = 0;
      for (int i = 0; i < BeatBytes; i++) begin
        if (vif.m_tkeep[i]) begin
          if (ended) env.error("m_axis: tkeep is not a contiguous low mask");
          frame.push_back(vif.m_tdata[8*i+:8]);
        end else ended = 1;
      end
      if (vif.m_tkeep == '0) env.error("m_axis: beat with no byte kept");
    end
    if (frame.size() <= BeatBytes) env.frame_begin(frame);
    if (vif.m_tlast === 1'b1) begin
      in_frame = 0;
      armed = 1;
      frames++;
      env.frame_out(frame, gap, first_cycle, cycle);
    end
  endfunction

  function void drive(tb_rng rng);
    stall_mode_e mode = stall_mode;
    int pos = in_frame ? frame.size() / BeatBytes : 0;
    bit ready;
    if (stop_at >= 0 && pos == stop_at) stopped = 1;
    if (stop_at < 0) stopped = 0;
    if (stopped) begin
      vif.m_tready <= 1'b0;
      return;
    end
    if (mode == StallMixed) begin
      if (mode_left <= 0) begin
        mixed_mode = stall_mode_e'(rng.range(StallRandom, StallBeat1));
        ready_pct = rng.range(10, 90);
        mode_left = rng.range(300, 3000);
        armed = 1;
      end
      mode_left--;
      mode = mixed_mode;
    end
    case (mode)
      StallLong: begin
        if (stall_left > 0) begin
          stall_left--;
          ready = 0;
        end else if (run_left > 0) begin
          run_left--;
          ready = 1;
        end else begin
          run_left = rng.range(10, 400);
          stall_left = rng.chance(20) ? rng.range(600, 1500) : rng.range(30, 600);
          ready = 0;
        end
      end
      StallBubble: begin
        if (run_left > 0) begin
          run_left--;
          ready = 1;
        end else begin
          run_left = rng.range(1, 12);
          ready = 0;
        end
      end
      StallAlternate: begin
        toggle = !toggle;
        ready  = toggle;
      end
      StallBoundary, StallBeat1: begin
        // a stall of its own at each frame boundary, or at each beat 1, counted in cycles with tvalid high
        if (pos != ((mode == StallBoundary) ? 0 : 1)) begin
          armed = 1;
          ready = 1;
        end else begin
          if (armed) begin
            hold  = rng.chance(5) ? rng.range(40, 300) : rng.range(1, hold_max);
            held  = 0;
            armed = 0;
          end
          ready = held >= hold;
        end
      end
      default: ready = (ready_pct >= 100) ? 1'b1 : rng.chance(ready_pct);
    endcase
    vif.m_tready <= ready;
  endfunction
endclass

// AXI4-LITE MASTER
class tb_axil_req;
  bit write;
  bit [11:0] addr;
  bit [31:0] data;
  bit [3:0] strb = 4'hf;
  bit [1:0] resp;
  bit [31:0] rdata;
  bit done = 0;
  bit aborted = 0;
  longint unsigned start_cycle;
  longint unsigned end_cycle;
  bit aw_done = 0;
  bit w_done = 0;
  bit started = 0;
  int aw_delay = 0;  // cycles before awvalid, and before wvalid, so either channel can lead
  int w_delay = 0;
  int ar_delay = 0;
  // handshake cycles
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned ar_cycle;

  // cycle in which the engine has taken the whole request
  function longint unsigned taken();
    if (!write) return ar_cycle;
    return (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
  endfunction
endclass

class tb_axil_master;
  virtual pna_tb_if vif;
  tb_env env;
  tb_axil_req wq[$];
  tb_axil_req rq[$];
  tb_axil_req wcur;
  tb_axil_req rcur;
  int bready_pct = 100;
  int rready_pct = 100;
  bit skew = 0;  // AW and W offered in random order, with B and R back-pressured

  function void reset();
    if (wcur != null) begin
      wcur.aborted = 1;
      wcur.done = 1;
    end
    if (rcur != null) begin
      rcur.aborted = 1;
      rcur.done = 1;
    end
    foreach (wq[i]) begin
      wq[i].aborted = 1;
      wq[i].done = 1;
    end
    foreach (rq[i]) begin
      rq[i].aborted = 1;
      rq[i].done = 1;
    end
    wq.delete();
    rq.delete();
    wcur = null;
    rcur = null;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
  endfunction

  function void sample (longint unsigned cycle);
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && vif.bresp === 2'b11)
      env.error("AXI4-Lite: write answered with DECERR");
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rresp === 2'b11)
      env.error("AXI4-Lite: read answered with DECERR");
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      if (wcur == null || !wcur.aw_done || !wcur.w_done)
        env.error("AXI4-Lite: write response without a write");
      else begin
        wcur.resp = vif.bresp;
        wcur.done = 1;
        wcur.end_cycle = cycle;
        wcur = null;
      end
    end
    if (wcur != null && wcur.started) begin
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        wcur.aw_done  = 1;
        wcur.aw_cycle = cycle;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        wcur.w_done  = 1;
        wcur.w_cycle = cycle;
      end
    end
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
      if (rcur == null || !rcur.aw_done) env.error("AXI4-Lite: read data without a read");
      else begin
        rcur.rdata = vif.rdata;
        rcur.resp = vif.rresp;
        rcur.done = 1;
        rcur.end_cycle = cycle;
        rcur = null;
      end
    end
    if (rcur != null && rcur.started && vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      rcur.aw_done  = 1;
      rcur.ar_cycle = cycle;
    end
  endfunction

  function void drive(tb_rng rng, longint unsigned cycle);
    if (wcur == null && wq.size() > 0) begin
      wcur = wq.pop_front();
      wcur.started = 1;
      wcur.start_cycle = cycle;
      if (skew) begin
        wcur.aw_delay = rng.range(0, 3);
        wcur.w_delay  = rng.range(0, 3);
      end
    end
    if (rcur == null && rq.size() > 0) begin
      rcur = rq.pop_front();
      rcur.started = 1;
      rcur.start_cycle = cycle;
    end
    vif.awvalid <= (wcur != null) && !wcur.aw_done && cycle >= wcur.start_cycle + wcur.aw_delay;
    vif.wvalid  <= (wcur != null) && !wcur.w_done && cycle >= wcur.start_cycle + wcur.w_delay;
    if (wcur != null) begin
      vif.awaddr <= wcur.addr;
      vif.wdata  <= wcur.data;
      vif.wstrb  <= wcur.strb;
    end
    vif.bready  <= (bready_pct >= 100) ? 1'b1 : rng.chance(bready_pct);
    vif.arvalid <= (rcur != null) && !rcur.aw_done && cycle >= rcur.start_cycle + rcur.ar_delay;
    if (rcur != null) vif.araddr <= rcur.addr;
    vif.rready <= (rready_pct >= 100) ? 1'b1 : rng.chance(rready_pct);
  endfunction
endclass

// PRODUCER MODEL
// Keeps its own order, sends only with a credit, and learns credits from credit packets.
class tb_producer;
  int qid;
  int pid;
  tb_qcfg cfg;
  int seq = 0;
  int used = 0;  // contributions sent in this epoch, not wrapped like seq
  int credits = 0;  // granted count known to the producer
  int epoch = 0;
  bit [127:0] sid;  // REDUCE SID without argument
  bit [127:0] next_sid;  // Segment List[0], the segment after the Reduce
  bit [127:0] sa;
  bit [127:0] ret_sid;
  int sent = 0;
  int limit = -1;  // contributions to send, -1 for no limit
  bit enabled = 1;
  int value_mode = 0;  // 0 random, 1 extremes, 2 all maximum, 3 all minimum, 4 small, 5 ramp, 6 by seq
  int credit_packets = 0;

  function void restart(int new_epoch);
    seq = 0;
    used = 0;
    credits = cfg.slots;
    epoch = new_epoch;
    sent = 0;
  endfunction

  function bit can_send();
    return enabled && (limit < 0 || sent < limit) && used < credits;
  endfunction

  function bit [127:0] da();
    bit [127:0] d = sid;
    d[63:56] = 8'(qid);
    d[55:50] = 6'(pid);
    d[49:34] = 16'(seq);
    return d;
  endfunction

  function bytes_t lanes(tb_rng rng);
    bytes_t pay;
    bit w16 = (cfg.typ == TypeS16 || cfg.typ == TypeU16);
    int lane_bytes = w16 ? 2 : 4;
    for (int l = 0; l < cfg.bytes / lane_bytes; l++) begin
      longint unsigned v;
      longint unsigned maxu = w16 ? 64'hffff : 64'hffff_ffff;
      longint unsigned smax = w16 ? 64'h7fff : 64'h7fff_ffff;
      longint unsigned smin = w16 ? 64'h8000 : 64'h8000_0000;
      bit sgn = (cfg.typ == TypeS32 || cfg.typ == TypeS16);
      case (value_mode)
        1: begin
          case (rng.range(
              0, 5
          ))
            0: v = 0;
            1: v = smax;
            2: v = smin;
            3: v = maxu;
            4: v = 1;
            default: v = rng.next32();
          endcase
        end
        2: v = sgn ? smax : maxu;
        3: v = sgn ? smin : 0;
        4: v = rng.range(0, 15);
        5: v = (pid << 8) + l + seq;
        // all maximum at an even seq, all minimum at an odd one
        6: v = (seq % 2 == 0) ? (sgn ? smax : maxu) : (sgn ? smin : 0);
        default: v = {rng.next32(), rng.next32()};
      endcase
      v = v & maxu;
      push_n(pay, v, lane_bytes);
    end
    return pay;
  endfunction

  bit vary_hdr = 0;  // random segment count, SL position and TLV padding
  int long_hdr_pct = 0;  // with vary_hdr, chance of eight segments (a 190-byte header)
  bit hdr_noise = 0;  // random traffic class, hop limit, SRH flags and TLV bytes

  function bytes_t make(tb_rng rng);
    tb_srv6 s = new;
    s.sa = sa;
    if (vary_hdr) begin
      int nsegs = (long_hdr_pct > 0 && rng.chance(long_hdr_pct)) ? 8 : rng.range(2, 8);
      int sl = rng.range(1, nsegs - 1);
      int room = HdrMaxBytes - 62 - 16 * nsegs;
      for (int i = 0; i < nsegs; i++)
      s.segs.push_back({64'hfc00_000f_0000_0000 | 64'(i), 32'(rng.next32()), 32'h0});
      s.segs[sl] = da();
      s.segs[sl-1] = next_sid;
      s.segments_left = sl;
      s.tlv_bytes = 8 * rng.range(0, (room < 24 ? room : 24) / 8);
      if (hdr_noise) begin
        s.traffic_class = rng.next8();
        s.hop_limit = rng.next8();
        s.flags = rng.next8();
        for (int i = 0; i < s.tlv_bytes; i++) s.tlv_data.push_back(rng.next8());
      end
    end else begin
      s.segs.push_back(next_sid);
      s.segs.push_back(da());
      s.segments_left = 1;
    end
    s.tag = 16'(epoch);
    s.flow_label = 20'(pid);
    s.payload = lanes(rng);
    seq = (seq + 1) & 16'hffff;
    used++;
    sent++;
    return s.build();
  endfunction
endclass
