// Stimulus of a test that is not made by the producers
class tb_gen;
  virtual function bytes_t next(tb_env env);
    bytes_t none;
    return none;
  endfunction
endclass

// Credit packet on its way to a producer
class tb_credit_delivery;
  longint unsigned due;
  tb_producer producer;
  int epoch;
  int count;
endclass

// Parent credit waiting to be returned
class tb_parent_job;
  longint unsigned due;
  int qid;
  int count;
endclass

// TESTBENCH ENVIRONMENT
class tb_env;
  virtual pna_tb_if vif;
  tb_model model;
  tb_rng rng;
  tb_axis_driver ing;
  tb_axis_monitor egr;
  tb_axil_master axil;
  tb_pcap_writer pcap;
  string test_name;
  longint unsigned cycle = 0;
  bit in_reset = 1;
  longint unsigned reset_end_cycle = 0;
  longint unsigned first_ready_cycle = 0;
  bit seen_ready = 0;
  bit seen_out_valid = 0;
  longint unsigned first_out_valid_cycle = 0;

  // sources of ingress frames
  tb_in_frame prio_q[$];
  tb_in_frame tx_q[$];
  tb_producer producers[$];
  tb_producer prod_by_ret[bit [127:0]];
  bit traffic_on = 0;
  int w_reduce = 100;
  int w_pass = 0;
  int w_repl = 0;
  int repl_gids[$];
  int pass_mark = 0;
  tb_gen gen;
  int gen_key = -1;  // producer of the frame the generator made last
  int burst_len = 1;  // frames a picked producer sends in a row
  tb_producer burst_prod;
  int burst_left = 0;
  bit loopback_repl = 0;  // replicas to this engine's Replicate SID come back in
  int credit_delay = 0;  // cycles before a producer learns of a credit packet
  int credit_delay_q[int];  // the same for the producers of one queue, by qid
  tb_credit_delivery deliveries[$];
  tb_axil_req armed_w[$];  // started in the first cycle after reset
  tb_axil_req armed_r[$];
  longint unsigned stall_out_idle = 0;
  longint unsigned stall_by_opcode[16];
  bit egress_off = 0;  // output frames come from elsewhere (environment self-test)
  bit check_counts = 1;

  // port record, one entry per cycle while on
  bit port_log_on = 0;
  bit log_offer[$];  // the input offered a beat
  bit log_stall[$];  // the input offered a beat that was not taken
  int log_in[$];  // number of the input frame whose beat was taken, or -1
  int log_out[$];  // number of the output frame whose beat was taken, or -1
  bit record_kinds = 0;
  string out_kind[int];  // class of each output frame by number, from the scoreboard
  int out_src[int];  // input frame that each pass-through frame or replica came from
  bit out_first[int];  // the first copy of a Replicate frame from the input
  bit [127:0] out_da[int];  // destination address of each output frame by number

  // parent reducer model
  tb_parent_job parent_jobs[$];
  int parent_delay_lo = 20;
  int parent_delay_hi = 200;
  int parent_batch = 1;  // aggregates per credit frame
  bit parent_hold[256];
  int parent_owed[256];
  bit parent_on = 1;

  // fixed addresses of this engine and its neighbours
  bit [127:0] reduce_sid = 128'hfc00_000a_0001_0017_0000_0000_0000_0000;
  bit [127:0] repl_sid = 128'hfc00_000a_0001_0018_0000_0000_0000_0000;
  bit [127:0] credit_sid = 128'hfc00_000a_0001_0019_0000_0000_0000_0000;
  bit [127:0] locator = 128'hfc00_000a_0001_0000_0000_0000_0000_0000;  // /48 LOCATOR
  bit [127:0] engine_src = 128'hfc00_000a_0001_0000_0000_0000_0000_0001;

  // resource allocation for queue_open defaults
  int next_line = 0;
  int next_ctx = 0;
  int next_guard = 0;
  int next_child = 0;
  int cmd_tag = 1;
  tb_cmd outstanding[$];
  int queues_used[$];

  // measurements
  longint unsigned latency_max = 0;
  int latency_samples = 0;
  int stop_on_errors = 20;

  function new(virtual pna_tb_if vif, int nq, int pl, int mf, longint unsigned seed,
               string test_name);
    this.vif = vif;
    this.test_name = test_name;
    model = new(nq, pl, mf);
    rng = new(seed);
    ing = new;
    ing.vif = vif;
    ing.env = this;
    egr = new;
    egr.vif = vif;
    egr.env = this;
    axil = new;
    axil.vif = vif;
    axil.env = this;
    verbose = $test$plusargs("verbose");
    model.verbose = verbose;
  endfunction

  function void error(string msg);
    model.error(msg);
  endfunction

  bit verbose = 0;

  function void note(string msg);
    if (verbose) $display("NOTE cycle %0d: %s", cycle, msg);
  endfunction

  // PER-CYCLE STEP
  virtual function void step();
    cycle++;
    model.cycle = cycle;
    if (vif.rst_n !== 1'b1) begin
      // At power-on a random initial state may hold an internal reset net low already, so no edge
      // reaches the flops behind it before the first clock; later resets are checked from their first edge.
      if (cycle > 1) check_reset_outputs();
      if (!in_reset) reset_components();
      in_reset = 1;
      ing.reset();
      egr.drive(rng);
      axil.reset();
      return;
    end
    if (in_reset) begin
      in_reset = 0;
      reset_end_cycle = cycle;
      seen_ready = 0;
      seen_out_valid = 0;
      foreach (armed_w[i]) axil.wq.push_back(armed_w[i]);
      foreach (armed_r[i]) axil.rq.push_back(armed_r[i]);
      armed_w.delete();
      armed_r.delete();
    end
    if (ing.count_stalls && vif.s_tvalid === 1'b1 && vif.s_tready !== 1'b1 && vif.m_tvalid !== 1'b1)
      stall_out_idle++;
    if (port_log_on) log_ports();
    // stalls charged to the oldest command without a result, which is the one executing or just done
    if (ing.count_stalls && vif.s_tvalid === 1'b1 && vif.s_tready !== 1'b1)
      stall_by_opcode[(outstanding.size() > 0) ? outstanding[0].opcode : 0]++;
    for (int i = 0; i < deliveries.size(); i++) begin
      if (deliveries[i].due <= cycle) begin
        if (deliveries[i].epoch == deliveries[i].producer.epoch) begin
          deliveries[i].producer.credits += deliveries[i].count;
          deliveries[i].producer.credit_packets++;
        end
        deliveries.delete(i);
        i--;
      end
    end
    if (!seen_ready && vif.s_tready === 1'b1) begin
      seen_ready = 1;
      first_ready_cycle = cycle;
    end
    if (!seen_out_valid && vif.m_tvalid === 1'b1) begin
      seen_out_valid = 1;
      first_out_valid_cycle = cycle;
    end
    ing.sample(cycle);
    if (!egress_off) egr.sample(cycle);
    axil.sample(cycle);
    parent_step();
    ing.drive(rng);
    egr.drive(rng);
    axil.drive(rng, cycle);
  endfunction

  // One entry of the port record
  function void log_ports();
    bit taken = vif.s_tvalid === 1'b1 && vif.s_tready === 1'b1;
    log_offer.push_back(vif.s_tvalid === 1'b1);
    log_stall.push_back(vif.s_tvalid === 1'b1 && vif.s_tready !== 1'b1);
    log_in.push_back((taken && ing.cur != null) ? ing.cur.index : -1);
    log_out.push_back((vif.m_tvalid === 1'b1 && vif.m_tready === 1'b1) ? egr.frames : -1);
  endfunction

  function void clear_port_log();
    log_offer.delete();
    log_stall.delete();
    log_in.delete();
    log_out.delete();
  endfunction

  function void check_reset_outputs();
    if (vif.s_tready !== 1'b0)
      error($sformatf("reset: s_axis_tready is not low (%b)", vif.s_tready));
    if (vif.m_tvalid !== 1'b0) error("reset: m_axis_tvalid is not low");
    if (vif.awready !== 1'b0 || vif.wready !== 1'b0 || vif.arready !== 1'b0 || vif.bvalid !== 1'b0 ||
        vif.rvalid !== 1'b0)
      error($sformatf(
            "reset: an AXI4-Lite ready or valid is not low (aw %b w %b ar %b b %b r %b)",
            vif.awready,
            vif.wready,
            vif.arready,
            vif.bvalid,
            vif.rvalid
            ));
    if (vif.irq !== 1'b0) error("reset: irq is not low");
  endfunction

  // reset of every neighbour: frames in flight are lost
  function void reset_components();
    model.reset();
    egr.reset();
    prio_q.delete();
    tx_q.delete();
    parent_jobs.delete();
    outstanding.delete();
    foreach (producers[i]) producers[i].enabled = 0;
    traffic_on = 0;
    next_line  = 0;
    next_ctx   = 0;
    next_guard = 0;
    next_child = 0;
    queues_used.delete();
    deliveries.delete();
  endfunction

  // INGRESS SOURCES
  function tb_in_frame wrap(bytes_t f);
    tb_in_frame in = new;
    in.frame = f;
    return in;
  endfunction

  function void send(bytes_t f);
    tx_q.push_back(wrap(f));
  endfunction

  function tb_in_frame next_frame();
    int total;
    int pick;
    if (prio_q.size() > 0) return prio_q.pop_front();
    if (tx_q.size() > 0) return tx_q.pop_front();
    if (!traffic_on) return null;
    total = w_reduce + w_pass + w_repl;
    if (total == 0 && gen == null) return null;
    if (gen != null) begin
      tb_in_frame f;
      gen_key = -1;
      f = wrap_opt(gen.next(this));
      if (f != null) f.producer_key = gen_key;
      return f;
    end
    pick = rng.range(0, total - 1);
    if (pick < w_reduce) return wrap_opt(reduce_frame());
    if (pick < w_reduce + w_pass) return wrap(pass_frame());
    return wrap_opt(repl_frame());
  endfunction

  function tb_in_frame wrap_opt(bytes_t f);
    if (f.size() == 0) return null;
    return wrap(f);
  endfunction

  // random producer among those holding a credit
  function bytes_t reduce_frame();
    tb_producer ready[$];
    bytes_t none;
    if (burst_left > 0 && burst_prod != null && burst_prod.can_send()) begin
      burst_left--;
      return burst_prod.make(rng);
    end
    foreach (producers[i]) if (producers[i].can_send()) ready.push_back(producers[i]);
    if (ready.size() == 0) return none;
    burst_prod = ready[rng.range(0, ready.size()-1)];
    burst_left = rng.range(0, burst_len - 1);
    return burst_prod.make(rng);
  endfunction

  // frames that are never looked up, or miss the SID table
  function bytes_t pass_frame();
    int kind = rng.range(0, 4);
    pass_mark++;
    case (kind)
      0: return plain_frame(rng, rng.range(60, 300), 16'h0800, pass_mark);
      1: return plain_frame(rng, rng.range(14, 64), 16'h86dd, pass_mark);
      default: begin
        tb_srv6 s = new;
        s.segs.push_back(128'h2001_0db8_00ff_0000_0000_0000_0000_0001);
        s.segs.push_back({64'h2001_0db8_0077_0000 + 64'(rng.range(0, 255)), 32'(pass_mark), 32'h0});
        s.segments_left = 1;
        s.ip_next = (kind == 2) ? 8'd17 : 8'd43;
        for (int i = 0; i < rng.range(0, 400); i++) s.payload.push_back(rng.next8());
        return s.build();
      end
    endcase
  endfunction

  function bytes_t repl_frame();
    tb_srv6 s = new;
    bytes_t none;
    bit [127:0] d = repl_sid;
    if (repl_gids.size() == 0) return none;
    d[63:56] = 8'(repl_gids[rng.range(0, repl_gids.size()-1)]);
    d[31:0]  = 32'(pass_mark++);
    s.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
    s.segs.push_back(d);
    s.segments_left = 1;
    for (int i = 0; i < rng.range(1, 600); i++) s.payload.push_back(rng.next8());
    return s.build();
  endfunction

  // OUTPUT STALLS SET BY A TEST
  bit [127:0] stall_da;  // the output stops after the first beat of a frame to this DA
  bit stall_da_on = 0;
  bit stall_hit = 0;

  function void frame_begin(const ref bytes_t f);
    model.frame_started(f);
    if (stall_da_on && f.size() >= 54 && get128(f, 38) == stall_da) begin
      egr.ready_pct = 0;
      stall_da_on = 0;
      stall_hit = 1;
    end
  endfunction

  // CALLBACKS FROM THE AGENTS
  virtual function void frame_accepted(tb_in_frame in);
    model.ingress(in);
    apply_rollbacks();
  endfunction

  // a producer's contribution that was not combined is sent again with the same seq
  function void apply_rollbacks();
    foreach (model.rollback_q[i]) begin
      tb_producer p = producer(model.rollback_q[i] / 64, model.rollback_q[i] % 64);
      if (p == null) continue;
      p.seq  = (p.seq - 1) & 16'hffff;
      p.used = p.used - 1;
      p.sent = p.sent - 1;
    end
    model.rollback_q.delete();
  endfunction

  function void frame_out(const ref bytes_t f, input bit gap, input longint unsigned first,
                          input longint unsigned last);
    string kind;
    if (pcap != null) pcap.write(f, first);
    kind = model.observe(f, gap, first);
    if (!out_count.exists(kind)) begin
      out_count[kind]   = 0;
      out_stalled[kind] = 0;
    end
    out_count[kind]++;
    if (egr.frame_stalled) out_stalled[kind]++;
    if (kind == "") begin
      string beats = "";
      string stalled = egr.frame_stalled ? "stalled" : "not stalled";
      foreach (egr.beat_cycles[i]) beats = {beats, $sformatf(" %0d", egr.beat_cycles[i])};
      $display("MISMATCH output frame %0d (%0d bytes, %s): beats taken at cycles%s", egr.frames - 1,
               f.size(), stalled, beats);
    end
    if (record_kinds) begin
      out_kind[egr.frames - 1] = kind;
      out_src[egr.frames - 1] = model.last_src;
      out_first[egr.frames - 1] = model.last_first;
      out_da[egr.frames - 1] = (f.size() >= 54) ? get128(f, 38) : '0;
    end
    if (kind == "credit") begin
      tb_hdr h = new(f);
      if (prod_by_ret.exists(h.da)) begin
        tb_credit_delivery d = new;
        d.producer = prod_by_ret[h.da];
        d.epoch = get16(f, 80);
        d.count = int'(get32(f, 82));
        d.due = cycle + credit_delay;
        if (credit_delay_q.exists(d.producer.qid)) d.due = cycle + credit_delay_q[d.producer.qid];
        deliveries.push_back(d);
      end
    end else if (kind == "aggregate" && model.last_agg != null) begin
      tb_exp e = model.last_agg;
      agg_latency(e);
      if (model.queues[e.qid].cfg.dest == DestUp) parent_agg(e.qid);
    end else if (kind == "replica") begin
      tb_hdr h = new(f);
      if (model.last_agg != null) agg_latency(model.last_agg);
      model.last_agg = null;
      if (loopback_repl && h.da[127:64] == repl_sid[127:64]) send(f);
    end
    if (model.errors >= stop_on_errors) finish_fail("too many errors");
  endfunction

  longint unsigned last_latency = 0;
  int out_count[string];  // output frames by class
  int out_stalled[string];  // of those, frames stalled at some beat

  function void agg_latency(tb_exp e);
    longint unsigned lat = e.out_first_cycle - e.in_last_cycle;
    last_latency = lat;
    if (lat > latency_max) latency_max = lat;
    latency_samples++;
    model.last_agg = null;
  endfunction

  // PARENT REDUCER
  function void parent_agg(int qid);
    if (!parent_on) return;
    parent_owed[qid]++;
    if (parent_hold[qid] || parent_owed[qid] < parent_batch) return;
    parent_release(qid);
  endfunction

  function void parent_release(int qid);
    tb_parent_job j;
    if (parent_owed[qid] == 0) return;
    j = new;
    j.qid = qid;
    j.count = parent_owed[qid];
    j.due = cycle + rng.range(parent_delay_lo, parent_delay_hi);
    parent_owed[qid] = 0;
    parent_jobs.push_back(j);
  endfunction

  function void parent_step();
    for (int i = 0; i < parent_jobs.size(); i++) begin
      if (parent_jobs[i].due <= cycle) begin
        tb_queue q = model.queues[parent_jobs[i].qid];
        prio_q.push_back(
            wrap(credit_frame(parent_jobs[i].qid, q.epoch, parent_jobs[i].count, q.cfg.up_prefix)));
        parent_jobs.delete(i);
        i--;
      end
    end
  endfunction

  function bytes_t credit_frame(int qid, int epoch, int count, bit [127:0] src_prefix);
    tb_srv6 s = new;
    bit [127:0] d = credit_sid;
    d[63:56] = 8'(qid);
    s.sa = src_prefix | 128'h1;
    s.segs.push_back(d);
    s.segments_left = 0;
    s.tag = 16'(epoch);
    push_n(s.payload, qid, 2);
    push_n(s.payload, epoch, 2);
    push_n(s.payload, count, 4);
    push_n(s.payload, 0, 8);
    return s.build();
  endfunction

  // FAILURE
  function void finish_fail(string why);
    $display("FAIL %s: %s", test_name, (model.first_error != "") ? model.first_error : why);
    if (pcap != null) pcap.close();
    $fatal(1, "FAIL %s", test_name);
  endfunction

  // TEST-THREAD TASKS
  task automatic tick(int n = 1);
    repeat (n) @(posedge vif.clk);
  endtask

  task automatic axil_write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp,
                            input bit [3:0] strb = 4'hf);
    tb_axil_req r = new;
    r.write = 1;
    r.addr  = addr;
    r.data  = data;
    r.strb  = strb;
    axil.wq.push_back(r);
    while (!r.done) tick();
    resp = r.resp;
    if (r.aborted) resp = 2'b11;
  endtask

  task automatic axil_read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    tb_axil_req r = new;
    r.write = 0;
    r.addr  = addr;
    axil.rq.push_back(r);
    while (!r.done) tick();
    data = r.rdata;
    resp = r.resp;
    if (r.aborted) resp = 2'b11;
    if (addr == RegStatus && !r.aborted && r.rdata[0] && seen_ready && first_ready_cycle < r.start_cycle)
      error($sformatf(
            "s_axis_tready was high at cycle %0d while STATUS.INIT_BUSY still reads 1",
            first_ready_cycle
            ));
    if (addr == RegStatus && !r.aborted && r.rdata[0] && seen_out_valid && first_out_valid_cycle < r.start_cycle)
      error($sformatf(
            "m_axis_tvalid was high at cycle %0d while STATUS.INIT_BUSY still reads 1",
            first_out_valid_cycle
            ));
  endtask

  task automatic wr(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    axil_write(addr, data, resp);
    if (resp != 2'b00) error($sformatf("AXI4-Lite write to 0x%03x returned %0d", addr, resp));
  endtask

  task automatic rd(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil_read(addr, data, resp);
    if (resp != 2'b00) error($sformatf("AXI4-Lite read of 0x%03x returned %0d", addr, resp));
  endtask

  task automatic expect_reg(bit [11:0] addr, bit [31:0] value, bit [31:0] mask = '1);
    bit [31:0] data;
    rd(addr, data);
    if ((data & mask) != (value & mask))
      error($sformatf(
            "register 0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)", addr, data, value, mask
            ));
  endtask

  // COMMANDS
  function void fill_defaults(tb_cmd c);
    if (c.opcode == OpcQueueOpen) begin
      tb_qcfg q = c.cfg;
      if (q.line_base < 0) begin
        q.line_base = next_line;
        next_line += q.slots * q.slot_lines();
        next_line = (next_line + 3) / 4 * 4;
      end
      if (q.ctx_base < 0) begin
        q.ctx_base = next_ctx;
        next_ctx += q.fanin;
      end
      if (q.guard_base < 0) begin
        if (q.signed_sat()) begin
          q.guard_base = next_guard;
          next_guard += q.slots * q.lines();
        end else q.guard_base = 0;
      end
      if (q.ret_base < 0) begin
        q.ret_base = next_child;
        next_child += q.fanin;
      end
    end
    if (c.opcode == OpcGroupSet && c.child_base < 0) begin
      c.child_base = next_child;
      next_child += c.children.size();
    end
  endfunction

  task automatic cmd_obj(tb_cmd c);
    bit [1:0] resp;
    if (c.error != "") begin
      error({"TB: command text: ", c.error, " in '", c.text, "'"});
      return;
    end
    fill_defaults(c);
    c.tag   = cmd_tag;
    cmd_tag = (cmd_tag + 1) & 16'hffff;
    model.issue_cmd(c);
    note($sformatf("command '%s' (tag %0d), expected status %0d", c.text, c.tag, c.exp_status));
    c.encode();
    while (outstanding.size() >= 24) poll_result_();
    foreach (c.words[i]) begin
      axil_write(RegCmdFifo, c.words[i], resp);
      if (resp != 2'b00) error($sformatf("CMD_FIFO write of '%s' returned %0d", c.text, resp));
    end
    outstanding.push_back(c);
  endtask

  task automatic cmd(string text, output tb_cmd c);
    c = new;
    c.parse(text);
    cmd_obj(c);
  endtask

  task automatic cmd_(string text);
    tb_cmd c;
    cmd(text, c);
  endtask

  // Pops one result if there is one.
  task automatic poll_result(output bit got);
    bit [31:0] hdr;
    bit [31:0] d0;
    bit [31:0] d1;
    tb_cmd c;
    got = 0;
    rd(RegResHdr, hdr);
    if (!hdr[31]) return;
    got = 1;
    if (outstanding.size() == 0) begin
      error($sformatf("result 0x%08x without a command", hdr));
      return;
    end
    c = outstanding.pop_front();
    c.got_status = hdr[23:16];
    if (hdr[27:24] != ((c.opcode_override >= 0) ? c.opcode_override : c.opcode) || hdr[15:0] != 16'(c.tag))
      error($sformatf("result 0x%08x for '%s' (tag %0d): wrong opcode or tag", hdr, c.text, c.tag));
    if (c.got_status != c.exp_status && c.got_status != c.alt_status)
      error($sformatf(
            "'%s' returned status 0x%02x, expected 0x%02x", c.text, c.got_status, c.exp_status));
    if (c.got_status == StatusOk && (c.check_data || c.opcode == OpcStatRead)) begin
      rd(RegResData0, d0);
      rd(RegResData1, d1);
      c.got_data = {d1, d0};
      if (c.check_data && c.got_data != c.exp_data)
        error($sformatf("'%s' returned data %0d, expected %0d", c.text, c.got_data, c.exp_data));
    end
    // model the command's effect with the status the engine reported, so one error is not repeated
    if (c.got_status == c.exp_status || c.got_status == c.alt_status) model.cmd_done(c);
  endtask

  task automatic poll_result_();
    bit got;
    poll_result(got);
  endtask

  task automatic sync(int timeout = 200000);
    longint unsigned start = cycle;
    while (outstanding.size() > 0) begin
      bit got;
      poll_result(got);
      if (!got) tick(4);
      if (cycle - start > timeout) begin
        error($sformatf("no result for '%s' after %0d cycles", outstanding[0].text, timeout));
        finish_fail("command timeout");
      end
    end
  endtask

  // ENGINE SET-UP
  task automatic program_regs();
    wr(RegSrcAddr0, engine_src[127:96]);
    wr(RegSrcAddr1, engine_src[95:64]);
    wr(RegSrcAddr2, engine_src[63:32]);
    wr(RegSrcAddr3, engine_src[31:0]);
    wr(RegEthDstHi, 32'h0200_5e00);
    wr(RegEthDstLo, 32'h0000_00aa);
    wr(RegEthSrcHi, 32'h0200_5e00);
    wr(RegEthSrcLo, 32'h0000_00bb);
    model.reg_src_addr = engine_src;
    model.reg_eth_dst  = 48'h0200_5e00_00aa;
    model.reg_eth_src  = 48'h0200_5e00_00bb;
  endtask

  task automatic wait_init(int timeout = 20000);
    bit [31:0] status;
    longint unsigned start = cycle;
    do begin
      rd(RegStatus, status);
      if (cycle - start > timeout) finish_fail("initialization walk never ends");
    end while (status[0]);
  endtask

  // registers, the three local SIDs, the locator and a rule that permits every producer, committed
  task automatic setup_engine(bit permit_all = 1);
    wait_init();
    program_regs();
    cmd_($sformatf("sid_add %s/64 behav=REDUCE arg=qid:8,pid:6,seq:16", ip6_str(reduce_sid)));
    cmd_($sformatf("sid_add %s/64 behav=REPLICATE arg=gid:8", ip6_str(repl_sid)));
    cmd_($sformatf("sid_add %s/64 behav=CREDIT arg=qid:8", ip6_str(credit_sid)));
    cmd_($sformatf("sid_add %s/48 behav=LOCATOR arg=none", ip6_str(locator)));
    if (permit_all) cmd_("acl_add prio=255 src=::/0 qid=0-255 pid=0-63 permit");
    cmd_("commit");
    sync();
  endtask

  // return SIDs through a spare group, then queue_open; producers are created for it
  task automatic open_queue(tb_qcfg cfg, int limit = -1, output tb_cmd c);
    tb_cmd g = new;
    string text;
    if (cfg.ret_base < 0) begin
      cfg.ret_base = next_child;
      next_child += cfg.fanin;
    end
    g.opcode = OpcGroupSet;
    g.text = "group_set (return SIDs)";
    g.gid = 255;
    g.child_base = cfg.ret_base;
    for (int p = 0; p < cfg.fanin; p++) g.children.push_back(ret_sid_of(cfg.qid, p));
    cmd_obj(g);
    c = new;
    c.opcode = OpcQueueOpen;
    c.cfg = cfg.copy();
    c.text = $sformatf(
        "queue_open qid=%0d fanin=%0d slots=%0d bytes=%0d op=%s type=%s epoch=%0d dest=%0d",
        cfg.qid,
        cfg.fanin,
        cfg.slots,
        cfg.bytes,
        op_name(
            cfg.op
        ),
        type_name(
            cfg.typ, cfg.sat
        ),
        cfg.epoch,
        cfg.dest
    );
    cmd_obj(c);
    sync();
    cfg.line_base  = c.cfg.line_base;
    cfg.ctx_base   = c.cfg.ctx_base;
    cfg.guard_base = c.cfg.guard_base;
    if (c.got_status != StatusOk) begin
      error($sformatf("TB: queue_open of q%0d was rejected with status %0d", cfg.qid, c.got_status
            ));
      return;
    end
    add_producers(c.cfg, limit);
  endtask

  // the producers of a queue that has just opened
  function void add_producers(tb_qcfg cfg, int limit);
    queues_used.push_back(cfg.qid);
    for (int p = 0; p < cfg.fanin; p++) begin
      tb_producer pr = null;
      foreach (producers[i])
      if (producers[i].qid == cfg.qid && producers[i].pid == p) pr = producers[i];
      if (pr == null) begin
        pr = new;
        producers.push_back(pr);
      end
      pr.qid = cfg.qid;
      pr.pid = p;
      pr.cfg = cfg;
      pr.sid = reduce_sid;
      pr.next_sid = next_sid_of(cfg);
      pr.sa = {64'h2001_0db8_0000_0040, 32'(cfg.qid), 32'(p)};
      pr.ret_sid = ret_sid_of(cfg.qid, p);
      pr.limit = limit;
      pr.enabled = 1;
      pr.restart(cfg.epoch);
      prod_by_ret[pr.ret_sid] = pr;
    end
  endfunction

  task automatic open_queue_(tb_qcfg cfg, int limit = -1);
    tb_cmd c;
    open_queue(cfg, limit, c);
  endtask

  function bit [127:0] ret_sid_of(int qid, int pid);
    return {64'hfc00_000b_0000_0000 | 64'(qid << 16) | 64'(pid), 64'h0};
  endfunction

  // segment after the Reduce: the parent (up), this engine's Replicate (local), or an endpoint (sink)
  function bit [127:0] next_sid_of(tb_qcfg cfg);
    bit [127:0] d;
    case (cfg.dest)
      DestUp:  d = {cfg.up_prefix[127:64] | 64'h0000_0000_0000_00a0, 64'h0};
      DestLocal: begin
        d = repl_sid;
        d[63:56] = 8'(cfg.local_gid);
      end
      default: d = {64'hfc00_000c_0000_0000 | 64'(cfg.qid), 64'h0};
    endcase
    return d;
  endfunction

  function tb_producer producer(int qid, int pid);
    foreach (producers[i])
    if (producers[i].qid == qid && producers[i].pid == pid) return producers[i];
    return null;
  endfunction

  task automatic replay(int qid, int epoch);
    tb_cmd c;
    cmd($sformatf("queue_replay qid=%0d epoch=%0d", qid, epoch), c);
    sync();
    // a replay to the current epoch is rejected and changes nothing
    if (c.got_status != StatusOk) return;
    foreach (producers[i]) if (producers[i].qid == qid) producers[i].restart(epoch);
    foreach (producers[i]) if (producers[i].qid == qid) producers[i].enabled = 1;
    parent_owed[qid] = 0;
  endtask

  // WAITING
  function bit sources_idle();
    if (prio_q.size() > 0 || tx_q.size() > 0 || !ing.idle() || parent_jobs.size() > 0 || deliveries.size() > 0)
      return 0;
    if (traffic_on) begin
      foreach (producers[i]) if (producers[i].can_send()) return 0;
    end
    return 1;
  endfunction

  // Waits until the stimulus has been sent and the output has been quiet for a while.
  task automatic drain(int quiet = 2000, int timeout = 400000);
    longint unsigned start = cycle;
    forever begin
      // quiet is counted from the call too, so a frame presented to a stopped output gets its chance
      if (sources_idle() && cycle - egr.last_beat_cycle > quiet && cycle - start > quiet &&
          cycle - ing_last() > quiet)
        break;
      if (cycle - start > timeout) begin
        error($sformatf(
              "drain: traffic did not settle in %0d cycles (%0d expected frames pending)",
              timeout,
              model.mandatory_pending()
              ));
        break;
      end
      tick(16);
    end
  endtask

  function longint unsigned ing_last();
    return (ing.cur == null) ? 0 : cycle;
  endfunction

  // Waits for the traffic to end: producers out of work or out of credit.
  task automatic run_traffic(int max_cycles);
    longint unsigned start = cycle;
    traffic_on = 1;
    while (cycle - start < max_cycles) begin
      bit busy = 0;
      foreach (producers[i])
      if (producers[i].enabled && (producers[i].limit < 0 || producers[i].sent < producers[i].limit))
        busy = 1;
      if (!busy) break;
      tick(64);
    end
  endtask

  // COUNTERS
  task automatic check_counters(int qids[$] = {});
    tb_cmd reads[$];
    for (int id = 0; id < NumCnt; id++) begin
      tb_cmd c = new;
      c.parse($sformatf("stat_read global=1 id=%0d", id));
      cmd_obj(c);
      reads.push_back(c);
    end
    foreach (qids[k])
      for (int id = 0; id < NumCnt; id++) begin
        if (cnt_per_queue(id)) begin
          tb_cmd c = new;
          c.parse($sformatf("stat_read qid=%0d id=%0d", qids[k], id));
          cmd_obj(c);
          reads.push_back(c);
        end
      end
    sync();
    foreach (reads[i]) begin
      tb_cmd  c = reads[i];
      longint lo;
      longint hi;
      string  where;
      string  span;
      if (c.got_status != StatusOk) continue;
      if (c.stat_global) begin
        lo = model.cnt_lo[c.stat_id];
        hi = model.cnt_hi[c.stat_id];
        where = " (global)";
      end else begin
        lo = model.qcnt_lo[c.cfg.qid][c.stat_id];
        hi = model.qcnt_hi[c.cfg.qid][c.stat_id];
        where = $sformatf(" of q%0d", c.cfg.qid);
      end
      // whether a staged aggregate had started is not visible at the ports
      if (c.stat_id == CntAggDropped) begin
        lo = 0;
        hi = 1 << 30;
      end
      span = (hi != lo) ? $sformatf("..%0d", hi) : "";
      note($sformatf(
           "counter %s%s = %0d, model %0d%s", cnt_name(c.stat_id), where, c.got_data, lo, span));
      if (longint'(c.got_data) < lo || longint'(c.got_data) > hi)
        error($sformatf(
              "counter %s%s = %0d, expected %0d%s", cnt_name(c.stat_id), where, c.got_data, lo, span
              ));
    end
  endtask

  // Credits granted (including grants still pending in a batch) minus credits used equals the free
  // slots ahead of each producer, once the traffic has settled.
  function void check_credit_invariant();
    foreach (producers[i]) begin
      tb_producer p = producers[i];
      tb_queue q = model.queues[p.qid];
      int granted;
      int free_ahead;
      if (!q.open || q.latched || !p.enabled || q.epoch != p.epoch) continue;
      granted = p.credits + q.frees % q.cfg.cbatch;
      free_ahead = q.cfg.slots - (p.used - q.frees);
      if (granted - p.used != free_ahead)
        error($sformatf(
              "q%0d p%0d: %0d granted - %0d used != %0d free slots ahead",
              p.qid,
              p.pid,
              granted,
              p.used,
              free_ahead
              ));
    end
  endfunction

  function longint err_total();
    longint n = 0;
    for (int id = CntErrMalformed; id <= CntErrNoCredit; id++) n += model.cnt_lo[id];
    return n;
  endfunction

  // END OF A TEST
  task automatic finish(bit counters = 1);
    // background frames stop; producers finish what their limits allow
    w_pass = 0;
    w_repl = 0;
    gen = null;
    if (w_reduce == 0) traffic_on = 0;
    drain();
    model.resolve_probes();
    apply_rollbacks();
    model.final_check();
    if (model.version_order() > 0) error("packets used the old tables after others used the new");
    check_credit_invariant();
    if (counters && check_counts) check_counters(queues_used);
    if (pcap != null) pcap.close();
    $display(
        "SUMMARY frames_in=%0d pass=%0d contributions=%0d aggregates=%0d local=%0d replicas=%0d credits_out=%0d credits_in=%0d errors_counted=%0d cycles=%0d",
        model.cnt_lo[CntFramesIn], model.cnt_lo[CntPassThrough], model.cnt_lo[CntContribOk],
        model.cnt_lo[CntAggSent], model.cnt_lo[CntLocalAgg], model.cnt_lo[CntReplicaSent],
        model.cnt_lo[CntCreditSent], model.cnt_lo[CntCreditIn], err_total(), cycle);
    if (model.errors > 0) finish_fail("errors");
    $display("PASS %s", test_name);
  endtask
endclass
