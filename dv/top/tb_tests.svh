// TESTS
typedef class hitless_gen;
typedef class acl_shapes_gen;
typedef class input_stall_gen;
typedef class stall_gen;
typedef class arg_bits_gen;
typedef class corner_gen;
class tb_tests;

  static function tb_qcfg qcfg(int qid, int fanin, int slots, int bytes, int op = OpSum,
                               int typ = TypeS32, bit sat = 0, int dest = DestSink, int cbatch = 1,
                               int epoch = 1);
    tb_qcfg c = new;
    c.qid = qid;
    c.fanin = fanin;
    c.slots = slots;
    c.bytes = bytes;
    c.op = op;
    c.typ = typ;
    c.sat = sat;
    c.dest = dest;
    c.cbatch = cbatch;
    c.epoch = epoch;
    if (dest == DestUp) begin
      c.up_prefix = {64'hfc00_000a_0009_0000 | 64'(qid), 64'h0};
      c.up_plen = 64;
      c.up_credits = slots;
    end
    return c;
  endfunction

  // Pass-through only: nothing is looked up or matched.
  static task automatic smoke_pass(tb_env e);
    e.wait_init();
    e.expect_reg(RegId, IdRelease);
    e.ing.gap_pct = 20;
    e.ing.idle_pct = 20;
    e.egr.ready_pct = 70;
    e.w_reduce = 0;
    e.w_pass = 1;
    e.traffic_on = 1;
    e.tick(6000);
    e.traffic_on = 0;
    e.finish();
  endtask

  // Registers, command framing and parameter checks
  static task automatic regs(tb_env e);
    bit [31:0] data;
    bit [ 1:0] resp;
    e.axil.skew = 1;
    e.axil.bready_pct = 50;
    e.axil.rready_pct = 50;
    e.expect_reg(RegStatus, 32'h1, 32'h1);
    e.wait_init();
    e.expect_reg(RegId, IdRelease);
    e.expect_reg(RegParam, e.model.num_queues | ($clog2(e.model.pool_lines
                 ) << 9) | (e.model.max_fanin << 13));
    e.expect_reg(RegStatus, 32'h0, 32'hb);
    e.expect_reg(RegCmdSpace, CmdFifoWords);
    e.expect_reg(RegResCount, 0);
    e.expect_reg(RegResHdr, 0, 32'h8000_0000);
    e.expect_reg(RegVersion, 0);
    e.expect_reg(RegHopLimit, 64, 32'hff);
    e.expect_reg(RegIrqStatus, 32'h10, 32'h10);
    // read and write of every RW register
    begin
      bit [11:0] rw_regs[6] = '{
          RegSrcAddr0,
          RegSrcAddr1,
          RegSrcAddr2,
          RegSrcAddr3,
          RegEthDstHi,
          RegScratch
      };
      foreach (rw_regs[i]) begin
        e.wr(rw_regs[i], 32'ha5a5_0000 + i);
        e.expect_reg(rw_regs[i], 32'ha5a5_0000 + i);
      end
    end
    e.wr(RegEthDstLo, 32'h1234);
    e.expect_reg(RegEthDstLo, 32'h1234, 32'hffff);
    e.wr(RegHopLimit, 32'h21);
    e.expect_reg(RegHopLimit, 32'h21, 32'hff);
    // all-zero strobes do nothing
    e.axil_write(RegScratch, 32'hdead_beef, resp, 4'h0);
    e.expect_reg(RegScratch, 32'ha5a5_0005);
    // unmapped addresses
    e.axil_read(12'h7f0, data, resp);
    if (data != 0 || resp != 0)
      e.error($sformatf("unmapped read gives 0x%08x resp %0d", data, resp));
    e.axil_write(12'h7f0, 32'h1, resp);
    if (resp != 0) e.error("unmapped write is not OKAY");
    // interrupt: reject, write one to clear
    e.wr(RegIrqStatus, 32'h1f);
    e.wr(RegIrqEnable, 32'h2);
    if (e.model.num_queues < 256)
      e.cmd_($sformatf("queue_open qid=%0d fanin=2 slots=4 bytes=64", e.model.num_queues));
    e.cmd_("queue_open qid=1 fanin=0 slots=4 bytes=64");
    e.cmd_("queue_open qid=1 fanin=2 slots=4 bytes=64 credit_batch=3");
    e.cmd_("queue_open qid=1 fanin=2 slots=1 bytes=64");
    e.cmd_("queue_open qid=1 fanin=2 slots=4 bytes=64 op=MIN type=S32_SAT");
    e.cmd_("queue_open qid=1 fanin=2 slots=4 bytes=64 line_base=2");
    e.cmd_($sformatf(
           "queue_open qid=1 fanin=2 slots=4 bytes=64 line_base=%0d", e.model.pool_lines - 12));
    e.cmd_("queue_open qid=1 fanin=2 slots=4 bytes=64 ret_base=2047");
    e.cmd_("stat_read global=1 id=31");
    e.cmd_("group_set gid=3 base=2047 child=fc00:1:: child=fc00:2::");
    e.cmd_("sid_add fc00:a:2::/15 behav=LOCATOR arg=none");
    e.cmd_("sid_add fc00:a:2:1::/56 behav=LOCATOR arg=none");
    e.cmd_("sid_add fc00:a:2::/64 behav=REDUCE arg=qid:8,pid:5,seq:16");
    e.cmd_("sid_del fc00:a:3::/64");
    e.cmd_("sid_del fc00:a:3::/15");
    e.cmd_("queue_close qid=3");
    e.cmd_("queue_replay qid=3 epoch=2");
    e.cmd_("commit len=3");
    e.cmd_("stat_read qid=0 id=0 opcode=15 len=2");
    e.cmd_("stat_read qid=0 id=0 opcode=0 len=1");
    e.sync();
    e.tick(4);
    if (e.vif.irq !== 1'b1) e.error("irq_o low with REJECT pending and enabled");
    e.expect_reg(RegIrqStatus, 32'h2, 32'h2);
    e.wr(RegIrqStatus, 32'h2);
    e.expect_reg(RegIrqStatus, 32'h0, 32'h2);
    e.tick(2);
    if (e.vif.irq !== 1'b0) e.error("irq_o high after REJECT was cleared");
    e.wr(RegIrqEnable, 32'h0);
    // accepted commands leave the version alone until commit
    e.cmd_("sid_add fc00:a:2::/64 behav=LOCATOR arg=none");
    e.cmd_("sid_add fc00:a:2::/64 behav=LOCATOR arg=none");
    e.cmd_("sid_del fc00:a:2::/64");
    e.cmd_("commit");
    e.cmd_("commit");
    e.sync();
    e.expect_reg(RegVersion, 2);
    cmd_overflow(e);
    e.finish();
  endtask

  // Results are not popped, so execution stops and the command FIFO fills.
  static task automatic cmd_overflow(tb_env e);
    bit [1:0] resp;
    bit [31:0] data;
    int written = 0;
    int results = 0;
    e.sync();
    e.wr(RegIrqStatus, 32'h1f);
    for (int i = 0; i < CmdFifoWords + ResFifoEntries + 64; i++) begin
      e.axil_write(RegCmdFifo, 32'hf001_0000 | i, resp);
      if (resp == 2'b10) break;
      if (resp != 2'b00) e.error($sformatf("CMD_FIFO write returned %0d", resp));
      written++;
    end
    if (written < CmdFifoWords)
      e.error($sformatf("command FIFO overflowed after %0d words", written));
    if (written > CmdFifoWords + ResFifoEntries + 8) e.error("command FIFO never overflowed");
    e.expect_reg(RegStatus, 32'h8, 32'h8);
    e.expect_reg(RegCmdSpace, 0);
    e.expect_reg(RegIrqStatus, 32'h4, 32'h4);
    // every accepted word is an unknown opcode: one result each
    for (int guard = 0; guard < 40000 && results < written; guard++) begin
      e.rd(RegResHdr, data);
      if (data[31]) begin
        if (data[23:16] != StatusBadOpcode || data[15:0] != 16'(results))
          e.error($sformatf("overflow result %0d reads 0x%08x", results, data));
        results++;
      end else e.tick(2);
    end
    if (results != written)
      e.error($sformatf("%0d results for %0d command words", results, written));
    e.tick(50);
    e.expect_reg(RegResHdr, 0, 32'h8000_0000);
    e.expect_reg(RegCmdSpace, CmdFifoWords);
    e.wr(RegIrqStatus, 32'h1f);
  endtask

  // HELPERS
  // contribution of a producer with chosen fields; the producer's own state is not advanced
  static function bytes_t craft(tb_env e, tb_producer p, int seq, int tag, int pay_bytes,
                                int length_delta = 0);
    tb_srv6 s = new;
    bit [127:0] d = p.sid;
    d[63:56] = 8'(p.qid);
    d[55:50] = 6'(p.pid);
    d[49:34] = 16'(seq);
    s.sa = p.sa;
    s.segs.push_back(p.next_sid);
    s.segs.push_back(d);
    s.segments_left = 1;
    s.tag = 16'(tag);
    for (int i = 0; i < pay_bytes; i++) s.payload.push_back(e.rng.next8());
    s.length_delta = length_delta;
    return s.build();
  endfunction

  // malformed variants of a contribution (contract A4)
  static function bytes_t malformed(tb_env e, tb_producer p, int kind);
    tb_srv6 s = new;
    bytes_t f;
    bit [127:0] d = p.da();
    s.sa = p.sa;
    s.segs.push_back(p.next_sid);
    s.segs.push_back(d);
    s.segments_left = 1;
    s.tag = 16'(p.epoch);
    for (int i = 0; i < p.cfg.bytes; i++) s.payload.push_back(e.rng.next8());
    case (kind)
      0: s.last_entry = 8;
      1: begin
        s.segments_left = 2;
        s.da_from_list = 0;
        s.da = d;
      end
      2: s.hdr_ext_len = 2;
      3: begin
        while (s.segs.size() < 8) s.segs.push_front(p.next_sid);
        s.segments_left = 7;
        s.segs[7] = d;
        s.tlv_bytes = 16;
      end
      4: s.length_delta = -(s.payload.size() + 8);
      5: begin
        f = s.build();
        while (f.size() > 80) void'(f.pop_back());
        return f;
      end
      6: begin
        s.da_from_list = 0;
        s.da = d;
        s.segs[1] = d ^ 128'h1;
      end
      default: begin
        s.segs.delete();
        s.segs.push_back(d);
        s.segments_left = 0;
      end
    endcase
    return s.build();
  endfunction

  static task automatic wait_producers_done(tb_env e, int qid, int timeout = 200000);
    longint unsigned start = e.cycle;
    forever begin
      bit busy = 0;
      foreach (e.producers[i]) if (e.producers[i].qid == qid && e.producers[i].can_send()) busy = 1;
      if (!busy) break;
      if (e.cycle - start > timeout) begin
        e.error($sformatf("q%0d producers still sending after %0d cycles", qid, timeout));
        break;
      end
      e.tick(16);
    end
  endtask

  // waits until nothing of one queue is pending: frames, aggregates, credit deliveries
  static task automatic wait_queue_quiet(tb_env e, int qid, int timeout = 100000);
    longint unsigned start = e.cycle;
    longint unsigned quiet_since = e.cycle;
    forever begin
      bit busy = 0;
      foreach (e.model.queues[qid].agg_q[i]) if (!e.model.queues[qid].agg_q[i].optional) busy = 1;
      foreach (e.deliveries[i]) if (e.deliveries[i].producer.qid == qid) busy = 1;
      foreach (e.producers[i])
      if (e.producers[i].qid == qid && e.producers[i].can_send() && e.traffic_on) busy = 1;
      foreach (e.tx_q[i]) busy = 1;
      if (busy) quiet_since = e.cycle;
      if (e.cycle - quiet_since > 400) break;
      if (e.cycle - start > timeout) begin
        e.error($sformatf("q%0d did not settle in %0d cycles", qid, timeout));
        break;
      end
      e.tick(8);
    end
  endtask

  static function void enable_queue(tb_env e, int qid, bit on);
    foreach (e.producers[i]) if (e.producers[i].qid == qid) e.producers[i].enabled = on;
  endfunction

  static function void set_limit(tb_env e, int qid, int limit);
    foreach (e.producers[i])
    if (e.producers[i].qid == qid)
      e.producers[i].limit = (limit < 0) ? -1 : e.producers[i].sent + limit;
  endfunction

  static function void vary_headers(tb_env e, bit on);
    foreach (e.producers[i]) e.producers[i].vary_hdr = on;
  endfunction

  static function void value_mode(tb_env e, int qid, int mode);
    foreach (e.producers[i]) if (e.producers[i].qid == qid) e.producers[i].value_mode = mode;
  endfunction

  // children of a group, placed by the allocator
  static task automatic group(tb_env e, int gid, int count, bit [127:0] first_child);
    string text = $sformatf("group_set gid=%0d", gid);
    for (int i = 0; i < count; i++)
      text = {text, " child=", ip6_str(first_child + (128'(i) << 64))};
    e.cmd_(text);
  endtask

  // Random queues within the pool, guard and context limits; local_gid >= 0 allows local destinations
  static task automatic random_queues(tb_env e, int count, int contribs, int max_bytes = 512,
                                      int local_gid = -1);
    int lines_left = e.model.pool_lines;
    int guard_left = GuardLines;
    int qids[$];
    for (int q = 0; q < e.model.num_queues; q++) qids.push_back(q);
    qids.shuffle();
    for (int i = 0; i < count && i < qids.size(); i++) begin
      tb_qcfg c;
      int fanin = e.rng.range(1, (e.model.max_fanin < 12) ? e.model.max_fanin : 12);
      int slots = e.rng.range(2, 8);
      int bytes = 64 * e.rng.range(1, max_bytes / 64);
      int op = e.rng.range(0, 5);
      int typ = e.rng.range(0, 3);
      bit sat = (op == OpSum) && e.rng.chance(50);
      int dest = e.rng.chance(50) ? DestUp : DestSink;
      int cbatch;
      int epoch = e.rng.range(1, 60000);
      int need;
      if (local_gid >= 0 && e.rng.chance(20)) dest = DestLocal;
      if (e.rng.chance(30)) fanin = 2;
      need = (slots * (3 + bytes / 64) + 3) / 4 * 4;
      if (need > lines_left) begin
        slots = 2;
        bytes = 64;
        need  = 8;
      end
      if (need > lines_left) break;
      if (sat && (typ == TypeS32 || typ == TypeS16) && slots * bytes / 64 > guard_left) sat = 0;
      cbatch = e.rng.range(1, slots / 2);
      c = qcfg(qids[i], fanin, slots, bytes, op, typ, sat, dest, cbatch, epoch);
      if (dest == DestUp) c.up_credits = e.rng.range(1, 2 * slots);
      if (dest == DestLocal) c.local_gid = local_gid;
      lines_left -= need;
      if (c.signed_sat()) guard_left -= slots * bytes / 64;
      e.open_queue_(c, contribs);
      value_mode(e, c.qid, e.rng.range(0, 5));
    end
  endtask

  // TESTS
  // One queue at fan-in 2, producers in order
  static task automatic reduce_basic(tb_env e);
    e.setup_engine();
    e.open_queue_(qcfg(3, 2, 4, 64), 16);
    e.run_traffic(100000);
    e.finish();
  endtask

  // Random queues, pass-through and Replicate frames, parent credits, gaps and backpressure
  static task automatic rand_mix(tb_env e);
    int nq = (e.model.num_queues < 24) ? e.model.num_queues : 24;
    int contribs = 12;
    void'($value$plusargs("queues=%d", nq));
    void'($value$plusargs("contribs=%d", contribs));
    e.setup_engine();
    group(e, 1, 3, 128'hfc00_000d_0001_0000_0000_0000_0000_0000);
    group(e, 2, 1, 128'hfc00_000d_0002_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    e.repl_gids = '{1, 2};
    random_queues(e, nq, contribs, (e.model.pool_lines >= 1024) ? 512 : 128, 1);
    vary_headers(e, 1);
    e.ing.gap_pct   = 10;
    e.ing.idle_pct  = 10;
    e.egr.ready_pct = 80;
    void'($value$plusargs("out_ready=%d", e.egr.ready_pct));
    void'($value$plusargs("in_gap=%d", e.ing.gap_pct));
    e.w_reduce = 80;
    e.w_pass   = 10;
    e.w_repl   = 5;
    e.run_traffic(300000);
    e.w_pass = 0;
    e.w_repl = 0;
    e.finish();
  endtask

  // Heavy backpressure on both streams
  static task automatic backpressure(tb_env e);
    e.setup_engine();
    group(e, 1, 4, 128'hfc00_000d_0001_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    e.repl_gids = '{1};
    random_queues(e, 8, 10, 256);
    vary_headers(e, 1);
    e.ing.gap_pct = 30;
    e.ing.idle_pct = 30;
    e.egr.ready_pct = 25;
    e.w_reduce = 70;
    e.w_pass = 20;
    e.w_repl = 10;
    e.burst_len = 3;
    e.run_traffic(400000);
    e.w_pass = 0;
    e.w_repl = 0;
    e.finish();
  endtask

  // Every op and type, random arrival order, values biased to the lane limits
  static task automatic ops_all(tb_env e);
    int qid = 0;
    int fanin_max = e.model.max_fanin;
    int fanin_fixed = 0;
    int contribs = 8;
    void'($value$plusargs("fanin=%d", fanin_fixed));
    if (fanin_fixed > 0) contribs = 4;
    e.setup_engine();
    for (int op = 0; op < 6; op++)
      for (int typ = 0; typ < 4; typ++)
        for (int sat = 0; sat < ((op == OpSum) ? 2 : 1); sat++) begin
          int fanin = (fanin_fixed > 0) ? fanin_fixed : e.rng.range(2, fanin_max);
          tb_qcfg c = qcfg(
              qid, fanin, 2, (fanin_fixed > 0) ? 64 : 128, op, typ, sat, DestSink, 1, qid + 1
          );
          e.open_queue_(c, contribs);
          value_mode(e, qid, 1);
          qid++;
        end
    vary_headers(e, 1);
    // every lane of a slot at one limit for every producer, the maximum and the minimum in turn: carries
    // of +fanin and -fanin in the signed saturating queues 1 and 5
    if (fanin_fixed > 0) begin
      value_mode(e, 1, 6);
      value_mode(e, 3, 6);
      value_mode(e, 5, 6);
      value_mode(e, 7, 6);
    end
    e.run_traffic(600000);
    e.finish();
  endtask

  // Each error class that does not latch, injected between good contributions
  static task automatic err_nonlatch(tb_env e);
    tb_producer p;
    tb_producer r;
    bit few_queues = e.model.num_queues < 256;
    e.setup_engine();
    group(e, 1, 2, 128'hfc00_000d_0001_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    e.open_queue_(qcfg(1, 2, 4, 64), 40);
    e.open_queue_(qcfg(2, 2, 4, 128, OpMax, TypeS16, 0, DestUp, 2), 40);
    e.w_pass = 10;
    e.traffic_on = 1;
    p = e.producer(1, 0);
    r = e.producer(2, 1);
    for (int k = 0; k < 128; k++) begin
      bytes_t f;
      tb_srv6 s = new;
      e.tick(e.rng.range(10, 150));
      case (k % 8)
        0: f = malformed(e, (k % 16 < 8) ? p : r, (k / 8) % 8);
        1: begin
          s.segs.push_back(128'hfc00_000a_0001_0055_0000_0000_0000_0001);
          s.segments_left = 0;
          for (int i = 0; i < 40; i++) s.payload.push_back(8'(i));
          f = s.build();
        end
        2: f = craft(e, p, p.seq, p.epoch + 1, 64);
        3: begin
          tb_producer x = new;
          x.qid = 9;
          x.pid = 0;
          x.sid = e.reduce_sid;
          x.next_sid = p.next_sid;
          x.sa = p.sa;
          f = craft(e, x, 0, 1, 64);
        end
        4: begin
          tb_producer x = new;
          x.qid = 1;
          x.pid = 5;
          x.sid = e.reduce_sid;
          x.next_sid = p.next_sid;
          x.sa = p.sa;
          f = craft(e, x, 0, 1, 64);
        end
        5: begin
          tb_producer x = new;
          x.qid = few_queues ? 200 : 9;
          x.pid = 0;
          x.sid = e.reduce_sid;
          x.next_sid = p.next_sid;
          x.sa = p.sa;
          f = craft(e, x, 0, 1, 64);
        end
        6: begin
          // CREDIT frames with one fault each
          case ((k / 8) % 8)
            0: f = e.credit_frame(2, 7, 1, e.model.queues[2].cfg.up_prefix);
            1: f = e.credit_frame(2, 1, 1, 128'h2001_0db8_00aa_0000_0000_0000_0000_0000);
            2: begin
              f = e.credit_frame(2, 1, 1, e.model.queues[2].cfg.up_prefix);
              put16(f, 78, 3);
            end
            3: begin
              f = e.credit_frame(2, 1, 1, e.model.queues[2].cfg.up_prefix);
              put16(f, 80, 9);
            end
            4: begin
              f = e.credit_frame(2, 1, 1, e.model.queues[2].cfg.up_prefix);
              f.push_back(8'h0);
            end
            5: begin
              f = e.credit_frame(2, 1, 1, e.model.queues[2].cfg.up_prefix);
              for (int i = 0; i < 8; i++) f.push_back(8'h0);
              put16(f, 18, get16(f, 18) + 8);
            end
            6: f = e.credit_frame(few_queues ? 100 : 3, 1, 1, e.model.queues[2].cfg.up_prefix);
            default: begin
              f = e.credit_frame(2, 1, 1, e.model.queues[2].cfg.up_prefix);
              f[57] = 8'd1;
            end
          endcase
        end
        default: begin
          case ((k / 8) % 3)
            0: f = e.credit_frame(1, 1, 1, e.model.queues[2].cfg.up_prefix);
            1: begin
              // Replicate to an empty group
              bit [127:0] d = e.repl_sid;
              d[63:56] = 8'd77;
              s.segs.push_back(d);
              s.segments_left = 0;
              for (int i = 0; i < 100; i++) s.payload.push_back(8'(i));
              f = s.build();
            end
            default: begin
              // Replicate with SL above Last Entry
              bit [127:0] d = e.repl_sid;
              d[63:56] = 8'd1;
              s.segs.push_back(d);
              s.segments_left = 3;
              s.da_from_list = 0;
              s.da = d;
              for (int i = 0; i < 100; i++) s.payload.push_back(8'(i));
              f = s.build();
            end
          endcase
        end
      endcase
      e.send(f);
    end
    e.run_traffic(200000);
    e.w_pass = 0;
    e.finish();
  endtask

  // Each latching error class in turn on one queue, then a replay, while another queue runs
  static task automatic err_latch(tb_env e);
    int epoch = 1;
    e.setup_engine();
    e.open_queue_(qcfg(1, 2, 4, 64), -1);
    e.open_queue_(qcfg(2, 2, 4, 128, OpXor, TypeU32, 0, DestUp, 2), -1);
    e.expect_reg(RegIrqStatus, 32'h0, 32'h8);
    e.traffic_on = 1;
    for (int cls = 0; cls < 6; cls++) begin
      tb_producer p0 = e.producer(1, 0);
      tb_producer p1 = e.producer(1, 1);
      // the last class starts from the empty slots left by the replay
      if (cls == 5) enable_queue(e, 1, 0);
      e.tick(e.rng.range(200, 600));
      enable_queue(e, 1, 0);
      e.note($sformatf("err_latch: class %0d", cls));
      // a late length error needs a contribution that passes the decision, so p0 must hold a credit
      if (cls >= 3) begin
        wait_queue_quiet(e, 1);
        while (p0.used >= p0.credits && p1.used < p1.credits) begin
          e.send(p1.make(e.rng));
          wait_queue_quiet(e, 1);
        end
      end
      case (cls)
        0: e.send(craft(e, p0, p0.seq + 2, p0.epoch, 64));
        1: begin
          // p0 alone uses every credit, so the granted count is known exactly
          p0.enabled = 1;
          wait_producers_done(e, 1);
          e.note("err_latch: p0 out of credits");
          wait_queue_quiet(e, 1);
          e.send(craft(e, p0, p0.seq, p0.epoch, 64));
        end
        2: e.send(craft(e, p0, p0.seq, p0.epoch, 128));
        3: e.send(craft(e, p0, p0.seq, p0.epoch, 128, -64));
        4: e.send(craft(e, p0, p0.seq, p0.epoch, 32, 32));
        default: begin
          // the late error completes a slot: it is never emitted
          if (e.model.queues[1].ptr[0] != e.model.queues[1].ptr[1] || p1.used >= p1.credits)
            e.error("TB: err_latch could not line up p0 and p1 on one slot");
          e.send(p1.make(e.rng));
          e.send(craft(e, p0, p0.seq, p0.epoch, 192, -128));
        end
      endcase
      e.tick(e.rng.range(0, 3));
      e.send(p1.make(e.rng));
      e.send(craft(e, p0, p0.seq + 1, p0.epoch, 64));
      wait_queue_quiet(e, 1);
      e.expect_reg(RegIrqStatus, 32'h8, 32'h8);
      e.wr(RegIrqStatus, 32'h8);
      epoch++;
      e.replay(1, epoch);
    end
    e.tick(3000);
    set_limit(e, 1, 0);
    set_limit(e, 2, 0);
    e.finish();
  endtask

  // An over-long contribution into the last slot of a queue whose neighbour is active
  static task automatic err_overlong(tb_env e);
    tb_qcfg a = qcfg(1, 2, 2, 64);
    tb_qcfg b = qcfg(2, 2, 2, 64, OpSum, TypeU32);
    tb_producer a0;
    tb_producer a1;
    tb_producer b0;
    tb_producer b1;
    e.setup_engine();
    a.line_base = 0;
    b.line_base = 8;
    e.open_queue_(a, 0);
    e.open_queue_(b, 0);
    a0 = e.producer(1, 0);
    a1 = e.producer(1, 1);
    b0 = e.producer(2, 0);
    b1 = e.producer(2, 1);
    for (int round = 0; round < 4; round++) begin
      e.send(b0.make(e.rng));
      e.send(a0.make(e.rng));
      e.send(a1.make(e.rng));
      // slot 1 of queue a is its last: the extra lines would land in queue b's slot 0
      e.send(craft(e, a0, a0.seq, a0.epoch, 64 + 64 * (round + 1), -64 * (round + 1)));
      e.send(b1.make(e.rng));
      e.send(b0.make(e.rng));
      e.send(b1.make(e.rng));
      e.drain(400);
      e.replay(1, round + 2);
    end
    e.finish();
  endtask

  // Reset in mid-traffic, then an access on every port in the first cycle after it ends
  static task automatic reset_mid(tb_env e);
    for (int round = 0; round < 2; round++) begin
      tb_cmd c = new;
      tb_axil_req first_read = new;
      tb_axil_req first_write = new;
      bytes_t first_frame;
      longint unsigned start;
      e.setup_engine();
      e.open_queue_(qcfg(1, 2, 4, 128), -1);
      e.open_queue_(qcfg(2, 2, 2, 64, OpMin, TypeS32, 0, DestUp, 1), -1);
      e.w_pass = 40;
      e.egr.ready_pct = 50;
      e.traffic_on = 1;
      e.tick(e.rng.range(1500, 3000));
      // a table batch and a commit still executing when reset comes
      for (int i = 0; i < 8; i++)
      e.cmd_($sformatf("sid_add fc00:e:%0d:%0x::/64 behav=LOCATOR arg=none", round, i));
      e.cmd_("commit");
      // cut a frame on both streams
      start = e.cycle;
      while (!(e.ing.beat > 0 && e.egr.in_frame) && e.cycle - start < 5000) e.tick();
      if (!(e.ing.beat > 0 && e.egr.in_frame))
        e.error("reset_mid: no frame in progress on both streams");
      // register accesses still in flight when reset comes
      begin
        tb_axil_req w = new;
        tb_axil_req r = new;
        w.write = 1;
        w.addr  = RegScratch;
        w.data  = 32'h1234_5678;
        r.addr  = RegId;
        e.axil.wq.push_back(w);
        e.axil.rq.push_back(r);
        e.tick(round + 1);
      end
      @(negedge e.vif.clk);
      e.vif.rst_n = 1'b0;
      e.tick(8);
      // armed accesses start in the first cycle after reset
      c.parse("commit");
      c.tag = e.cmd_tag;
      e.cmd_tag++;
      e.model.issue_cmd(c);
      c.encode();
      first_write.write = 1;
      first_write.addr  = RegCmdFifo;
      first_write.data  = c.words[0];
      e.armed_w.push_back(first_write);
      first_read.addr = RegStatus;
      e.armed_r.push_back(first_read);
      e.outstanding.push_back(c);
      first_frame = plain_frame(e.rng, 200, 16'h0800, 32'hfeed_0000 + round);
      e.send(first_frame);
      @(negedge e.vif.clk);
      e.vif.rst_n = 1'b1;
      while (!first_read.done || !first_write.done) e.tick();
      if (first_write.start_cycle != e.reset_end_cycle || first_read.start_cycle != e.reset_end_cycle)
        e.error("TB: first accesses did not start in the first cycle after reset");
      if (first_write.resp != 0)
        e.error($sformatf("write in the first cycle after reset returned %0d", first_write.resp));
      if (!first_read.rdata[0]) e.error("STATUS.INIT_BUSY is 0 right after reset");
      e.wait_init();
      e.expect_reg(RegIrqStatus, 32'h10, 32'h10);
      e.expect_reg(RegId, IdRelease);
      e.sync();
      e.expect_reg(RegVersion, 1);
      e.tick(500);
    end
    // reset again while the initialization walk runs
    @(negedge e.vif.clk);
    e.vif.rst_n = 1'b0;
    e.tick(4);
    @(negedge e.vif.clk);
    e.vif.rst_n = 1'b1;
    e.tick(30);
    @(negedge e.vif.clk);
    e.vif.rst_n = 1'b0;
    e.tick(4);
    @(negedge e.vif.clk);
    e.vif.rst_n = 1'b1;
    e.expect_reg(RegStatus, 32'h1, 32'h1);
    e.setup_engine();
    e.open_queue_(qcfg(1, 2, 4, 128), 10);
    e.run_traffic(100000);
    e.finish();
  endtask

  // Completion latency, one contribution at a time with a parent credit held and the output idle
  static task automatic latency(tb_env e);
    int sizes[2] = '{64, 512};
    e.setup_engine();
    foreach (sizes[k]) begin
      tb_qcfg c = qcfg(k + 1, 2, 4, sizes[k], OpSum, TypeS32, 0, DestUp, 1);
      c.up_credits = 1000;
      e.open_queue_(c, 0);
    end
    e.parent_on = 0;
    foreach (sizes[k]) begin
      longint unsigned worst = 0;
      tb_producer p0 = e.producer(k + 1, 0);
      tb_producer p1 = e.producer(k + 1, 1);
      for (int rep = 0; rep < 6; rep++) begin
        int seen_before = e.model.queues[k+1].agg_seen;
        longint unsigned start;
        e.send(p0.make(e.rng));
        e.drain(300);
        e.send(p1.make(e.rng));
        start = e.cycle;
        while (e.model.queues[k+1].agg_seen == seen_before && e.cycle - start < 2000) e.tick();
        if (e.model.queues[k+1].agg_seen == seen_before)
          e.error($sformatf("latency: no aggregate at %0d bytes", sizes[k]));
        else begin
          e.note($sformatf("latency: %0d bytes, rep %0d: %0d cycles", sizes[k], rep, e.last_latency
                 ));
          if (e.last_latency > worst) worst = e.last_latency;
        end
        e.drain(300);
      end
      $display("LATENCY bytes=%0d cycles=%0d", sizes[k], worst);
      if (worst > 24)
        e.error($sformatf("completion latency %0d cycles at %0d bytes, over 24", worst, sizes[k]));
    end
    e.finish();
  endtask

  // Intake: 512-byte contributions to 64 queues at fan-in 8, output never stalled
  static task automatic intake(tb_env e);
    int window = 200000;
    int from;
    int to;
    real pct;
    int sample_q[$];
    void'($value$plusargs("window=%d", window));
    e.setup_engine();
    for (int q = 0; q < 64; q++) begin
      // signed saturating lanes on as many queues as the guard memory holds
      tb_qcfg c = qcfg(q, 8, 5, 512, OpSum, TypeS32, q < 25, DestSink, 2, q + 1);
      e.open_queue_(c, -1);
      if (q % 16 == 0) sample_q.push_back(q);
    end
    e.queues_used = sample_q;
    e.record_kinds = 1;
    e.clear_port_log();
    e.port_log_on = 1;
    e.traffic_on = 1;
    e.tick(5000);
    from = e.log_stall.size();
    e.ing.count_stalls = 1;
    e.tick(window);
    e.ing.count_stalls = 0;
    to = e.log_stall.size();
    pct = (e.ing.offered == 0) ? 0.0 : 100.0 * real'(e.ing.accepted) / real'(e.ing.offered);
    $display("INTAKE accepted_pct=%0.2f offered=%0d accepted=%0d", pct, e.ing.offered,
             e.ing.accepted);
    if (pct < 99.0) e.error($sformatf("intake %0.2f%% of offered beats accepted, under 99%%", pct));
    foreach (e.producers[i]) e.producers[i].limit = e.producers[i].sent;
    e.drain(1000);
    e.port_log_on = 0;
    // only contributions come in, so the stall rule allows no stall
    stall_figures(e, "intake", from, to, 0);
    e.finish();
  endtask

  // Hitless update on the storage benchmark's table: 4,096 SID prefixes less the batch's room, 248 live
  // ACL rules, and a 64-command batch of SID, ACL and group changes under traffic at the full input rate
  static task automatic hitless(tb_env e);
    hitless_gen g = new;
    bit [127:0] locs[256];
    bit [127:0] bench[$];
    int bench_len[$];
    bit [127:0] move_sid[2];
    int move_behav[2];
    int probe_rule[8];
    bit probe_permit[8];
    int free_rules[$];
    int batches = 1;
    int batch_room = 19;
    int total = NumPrefixes - batch_room;
    longint unsigned window = 0;
    longint unsigned offered = 0;
    longint unsigned stalled = 0;
    longint unsigned base_offered = 0;
    longint unsigned base_stalled = 0;
    longint unsigned base_window = 0;
    longint unsigned base_frames = 0;
    longint unsigned base_beats_out = 0;
    longint unsigned frames = 0;
    longint unsigned beats_out = 0;
    longint unsigned out_start;
    longint unsigned base_out_idle = 0;
    longint unsigned same_offered = 0;
    longint unsigned same_stalled = 0;
    int base_cycles = 40000;
    int base_from;
    int base_to;
    int batch_from;
    int batch_to;
    real same_pct;
    real share_pct;
    real pct;
    real base_pct;
    int bad;
    void'($value$plusargs("batches=%d", batches));
    void'($value$plusargs("prefixes=%d", total));
    void'($value$plusargs("base_cycles=%d", base_cycles));
    e.setup_engine();
    // groups of the Replicate traffic and of the two moved SIDs
    for (int gid = 20; gid < 25; gid++)
      group(e, gid, 2, 128'hfc00_000d_0000_0000_0000_0000_0000_0000 + (128'(gid) << 80));
    group(e, 40, 2, 128'hfc00_000d_0040_0000_0000_0000_0000_0000);
    group(e, 41, 2, 128'hfc00_000d_0041_0000_0000_0000_0000_0000);
    // the moved SIDs: REDUCE and REPLICATE now, swapped by every batch
    move_sid[0] = 128'hfc00_000a_0001_0030_0000_0000_0000_0000;
    move_sid[1] = 128'hfc00_000a_0001_0031_0000_0000_0000_0000;
    move_behav[0] = BehavReduce;
    move_behav[1] = BehavReplicate;
    e.cmd_($sformatf("sid_add %s/64 behav=REDUCE", ip6_str(move_sid[0])));
    e.cmd_($sformatf("sid_add %s/64 behav=REPLICATE", ip6_str(move_sid[1])));
    e.cmd_("commit");
    e.sync();
    // the benchmark: distinct prefixes of /40 to /64 under 256 random /40 locators in one /24 block
    for (int i = 0; i < 256; i++) locs[i] = {24'hfc00ab, 16'(e.rng.next32()), 88'h0};
    while (e.model.sid_pend.behav.size() < total) begin
      bit [127:0] pfx = hitless_gen::bench_prefix(e.rng, locs, bench_len);
      if (e.model.sid_pend.exists(pfx[127:64], bench_len[$])) begin
        void'(bench_len.pop_back());
        continue;
      end
      e.cmd_($sformatf("sid_add %s/%0d behav=LOCATOR", ip6_str(pfx), bench_len[$]));
      bench.push_back(pfx);
      if (bench.size() % 64 == 0) e.cmd_("commit");
    end
    // ACL: one host rule per probe queue (permit or deny), distinct deny rules that match no traffic,
    // and the permit-all rule of the set-up, 248 live rules with eight indices free for the batch
    for (int k = 0; k < 8; k++) begin
      probe_rule[k] = 8 + k;
      probe_permit[k] = (k % 2 == 0);
      e.cmd_(acl_text(probe_rule[k], {64'h2001_0db8_0077_0000 | 64'(k), 64'h0}, 64, k, k, 0, 0,
                      probe_permit[k]));
    end
    for (int r = 16; r < 255; r++)
      e.cmd_(acl_text(r, {16'h3fff, 16'(r), 32'(e.rng.next32()), 64'h0}, 64, 0, 255, 0, 63, 0));
    for (int r = 0; r < 8; r++) free_rules.push_back(r);
    e.cmd_("commit");
    e.sync();
    // queues: eight probes whose ACL result the batch flips, two behind the moved SIDs
    for (int k = 0; k < 8; k++) begin
      tb_producer p;
      e.open_queue_(qcfg(k, 1, 8, 64, OpSum, TypeU32, 0, DestSink, 4, k + 1), -1);
      p = e.producer(k, 0);
      p.sa = {64'h2001_0db8_0077_0000 | 64'(k), 64'h1};
      g.probe_qids.push_back(k);
    end
    for (int m = 0; m < 2; m++) begin
      tb_producer p;
      e.open_queue_(qcfg(40 + m, 1, 8, 64, OpXor, TypeU32, 0, DestSink, 4, 40 + m), -1);
      p = e.producer(40 + m, 0);
      p.sid = move_sid[m];
      g.move_qids.push_back(40 + m);
    end
    // bulk contributions to sixteen fan-in 8 queues, whose aggregates leave at an eighth of their rate
    for (int k = 0; k < 16; k++)
      e.open_queue_(qcfg(64 + k, 8, 8, 64, k % 6, TypeU32, 0, DestSink, 4, 64 + k), -1);
    foreach (e.producers[i]) if (e.producers[i].qid >= 64) g.bulk.push_back(e.producers[i]);
    $display("HITLESS_TABLE prefixes=%0d acl_rules=%0d", e.model.sid_live.behav.size(),
             e.model.acl_rule_count(e.model.acl_live));
    g.repl_gids = '{20, 21, 22, 23, 24};
    g.cold = bench;
    g.cold_len = bench_len;
    for (int b = 0; b < batches; b++) begin
      string batch[$];
      int dels[$];
      longint unsigned start;
      // the batch's prefixes get most of the traffic before, during and after it
      g.hot.delete();
      g.hot_len.delete();
      for (int i = 0; i < batch_room; i++) begin
        int k = e.rng.range(0, bench.size() - 1);
        bit taken = 0;
        foreach (dels[j]) if (dels[j] == k) taken = 1;
        if (taken) begin
          i--;
          continue;
        end
        dels.push_back(k);
        batch.push_back($sformatf("sid_del %s/%0d", ip6_str(bench[k]), bench_len[k]));
        g.hot.push_back(bench[k]);
        g.hot_len.push_back(bench_len[k]);
      end
      for (int i = 0; i < batch_room; i++) begin
        int lens[$];
        bit [127:0] pfx = hitless_gen::bench_prefix(e.rng, locs, lens);
        bit taken = e.model.sid_pend.exists(pfx[127:64], lens[0]);
        foreach (g.hot[j]) if (g.hot[j] == pfx && g.hot_len[j] == lens[0]) taken = 1;
        if (taken) begin
          i--;
          continue;
        end
        batch.push_back($sformatf("sid_add %s/%0d behav=LOCATOR", ip6_str(pfx), lens[0]));
        g.hot.push_back(pfx);
        g.hot_len.push_back(lens[0]);
      end
      for (int k = 0; k < 8; k++) begin
        int rule = free_rules.pop_front();
        probe_permit[k] = !probe_permit[k];
        batch.push_back($sformatf("acl_del prio=%0d", probe_rule[k]));
        batch.push_back(acl_text(rule, {64'h2001_0db8_0077_0000 | 64'(k), 64'h0}, 64, k, k, 0, 0,
                                 probe_permit[k]));
        free_rules.push_back(probe_rule[k]);
        probe_rule[k] = rule;
      end
      for (int gid = 20; gid < 25; gid++) begin
        string text = $sformatf("group_set gid=%0d", gid);
        int children = e.rng.range(1, 2);
        for (int i = 0; i < children; i++)
          text = {text, $sformatf(" child=fc00:d:%0x:%0x:%0x::", gid, b + 1, i)};
        batch.push_back(text);
      end
      batch.shuffle();
      // each moved SID is deleted, then added again with the other behavior later in the batch
      for (int m = 0; m < 2; m++) begin
        int at = e.rng.range(0, batch.size());
        string behav = "REDUCE";
        move_behav[m] = (move_behav[m] == BehavReduce) ? BehavReplicate : BehavReduce;
        if (move_behav[m] == BehavReplicate) behav = "REPLICATE";
        batch.insert(at, $sformatf("sid_del %s/64", ip6_str(move_sid[m])));
        batch.insert(e.rng.range(at + 1, batch.size()), $sformatf(
                     "sid_add %s/64 behav=%s", ip6_str(move_sid[m]), behav));
      end
      batch.push_back("commit");
      if (batch.size() != 64) e.error($sformatf("TB: the batch has %0d commands", batch.size()));
      // traffic at the full input rate, then the batch
      e.record_kinds = 1;
      e.clear_port_log();
      e.port_log_on = 1;
      e.gen = g;
      e.traffic_on = 1;
      e.tick(2000);
      // the same traffic without a batch, for comparison
      e.ing.offered = 0;
      e.ing.stalled = 0;
      e.ing.frames = 0;
      e.stall_out_idle = 0;
      out_start = e.egr.beats;
      base_from = e.log_stall.size();
      e.ing.count_stalls = 1;
      e.tick(base_cycles);
      e.ing.count_stalls = 0;
      base_to = e.log_stall.size();
      base_window += base_cycles;
      base_offered += e.ing.offered;
      base_stalled += e.ing.stalled;
      base_frames += e.ing.frames;
      base_beats_out += e.egr.beats - out_start;
      base_out_idle += e.stall_out_idle;
      foreach (e.stall_by_opcode[i]) e.stall_by_opcode[i] = 0;
      e.stall_out_idle = 0;
      e.ing.offered = 0;
      e.ing.stalled = 0;
      e.ing.frames = 0;
      out_start = e.egr.beats;
      e.ing.count_stalls = 1;
      start = e.cycle;
      batch_from = e.log_stall.size();
      foreach (batch[i]) e.cmd_(batch[i]);
      e.sync();
      batch_to = e.log_stall.size();
      window += e.cycle - start;
      e.ing.count_stalls = 0;
      // the same traffic without a batch, over the batch window's length
      if (batch_to - batch_from > base_to - base_from)
        e.error($sformatf("TB: the baseline of %0d cycles is shorter than the batch window of %0d",
                          base_to - base_from, batch_to - batch_from));
      for (int t = 0; t < batch_to - batch_from && base_from + t < base_to; t++) begin
        same_offered += e.log_offer[base_from+t];
        same_stalled += e.log_stall[base_from+t];
      end
      offered += e.ing.offered;
      stalled += e.ing.stalled;
      frames += e.ing.frames;
      beats_out += e.egr.beats - out_start;
      e.tick(2000);
      e.gen = null;
      e.traffic_on = 0;
      e.drain(1000);
      e.port_log_on = 0;
      e.model.resolve_probes();
      e.apply_rollbacks();
      // no table update may hold the input
      stall_figures(e, "hitless_base", base_from, base_to);
      stall_figures(e, "hitless_batch", batch_from, batch_to);
      // the bench list follows the table
      dels.rsort();
      foreach (dels[i]) begin
        bench.delete(dels[i]);
        bench_len.delete(dels[i]);
      end
      for (int i = batch_room; i < 2 * batch_room; i++) begin
        bench.push_back(g.hot[i]);
        bench_len.push_back(g.hot_len[i]);
      end
      g.cold = bench;
      g.cold_len = bench_len;
    end
    // A lost lookup slot is a cycle in which the input offers a beat and is not ready. Every frame here is
    // looked up, so the loads below say how much of the lookup cadence and of the output the traffic used.
    pct = (offered == 0) ? 100.0 : 100.0 * real'(stalled) / real'(offered);
    base_pct = (base_offered == 0) ? 100.0 : 100.0 * real'(base_stalled) / real'(base_offered);
    same_pct = (same_offered == 0) ? 100.0 : 100.0 * real'(same_stalled) / real'(same_offered);
    share_pct = pct - same_pct;
    bad = e.model.version_order();
    $display(
        "HITLESS_LOAD baseline_cycles=%0d baseline_lost_pct=%0.2f baseline_stalls_output_idle=%0d input_valid_pct=%0.1f lookup_slots_used_pct=%0.1f output_busy_pct=%0.1f batch_input_valid_pct=%0.1f batch_lookup_slots_used_pct=%0.1f batch_output_busy_pct=%0.1f",
        base_window, base_pct, base_out_idle, 100.0 * real'(base_offered) / real'(base_window),
        200.0 * real'(base_frames) / real'(base_window),
        100.0 * real'(base_beats_out) / real'(base_window),
        100.0 * real'(offered) / real'(window), 200.0 * real'(frames) / real'(window),
        100.0 * real'(beats_out) / real'(window));
    $display(
        "HITLESS_DETAIL baseline_lost_pct=%0.2f stalls_output_idle=%0d sid_add=%0d sid_del=%0d acl_add=%0d acl_del=%0d group_set=%0d commit=%0d after_results=%0d",
        base_pct, e.stall_out_idle, e.stall_by_opcode[OpcSidAdd], e.stall_by_opcode[OpcSidDel],
        e.stall_by_opcode[OpcAclAdd], e.stall_by_opcode[OpcAclDel], e.stall_by_opcode[OpcGroupSet],
        e.stall_by_opcode[OpcCommit], e.stall_by_opcode[0]);
    $display(
        "HITLESS lost_pct=%0.2f misrouted=%0d window_cycles=%0d prefixes=%0d acl_rules=%0d ambiguous=%0d probes=%0d",
        pct, bad, window, e.model.sid_live.behav.size(), e.model.acl_rule_count(e.model.acl_live),
        e.model.amb_q.size() + e.model.repl_amb_q.size() + e.model.probes_done.size(),
        e.model.probes_done.size());
    // the batch's own share is the stall count of its window less the count without a batch
    $display("HITLESS_BATCH window_cycles=%0d offered=%0d stalled=%0d lost_pct=%0.2f", window, offered,
             stalled, pct);
    $display("HITLESS_BASE window_cycles=%0d offered=%0d stalled=%0d lost_pct=%0.2f", window,
             same_offered, same_stalled, same_pct);
    $display("HITLESS_BATCH_SHARE stalled=%0d lost_pct=%0.2f", longint'(stalled) - longint'(same_stalled),
             share_pct);
    if (bad > 0) begin
      e.model.print_commits();
      e.error($sformatf("%0d packets used the old tables after one used the new", bad));
    end
    if (pct > 2.0)
      e.error($sformatf("%0.2f%% of lookup slots lost during the batch, over 2%%", pct));
    foreach (e.queues_used[i]) set_limit(e, e.queues_used[i], 0);
    e.finish();
  endtask

  // Reduce then replicate at the root: the aggregate goes to the replica buffer. The copies take about
  // as many output beats as the contributions bring in.
  static task automatic root_local(tb_env e);
    tb_qcfg c = qcfg(1, 8, 8, 256, OpSum, TypeU32, 1, DestLocal, 2);
    int contribs = 200;
    e.setup_engine();
    group(e, 7, 8, 128'hfc00_000d_0007_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    c.local_gid = 7;
    void'($value$plusargs("contribs=%d", contribs));
    e.open_queue_(c, contribs);
    e.ing.count_stalls = 1;
    e.record_kinds = 1;
    e.clear_port_log();
    e.port_log_on = 1;
    e.run_traffic(300000);
    e.ing.count_stalls = 0;
    // only contributions come in, so the stall rule allows no stall
    e.drain(1000);
    e.port_log_on = 0;
    stall_figures(e, "root_local", 0, e.log_stall.size(), 0);
    $display("ROOT stall_out_idle=%0d offered=%0d accepted=%0d", e.stall_out_idle, e.ing.offered,
             e.ing.accepted);
    e.finish();
  endtask

  // Replicate frames, and one engine's replica fed back to a Replicate SID
  static task automatic repl_two_level(tb_env e);
    bit [127:0] second = e.repl_sid;
    second[63:56] = 8'd6;
    e.setup_engine();
    e.cmd_($sformatf("group_set gid=5 child=%s child=fc00:d:5:1::", ip6_str(second)));
    group(e, 6, 3, 128'hfc00_000d_0006_0000_0000_0000_0000_0000);
    group(e, 9, 64, 128'hfc00_000d_0009_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    e.loopback_repl = 1;
    e.egr.ready_pct = 70;
    e.ing.gap_pct   = 10;
    for (int i = 0; i < 60; i++) begin
      tb_srv6 s = new;
      bit [127:0] d = e.repl_sid;
      d[63:56] = (i % 10 == 9) ? 8'd9 : 8'd5;
      d[31:0]  = 32'(i);
      s.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
      s.segs.push_back(d);
      s.segments_left = 1;
      for (int k = 0; k < e.rng.range(1, 1400); k++) s.payload.push_back(e.rng.next8());
      e.send(s.build());
      if (i % 8 == 0) e.tick(e.rng.range(0, 400));
    end
    e.finish();
  endtask

  // A queue latches while its aggregate is staged behind a long credit burst; other queues keep emitting.
  // Per iteration: queue 2 completes a slot (its aggregate frees the slot, which sends sixteen credit
  // packets to a slow output), a dropped filler frame spaces the input, queue 1 completes a 2,048-byte slot
  // whose aggregate is staged behind the burst, and a sequence error of queue 1 follows.
  static task automatic latch_staged(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 2048, OpSum, TypeS32, 0, DestUp, 1);
    int epoch = 1;
    int iters = 8;
    int not_sent = 0;
    a.up_credits = 200;
    e.setup_engine();
    e.open_queue_(a, 0);
    e.open_queue_(qcfg(2, 16, 4, 64, OpOr, TypeU32, 0, DestSink, 1), 0);
    e.open_queue_(qcfg(3, 2, 4, 128, OpSum, TypeU16, 1, DestSink, 2), -1);
    for (int iter = 0; iter < iters; iter++) begin
      tb_producer p0 = e.producer(1, 0);
      tb_producer p1 = e.producer(1, 1);
      tb_srv6 filler = new;
      int sent_before;
      e.traffic_on = 1;
      e.tick(e.rng.range(300, 900));
      e.traffic_on = 0;
      e.drain(200);
      e.send(p0.make(e.rng));
      for (int p = 0; p < 15; p++) e.send(e.producer(2, p).make(e.rng));
      e.drain(200);
      sent_before = e.model.queues[1].agg_seen;
      e.egr.ready_pct = 30;
      e.send(e.producer(2, 15).make(e.rng));
      filler.segs.push_back(128'hfc00_000a_0001_0066_0000_0000_0000_0001);
      for (int i = 0; i < 560 + 64 * (iter % 3); i++) filler.payload.push_back(8'(i));
      e.send(filler.build());
      e.send(p1.make(e.rng));
      e.send(craft(e, p0, p0.seq + 3, p0.epoch, 2048));
      e.tick(1500);
      e.egr.ready_pct = 100;
      if (e.model.queues[1].agg_seen == sent_before) not_sent++;
      epoch++;
      e.replay(1, epoch);
    end
    e.traffic_on = 1;
    e.tick(2000);
    set_limit(e, 3, 0);
    begin
      tb_cmd c;
      e.cmd("stat_read qid=1 id=AggDropped", c);
      e.sync();
      $display("STAGED_DROPS aggregates_dropped=%0d held_at_latch=%0d of %0d", c.got_data,
               not_sent, iters);
      if (c.got_data == 0)
        e.error("latch_staged: no staged aggregate was ever dropped, the case was not reached");
    end
    e.finish();
  endtask

  // Parent credits at zero with every slot full; the input keeps flowing
  static task automatic parent_zero(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 2);
    int from;
    int to;
    a.up_credits = 0;
    e.setup_engine();
    e.open_queue_(a, 8);
    e.open_queue_(qcfg(2, 2, 2, 64), 10);
    e.parent_hold[1] = 1;
    e.w_pass = 20;
    e.record_kinds = 1;
    e.clear_port_log();
    e.port_log_on = 1;
    e.traffic_on = 1;
    wait_producers_done(e, 1);
    from = e.log_stall.size();
    e.tick(3000);
    to = e.log_stall.size();
    if (e.model.queues[1].completed != 4 || e.model.queues[1].agg_seen != 0)
      e.error($sformatf(
              "parent_zero: %0d slots complete, %0d aggregates sent",
              e.model.queues[1].completed,
              e.model.queues[1].agg_seen
              ));
    e.parent_hold[1] = 0;
    e.prio_q.push_back(e.wrap(e.credit_frame(1, 1, 4, a.up_prefix)));
    e.run_traffic(100000);
    e.w_pass = 0;
    e.drain(1000);
    e.port_log_on = 0;
    // the queue full and its parent credits at zero, then the whole run
    stall_figures(e, "parent_zero_held", from, to, 0);
    stall_figures(e, "parent_zero", 0, e.log_stall.size(), 0);
    e.finish();
  endtask

  // Fan-in 1: every contribution completes its slot
  static task automatic fanin1(tb_env e);
    e.setup_engine();
    e.open_queue_(qcfg(1, 1, 2, 64), 30);
    e.open_queue_(qcfg(2, 1, 4, 256, OpMax, TypeS16, 0, DestUp, 2), 30);
    e.egr.ready_pct = 70;
    e.run_traffic(200000);
    e.finish();
  endtask

  // Aggregate rate of fan-in-1 queues whose contributions come back to back, with the output never
  // stalled and parent credits always held. Each case runs alone and reports the mean cycles between
  // aggregate first beats once a backlog has formed, and the worst completion to first beat.
  static task automatic agg_rate(tb_env e);
    int contribs = 300;
    int slots = 64;
    int credit_batch = 1;
    int skip = 8;  // aggregates left out of the mean while the backlog forms
    int sizes[2] = '{64, 512};
    int dests[3] = '{DestSink, DestUp, DestLocal};
    string dest_names[3] = '{"sink", "up", "local"};
    int next_qid = 0;
    void'($value$plusargs("contribs=%d", contribs));
    void'($value$plusargs("slots=%d", slots));
    void'($value$plusargs("credit_batch=%d", credit_batch));
    e.setup_engine();
    group(e, 7, 1, 128'hfc00_000d_0007_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    e.parent_on = 0;
    e.record_kinds = 1;

    // one queue per destination and size
    foreach (dests[d]) begin
      foreach (sizes[k]) begin
        tb_qcfg c = qcfg(
            next_qid, 1, slots, sizes[k], OpSum, TypeS32, 0, dests[d], credit_batch, next_qid + 1
        );
        int qids[$] = '{next_qid};
        if (dests[d] == DestUp) c.up_credits = 65535;
        if (dests[d] == DestLocal) c.local_gid = 7;
        e.open_queue_(c, 0);
        agg_rate_case(e, qids, contribs, skip, $sformatf("%s %0dB", dest_names[d], sizes[k]),
                      (dests[d] == DestLocal) ? "replica" : "aggregate", slots);
        next_qid++;
      end
    end

    // four sink queues with their contributions interleaved, as many in all as one queue had
    begin
      int qids[$];
      for (int q = 0; q < 4; q++) begin
        tb_qcfg c = qcfg(next_qid, 1, slots, 64, OpSum, TypeS32, 0, DestSink, credit_batch, next_qid + 1);
        e.open_queue_(c, 0);
        qids.push_back(next_qid);
        next_qid++;
      end
      agg_rate_case(e, qids, contribs / 4, skip, "sink 64B, 4 queues", "aggregate", slots);
    end
    e.finish();
  endtask

  static task automatic agg_rate_case(tb_env e, int qids[$], int contribs, int skip, string name,
                                      string kind, int slots);
    int first_beat[$];
    int first_in = -1;
    int prev = -1;
    int last_out = 0;
    int out_beats = 0;
    real interval;
    e.latency_max = 0;
    e.latency_samples = 0;
    e.clear_port_log();
    e.port_log_on = 1;
    foreach (qids[i]) set_limit(e, qids[i], contribs);
    e.run_traffic(200000);
    foreach (qids[i]) wait_producers_done(e, qids[i], 1000);
    e.drain(300);
    e.port_log_on = 0;

    // first beat of every aggregate of the case, from the port record
    foreach (e.log_out[t]) begin
      int n = e.log_out[t];
      if (first_in < 0 && e.log_in[t] >= 0) first_in = t;
      if (n < 0) continue;
      out_beats++;
      last_out = t;
      if (n == prev) continue;
      prev = n;
      if (e.out_kind.exists(n) && e.out_kind[n] == kind) first_beat.push_back(t);
    end
    if (first_beat.size() != contribs * qids.size()) begin
      e.error($sformatf(
              "agg_rate %s: %0d aggregates seen, expected %0d",
              name,
              first_beat.size(),
              contribs * qids.size()
              ));
      return;
    end
    if (first_beat.size() < skip + 2) begin
      e.error($sformatf("agg_rate %s: too few aggregates for a mean", name));
      return;
    end
    interval = real'(first_beat[$] - first_beat[skip]) / real'(first_beat.size() - 1 - skip);
    $display(
        "AGG_RATE %s: one aggregate every %0.1f cycles, worst completion to first beat %0d cycles (%0d contributions, %0d slots, %0d cycles from the first input beat to the last aggregate, output busy %0.1f%%)",
        name, interval, e.latency_max, first_beat.size(), slots, first_beat[$] - first_in,
        100.0 * real'(out_beats) / real'(last_out - first_beat[0] + 1));
  endtask

  // A replay while a credit packet is still on its way to a producer
  static task automatic replay_inflight(tb_env e);
    int epoch = 1;
    e.setup_engine();
    e.open_queue_(qcfg(1, 4, 4, 64, OpSum, TypeU32, 0, DestSink, 2), -1);
    e.open_queue_(qcfg(2, 2, 4, 64), -1);
    e.credit_delay = 300;
    e.traffic_on   = 1;
    for (int iter = 0; iter < 6; iter++) begin
      longint unsigned start;
      bit found = 0;
      e.tick(e.rng.range(800, 2500));
      start = e.cycle;
      while (!found && e.cycle - start < 20000) begin
        foreach (e.deliveries[i]) if (e.deliveries[i].producer.qid == 1) found = 1;
        if (!found) e.tick();
      end
      if (!found) e.error("replay_inflight: no credit in flight to queue 1");
      enable_queue(e, 1, 0);
      epoch++;
      e.replay(1, epoch);
    end
    set_limit(e, 1, 8);
    set_limit(e, 2, 0);
    e.finish();
  endtask

  // Back-to-back contributions of one producer while the others lag (fan-in 2 and 3)
  static task automatic back_to_back(tb_env e);
    tb_producer p;
    e.setup_engine();
    e.open_queue_(qcfg(1, 2, 4, 64), 0);
    e.open_queue_(qcfg(2, 3, 4, 128, OpMin, TypeU16), 0);
    e.open_queue_(qcfg(3, 3, 8, 64, OpSum, TypeS32, 1), 0);
    for (int round = 0; round < 3; round++) begin
      for (int q = 1; q <= 2; q++) begin
        int fanin = e.model.queues[q].cfg.fanin;
        for (int pid = 0; pid < fanin; pid++) begin
          p = e.producer(q, pid);
          for (int k = 0; k < 4; k++) e.send(p.make(e.rng));
        end
        e.drain(300);
      end
    end
    set_limit(e, 1, 24);
    set_limit(e, 2, 24);
    set_limit(e, 3, 24);
    e.burst_len = 6;
    e.run_traffic(200000);
    e.finish();
  endtask

  // Close with contributions in flight, then reopen on the same resources
  static task automatic close_reopen(tb_env e);
    tb_qcfg a = qcfg(1, 3, 4, 128, OpAnd, TypeU32);
    tb_cmd  c;
    e.setup_engine();
    a.line_base  = 0;
    a.ctx_base   = 0;
    a.ret_base   = 0;
    e.next_line  = 64;
    e.next_ctx   = 64;
    e.next_child = 64;
    e.open_queue_(a, -1);
    e.open_queue_(qcfg(2, 2, 4, 64, OpXor, TypeS16), -1);
    e.cmd($sformatf(
          "queue_open qid=1 fanin=3 slots=4 bytes=128 line_base=%0d ctx_base=%0d ret_base=%0d",
          200,
          200,
          200
          ), c);
    e.sync();
    e.traffic_on = 1;
    for (int iter = 0; iter < 4; iter++) begin
      e.tick(e.rng.range(500, 2000));
      enable_queue(e, 1, 0);
      e.cmd_("queue_close qid=1");
      e.sync();
      e.cmd_("queue_close qid=1");
      e.sync();
      e.tick(e.rng.range(0, 200));
      a.epoch = iter + 2;
      a.op = (iter % 2) ? OpMax : OpSum;
      e.open_queue_(a, -1);
    end
    set_limit(e, 1, 8);
    set_limit(e, 2, 0);
    e.finish();
  endtask

  // An older pass-through frame ahead of a completing contribution, with a slow output
  static task automatic sr_pass_ahead(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1);
    a.up_credits = 2;
    e.setup_engine();
    e.open_queue_(a, 0);
    e.egr.ready_pct = 40;
    for (int i = 0; i < 30; i++) begin
      tb_producer p0 = e.producer(1, 0);
      tb_producer p1 = e.producer(1, 1);
      e.send(plain_frame(e.rng, e.rng.range(1000, 1500), 16'h0800, i));
      if (p0.can_send() && p1.can_send()) begin
        e.send(p0.make(e.rng));
        e.send(p1.make(e.rng));
      end
      e.tick(e.rng.range(0, 100));
    end
    e.finish();
  endtask

  // A parent credit arrives as the next slot completes: slots still leave in order
  static task automatic sr_order(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1);
    a.up_credits = 0;
    e.setup_engine();
    e.open_queue_(a, 0);
    e.parent_on = 0;
    for (int iter = 0; iter < 12; iter++) begin
      tb_producer p0 = e.producer(1, 0);
      tb_producer p1 = e.producer(1, 1);
      e.send(p0.make(e.rng));
      e.send(p1.make(e.rng));
      e.drain(300);
      e.send(p0.make(e.rng));
      e.tick(e.rng.range(0, 30));
      if (iter % 2 == 0) begin
        e.send(e.credit_frame(1, 1, 2, a.up_prefix));
        e.send(p1.make(e.rng));
      end else begin
        e.send(p1.make(e.rng));
        e.tick(iter % 5);
        e.send(e.credit_frame(1, 1, 2, a.up_prefix));
      end
      e.drain(400);
      e.note($sformatf(
             "sr_order: iteration %0d, p0 %0d/%0d p1 %0d/%0d",
             iter,
             p0.used,
             p0.credits,
             p1.used,
             p1.credits
             ));
      // producers learn their credits from the credit packets
      while (!(p0.used < p0.credits && p1.used < p1.credits)) e.tick(50);
    end
    e.finish();
  endtask

  // Old-epoch contributions around a replay are never accepted into the new epoch
  static task automatic sr_old_epoch(tb_env e);
    int epoch = 1;
    e.setup_engine();
    e.open_queue_(qcfg(1, 2, 2, 64), -1);
    e.traffic_on = 1;
    for (int iter = 0; iter < 5; iter++) begin
      tb_producer p0 = e.producer(1, 0);
      tb_producer p1 = e.producer(1, 1);
      int old_epoch = epoch;
      e.tick(e.rng.range(500, 1500));
      enable_queue(e, 1, 0);
      epoch++;
      e.cmd_($sformatf("queue_replay qid=1 epoch=%0d", epoch));
      for (int k = 0; k < 6; k++) begin
        e.send(craft(e, (k % 2) ? p1 : p0, k / 2, old_epoch, 64));
        e.tick(e.rng.range(0, 20));
      end
      e.sync();
      foreach (e.producers[i])
      if (e.producers[i].qid == 1) begin
        e.producers[i].restart(epoch);
        e.producers[i].enabled = 1;
      end
      for (int k = 0; k < 6; k++) begin
        e.send(craft(e, (k % 2) ? p1 : p0, 0, old_epoch, 64));
        e.tick(e.rng.range(0, 60));
      end
    end
    set_limit(e, 1, 6);
    e.finish();
  endtask

  // Replicate frames with a false IPv6 length never block the input
  static task automatic sr_repl_len(tb_env e);
    e.setup_engine();
    group(e, 3, 2, 128'hfc00_000d_0003_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    for (int i = 0; i < 40; i++) begin
      tb_srv6 s = new;
      bit [127:0] d = e.repl_sid;
      d[63:56] = 8'd3;
      d[31:0]  = 32'(i);
      s.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
      s.segs.push_back(d);
      s.segments_left = 1;
      for (int k = 0; k < e.rng.range(100, 3000); k++) s.payload.push_back(e.rng.next8());
      case (i % 4)
        1: s.length_delta = 40000;
        2: s.length_delta = 64;
        3: s.length_delta = -64;
        default: ;
      endcase
      e.send(s.build());
    end
    e.finish();
  endtask

  // group_set and commit under Replicate traffic
  static task automatic sr_group_commit(tb_env e);
    int bad;
    e.setup_engine();
    group(e, 4, 2, 128'hfc00_000d_0004_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    e.repl_gids = '{4};
    e.w_reduce = 0;
    e.w_repl = 1;
    e.traffic_on = 1;
    for (int iter = 0; iter < 8; iter++) begin
      e.tick(e.rng.range(300, 1200));
      group(e, 4, e.rng.range(1, 5),
            128'hfc00_000d_0004_0000_0000_0000_0000_0000 + (128'(iter + 1) << 80));
      e.cmd_("commit");
      e.sync();
    end
    e.traffic_on = 0;
    e.drain();
    bad = e.model.repl_misrouted();
    $display("GROUP_COMMIT misrouted=%0d inside_commit=%0d", bad, e.model.repl_amb_q.size());
    if (bad > 0) begin
      e.model.print_commits();
      e.error($sformatf("%0d Replicate frames used the old group after one used the new", bad));
    end
    e.finish();
  endtask

  // commands beside a pcap stimulus, one per line in the requirement's text form
  static function int read_cmds(string pcap_path, ref string lines[$]);
    string path = {pcap_path.substr(0, pcap_path.len() - 6), ".cmds"};
    int fd = $fopen(path, "r");
    string line;
    if (fd == 0) return -1;
    while ($fgets(
        line, fd
    ) > 0) begin
      while (line.len() > 0 && (line.getc(
          line.len() - 1
      ) == "\n" || line.getc(
          line.len() - 1
      ) == "\r"))
      line = line.substr(0, line.len() - 2);
      if (line.len() > 0) lines.push_back(line);
    end
    $fclose(fd);
    return lines.size();
  endfunction

  // Stimulus and commands written by the Scapy generator
  static task automatic pcap_case(tb_env e);
    string  path;
    bytes_t frames[$];
    string  lines [$];
    if (!$value$plusargs("pcap_in=%s", path)) e.finish_fail("pcap_case needs +pcap_in");
    if (pcap_read(path, frames) <= 0) e.finish_fail({"cannot read ", path});
    if (read_cmds(path, lines) <= 0) e.finish_fail({"cannot read the commands beside ", path});
    e.setup_engine();
    foreach (lines[i]) begin
      tb_cmd c;
      e.cmd(lines[i], c);
      if (c.opcode == OpcQueueOpen) e.queues_used.push_back(c.cfg.qid);
    end
    e.sync();
    e.ing.gap_pct = 10;
    foreach (frames[i]) e.send(frames[i]);
    e.finish();
  endtask

  // The reference model alone on the same stimulus; its expected output goes to the Python checker
  static task automatic model_check(tb_env e);
    string  path;
    bytes_t frames[$];
    string  lines [$];
    if (!$value$plusargs("pcap_in=%s", path)) e.finish_fail("model_check needs +pcap_in");
    if (e.pcap == null) e.finish_fail("model_check needs +pcap_out");
    if (pcap_read(path, frames) <= 0) e.finish_fail({"cannot read ", path});
    if (read_cmds(path, lines) <= 0) e.finish_fail({"cannot read the commands beside ", path});
    e.model.reg_src_addr = e.engine_src;
    e.model.reg_eth_dst  = 48'h0200_5e00_00aa;
    e.model.reg_eth_src  = 48'h0200_5e00_00bb;
    lines.push_front("commit");
    lines.push_front("acl_add prio=255 src=::/0 qid=0-255 pid=0-63 permit");
    lines.push_front($sformatf("sid_add %s/48 behav=LOCATOR arg=none", ip6_str(e.locator)));
    lines.push_front($sformatf(
                     "sid_add %s/64 behav=REDUCE arg=qid:8,pid:6,seq:16", ip6_str(e.reduce_sid)));
    foreach (lines[i]) begin
      tb_cmd cmd = new;
      cmd.parse(lines[i]);
      e.fill_defaults(cmd);
      e.model.issue_cmd(cmd);
      if (cmd.exp_status != StatusOk) e.error({"model_check: set-up command rejected: ", lines[i]});
      cmd.got_status = StatusOk;
      e.model.cmd_done(cmd);
    end
    foreach (frames[i]) begin
      tb_in_frame in = e.wrap(frames[i]);
      in.index = i;
      in.first_cycle = 1000 + 20 * i;
      in.last_cycle = in.first_cycle + 10;
      e.model.ingress(in);
    end
    foreach (e.model.pass_q[i]) e.pcap.write(e.model.pass_q[i].frame, i);
    for (int q = 0; q < e.model.num_queues; q++) begin
      tb_queue mq = e.model.queues[q];
      if (!mq.open) continue;
      foreach (mq.agg_q[i]) begin
        e.pcap.write(mq.agg_q[i].frame, 100 + i);
        mq.frees++;
        if (mq.frees % mq.cfg.cbatch == 0)
          for (int p = 0; p < mq.cfg.fanin; p++)
          e.pcap.write(e.model.credit_packet(q, mq.ret_sid[p], mq.epoch, mq.cfg.cbatch), 200 + i);
      end
    end
    e.pcap.close();
    if (e.model.errors > 0) e.finish_fail("model errors");
    $display("PASS %s", e.test_name);
  endtask

  // ACL rule moved to a free index under traffic, a busy index rejected, a deny rule
  static task automatic acl_move(tb_env e);
    tb_producer p;
    e.setup_engine();
    e.cmd_("acl_add prio=10 src=2001:db8:0:40::/64 qid=1 pid=0-1 permit");
    e.cmd_("acl_add prio=5 src=2001:db8:0:41::/64 qid=0-255 pid=0-63 deny");
    e.cmd_("commit");
    e.sync();
    e.open_queue_(qcfg(1, 2, 4, 64), 60);
    e.open_queue_(qcfg(2, 2, 4, 64, OpMax, TypeU32), 40);
    e.cmd_("acl_add prio=10 src=::/0 qid=0-255 pid=0-63 deny");
    e.sync();
    e.traffic_on = 1;
    p = e.producer(2, 1);
    for (int iter = 0; iter < 4; iter++) begin
      bytes_t f;
      e.tick(e.rng.range(200, 800));
      e.cmd_($sformatf("acl_add prio=%0d src=2001:db8:0:40::/64 qid=1 pid=0-1 permit", 11 + iter));
      e.cmd_($sformatf("acl_del prio=%0d", 10 + iter));
      e.cmd_("commit");
      e.sync();
      f = craft(e, p, p.seq, p.epoch, 64);
      put128(f, 22, 128'h2001_0db8_0000_0041_0000_0000_0000_0001);
      e.send(f);
    end
    e.run_traffic(200000);
    e.finish();
  endtask

  // ACL HELPERS
  // source address of the ACL tests: site, rack and host under 2001:db8::/32
  static function bit [127:0] acl_source(int site, int rack, int host);
    return {16'h2001, 16'h0db8, 8'(site), 8'(rack), 16'(host), 64'h1};
  endfunction

  static function string acl_text(int rule, bit [127:0] pfx, int plen, int qlo, int qhi, int plo,
                                  int phi, bit permit);
    string action = "deny";
    if (permit) action = "permit";
    return $sformatf("acl_add prio=%0d src=%s/%0d qid=%0d-%0d pid=%0d-%0d %s", rule, ip6_str(pfx
                     ), plen, qlo, qhi, plo, phi, action);
  endfunction

  // Gives every producer of the queues a source that the live rules permit, and collects denied ones.
  // A producer left without one gets a host rule of its own at a free index below 32.
  static task automatic acl_pick_sources(tb_env e, int qids[$], ref bit [127:0] denied[int][$]);
    int added = 0;
    foreach (e.producers[i]) begin
      tb_producer p = e.producers[i];
      int key = p.qid * 64 + p.pid;
      // a source that is still permitted is kept, so a producer's own rule is added once
      bit found = e.model.acl_permit(e.model.acl_live, p.sa[127:64], p.qid, p.pid);
      bit used = 0;
      bit [127:0] none[$];
      foreach (qids[k]) if (qids[k] == p.qid) used = 1;
      if (!used) continue;
      denied[key] = none;
      for (int t = 0; t < 60; t++) begin
        bit [127:0] sa = acl_source(e.rng.range(0, 3), e.rng.range(0, 7), e.rng.range(0, 3));
        if (e.model.acl_permit(e.model.acl_live, sa[127:64], p.qid, p.pid)) begin
          if (!found) p.sa = sa;
          found = 1;
        end else if (denied[key].size() < 8) denied[key].push_back(sa);
      end
      if (!found) begin
        bit [127:0] sa = acl_source(e.rng.range(0, 3), e.rng.range(0, 7), 16'h100 + p.pid);
        int rule = -1;
        for (int r = 31; r >= 0; r--) if (e.model.acl_pend[r] == null && !e.model.acl_dirty[r]) rule = r;
        if (rule < 0) begin
          e.error("TB: no free rule index below 32 for a producer's own rule");
          continue;
        end
        e.cmd_(acl_text(rule, sa & prefix_mask(64), 64, p.qid, p.qid, p.pid, p.pid, 1));
        p.sa = sa;
        added++;
      end
    end
    if (added > 0) begin
      e.cmd_("commit");
      e.sync();
    end
  endtask

  // random rules over the sources: whole block, site, rack, host and /0, random ranges and actions
  static function string acl_random_rule(tb_env e, int rule, int nq);
    int lens[5] = '{0, 32, 40, 48, 64};
    int plen = lens[e.rng.range(0, 4)];
    bit [127:0] pfx = acl_source(e.rng.range(0, 3), e.rng.range(0, 7), e.rng.range(0, 3)) &
        prefix_mask(plen);
    int qlo = e.rng.range(0, nq - 1);
    int qhi = e.rng.chance(30) ? 255 : e.rng.range(qlo, nq - 1);
    int plo = e.rng.range(0, 1);
    int phi = e.rng.chance(40) ? 63 : e.rng.range(plo, 1);
    return acl_text(rule, pfx, plen, qlo, qhi, plo, phi, e.rng.chance(55));
  endfunction

  // Permit and deny rules over many sources and queues, rule statuses, and the per-queue deny counter
  static task automatic acl_random(tb_env e);
    int nq = (e.model.num_queues < 12) ? e.model.num_queues : 12;
    int qids[$];
    int free_rules[$];
    bit [127:0] denied[int][$];
    int injected[int];
    int rounds = 3;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine(0);
    // statuses
    e.cmd_("acl_add prio=40 src=2001:db8::/65 qid=0-255 pid=0-63 permit");
    e.cmd_("acl_add prio=40 src=2001:db8:0:1::/48 qid=0-255 pid=0-63 permit");
    e.cmd_("acl_add prio=40 src=2001:db8::/32 qid=5-4 pid=0-63 permit");
    e.cmd_("acl_add prio=40 src=2001:db8::/32 qid=0-255 pid=3-2 permit");
    e.cmd_("acl_add prio=40 src=2001:db8::/32 qid=0-255 pid=0-64 permit");
    e.cmd_("acl_add prio=40 src=2001:db8::/32 qid=0-255 pid=64-64 permit");
    e.cmd_("acl_del prio=40");
    e.cmd_("acl_add prio=40 src=2001:db8::/32 qid=0-255 pid=0-63 permit");
    e.cmd_("acl_add prio=40 src=2001:db8::/32 qid=0-255 pid=0-63 deny");
    e.cmd_("acl_del prio=40");
    e.cmd_("acl_add prio=40 src=2001:db8::/32 qid=0-255 pid=0-63 permit");
    e.cmd_("acl_del prio=40");
    e.cmd_("commit");
    e.cmd_("acl_add prio=40 src=2001:db8::/32 qid=0-255 pid=0-63 deny");
    e.cmd_("acl_del prio=41");
    e.cmd_("acl_del prio=40");
    e.cmd_("commit");
    e.sync();
    // queues, then contributions while no rule exists: every one is denied
    for (int q = 0; q < nq; q++) begin
      tb_qcfg c = qcfg(q, (q % 3 == 0) ? 1 : 2, 4, 64 * (1 + q % 3), q % 6, q % 4, 0, DestSink,
                       1 + q % 2, q + 1);
      if (q % 4 == 1) c = qcfg(q, 2, 4, 128, OpSum, TypeU32, 1, DestUp, 2, q + 1);
      e.open_queue_(c, 0);
      qids.push_back(q);
    end
    e.queues_used = qids;
    foreach (e.producers[i]) begin
      tb_producer p = e.producers[i];
      p.sa = acl_source(e.rng.range(0, 3), e.rng.range(0, 7), e.rng.range(0, 3));
      e.send(craft(e, p, p.seq, p.epoch, p.cfg.bytes));
    end
    e.drain(300);
    for (int r = 32; r < 256; r++) free_rules.push_back(r);
    for (int round = 0; round < rounds; round++) begin
      int adds = (round == 0) ? 48 : 16;
      e.note($sformatf("acl_random: round %0d", round));
      // a batch with the traffic drained: deletes of old rules, adds at free indices
      free_rules.shuffle();
      if (round > 0) begin
        int dels = 0;
        for (int r = 32; r < 256 && dels < 12; r++)
        if (e.model.acl_pend[r] != null && e.rng.chance(30)) begin
          e.cmd_($sformatf("acl_del prio=%0d", r));
          dels++;
        end
      end
      for (int k = 0; k < adds; k++) e.cmd_(acl_random_rule(e, free_rules.pop_front(), nq));
      e.cmd_("commit");
      e.sync();
      free_rules.delete();
      for (int r = 32; r < 256; r++) if (e.model.acl_pend[r] == null) free_rules.push_back(r);
      acl_pick_sources(e, qids, denied);
      // traffic, with denied sources, closed queues and pids above the fan-in mixed in
      foreach (qids[k]) set_limit(e, qids[k], 4 * e.model.queues[qids[k]].cfg.slots);
      e.w_pass = 10;
      e.traffic_on = 1;
      for (int k = 0; k < 60; k++) begin
        tb_producer p = e.producers[e.rng.range(0, e.producers.size() - 1)];
        int key = p.qid * 64 + p.pid;
        bytes_t f;
        e.tick(e.rng.range(20, 120));
        case (e.rng.range(0, 5))
          0: begin
            // a closed queue: denied by its rules or dropped as inactive
            tb_producer x = new;
            x.qid = nq + e.rng.range(0, e.model.num_queues - nq - 1);
            x.pid = e.rng.range(0, 1);
            x.sid = e.reduce_sid;
            x.next_sid = p.next_sid;
            x.sa = acl_source(e.rng.range(0, 3), e.rng.range(0, 7), e.rng.range(0, 3));
            f = craft(e, x, 0, 1, 64);
          end
          1: begin
            // a pid at the fan-in, from a source its rules may permit
            tb_producer x = new;
            x.qid = p.qid;
            x.pid = p.cfg.fanin;
            x.sid = e.reduce_sid;
            x.next_sid = p.next_sid;
            x.sa = p.sa;
            f = craft(e, x, 0, p.epoch, p.cfg.bytes);
          end
          default: begin
            if (denied[key].size() == 0) continue;
            f = craft(e, p, p.seq, p.epoch, p.cfg.bytes);
            put128(f, 22, denied[key][e.rng.range(0, denied[key].size() - 1)]);
            injected[p.qid]++;
          end
        endcase
        e.send(f);
      end
      foreach (qids[k]) wait_producers_done(e, qids[k]);
      e.w_pass = 0;
      e.traffic_on = 0;
      e.drain(600);
    end
    // every free index filled with distinct deny prefixes outside the sources: no TABLE_FULL
    free_rules.delete();
    for (int r = 0; r < 256; r++) if (e.model.acl_pend[r] == null) free_rules.push_back(r);
    foreach (free_rules[k])
      e.cmd_(acl_text(free_rules[k], {16'h3fff, 16'(k), 32'(e.rng.next32()), 64'h0}, 64, 0, 255, 0,
                      63, 0));
    e.cmd_("commit");
    e.sync();
    $display("ACL rules_live=%0d denied_injected=%0d", e.model.acl_rule_count(e.model.acl_live),
             e.model.cnt_lo[CntErrAclDeny]);
    // the per-queue deny counters, exact
    foreach (qids[k]) begin
      tb_cmd c;
      int q = qids[k];
      e.cmd($sformatf("stat_read qid=%0d id=ErrAclDeny", q), c);
      e.sync();
      if (e.model.qcnt_lo[q][CntErrAclDeny] != e.model.qcnt_hi[q][CntErrAclDeny])
        e.error($sformatf("TB: ACL deny count of q%0d is not exact", q));
      else if (c.got_data != e.model.qcnt_lo[q][CntErrAclDeny])
        e.error($sformatf(
                "stat_read ErrAclDeny of q%0d = %0d, expected %0d",
                q,
                c.got_data,
                e.model.qcnt_lo[q][CntErrAclDeny]
                ));
      if (injected.exists(q) && c.got_data == 0)
        e.error($sformatf("q%0d: %0d denied contributions sent, ErrAclDeny reads 0", q, injected[q]));
    end
    e.finish();
  endtask

  // ACL SHAPES
  static function string acl_rule_text(int index, tb_acl_rule r);
    return acl_text(index, {r.prefix, 64'h0}, r.plen, r.qid_lo, r.qid_hi, r.pid_lo, r.pid_hi,
                    r.permit);
  endfunction

  // a rule at a shape's prefix, with a qid range that mostly covers one of the test's queues
  static function tb_acl_rule acl_shape_rule(tb_env e, bit [63:0] key, int plen, int qids[$]);
    tb_acl_rule r = new;
    r.prefix = key & (prefix_mask(plen) >> 64);
    r.plen = plen;
    r.permit = e.rng.chance(60);
    if (e.rng.chance(30)) begin
      r.qid_lo = 0;
      r.qid_hi = 255;
    end else begin
      int q = qids[e.rng.range(0, qids.size() - 1)];
      r.qid_lo = q - e.rng.range(0, 8);
      r.qid_hi = q + e.rng.range(0, 8);
      if (e.rng.chance(20)) r.qid_hi = q - 1;
      if (r.qid_lo < 0) r.qid_lo = 0;
      if (r.qid_hi > 255) r.qid_hi = 255;
      if (r.qid_hi < r.qid_lo) r.qid_hi = r.qid_lo;
    end
    r.pid_lo = e.rng.chance(60) ? 0 : e.rng.range(0, 3);
    r.pid_hi = e.rng.chance(40) ? 63 : e.rng.range(r.pid_lo, 3);
    return r;
  endfunction

  // Writes one batch of ACL commands and its commit under traffic, then settles the contributions that
  // the two versions decide differently. Every command must be accepted.
  static task automatic acl_batch(tb_env e, string batch[$], ref int refused);
    tb_cmd cmds[$];
    foreach (batch[i]) begin
      tb_cmd c;
      e.cmd(batch[i], c);
      cmds.push_back(c);
    end
    e.cmd_("commit");
    e.sync();
    foreach (cmds[i])
    if (cmds[i].got_status != StatusOk) begin
      refused++;
      e.error($sformatf("'%s' refused with status %0d", cmds[i].text, cmds[i].got_status));
    end
    e.tick(e.rng.range(500, 1500));
    e.traffic_on = 0;
    e.drain(1000);
    e.model.resolve_probes();
    e.apply_rollbacks();
    e.traffic_on = 1;
  endtask

  // 256 rules whose source prefixes no trie node could hold, filled, deleted and added again over
  // several commits with contributions from inside and around every prefix
  static task automatic acl_shapes(tb_env e);
    acl_shapes_gen g = new;
    int fan1[8] = '{0, 3, 17, 64, 100, 128, 200, 255};
    int fan4[4] = '{5, 33, 130, 250};
    int qids[$];
    tb_acl_rule shapes[$];
    tb_acl_rule at[256];
    int deleted[$];
    int rounds = 4;
    int per_round = 40;
    int refused = 0;
    int commits = 0;
    bit [63:0] dense = 64'h2001_0db8_0a00_0000;
    bit [63:0] wide = 64'h2001_0db8_0b00_0000;
    bit [63:0] chain = {32'h2001_0db8, e.rng.next32()};
    int picks[$];
    bit hosts_only = 0;  // every rule a host prefix, which any trie holds, to check the testbench alone
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("hosts_only=%d", hosts_only));
    e.setup_engine(0);
    foreach (fan1[k]) qids.push_back(fan1[k]);
    foreach (fan4[k]) qids.push_back(fan4[k]);

    // ten /56 under one /52
    shapes.push_back(acl_shape_rule(e, dense, 52, qids));
    for (int v = 0; v < 16; v++) picks.push_back(v);
    picks.shuffle();
    for (int i = 0; i < 10; i++)
      shapes.push_back(acl_shape_rule(e, dense | 64'(picks[i] << 8), 56, qids));

    // thirty-three /58 racks under another /52, each with three /64 hosts
    shapes.push_back(acl_shape_rule(e, wide, 52, qids));
    picks.delete();
    for (int v = 0; v < 64; v++) picks.push_back(v);
    picks.shuffle();
    for (int i = 0; i < 33; i++) begin
      bit [63:0] rack = wide | 64'(picks[i] << 6);
      int hosts[$];
      shapes.push_back(acl_shape_rule(e, rack, 58, qids));
      for (int h = 0; h < 64; h++) hosts.push_back(h);
      hosts.shuffle();
      for (int h = 0; h < 3; h++)
        shapes.push_back(acl_shape_rule(e, rack | 64'(hosts[h]), 64, qids));
    end

    // a chain of every length from /0 to /64 along one address
    for (int len = 0; len <= 64; len++) shapes.push_back(acl_shape_rule(e, chain, len, qids));

    // hosts anywhere
    if (hosts_only) shapes.delete();
    while (shapes.size() < 256) shapes.push_back(acl_shape_rule(e, e.rng.next64(), 64, qids));

    // queues: fan-in 1, whose contributions may be decided by either version during a commit, and
    // fan-in 4, which get only sources that both versions decide alike
    foreach (fan1[k])
      e.open_queue_(qcfg(fan1[k], 1, 8, 64, OpSum, TypeU32, 0, DestSink, 4, k + 1), -1);
    foreach (fan4[k])
      e.open_queue_(qcfg(fan4[k], 4, 8, 64, OpXor, TypeU32, 0, DestSink, 4, k + 11), -1);
    foreach (e.producers[i]) g.producers.push_back(e.producers[i]);
    g.shapes = shapes;
    e.ing.idle_pct = 20;
    e.gen = g;
    e.traffic_on = 1;
    e.tick(2000);

    // fill every index in four batches, the shapes in random priority order
    shapes.shuffle();
    foreach (shapes[i]) at[i] = shapes[i];
    for (int b = 0; b < 4; b++) begin
      string batch[$];
      for (int i = 64 * b; i < 64 * (b + 1); i++) batch.push_back(acl_rule_text(i, at[i]));
      g.target = e.model.acl_pend;
      for (int i = 64 * b; i < 64 * (b + 1); i++) g.target[i] = at[i];
      acl_batch(e, batch, refused);
      commits++;
    end
    if (e.model.acl_rule_count(e.model.acl_live) != 256)
      e.error($sformatf("TB: %0d rules live after the fill",
                        e.model.acl_rule_count(e.model.acl_live)));
    e.tick(5000);

    // rounds: delete some rules, and add the ones deleted in the round before at the freed indices in
    // another order, so that a rule comes back at another priority
    for (int round = 0; round <= rounds; round++) begin
      string batch[$];
      int freed[$] = deleted;
      int dels[$];
      g.target = e.model.acl_pend;
      if (round < rounds) begin
        int live[$];
        for (int i = 0; i < 256; i++) begin
          bit was_freed = 0;
          foreach (freed[k]) if (freed[k] == i) was_freed = 1;
          if (!was_freed) live.push_back(i);
        end
        live.shuffle();
        for (int k = 0; k < per_round; k++) dels.push_back(live[k]);
      end
      begin
        tb_acl_rule back[$];
        foreach (freed[k]) back.push_back(at[freed[k]]);
        back.shuffle();
        foreach (freed[k]) at[freed[k]] = back[k];
      end
      foreach (freed[k]) batch.push_back(acl_rule_text(freed[k], at[freed[k]]));
      foreach (dels[k]) batch.push_back($sformatf("acl_del prio=%0d", dels[k]));
      batch.shuffle();
      foreach (freed[k]) g.target[freed[k]] = at[freed[k]];
      foreach (dels[k]) g.target[dels[k]] = null;
      acl_batch(e, batch, refused);
      commits++;
      deleted = dels;
    end
    if (e.model.acl_rule_count(e.model.acl_live) != 256)
      e.error($sformatf("TB: %0d rules live at the end", e.model.acl_rule_count(e.model.acl_live)));
    e.tick(5000);
    if (g.last != null) g.follow_model(e, g.last);
    g.last = null;
    foreach (e.producers[i]) e.producers[i].limit = e.producers[i].sent;
    $display(
        "ACL_SHAPES rules=%0d commits=%0d refused=%0d contributions=%0d denied=%0d probes=%0d pid_at_fanin=%0d",
        e.model.acl_rule_count(e.model.acl_live), commits, refused, e.model.cnt_lo[CntContribOk],
        e.model.cnt_lo[CntErrAclDeny], e.model.probes_done.size(), g.over_fanin);
    e.finish();
  endtask

  // waits for a stall that a test armed on the output
  static task automatic wait_stall(tb_env e, string what, int timeout = 20000);
    longint unsigned start = e.cycle;
    while (!e.stall_hit && e.cycle - start < timeout) e.tick();
    if (!e.stall_hit) e.error($sformatf("TB: %s never reached the output", what));
    e.stall_hit = 0;
  endtask

  // waits until every frame handed to the ingress driver has been accepted
  static task automatic wait_sent(tb_env e, int timeout = 20000);
    longint unsigned start = e.cycle;
    while ((e.tx_q.size() > 0 || e.prio_q.size() > 0 || !e.ing.idle()) && e.cycle - start < timeout)
      e.tick();
    if (e.tx_q.size() > 0 || !e.ing.idle()) e.error("TB: the input did not take the frames");
  endtask

  static task automatic read_counter(tb_env e, int qid, int id, output longint unsigned value);
    tb_cmd c;
    e.cmd($sformatf("stat_read qid=%0d id=%0d", qid, id), c);
    e.sync();
    value = c.got_data;
  endtask

  // group_set and commit under a local queue's aggregates: each goes to the old or to the new children
  static task automatic local_group_commit(tb_env e);
    tb_qcfg a = qcfg(1, 4, 4, 256, OpSum, TypeU32, 0, DestLocal, 2);
    int iters = 10;
    void'($value$plusargs("iters=%d", iters));
    e.setup_engine();
    group(e, 3, 3, 128'hfc00_000d_0003_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    a.local_gid = 3;
    e.open_queue_(a, -1);
    e.open_queue_(qcfg(2, 2, 4, 64), -1);
    e.repl_gids = '{3};
    e.w_reduce = 90;
    e.w_repl = 10;
    e.egr.ready_pct = 50;
    e.traffic_on = 1;
    for (int iter = 0; iter < iters; iter++) begin
      e.tick(e.rng.range(100, 900));
      group(e, 3, e.rng.range(1, 5),
            128'hfc00_000d_0003_0000_0000_0000_0000_0000 + (128'(iter + 1) << 80));
      e.cmd_("commit");
      e.sync();
    end
    e.egr.ready_pct = 100;
    e.w_repl = 0;
    set_limit(e, 1, 8);
    set_limit(e, 2, 0);
    e.drain();
    $display("LOCAL_COMMIT inside_commit=%0d new_group=%0d misrouted=%0d", e.model.local_amb,
             e.model.local_new, e.model.errors);
    if (e.model.local_amb == 0) e.error("local_group_commit: no aggregate was made inside a commit");
    e.finish();
  endtask

  // A replay to the queue's current epoch with contributions of that epoch in flight is rejected with
  // BAD_PARAM and changes nothing: the contributions are combined and their aggregates leave.
  static task automatic replay_same_epoch(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 128, OpSum, TypeS32, 0, DestUp, 2, 5);
    e.setup_engine();
    e.open_queue_(a, -1);
    e.open_queue_(qcfg(2, 2, 4, 64, OpXor, TypeU16, 0, DestSink, 1, 9), -1);
    e.cmd_("queue_replay qid=3 epoch=3");
    e.sync();
    e.wr(RegIrqStatus, 32'h1f);
    e.traffic_on = 1;
    for (int iter = 0; iter < 6; iter++) begin
      e.tick(e.rng.range(50, 500));
      if (iter == 3) begin
        // a good replay in between, then the rejection again at the new epoch
        enable_queue(e, 1, 0);
        e.replay(1, 6);
      end
      e.cmd_($sformatf("queue_replay qid=1 epoch=%0d", (iter < 3) ? 5 : 6));
      e.cmd_("queue_replay qid=2 epoch=9");
      e.sync();
      e.expect_reg(RegIrqStatus, 32'h2, 32'h2);
      e.wr(RegIrqStatus, 32'h2);
    end
    e.cmd_("queue_close qid=2");
    e.sync();
    e.cmd_("queue_replay qid=2 epoch=9");
    e.sync();
    set_limit(e, 1, 8);
    set_limit(e, 2, 0);
    e.queues_used = '{1, 2};
    e.finish();
  endtask

  // Commands that fail two checks at once get the earlier status and change nothing, under traffic
  static task automatic status_order(tb_env e);
    int nq = e.model.num_queues;
    string reduce = ip6_str(e.reduce_sid);
    tb_cmd g;
    int base7;
    int ret1;
    tb_producer p;
    e.setup_engine();
    e.open_queue_(qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 2, 3), 40);
    e.open_queue_(qcfg(2, 2, 4, 128, OpXor, TypeU16, 0, DestSink, 1, 5), 30);
    e.cmd("group_set gid=7 child=fc00:d:7:1:: child=fc00:d:7:2::", g);
    e.cmd_("acl_add prio=20 src=2001:db8:0:99::/64 qid=0-255 pid=0-63 deny");
    e.cmd_("acl_add prio=21 src=2001:db8:0:97::/64 qid=0-255 pid=0-63 deny");
    e.cmd_("commit");
    e.sync();
    base7 = g.child_base;
    ret1  = e.model.queues[1].cfg.ret_base;
    e.wr(RegIrqStatus, 32'h1f);
    e.repl_gids = '{7};
    e.w_repl = 1;
    e.w_pass = 1;
    e.traffic_on = 1;

    // ACL: fields before the busy index
    e.cmd_("acl_add prio=20 src=2001:db8:0:99::/64 qid=5-4 pid=0-63 permit");
    e.cmd_("acl_add prio=20 src=2001:db8:0:99::/64 qid=0-255 pid=0-64 permit");
    e.cmd_("acl_add prio=20 src=2001:db8:0:99::/64 qid=0-255 pid=70-200 permit");
    e.cmd_("acl_add prio=20 src=2001:db8:0:99::/65 qid=0-255 pid=0-63 permit");
    e.cmd_("acl_add prio=20 src=2001:db8:0:99::/56 qid=0-255 pid=0-63 permit");
    e.cmd_("acl_add prio=20 src=2001:db8:0:99::/64 qid=5-4 pid=0-63 permit len=4");
    e.cmd_("acl_add prio=20 src=2001:db8:0:99::/64 qid=5-4 pid=0-63 permit opcode=11");
    e.cmd_("acl_del prio=21");
    e.cmd_("acl_add prio=21 src=2001:db8:0:97::/64 qid=0-255 pid=0-64 permit");
    e.cmd_("acl_add prio=21 src=2001:db8:0:97::/64 qid=0-255 pid=0-63 permit");
    e.cmd_("acl_add prio=22 src=2001:db8:0:98::/64 qid=9-3 pid=0-63 deny");
    e.cmd_("acl_add prio=22 src=2001:db8:0:98::/64 qid=0-255 pid=0-63 deny");

    // SID table: fields before the ARG layout, the layout before DUPLICATE
    e.cmd_($sformatf("sid_add %s/72 behav=REDUCE arg=qid:8", reduce));
    e.cmd_($sformatf("sid_add %s/15 behav=LOCATOR arg=qid:8,pid:6,seq:16", reduce));
    e.cmd_($sformatf("sid_add %s/40 behav=REPLICATE arg=qid:8,pid:6,seq:16", reduce));
    e.cmd_($sformatf("sid_add %s/64 behav=REDUCE arg=qid:8,pid:5,seq:16", reduce));
    e.cmd_($sformatf("sid_add %s/64 behav=REDUCE arg=gid:8", ip6_str(e.repl_sid)));
    e.cmd_($sformatf("sid_add %s/64 behav=LOCATOR arg=qid:8", ip6_str(e.credit_sid)));
    e.cmd_($sformatf("sid_add %s/48 behav=REPLICATE arg=none", ip6_str(e.locator)));
    e.cmd_($sformatf("sid_add %s/64 behav=REDUCE arg=qid:8 len=4", reduce));
    e.cmd_("sid_del fc00:dead::/72");
    e.cmd_($sformatf("sid_del %s/12", reduce));
    e.cmd_($sformatf("sid_del %s/64 len=5", reduce));
    e.cmd_($sformatf("sid_del %s/64 opcode=0 len=4", reduce));

    // queues: fields before QUEUE_BUSY and QUEUE_CLOSED
    e.cmd_("queue_open qid=1 fanin=2 slots=1 bytes=64");
    e.cmd_($sformatf("queue_open qid=2 fanin=%0d slots=4 bytes=64", e.model.max_fanin + 1));
    e.cmd_("queue_open qid=2 fanin=2 slots=4 bytes=64 len=9");
    if (nq < 256) begin
      e.cmd_($sformatf("queue_replay qid=%0d epoch=3", nq));
      e.cmd_($sformatf("queue_close qid=%0d", nq));
    end
    e.cmd_("queue_replay qid=255 epoch=0");
    e.cmd_("queue_replay qid=6 epoch=0 len=3");
    e.cmd_("queue_replay qid=1 epoch=3 len=1");
    e.cmd_("queue_replay qid=2 epoch=9 len=3");
    e.cmd_("queue_close qid=2 len=3");
    e.cmd_("queue_replay qid=6 epoch=0");

    // groups: the length follows the count field, so a count above 64 with the wrong length is BAD_LENGTH
    e.cmd_($sformatf("group_set gid=7 count=65 base=%0d child=fc00:e:1:: child=fc00:e:2::", base7));
    e.cmd_($sformatf("group_set gid=7 count=100 base=%0d len=2", base7));
    e.cmd_($sformatf("group_set gid=7 count=3 base=%0d child=fc00:e:1:: child=fc00:e:2::", base7));
    e.cmd_("group_set gid=7 count=70 base=2040 len=262");
    e.cmd_($sformatf("group_set gid=7 count=65 base=%0d len=262", ret1));
    e.cmd_("group_set gid=7 base=2047 child=fc00:e:1:: child=fc00:e:2::");

    // counters
    e.cmd_("stat_read global=1 id=31 len=3");
    e.cmd_($sformatf("stat_read qid=%0d id=8 len=1", nq));
    e.sync();
    e.expect_reg(RegIrqStatus, 32'h2, 32'h2);
    e.wr(RegIrqStatus, 32'h2);

    // good commands behind the rejections
    e.cmd_("commit");
    e.cmd_("acl_add prio=21 src=2001:db8:0:97::/64 qid=0-255 pid=0-63 deny");
    e.cmd_("commit");
    e.sync();
    e.expect_reg(RegVersion, e.model.version);

    // contributions from the three denied sources, then the queues run out their limits
    p = e.producer(1, 0);
    for (int k = 0; k < 6; k++) begin
      bytes_t f;
      e.tick(e.rng.range(100, 400));
      f = craft(e, p, p.seq, p.epoch, p.cfg.bytes);
      put128(f, 22, {64'h2001_0db8_0000_0097 + 64'(k % 3), 64'h1});
      e.send(f);
    end
    e.run_traffic(200000);
    e.queues_used = '{1, 2};
    e.finish();
  endtask

  // Contributions of the new epoch sent while the replay still drains (an aggregate of the queue holds
  // the stalled output) are dropped as inactive or stale, counted, and never combined.
  static task automatic replay_early(tb_env e);
    tb_qcfg a = qcfg(1, 2, 2, 1024, OpSum, TypeS32, 0, DestSink, 1);
    tb_producer p0;
    tb_producer p1;
    longint unsigned inactive0;
    longint unsigned stale0;
    longint unsigned inactive1;
    longint unsigned stale1;
    int epoch = 1;
    e.setup_engine();
    e.open_queue_(a, 0);
    e.open_queue_(qcfg(2, 2, 4, 64), 0);
    p0 = e.producer(1, 0);
    p1 = e.producer(1, 1);
    for (int iter = 0; iter < 3; iter++) begin
      int early = 2 + iter;
      read_counter(e, 1, CntErrInactive, inactive0);
      read_counter(e, 1, CntErrStale, stale0);
      e.stall_da = p0.next_sid;
      e.stall_da_on = 1;
      e.send(p0.make(e.rng));
      e.send(p1.make(e.rng));
      wait_stall(e, "the aggregate");
      epoch++;
      e.cmd_($sformatf("queue_replay qid=1 epoch=%0d", epoch));
      e.tick(e.rng.range(100, 300));
      e.model.queues[1].drain_held = 1;
      for (int k = 0; k < early; k++)
        e.send(craft(e, (k % 2) ? p1 : p0, k / 2, epoch, a.bytes));
      wait_sent(e);
      e.tick(100);
      e.model.queues[1].drain_held = 0;
      e.egr.ready_pct = 100;
      e.sync();
      read_counter(e, 1, CntErrInactive, inactive1);
      read_counter(e, 1, CntErrStale, stale1);
      if ((inactive1 - inactive0) + (stale1 - stale0) != early)
        e.error($sformatf(
                "%0d early contributions: ErrInactive grew by %0d and ErrStale by %0d",
                early,
                inactive1 - inactive0,
                stale1 - stale0
                ));
      // the producers restart now, at seq 0: a combined early contribution would show as a gap
      foreach (e.producers[i]) if (e.producers[i].qid == 1) e.producers[i].restart(epoch);
      set_limit(e, 1, 4);
      set_limit(e, 2, 4);
      e.run_traffic(50000);
      e.drain(500);
    end
    e.finish();
  endtask

  // A local aggregate whose first copy has started is in the replica buffer: a replay, latch or close of
  // its queue must still send every copy.
  static task automatic local_inbuf(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 256, OpOr, TypeU32, 0, DestLocal, 1);
    string actions[3] = '{"replay", "latch", "close"};
    int epoch = 1;
    int rounds = 2;
    e.setup_engine();
    group(e, 2, 3, 128'hfc00_000d_0002_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    a.local_gid = 2;
    e.open_queue_(a, 0);
    e.open_queue_(qcfg(2, 2, 4, 64), -1);
    for (int n = 0; n < 3 * rounds; n++) begin
      string action = actions[n%3];
      tb_producer p0 = e.producer(1, 0);
      tb_producer p1 = e.producer(1, 1);
      e.traffic_on = 1;
      e.tick(e.rng.range(100, 400));
      e.stall_da = 128'hfc00_000d_0002_0000_0000_0000_0000_0000;
      e.stall_da_on = 1;
      e.send(p0.make(e.rng));
      e.send(p1.make(e.rng));
      wait_stall(e, "the first copy of the local aggregate");
      // a second slot completes behind it
      e.send(p1.make(e.rng));
      e.send(p0.make(e.rng));
      e.tick(e.rng.range(0, 60));
      epoch++;
      case (action)
        "replay": e.cmd_($sformatf("queue_replay qid=1 epoch=%0d", epoch));
        "latch": e.send(craft(e, p0, p0.seq + 2, p0.epoch, a.bytes));
        default: e.cmd_("queue_close qid=1");
      endcase
      e.tick(1500);
      e.egr.ready_pct = 100;
      e.sync();
      if (action == "latch") e.replay(1, epoch);
      else if (action == "close") begin
        a.epoch = epoch;
        e.open_queue_(a, 0);
      end else foreach (e.producers[i]) if (e.producers[i].qid == 1) e.producers[i].restart(epoch);
      e.traffic_on = 0;
      e.drain(600);
    end
    set_limit(e, 2, 0);
    e.finish();
  endtask

  // The emitter holds slots + 1 released-complete slots. With the output stopped, slot 0's aggregate is
  // whole in the emit buffer and presented, so its slot is free and granted again although the credit
  // packet cannot leave. Slot 1 completes, and slot 0 is refilled and completes again behind it. Every
  // aggregate leaves once, in slot order.
  static task automatic refill_waiting(tb_env e);
    tb_qcfg a = qcfg(1, 1, 2, 64, OpSum, TypeU32, 0, DestSink, 1);
    int rounds = 4;
    e.setup_engine();
    e.open_queue_(a, 0);
    for (int round = 0; round < rounds; round++) begin
      tb_producer p = e.producer(1, 0);
      int seen_before = e.model.queues[1].agg_seen;
      longint unsigned start;
      e.egr.ready_pct = 0;
      e.tick(2);
      e.send(p.make(e.rng));
      e.send(p.make(e.rng));
      wait_sent(e);
      // a frame presented for 1,000 cycles is whole in the emit buffer, which frees its slot
      start = e.cycle;
      while (e.vif.m_tvalid !== 1'b1 && e.cycle - start < 5000) e.tick();
      if (e.vif.m_tvalid !== 1'b1) e.error("refill_waiting: nothing presented on the output");
      e.tick(1000);
      e.model.queues[1].frees_known++;
      e.send(p.make(e.rng));
      wait_sent(e);
      e.tick(1000);
      if (e.model.queues[1].agg_seen != seen_before)
        e.error("refill_waiting: an aggregate left while the output was stopped");
      $display("REFILL round=%0d complete_unsent=%0d slots=%0d presented=%b", round,
               e.model.queues[1].completed - e.model.queues[1].agg_seen, a.slots, e.vif.m_tvalid);
      e.egr.ready_pct = 100;
      start = e.cycle;
      while (e.model.queues[1].agg_seen < e.model.queues[1].completed && e.cycle - start < 5000)
        e.tick();
      if (e.model.queues[1].agg_seen < e.model.queues[1].completed)
        e.error($sformatf(
                "refill_waiting: %0d of %0d aggregates left in the 5,000 cycles after the output started again",
                e.model.queues[1].agg_seen - seen_before,
                e.model.queues[1].completed - seen_before
                ));
      e.drain(600);
    end
    e.finish();
  endtask

  // Largest contributions (2,048 bytes, 35-line aggregates) to a parent, to a local group and to a sink
  static task automatic big_frames(tb_env e);
    tb_qcfg a = qcfg(1, 4, 2, 2048, OpSum, TypeS32, 1, DestUp, 1);
    tb_qcfg b = qcfg(2, 3, 2, 2048, OpMax, TypeU16, 0, DestLocal, 1);
    tb_qcfg c = qcfg(3, 2, 4, 1024, OpXor, TypeU32, 0, DestSink, 2);
    e.setup_engine();
    group(e, 7, 3, 128'hfc00_000d_0007_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    b.local_gid = 7;
    e.open_queue_(a, 12);
    e.open_queue_(b, 12);
    e.open_queue_(c, 12);
    value_mode(e, 1, 1);
    e.egr.ready_pct = 70;
    e.ing.gap_pct   = 5;
    e.run_traffic(300000);
    e.finish();
  endtask

  // 256 slots, a credit batch of 128, and slot pointers that wrap
  static task automatic slots256(tb_env e);
    tb_qcfg a = qcfg(1, 2, 256, 64, OpSum, TypeU32, 0, DestSink, 128);
    e.setup_engine();
    a.line_base = 0;
    e.next_line = 1024;
    e.open_queue_(a, 600);
    e.run_traffic(300000);
    e.finish();
  endtask

  // A full SID table: the storage benchmark's prefixes, then one more, then lookups of nested prefixes
  static task automatic table_full(tb_env e);
    bit [127:0] locs[256];
    bit [127:0] added[$];
    int lens[$];
    int want = NumPrefixes - 4;
    int count = 0;
    void'($value$plusargs("prefixes=%d", want));
    e.setup_engine();
    group(e, 0, 1, 128'hfc00_000d_0000_0000_0000_0000_0000_0000);
    // 256 random /40 locators inside one /24 block
    for (int i = 0; i < 256; i++) locs[i] = {24'hfc00ab, 16'(e.rng.next32()), 88'h0};
    while (count < want) begin
      int plen = e.rng.range(40, 64);
      bit [127:0] pfx = (locs[e.rng.range(
          0, 255
      )] | {40'h0, 24'(e.rng.next32()), 64'h0}) & prefix_mask(
          plen
      );
      if (e.model.sid_pend.exists(pfx[127:64], plen)) continue;
      // odd lengths replicate to group 0, even lengths are locators: a wrong longest match shows
      if (plen % 2)
        e.cmd_($sformatf("sid_add %s/%0d behav=REPLICATE arg=gid:8", ip6_str(pfx), plen));
      else e.cmd_($sformatf("sid_add %s/%0d behav=LOCATOR arg=none", ip6_str(pfx), plen));
      added.push_back(pfx);
      lens.push_back(plen);
      count++;
    end
    e.cmd_("sid_add fc00:ab99:9900::/40 behav=LOCATOR arg=none");

    // at a full table the field, layout and DUPLICATE checks still come first
    e.cmd_($sformatf("sid_add %s/%0d behav=LOCATOR arg=none", ip6_str(added[0]), lens[0]));
    e.cmd_($sformatf("sid_add %s/64 behav=REDUCE arg=qid:8,pid:6,seq:16", ip6_str(e.reduce_sid)));
    e.cmd_("sid_add fc00:ab99:9900::/40 behav=LOCATOR arg=qid:8");
    e.cmd_("sid_add fc00:ab99:9900::/39 behav=LOCATOR arg=none");
    e.cmd_("commit");
    e.sync();
    $display("TABLE prefixes=%0d", e.model.sid_live.behav.size());
    // addresses inside random prefixes, some of them nested, and beside them
    for (int i = 0; i < 600; i++) begin
      tb_srv6 f = new;
      int k = e.rng.range(0, added.size() - 1);
      bit [127:0] d = added[k] | ({64'(e.rng.next64()), 64'h0} & ~prefix_mask(
          lens[k] + e.rng.range(0, 8)
      ));
      d[63:0] = {8'h0, 24'(i), 32'h0};
      f.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
      f.segs.push_back(d);
      f.segments_left = 1;
      for (int b = 0; b < 40; b++) f.payload.push_back(8'(b));
      e.send(f.build());
    end
    e.finish();
  endtask

  // A parent credit record above 65,535 saturates the parent credit count instead of wrapping
  static task automatic credit_big(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 2);
    a.up_credits = 0;
    e.setup_engine();
    e.open_queue_(a, 20);
    e.parent_on = 0;
    e.send(e.credit_frame(1, 1, 0, a.up_prefix));
    e.send(e.credit_frame(1, 1, 32'h0001_0000, a.up_prefix));
    e.send(e.credit_frame(1, 1, 32'hffff_ffff, a.up_prefix));
    e.run_traffic(100000);
    e.finish();
  endtask

  // More than 65,536 contributions of one producer: seq and the granted count wrap
  static task automatic seq_wrap(tb_env e);
    int count = 66000;
    void'($value$plusargs("contribs=%d", count));
    e.setup_engine();
    e.open_queue_(qcfg(1, 1, 64, 64, OpXor, TypeU32, 0, DestSink, 32), count);
    e.run_traffic(2000000);
    e.finish();
  endtask

  // Everything at once: random queues with every destination, background frames, and random events
  // (replays, latching errors, table batches, group changes, output speed)
  static task automatic chaos(tb_env e);
    int nq = (e.model.num_queues < 32) ? e.model.num_queues : 32;
    int events = 40;
    int next_gid = 10;
    int latched[$];
    void'($value$plusargs("events=%d", events));
    e.setup_engine();
    group(e, 1, 3, 128'hfc00_000d_0001_0000_0000_0000_0000_0000);
    group(e, 2, 2, 128'hfc00_000d_0002_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    e.repl_gids = '{1, 2};
    e.axil.skew = 1;
    e.axil.bready_pct = 70;
    e.axil.rready_pct = 70;
    random_queues(e, nq, -1, (e.model.pool_lines >= 1024) ? 512 : 128, 1);
    vary_headers(e, 1);
    e.w_reduce = 80;
    e.w_pass = 10;
    e.w_repl = 5;
    e.ing.gap_pct = 5;
    e.egr.ready_pct = 80;
    e.burst_len = 2;
    e.traffic_on = 1;
    for (int ev = 0; ev < events; ev++) begin
      int qid = e.queues_used[e.rng.range(0, e.queues_used.size()-1)];
      tb_producer p = e.producer(qid, 0);
      e.tick(e.rng.range(100, 1500));
      case (e.rng.range(
          0, 5
      ))
        0: begin
          e.note($sformatf("chaos: replay q%0d", qid));
          enable_queue(e, qid, 0);
          e.replay(qid, e.rng.range(1, 60000));
          for (int i = latched.size() - 1; i >= 0; i--) if (latched[i] == qid) latched.delete(i);
        end
        1: begin
          e.note($sformatf("chaos: sequence error on q%0d", qid));
          e.send(craft(e, p, p.seq + 1 + e.rng.range(0, 3), p.epoch, p.cfg.bytes));
          latched.push_back(qid);
        end
        2: begin
          e.note($sformatf("chaos: stale and malformed frames to q%0d", qid));
          e.send(craft(e, p, p.seq, p.epoch + 1, p.cfg.bytes));
          e.send(malformed(e, p, e.rng.range(0, 7)));
        end
        3: begin
          e.note("chaos: table batch");
          for (int i = 0; i < 6; i++) begin
            bit [127:0] pfx = {64'hfc00_000e_0002_0000 | 64'(e.rng.range(0, 15)), 64'h0};
            if (e.model.sid_pend.exists(pfx[127:64], 64))
              e.cmd_($sformatf("sid_del %s/64", ip6_str(pfx)));
            else e.cmd_($sformatf("sid_add %s/64 behav=LOCATOR arg=none", ip6_str(pfx)));
          end
          e.cmd_("commit");
          e.sync();
        end
        4: begin
          e.note("chaos: group change");
          group(e, next_gid, e.rng.range(1, 4),
                128'hfc00_000d_0100_0000_0000_0000_0000_0000 + (128'(next_gid) << 80));
          e.cmd_("commit");
          e.sync();
          e.repl_gids.push_back(next_gid);
          next_gid++;
        end
        default: e.egr.ready_pct = e.rng.range(30, 100);
      endcase
    end
    e.egr.ready_pct = 100;
    foreach (latched[i]) begin
      enable_queue(e, latched[i], 0);
      e.replay(latched[i], e.rng.range(1, 60000));
    end
    foreach (e.queues_used[i]) set_limit(e, e.queues_used[i], 6);
    e.finish();
  endtask

  // Replays at random moments while aggregates wait for a slow output: a slot freed around the replay
  // must not grant a credit in the new epoch (the protocol model's slot_free against queue event finding)
  static task automatic replay_race(tb_env e);
    int epoch = 1;
    e.setup_engine();
    e.open_queue_(qcfg(1, 2, 2, 128, OpSum, TypeS32, 0, DestSink, 1), -1);
    e.open_queue_(qcfg(2, 3, 4, 64, OpXor, TypeU16, 0, DestUp, 1), -1);
    e.open_queue_(qcfg(3, 2, 4, 64), -1);
    e.egr.ready_pct = 25;
    e.traffic_on = 1;
    for (int iter = 0; iter < 16; iter++) begin
      int qid = 1 + iter % 2;
      e.tick(e.rng.range(100, 700));
      enable_queue(e, qid, 0);
      epoch++;
      e.replay(qid, epoch);
    end
    e.egr.ready_pct = 100;
    set_limit(e, 1, 6);
    set_limit(e, 2, 6);
    set_limit(e, 3, 0);
    e.finish();
  endtask

  // A frame sent right after a replay or open result is accepted in the new state
  static task automatic reopen_first(tb_env e);
    tb_qcfg a = qcfg(1, 2, 2, 64, OpSum, TypeS32, 0, DestUp, 1);
    int epoch = 1;
    e.setup_engine();
    e.parent_on = 0;
    for (int iter = 0; iter < 8; iter++) begin
      tb_producer p0;
      tb_producer p1;
      if (iter == 0) e.open_queue_(a, 0);
      else begin
        epoch++;
        e.replay(1, epoch);
      end
      // in the cycles right after the result: a credit record, then both contributions of a slot
      p0 = e.producer(1, 0);
      p1 = e.producer(1, 1);
      if (iter % 2) e.send(e.credit_frame(1, epoch, 1, a.up_prefix));
      e.send(p0.make(e.rng));
      e.send(p1.make(e.rng));
      if (iter % 2 == 0) e.send(e.credit_frame(1, epoch, 1, a.up_prefix));
      e.drain(300);
    end
    e.finish();
  endtask

  // Replays of a local (reduce then replicate) queue at random moments, with Replicate frames to the same
  // group and a slow output, so a local aggregate is often on its way into the replica buffer
  static task automatic local_replay(tb_env e);
    tb_qcfg a = qcfg(1, 2, 7, 256, OpOr, TypeU32, 0, DestLocal, 1);
    int epoch = 1;
    int iters = 30;
    string action = "replay";
    int dest = DestLocal;
    void'($value$plusargs("iters=%d", iters));
    void'($value$plusargs("dest=%d", dest));
    e.setup_engine();
    group(e, 1, 3, 128'hfc00_000d_0001_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    a.local_gid = 1;
    if (dest != DestLocal) begin
      a.dest = dest;
      a.up_prefix = {64'hfc00_000a_0009_0001, 64'h0};
      a.up_plen = 64;
      a.up_credits = 4;
    end
    e.open_queue_(a, -1);
    e.open_queue_(qcfg(2, 2, 4, 128), -1);
    e.repl_gids = '{1};
    e.w_reduce = 85;
    e.w_repl = 15;
    e.egr.ready_pct = 40;
    e.traffic_on = 1;
    void'($value$plusargs("action=%s", action));
    for (int iter = 0; iter < iters; iter++) begin
      tb_producer p0 = e.producer(1, 0);
      e.tick(e.rng.range(50, 600));
      if (action == "latch") begin
        // a sequence error latches the queue first; the replay comes later
        e.prio_q.push_back(e.wrap(craft(e, p0, p0.seq + 2, p0.epoch, 256)));
        e.tick(e.rng.range(20, 300));
      end
      enable_queue(e, 1, 0);
      epoch++;
      if (action == "close") begin
        e.cmd_("queue_close qid=1");
        e.sync();
        a.epoch = epoch;
        e.open_queue_(a, -1);
      end else e.replay(1, epoch);
    end
    e.egr.ready_pct = 100;
    e.w_repl = 0;
    set_limit(e, 1, 8);
    set_limit(e, 2, 0);
    e.finish();
  endtask

  // The replica buffer filled by large Replicate frames with many children while a local queue needs room
  // for its aggregates, under a slow output: no deadlock, nothing lost
  static task automatic repl_pressure(tb_env e);
    tb_qcfg c = qcfg(1, 4, 4, 1024, OpSum, TypeU32, 0, DestLocal, 2);
    e.setup_engine();
    group(e, 7, 4, 128'hfc00_000d_0007_0000_0000_0000_0000_0000);
    group(e, 9, 32, 128'hfc00_000d_0009_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    c.local_gid = 7;
    e.open_queue_(c, 30);
    e.open_queue_(qcfg(2, 2, 4, 64), 30);
    e.repl_gids = '{9};
    e.w_reduce = 70;
    e.w_repl = 30;
    e.egr.ready_pct = 50;
    e.run_traffic(600000);
    e.egr.ready_pct = 100;
    e.finish();
  endtask

  // Input stalls at the full input rate with no table update, by phase. The output is always ready in
  // phases a to e and ready half of the time in phase f. Every stall must fall within the input
  // backpressure rule of stall_figures, which holds for every phase alike.
  static task automatic input_stall(tb_env e);
    input_stall_gen g = new;
    string phases[$] = '{"a", "b", "c", "d", "e", "f"};
    string only = "";
    int window = 15000;
    int warm = 1000;
    int fanin = (e.model.max_fanin < 8) ? e.model.max_fanin : 8;
    int long_queues = (e.model.num_queues >= 256) ? 8 : 4;
    int short_queues;
    int from[$];
    int to[$];
    void'($value$plusargs("window=%d", window));
    if ($value$plusargs("phases=%s", only)) begin
      phases.delete();
      for (int i = 0; i < only.len(); i++) phases.push_back(only.substr(i, i));
    end
    short_queues = (e.model.pool_lines - long_queues * 56) / 32;
    if (short_queues > 64) short_queues = 64;
    if (short_queues > e.model.num_queues - long_queues)
      short_queues = e.model.num_queues - long_queues;
    e.setup_engine();
    group(e, 20, 1, 128'hfc00_000d_0020_0000_0000_0000_0000_0000);
    group(e, 21, 2, 128'hfc00_000d_0021_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    // 64-byte queues with a parent credit always held, and 512-byte sink queues
    for (int q = 0; q < short_queues; q++) begin
      int op = q % 6;
      tb_qcfg c = qcfg(q, fanin, 8, 64, op, q % 4, op == OpSum && q % 3 == 0, DestUp, 4, q + 1);
      c.up_credits = 1000;
      e.open_queue_(c, -1);
    end
    for (int q = short_queues; q < short_queues + long_queues; q++)
      e.open_queue_(qcfg(q, fanin, 5, 512, OpSum, TypeS32, q % 2, DestSink, 2, q + 1), -1);
    foreach (e.producers[i])
      if (e.producers[i].cfg.bytes == 64) g.short_producers.push_back(e.producers[i]);
      else g.long_producers.push_back(e.producers[i]);
    e.queues_used = '{0, short_queues};
    e.parent_on = 0;
    e.w_reduce = 0;
    e.record_kinds = 1;
    e.clear_port_log();
    e.port_log_on = 1;
    e.gen = g;
    e.traffic_on = 1;
    foreach (phases[k]) begin
      g.phase = phases[k];
      // the output ready in half of the cycles, so that the output buffer fills
      e.egr.ready_pct = (phases[k] == "f") ? 50 : 100;
      e.tick(warm);
      from.push_back(e.log_stall.size());
      e.tick(window);
      to.push_back(e.log_stall.size());
    end
    e.traffic_on = 0;
    e.gen = null;
    e.egr.ready_pct = 100;
    foreach (e.producers[i]) e.producers[i].limit = e.producers[i].sent;
    e.drain(1000);
    e.port_log_on = 0;
    foreach (phases[k]) stall_figures(e, phases[k], from[k], to[k]);
    // the whole record, phase changes and the drain included
    stall_figures(e, "all", 0, e.log_stall.size(), 0);
    e.finish();
  endtask

  // Figures of one window of the port record, checked against the input backpressure rule: a stall is
  // allowed only in a cycle in which, or within two cycles after which, at least 32 beats of pass-through
  // and Replicate frames have been accepted and have not left. A pass-through beat leaves by its own output
  // beat, a Replicate frame by the first beat of its first copy. A Replicate frame discarded at tlast is
  // taken to leave with its last input beat, because the ports do not show when. The record must start
  // with nothing of the traffic in the engine and go on until it has drained. full_rate also requires a
  // beat offered in nearly every cycle.
  static function void stall_figures(tb_env e, string phase, int from, int to, bit full_rate = 1);
    int limit = 32;
    int cycles = e.log_stall.size();
    int beats[int];  // beats of each input frame in the record
    int last_in[int];  // cycle of its last beat
    bit pass[int];  // input frames that left as pass-through frames
    int leave[int];  // cycle in which each Replicate frame left
    int change[$];
    int held[$];  // beats accepted before the cycle and not left before it
    int offered = 0;
    int stalled = 0;
    int pass_beats = 0;
    int made_beats = 0;
    int held_peak = 0;
    int full_cycles = 0;
    int allowed = 0;
    int outside = 0;
    int discarded = 0;
    int first_outside = -1;
    int stall_low = -1;  // fewest beats held in and two cycles before a stall

    // classes of the input frames, from what left
    for (int t = 0; t < cycles; t++) begin
      int n = e.log_in[t];
      if (n >= 0) begin
        if (!beats.exists(n)) beats[n] = 0;
        beats[n]++;
        last_in[n] = t;
      end
    end
    for (int t = 0; t < cycles; t++) begin
      int n = e.log_out[t];
      if (n < 0) continue;
      if (!e.out_kind.exists(n) || e.out_kind[n] == "") begin
        e.error($sformatf("stall rule: output frame %0d has no class", n));
        continue;
      end
      if (e.out_kind[n] == "pass") pass[e.out_src[n]] = 1;
      if (e.out_kind[n] == "replica" && e.out_first[n] && !leave.exists(e.out_src[n]))
        leave[e.out_src[n]] = t;
    end
    foreach (last_in[n])
      if (e.model.repl_discarded.exists(n)) begin
        leave[n] = last_in[n];
        discarded++;
      end

    // beats held, cycle by cycle
    for (int t = 0; t <= cycles; t++) change.push_back(0);
    for (int t = 0; t < cycles; t++) begin
      int n = e.log_in[t];
      if (n >= 0 && (pass.exists(n) || leave.exists(n))) change[t+1]++;
      n = e.log_out[t];
      if (n >= 0 && e.out_kind.exists(n) && e.out_kind[n] == "pass" && beats.exists(e.out_src[n]))
        change[t+1]--;
    end
    foreach (leave[n]) if (beats.exists(n) && leave[n] < cycles) change[leave[n]+1] -= beats[n];
    held.push_back(0);
    for (int t = 1; t < cycles; t++) held.push_back(held[t-1] + change[t]);
    foreach (held[t])
      if (held[t] < 0) begin
        e.error($sformatf("TB: stall rule: %0d beats held at record cycle %0d", held[t], t));
        break;
      end

    for (int t = from; t < to; t++) begin
      string kind = "";
      int most;
      if (e.log_out[t] >= 0 && e.out_kind.exists(e.log_out[t])) kind = e.out_kind[e.log_out[t]];
      if (kind == "pass") pass_beats++;
      else if (kind != "") made_beats++;
      offered += e.log_offer[t];
      if (held[t] > held_peak) held_peak = held[t];
      if (held[t] >= limit) full_cycles++;
      if (!e.log_stall[t]) continue;
      stalled++;
      most = 0;
      for (int k = t - 2; k <= t; k++) if (k >= 0 && held[k] > most) most = held[k];
      if (stall_low < 0 || most < stall_low) stall_low = most;
      if (most >= limit) allowed++;
      else begin
        outside++;
        if (first_outside < 0) first_outside = t;
      end
    end
    $display(
        "INPUT_STALL phase=%s cycles=%0d input_valid_pct=%0.2f stalled=%0d stalled_pct=%0.3f output_busy_pct=%0.1f pass_beats=%0d made_beats=%0d held_peak=%0d held_full_cycles=%0d held_low_at_stall=%0d stalls_allowed=%0d stalls_outside=%0d repl_discarded=%0d",
        phase, to - from, 100.0 * real'(offered) / real'(to - from), stalled,
        100.0 * real'(stalled) / real'(to - from),
        100.0 * real'(pass_beats + made_beats) / real'(to - from), pass_beats, made_beats, held_peak,
        full_cycles, stall_low, allowed, outside, discarded);
    if (full_rate && offered * 100 < (to - from) * 99)
      e.error($sformatf("TB: input_stall phase %s offered a beat in only %0d of %0d cycles", phase,
                        offered, to - from));
    if (outside > 0)
      e.error($sformatf(
              "stall rule, phase %s: %0d stalled cycles with fewer than %0d pass-through and Replicate beats held in and two cycles before them, the first at cycle %0d of the window (%0d held)",
              phase, outside, limit, first_outside - from, held[first_outside]));
  endfunction

  // Arms a command to be written from the first cycle after the reset in progress
  static function void arm_cmd(tb_env e, tb_cmd c);
    if (c.error != "") e.error({"TB: command text: ", c.error, " in '", c.text, "'"});
    e.fill_defaults(c);
    c.tag = e.cmd_tag;
    e.cmd_tag = (e.cmd_tag + 1) & 16'hffff;
    e.model.issue_cmd(c);
    c.encode();
    foreach (c.words[i]) begin
      tb_axil_req w = new;
      w.write = 1;
      w.addr  = RegCmdFifo;
      w.data  = c.words[i];
      e.armed_w.push_back(w);
    end
    e.outstanding.push_back(c);
  endfunction

  // Commands written from the first cycle after reset, while the initialization walk runs, take effect
  // after it: the local SIDs, the only rule that permits the producers, its commit and a queue. The
  // contributions that follow are combined only if none of them was wiped by the walk.
  static task automatic init_cmds(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 128, OpMax, TypeS16, 0, DestSink, 2);
    string texts[$];
    tb_cmd ret = new;
    tb_cmd open = new;
    tb_axil_req first;
    tb_axil_req last;
    bit [31:0] status;
    e.wait_init();
    @(negedge e.vif.clk);
    e.vif.rst_n = 1'b0;
    e.tick(8);
    texts.push_back($sformatf("sid_add %s/64 behav=REDUCE arg=qid:8,pid:6,seq:16", ip6_str(e.reduce_sid)));
    texts.push_back($sformatf("sid_add %s/64 behav=CREDIT arg=qid:8", ip6_str(e.credit_sid)));
    texts.push_back($sformatf("sid_add %s/48 behav=LOCATOR arg=none", ip6_str(e.locator)));
    texts.push_back("acl_add prio=40 src=2001:db8:0:40::/64 qid=1 pid=0-1 permit");
    texts.push_back("commit");
    foreach (texts[i]) begin
      tb_cmd c = new;
      c.parse(texts[i]);
      arm_cmd(e, c);
    end
    // return SIDs, then the queue, as open_queue writes them
    a.ret_base = 0;
    ret.opcode = OpcGroupSet;
    ret.text = "group_set (return SIDs)";
    ret.gid = 255;
    ret.child_base = a.ret_base;
    for (int p = 0; p < a.fanin; p++) ret.children.push_back(e.ret_sid_of(a.qid, p));
    arm_cmd(e, ret);
    open.opcode = OpcQueueOpen;
    open.cfg = a.copy();
    open.text = "queue_open qid=1 (during the walk)";
    arm_cmd(e, open);
    first = e.armed_w[0];
    last = e.armed_w[$];
    @(negedge e.vif.clk);
    e.vif.rst_n = 1'b1;
    while (!last.done) e.tick();
    if (first.start_cycle != e.reset_end_cycle)
      e.error("TB: the first command word did not start in the first cycle after reset");
    e.rd(RegStatus, status);
    if (!status[0]) e.error("TB: the walk ended before the last command word was written");
    e.program_regs();
    e.wait_init();
    e.sync();
    e.add_producers(open.cfg, 24);
    e.w_pass = 10;
    e.run_traffic(200000);
    e.w_pass = 0;
    e.finish();
  endtask

  // A local queue whose group is empty: its aggregates count in LocalAgg and send no copy, no error is
  // counted, and its freed slots grant credits as usual. A local queue with children runs beside it.
  static task automatic local_empty(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 128, OpSum, TypeU32, 0, DestLocal, 2);
    tb_qcfg b = qcfg(2, 3, 4, 64, OpXor, TypeU32, 0, DestLocal, 1);
    e.setup_engine();
    e.cmd_("group_set gid=8");
    group(e, 9, 2, 128'hfc00_000d_0009_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    a.local_gid = 8;
    b.local_gid = 9;
    e.open_queue_(a, 40);
    e.open_queue_(b, 40);
    e.w_pass = 10;
    e.run_traffic(200000);
    e.w_pass = 0;
    if (e.model.queues[1].agg_seen != 40)
      e.error($sformatf("TB: %0d aggregates of the empty group's queue, expected 40",
                        e.model.queues[1].agg_seen));
    e.finish();
  endtask

  // 2,048-byte signed saturating contributions, 32-bit and packed 16-bit lanes, at the full input rate
  // with the output never stalled. Only contributions come in, so the stall rule allows no stall.
  static task automatic intake_wide(tb_env e);
    input_stall_gen g = new;
    int window = 20000;
    int fanin = (e.model.max_fanin < 8) ? e.model.max_fanin : 8;
    int queues = e.model.pool_lines / 140;
    int from;
    int to;
    void'($value$plusargs("window=%d", window));
    if (queues > 8) queues = 8;
    e.setup_engine();
    for (int q = 0; q < queues; q++)
      e.open_queue_(qcfg(q, fanin, 4, 2048, OpSum, (q % 2) ? TypeS16 : TypeS32, 1, DestSink, 2, q + 1),
                    -1);
    foreach (e.producers[i]) g.short_producers.push_back(e.producers[i]);
    g.phase = "b";
    e.queues_used = '{0, 1};
    e.w_reduce = 0;
    e.record_kinds = 1;
    e.clear_port_log();
    e.port_log_on = 1;
    e.gen = g;
    e.traffic_on = 1;
    e.tick(2000);
    from = e.log_stall.size();
    e.tick(window);
    to = e.log_stall.size();
    e.traffic_on = 0;
    e.gen = null;
    foreach (e.producers[i]) e.producers[i].limit = e.producers[i].sent;
    e.drain(1000);
    e.port_log_on = 0;
    stall_figures(e, "wide", from, to);
    e.finish();
  endtask

  // Transit frame whose DA lies in a prefix that the pending version adds; the ARG names queue qid
  static function bytes_t transit_frame(tb_env e, bit [127:0] pfx, int qid, int mark);
    tb_srv6 s = new;
    bit [127:0] d = pfx;
    int bytes = e.rng.range(0, 200);
    d[63:56] = 8'(qid);
    d[31:0]  = 32'(mark);
    s.segs.push_back(128'h2001_0db8_00ee_0000_0000_0000_0000_0001);
    s.segs.push_back(d);
    s.segments_left = 1;
    s.tag = 16'd1;
    for (int i = 0; i < bytes; i++) s.payload.push_back(e.rng.next8());
    return s.build();
  endfunction

  // A commit waits for every frame looked up under the old version to leave the engine. Per round, a
  // sid_add makes a REDUCE prefix pending, and frames to it are looked up under the live version, miss
  // and pass through, while m_axis_tready is held low for thousands of cycles. The commit issued meanwhile
  // must post no result until the last of them has left on m_axis. The frames of a round fit in the
  // output buffer, so none waits at the input.
  static task automatic commit_passthrough(tb_env e);
    int rounds = 4;
    bit [127:0] pfx[$];
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    for (int r = 0; r < rounds; r++) begin
      int n = e.rng.range(1, 6);
      int plain = r % 2;
      int base;
      longint unsigned stop;
      longint unsigned left_cycle = 0;
      tb_cmd c;
      bit got = 0;
      pfx.push_back(128'hfc00_000a_0002_0020_0000_0000_0000_0000 + (128'(r) << 64));
      e.cmd_($sformatf("sid_add %s/64 behav=REDUCE arg=qid:8,pid:6,seq:16", ip6_str(pfx[r])));
      e.sync();

      // Frames held inside the engine, a frame that is not looked up ahead of them in odd rounds
      e.egr.ready_pct = 0;
      base = e.egr.frames;
      if (plain) e.send(plain_frame(e.rng, e.rng.range(60, 200), 16'h0800, 100 + r));
      for (int i = 0; i < n; i++) e.send(transit_frame(e, pfx[r], r, 16 * r + i));
      wait_sent(e);
      e.tick(e.rng.range(0, 40));

      // No result while the output is stopped
      e.cmd("commit", c);
      stop = e.cycle + e.rng.range(3000, 6000);
      while (e.cycle < stop && !got) begin
        e.poll_result(got);
        if (got)
          e.error($sformatf(
                  "round %0d: commit result posted at cycle %0d while %0d frames of the old version wait for m_axis",
                  r,
                  e.cycle,
                  n
                  ));
        e.tick(e.rng.range(10, 80));
      end
      if (e.egr.frames != base) e.error("a frame left on m_axis while tready was low");

      // Output released: the result only after the last old frame's tlast handshake
      e.egr.ready_pct = 100;
      stop = e.cycle + 20000;
      while (!got && e.cycle < stop) begin
        longint unsigned asked = e.cycle;
        if (left_cycle == 0 && e.egr.frames == base + n + plain) left_cycle = e.egr.last_beat_cycle;
        e.poll_result(got);
        if (got && (left_cycle == 0 || asked <= left_cycle))
          e.error($sformatf(
                  "round %0d: commit result read by a request at cycle %0d, the last old frame left at cycle %0d",
                  r,
                  asked,
                  left_cycle
                  ));
      end
      if (!got) e.finish_fail($sformatf("round %0d: no commit result", r));
      e.note($sformatf("round %0d: %0d frames, last left at cycle %0d, result read from cycle %0d", r,
                       n, left_cycle, e.cycle));
    end

    // Under the new versions the prefixes are REDUCE, and their queues are closed
    e.egr.ready_pct = 70;
    foreach (pfx[r]) e.send(transit_frame(e, pfx[r], r, 1000 + r));
    for (int i = 0; i < 4; i++)
      e.send(transit_frame(e, 128'hfc00_000a_0002_0030_0000_0000_0000_0000, 0, 2000 + i));
    e.finish();
  endtask

  // A commit waits for every Replicate frame looked up under the old version until its last replica
  // has been taken on m_axis. Per round, a two-beat Replicate frame to a group of one child is sent
  // while m_axis_tready is held low, so that its replica waits for the output, and the batch gives the
  // group a new child. The commit issued meanwhile must post no result until that replica has left.
  static task automatic commit_replica(tb_env e);
    int rounds = 4;
    int gid = 6;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    group(e, gid, 1, 128'hfc00_000d_0006_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    for (int r = 0; r < rounds; r++) begin
      tb_srv6 s = new;
      bit [127:0] d = e.repl_sid;
      int base;
      longint unsigned stop;
      longint unsigned left_cycle = 0;
      tb_cmd c;
      bit got = 0;

      // Replica held in the output
      d[63:56] = 8'(gid);
      d[31:0]  = 32'(3000 + r);
      s.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
      s.segs.push_back(d);
      s.segments_left = 1;
      for (int i = 0; i < e.rng.range(1, 30); i++) s.payload.push_back(e.rng.next8());
      e.egr.ready_pct = 0;
      base = e.egr.frames;
      e.send(s.build());
      wait_sent(e);
      e.tick(e.rng.range(40, 80));

      // New child in the batch, then no commit result while the output is stopped
      group(e, gid, 1, 128'hfc00_000d_0006_0000_0000_0000_0000_0000 + (128'(r + 1) << 80));
      e.sync();
      e.cmd("commit", c);
      stop = e.cycle + e.rng.range(2000, 3000);
      while (e.cycle < stop && !got) begin
        e.poll_result(got);
        if (got)
          e.error($sformatf(
                  "round %0d: commit result posted at cycle %0d while the replica of the old version waits for m_axis",
                  r,
                  e.cycle
                  ));
        e.tick(e.rng.range(10, 80));
      end
      if (e.egr.frames != base) e.error("a frame left on m_axis while tready was low");

      // Output released: the result only after the replica's tlast handshake
      e.egr.ready_pct = 100;
      stop = e.cycle + 20000;
      while (!got && e.cycle < stop) begin
        longint unsigned asked = e.cycle;
        if (left_cycle == 0 && e.egr.frames == base + 1) left_cycle = e.egr.last_beat_cycle;
        e.poll_result(got);
        if (got && (left_cycle == 0 || asked <= left_cycle))
          e.error($sformatf(
                  "round %0d: commit result read by a request at cycle %0d, the replica left at cycle %0d",
                  r,
                  asked,
                  left_cycle
                  ));
      end
      if (!got) e.finish_fail($sformatf("round %0d: no commit result", r));
      while (e.egr.frames != base + 1 && e.cycle < stop) e.tick();
      if (e.egr.frames != base + 1) e.finish_fail($sformatf("round %0d: the replica never left", r));
      e.note($sformatf("round %0d: replica left at cycle %0d, result read from cycle %0d", r,
                       e.egr.last_beat_cycle, e.cycle));
    end
    e.finish();
  endtask

  // OUTPUT STALLS
  static longint unsigned counter_seen[NumCnt];

  // The output's stall pattern, by name
  static function void stall_pattern(tb_env e, string name);
    e.egr.stop_at = -1;
    e.egr.armed   = 1;
    case (name)
      "long": e.egr.stall_mode = StallLong;
      "bubble": e.egr.stall_mode = StallBubble;
      "alternate": e.egr.stall_mode = StallAlternate;
      "boundary": e.egr.stall_mode = StallBoundary;
      "beat1": e.egr.stall_mode = StallBeat1;
      "mixed": e.egr.stall_mode = StallMixed;
      "random": begin
        e.egr.stall_mode = StallRandom;
        e.egr.ready_pct  = 50;
      end
      "none": begin
        e.egr.stall_mode = StallRandom;
        e.egr.ready_pct  = 100;
      end
      default: e.error({"TB: unknown stall pattern ", name});
    endcase
  endfunction

  // The output stops at once (0), at the next frame boundary (1) or after the next beat 0 (2)
  static function void stall_stop(tb_env e, int how);
    e.egr.stall_mode = StallRandom;
    e.egr.ready_pct = (how == 0) ? 0 : 100;
    e.egr.stop_at = (how == 0) ? -1 : how - 1;
  endfunction

  // Groups of two to sixteen children, and the queues of one kind of traffic
  static task automatic stall_setup(tb_env e, stall_gen g, string traffic);
    int nq = (e.model.num_queues >= 256) ? 16 : (e.model.num_queues >= 64) ? 10 : 6;
    e.setup_engine();
    group(e, 1, 3, 128'hfc00_000d_0001_0000_0000_0000_0000_0000);
    group(e, 2, 2, 128'hfc00_000d_0002_0000_0000_0000_0000_0000);
    group(e, 3, 8, 128'hfc00_000d_0003_0000_0000_0000_0000_0000);
    group(e, 4, 16, 128'hfc00_000d_0004_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    g.gids = '{1, 2, 3, 4};
    case (traffic)
      "pass": g.w_pass = 100;
      "repl": g.w_repl = 100;
      "reduce": begin
        random_queues(e, nq, -1, 512);
        g.w_reduce = 100;
      end
      "credit": begin
        // a credit packet to every producer for each freed slot, and a parent credit for each aggregate
        int fanin = (e.model.max_fanin < 6) ? e.model.max_fanin : 6;
        for (int q = 0; q < 4; q++) begin
          tb_qcfg c = qcfg(
              q + 1,
              fanin,
              4,
              (q % 2) ? 128 : 64,
              OpSum,
              TypeU32,
              0,
              (q == 3) ? DestSink : DestUp,
              1,
              q + 5
          );
          if (c.dest == DestUp) c.up_credits = 1;
          e.open_queue_(c, -1);
        end
        e.parent_delay_lo = 4;
        e.parent_delay_hi = 60;
        g.w_reduce = 100;
      end
      "hold": begin
        random_queues(e, nq, -1, 512);
        g.w_pass   = 40;
        g.w_reduce = 40;
        g.w_repl   = 20;
      end
      default: begin
        random_queues(e, nq, -1, 512, 1);
        g.w_pass   = 30;
        g.w_reduce = 50;
        g.w_repl   = 20;
      end
    endcase
    vary_headers(e, 1);
  endtask

  // Register accesses and a stat_read between bursts of traffic. SCRATCH reads back what was written and
  // ID its fixed value. A counter read is at least the one before and at most the model's count with
  // the frames cut on either stream.
  static task automatic stall_axil(tb_env e);
    bit [31:0] value = e.rng.next32();
    int ids[$] = '{
        CntFramesIn,
        CntPassThrough,
        CntContribOk,
        CntAggSent,
        CntReplicaSent,
        CntCreditSent,
        CntCreditIn,
        CntErrMalformed,
        CntErrUnmatched,
        CntErrAclDeny,
        CntErrInactive,
        CntErrStale,
        CntErrLength,
        CntErrSeq,
        CntErrNoCredit
    };
    int id = ids[e.rng.range(0, ids.size()-1)];
    tb_cmd c = new;
    e.wr(RegScratch, value);
    e.expect_reg(RegId, IdRelease);
    e.expect_reg(RegScratch, value);
    c.parse($sformatf("stat_read global=1 id=%0d", id));
    e.cmd_obj(c);
    e.sync();
    if (c.got_status != StatusOk) return;
    if (c.got_data < counter_seen[id] || longint'(c.got_data) > e.model.cnt_hi[id] + 2)
      e.error($sformatf(
              "stat_read of %s under output stalls = %0d, expected %0d to %0d",
              cnt_name(
                  id
              ),
              c.got_data,
              counter_seen[id],
              e.model.cnt_hi[id] + 2
              ));
    counter_seen[id] = c.got_data;
  endtask

  // Every global counter and the counters of the queues in use, read while the input is held and the
  // output stopped. The specification does not say when in a frame's passage a counter counts, so an
  // ingress counter may lack the frames still in the ingress FIFO and the output buffer (64 beats) and
  // may hold the frame cut on the input. An egress counter may hold the frame presented on m_axis and
  // the one behind it, because PassThrough was seen to count a frame that had not yet reached m_axis.
  // Replicate frames that wait for the replica buffer may be missing from ReplFrames.
  static task automatic check_counters_held(tb_env e);
    tb_cmd reads[$];
    int in_cut = (e.ing.beat > 0) ? 1 : 0;
    int in_fifo = e.ing.frames_within(64);
    int repl_waiting = 0;
    foreach (e.model.repl_q[i])
      if (e.model.repl_q[i].qid < 0 && e.model.repl_q[i].next == 0) repl_waiting++;
    for (int id = 0; id < NumCnt; id++) begin
      tb_cmd c = new;
      c.parse($sformatf("stat_read global=1 id=%0d", id));
      e.cmd_obj(c);
      reads.push_back(c);
    end
    foreach (e.queues_used[k])
      for (int id = 0; id < NumCnt; id++)
        if (cnt_per_queue(id)) begin
          tb_cmd c = new;
          c.parse($sformatf("stat_read qid=%0d id=%0d", e.queues_used[k], id));
          e.cmd_obj(c);
          reads.push_back(c);
        end
    e.sync();
    foreach (reads[i]) begin
      tb_cmd  c = reads[i];
      longint lo;
      longint hi;
      if (c.got_status != StatusOk) continue;
      if (c.stat_global) begin
        lo = e.model.cnt_lo[c.stat_id];
        hi = e.model.cnt_hi[c.stat_id];
      end else begin
        lo = e.model.qcnt_lo[c.cfg.qid][c.stat_id];
        hi = e.model.qcnt_hi[c.cfg.qid][c.stat_id];
      end
      case (c.stat_id)
        CntFramesIn: ;
        CntPassThrough, CntAggSent, CntReplicaSent, CntCreditSent: hi += 2;
        CntReplFrames: begin
          lo -= repl_waiting + in_fifo;
          hi += in_cut;
        end
        CntLocalAgg, CntAggDropped: begin
          lo = 0;
          hi = 1 << 30;
        end
        default: begin
          lo -= in_fifo;
          hi += in_cut;
        end
      endcase
      if (lo < 0) lo = 0;
      if (longint'(c.got_data) < lo || longint'(c.got_data) > hi)
        e.error($sformatf(
                "counter %s%s = %0d while the input is held, expected %0d..%0d",
                cnt_name(
                    c.stat_id
                ),
                c.stat_global ? " (global)" : $sformatf(
                    " of q%0d", c.cfg.qid
                ),
                c.got_data,
                lo,
                hi
                ));
    end
  endtask

  // Stalls met by each class of output frame; every class that the traffic makes must meet some
  static function void stall_report(tb_env e, string traffic, string pattern);
    string classes = "";
    string need[$];
    foreach (e.out_count[k])
    classes = {
      classes,
      $sformatf(" %s=%0d/%0d", (k == "") ? "unmatched" : k, e.out_stalled[k], e.out_count[k])
    };
    $display(
        "STALL_OUT traffic=%s stall=%s stall_cycles=%0d at_beat0=%0d at_beat1=%0d at_last=%0d input_stalled=%0d/%0d stalled/frames:%s",
        traffic, pattern, e.egr.stall_cycles, e.egr.stall_at_first, e.egr.stall_at_second,
        e.egr.stall_at_last, e.ing.stalled, e.ing.offered, classes);
    case (traffic)
      "pass": need = '{"pass"};
      "repl": need = '{"replica"};
      "reduce", "credit": need = '{"aggregate", "credit"};
      default: need = '{"pass", "aggregate", "credit", "replica"};
    endcase
    foreach (need[i])
    if (!e.out_stalled.exists(need[i]) || e.out_stalled[need[i]] == 0)
      e.error($sformatf("TB: no %s frame met a stall", need[i]));
    if (pattern == "boundary" && e.egr.stall_at_first == 0) e.error("TB: no stall at beat 0");
    if (pattern == "beat1" && e.egr.stall_at_second == 0) e.error("TB: no stall at beat 1");
  endfunction

  // One kind of traffic (+traffic) under one stall pattern of the output (+stall), with register
  // accesses and stat_read commands between bursts. The input offers a beat in every cycle unless
  // +in_gap gives the chance of a gap before each beat.
  static task automatic stall_out(tb_env e);
    stall_gen g = new;
    string traffic = "mix";
    string pattern = "mixed";
    int cycles = 30000;
    longint unsigned start;
    void'($value$plusargs("traffic=%s", traffic));
    void'($value$plusargs("stall=%s", pattern));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("in_gap=%d", e.ing.gap_pct));
    stall_setup(e, g, traffic);
    stall_pattern(e, pattern);
    e.ing.count_stalls = 1;
    e.gen = g;
    e.traffic_on = 1;
    start = e.cycle;
    while (e.cycle - start < cycles) begin
      e.tick(e.rng.range(100, 800));
      stall_axil(e);
    end
    e.traffic_on = 0;
    e.gen = null;
    foreach (e.producers[i]) e.producers[i].limit = e.producers[i].sent;
    e.drain();
    stall_report(e, traffic, pattern);
    e.finish();
  endtask

  // Until the output has stopped and then the input is held: a beat offered and not taken for a while.
  // The input can be held before the output stops, by frames that wait behind higher classes.
  static task automatic wait_input_held(tb_env e, string what, int run = 400, int timeout = 40000);
    longint unsigned start = e.cycle;
    while (e.egr.stop_at >= 0 && !e.egr.stopped && e.cycle - start < timeout) e.tick();
    if (e.egr.stop_at >= 0 && !e.egr.stopped)
      e.error($sformatf("TB: %s: the output never reached its stop", what));
    e.tick(run);
    start = e.cycle;
    while (e.ing.stall_run < run && e.cycle - start < timeout) e.tick(4);
    if (e.ing.stall_run < run) e.error($sformatf("TB: %s: the input was never held", what));
    else if (e.vif.m_tvalid !== 1'b1)
      e.error($sformatf("%s: the input is held while m_axis_tvalid is low", what));
  endtask

  // Rounds in which the output stops (at once, at a frame boundary or after beat 0) until the output
  // buffer fills and the input is held. While it is held, registers, every counter and a table batch
  // with its commit, whose result waits for the output. The output is then released by another pattern.
  static task automatic stall_hold(tb_env e);
    stall_gen g = new;
    int rounds = 6;
    string release_by[6] = '{"none", "alternate", "bubble", "boundary", "beat1", "long"};
    void'($value$plusargs("rounds=%d", rounds));
    stall_setup(e, g, "hold");
    e.ing.count_stalls = 1;
    e.gen = g;
    e.traffic_on = 1;
    for (int r = 0; r < rounds; r++) begin
      int frames_out;
      longint unsigned held;
      longint unsigned stalled_before = e.ing.stalled;
      longint unsigned start;
      bit [31:0] value = e.rng.next32();
      stall_pattern(e, release_by[(r+3)%6]);
      e.tick(e.rng.range(1000, 3000));
      stall_stop(e, r % 3);
      wait_input_held(e, $sformatf("round %0d", r));
      frames_out = e.egr.frames;
      e.wr(RegScratch, value);
      e.expect_reg(RegId, IdRelease);
      e.expect_reg(RegScratch, value);
      e.expect_reg(RegVersion, e.model.version);
      check_counters_held(e);
      e.cmd_($sformatf("sid_add fc00:e:%0x::/64 behav=LOCATOR arg=none", r));
      e.cmd_("commit");
      e.tick(200);
      if (e.egr.frames != frames_out) e.error("a frame left on m_axis while tready was low");
      held = e.ing.stall_run;
      if (held < 400)
        e.error($sformatf("round %0d: the input was taken while the output was stopped", r));
      stall_pattern(e, release_by[r%6]);
      start = e.cycle;
      while (e.ing.stall_run > 0 && e.cycle - start < 20000) e.tick();
      if (e.ing.stall_run > 0)
        e.error($sformatf("round %0d: the input is still held after the output was released", r));
      e.sync();
      $display("STALL_HOLD round=%0d stop=%0d release=%s input_stalled=%0d held_before_release=%0d",
               r, r % 3, release_by[r%6], e.ing.stalled - stalled_before, held);
    end
    e.traffic_on = 0;
    e.gen = null;
    foreach (e.producers[i]) e.producers[i].limit = e.producers[i].sent;
    e.drain();
    stall_report(e, "hold", "rounds");
    e.finish();
  endtask

  // Reset while the output is stopped and the input held, in three rounds (stopped at once, at a frame
  // boundary, after beat 0), with a commit executing. A command word, a STATUS read and a frame in the
  // first cycle after reset, and the output still stopped through the walk and after it
  static task automatic reset_stalled(tb_env e);
    for (int round = 0; round < 3; round++) begin
      stall_gen g = new;
      tb_cmd c = new;
      tb_axil_req first_read = new;
      tb_axil_req first_write = new;
      bytes_t first_frame;
      int frames_out;
      stall_setup(e, g, "hold");
      e.gen = g;
      e.traffic_on = 1;
      stall_pattern(e, "bubble");
      e.tick(e.rng.range(1000, 2500));
      stall_stop(e, round);
      wait_input_held(e, $sformatf("round %0d", round), 200);
      e.cmd_($sformatf("sid_add fc00:e:1%0x::/64 behav=LOCATOR arg=none", round));
      e.cmd_("commit");
      e.tick(e.rng.range(1, 60));
      if (e.vif.m_tvalid !== 1'b1 || e.vif.m_tready !== 1'b0)
        e.error($sformatf("TB: round %0d: m_axis is not stalled when reset comes", round));
      @(negedge e.vif.clk);
      e.vif.rst_n = 1'b0;
      e.tick(8);
      e.gen = null;
      // armed accesses start in the first cycle after reset
      c.parse("commit");
      c.tag = e.cmd_tag;
      e.cmd_tag++;
      e.model.issue_cmd(c);
      c.encode();
      first_write.write = 1;
      first_write.addr  = RegCmdFifo;
      first_write.data  = c.words[0];
      e.armed_w.push_back(first_write);
      first_read.addr = RegStatus;
      e.armed_r.push_back(first_read);
      e.outstanding.push_back(c);
      first_frame = plain_frame(e.rng, 64 * round + 130, 16'h0800, 32'hfeed_1000 + round);
      e.send(first_frame);
      frames_out = e.egr.frames;
      @(negedge e.vif.clk);
      e.vif.rst_n = 1'b1;
      while (!first_read.done || !first_write.done) e.tick();
      if (first_write.start_cycle != e.reset_end_cycle || first_read.start_cycle != e.reset_end_cycle)
        e.error("TB: first accesses did not start in the first cycle after reset");
      if (first_write.resp != 0)
        e.error($sformatf("write in the first cycle after reset returned %0d", first_write.resp));
      if (!first_read.rdata[0]) e.error("STATUS.INIT_BUSY is 0 right after reset");
      e.wait_init();
      e.expect_reg(RegIrqStatus, 32'h10, 32'h10);
      e.expect_reg(RegId, IdRelease);
      e.sync();
      e.expect_reg(RegVersion, 1);
      // the first frame waits on the stopped output, then leaves under stalls at its boundaries
      e.tick(e.rng.range(100, 600));
      if (e.egr.frames != frames_out || e.egr.in_frame)
        e.error("a frame left on m_axis while tready was low");
      stall_pattern(e, "boundary");
      e.tick(500);
      if (e.egr.frames == frames_out) e.error("the first frame after reset never left");
    end
    begin
      stall_gen g = new;
      stall_setup(e, g, "mix");
      stall_pattern(e, "mixed");
      e.gen = g;
      e.traffic_on = 1;
      e.tick(10000);
      e.traffic_on = 0;
      e.gen = null;
      foreach (e.producers[i]) e.producers[i].limit = e.producers[i].sent;
      e.finish();
    end
  endtask

  // SPECIFICATION CHECKS
  // command written word by word; its result is popped by the test
  static task automatic raw_cmd(tb_env e, string text, output tb_cmd c);
    bit [1:0] resp;
    c = new;
    c.parse(text);
    c.tag = e.cmd_tag;
    e.cmd_tag = (e.cmd_tag + 1) & 16'hffff;
    e.model.issue_cmd(c);
    c.encode();
    foreach (c.words[i]) begin
      e.axil_write(RegCmdFifo, c.words[i], resp);
      if (resp != 2'b00) e.error($sformatf("CMD_FIFO write of '%s' returned %0d", text, resp));
    end
  endtask

  // pops the oldest result, which must be the one of c
  static task automatic pop_result(tb_env e, tb_cmd c, int timeout = 5000);
    bit [31:0] hdr;
    longint unsigned start = e.cycle;
    forever begin
      e.rd(RegResHdr, hdr);
      if (hdr[31] || e.cycle - start > timeout) break;
      e.tick(4);
    end
    if (!hdr[31]) begin
      e.error($sformatf("no result for '%s' after %0d cycles", c.text, timeout));
      return;
    end
    c.got_status = hdr[23:16];
    if (hdr[27:24] != c.opcode || hdr[15:0] != 16'(c.tag))
      e.error($sformatf("result 0x%08x is not the one of '%s' (tag %0d)", hdr, c.text, c.tag));
    else if (c.got_status != c.exp_status)
      e.error($sformatf("'%s' returned status %0d, expected %0d", c.text, c.got_status, c.exp_status));
    else e.model.cmd_done(c);
  endtask

  static task automatic wait_results(tb_env e, int count, int timeout = 5000);
    bit [31:0] data;
    longint unsigned start = e.cycle;
    do begin
      e.rd(RegResCount, data);
      if (data >= count) return;
      e.tick(4);
    end while (e.cycle - start < timeout);
    e.error($sformatf("RES_COUNT reads %0d, expected %0d results", data, count));
  endtask

  static task automatic expect_irq(tb_env e, bit level, string why);
    e.tick(4);
    if (e.vif.irq !== level) e.error($sformatf("irq_o is %b %s", e.vif.irq, why));
  endtask

  // Register side effects: reset values, strobes, read-only, write-only and unmapped addresses, result
  // FIFO data and fill, and the interrupt bits one at a time
  static task automatic reg_access(tb_env e);
    bit [11:0] rw_regs[10] = '{
        RegSrcAddr0,
        RegSrcAddr1,
        RegSrcAddr2,
        RegSrcAddr3,
        RegEthDstHi,
        RegEthDstLo,
        RegEthSrcHi,
        RegEthSrcLo,
        RegHopLimit,
        RegScratch
    };
    bit [31:0] rw_mask[10] = '{
        '1,
        '1,
        '1,
        '1,
        '1,
        32'hffff,
        '1,
        32'hffff,
        32'hff,
        '1
    };
    bit [31:0] rw_reset[10] = '{0, 0, 0, 0, 0, 0, 0, 0, 64, 0};
    // strobes that mostly miss the register's field
    bit [3:0] strobes[10] = '{
        4'b0001,
        4'b0010,
        4'b0100,
        4'b1000,
        4'b1000,
        4'b1100,
        4'b0010,
        4'b0100,
        4'b1110,
        4'b0110
    };
    bit [11:0] ro_regs[9] = '{
        RegId,
        RegParam,
        RegStatus,
        RegCmdSpace,
        RegResHdr,
        RegResData0,
        RegResData1,
        RegResCount,
        RegVersion
    };
    bit [11:0] side_regs[4] = '{RegCmdFifo, RegResHdr, RegIrqStatus, RegScratch};
    bit [11:0] unmapped[$];
    bit [31:0] data;
    bit [31:0] param;
    bit [ 1:0] resp;
    tb_cmd c;
    tb_cmd stats[$];
    e.wait_init();
    param = e.model.num_queues | ($clog2(e.model.pool_lines) << 9) | (e.model.max_fanin << 13);

    // reset values
    foreach (rw_regs[i]) e.expect_reg(rw_regs[i], rw_reset[i], rw_mask[i]);
    e.expect_reg(RegIrqEnable, 0, 32'h1f);
    e.expect_reg(RegResData0, 0);
    e.expect_reg(RegResData1, 0);

    // any strobe but zero writes the whole register
    foreach (rw_regs[i]) begin
      bit [31:0] value = 32'h8c4d_2e17 ^ (32'h1111_1111 * i);
      e.axil_write(rw_regs[i], value, resp, strobes[i]);
      if (resp != 2'b00)
        e.error($sformatf("write to 0x%03x with strobe %b returned %0d", rw_regs[i], strobes[i], resp));
      e.expect_reg(rw_regs[i], value, rw_mask[i]);
    end
    e.axil_write(RegIrqEnable, 32'h0000_0009, resp, 4'b0100);
    e.expect_reg(RegIrqEnable, 32'h9, 32'h1f);
    e.wr(RegIrqEnable, 0);

    // zero strobes change nothing, not even the command FIFO or the interrupt status
    e.axil_write(RegScratch, 32'h0, resp, 4'h0);
    e.expect_reg(RegScratch, 32'h8c4d_2e17 ^ (32'h1111_1111 * 9));
    e.axil_write(RegIrqStatus, 32'h1f, resp, 4'h0);
    e.expect_reg(RegIrqStatus, 32'h10, 32'h10);
    e.axil_write(RegCmdFifo, {4'(OpcCommit), 12'd1, 16'hbeef}, resp, 4'h0);
    e.expect_reg(RegCmdSpace, CmdFifoWords);
    e.tick(300);
    e.expect_reg(RegResCount, 0);
    e.expect_reg(RegVersion, 0);

    // a result waits; read-only registers ignore writes and a write to RES_HDR pops nothing
    raw_cmd(e, "commit", c);
    wait_results(e, 1);
    e.expect_reg(RegStatus, 32'h4, 32'h4);
    foreach (ro_regs[i]) e.axil_write(ro_regs[i], 32'hffff_ffff, resp);
    e.expect_reg(RegId, IdRelease);
    e.expect_reg(RegParam, param, 32'hf_ffff);
    e.expect_reg(RegVersion, 1);
    e.expect_reg(RegResCount, 1);
    e.expect_reg(RegResData0, 0);
    e.expect_reg(RegResData1, 0);
    e.expect_reg(RegCmdSpace, CmdFifoWords);
    // a read of the write-only CMD_FIFO pushes and pops nothing
    e.axil_read(RegCmdFifo, data, resp);
    e.expect_reg(RegCmdSpace, CmdFifoWords);
    e.expect_reg(RegResCount, 1);

    // unmapped addresses, among them every image of a register with a side effect under one high
    // address bit: read 0 and ignore writes, both OKAY
    e.wr(RegScratch, 32'h5a5a_0001);
    for (int a = 12'h058; a < 12'h080; a += 4) unmapped.push_back(12'(a));
    for (int b = 7; b < 12; b++) foreach (side_regs[k]) unmapped.push_back(side_regs[k] | 12'(1 << b));
    foreach (unmapped[i]) begin
      e.axil_read(unmapped[i], data, resp);
      if (data != 0 || resp != 2'b00)
        e.error($sformatf("unmapped read of 0x%03x gives 0x%08x resp %0d", unmapped[i], data, resp));
      e.axil_write(unmapped[i],
                   (unmapped[i][6:0] == RegCmdFifo[6:0]) ? {4'(OpcCommit), 12'd1, 16'hbeef} : '1, resp);
      if (resp != 2'b00)
        e.error($sformatf("unmapped write to 0x%03x returned %0d", unmapped[i], resp));
    end
    e.expect_reg(RegScratch, 32'h5a5a_0001);
    e.expect_reg(RegIrqStatus, 32'h10, 32'h10);
    e.expect_reg(RegCmdSpace, CmdFifoWords);
    e.tick(300);
    e.expect_reg(RegResCount, 1);

    // RES_DATA holds the data of the last popped result: the version, then 0 for a table command
    pop_result(e, c);
    e.expect_reg(RegResData0, 1);
    e.expect_reg(RegResData1, 0);
    e.expect_reg(RegResCount, 0);
    e.expect_reg(RegStatus, 32'h0, 32'h4);
    e.expect_reg(RegResHdr, 0, 32'h8000_0000);
    e.expect_reg(RegResData0, 1);
    raw_cmd(e, "sid_add fc00:a:7::/64 behav=LOCATOR arg=none", c);
    pop_result(e, c);
    e.expect_reg(RegResData0, 0);
    e.expect_reg(RegResData1, 0);

    // a full result FIFO stops execution until a pop, and results keep command order
    for (int i = 0; i < ResFifoEntries + 8; i++) begin
      raw_cmd(e, "stat_read global=1 id=FramesIn", c);
      stats.push_back(c);
    end
    wait_results(e, ResFifoEntries);
    e.tick(500);
    e.expect_reg(RegResCount, ResFifoEntries);
    e.rd(RegCmdSpace, data);
    if (data < CmdFifoWords - 16 || data > CmdFifoWords - 14)
      e.error($sformatf("CMD_SPACE reads %0d with 8 commands held by a full result FIFO", data));
    foreach (stats[i]) begin
      pop_result(e, stats[i]);
      e.expect_reg(RegResData0, 0);
    end
    e.expect_reg(RegResCount, 0);
    e.expect_reg(RegCmdSpace, CmdFifoWords);

    // interrupt bits one at a time; irq_o follows IRQ_STATUS & IRQ_ENABLE
    e.wr(RegIrqStatus, 32'h1f);
    e.expect_reg(RegIrqStatus, 0, 32'h1f);
    e.wr(RegIrqEnable, 32'h1f);
    expect_irq(e, 0, "with nothing pending");
    e.wr(RegIrqEnable, 0);
    raw_cmd(e, "commit", c);
    wait_results(e, 1);
    e.expect_reg(RegIrqStatus, 32'h1, 32'h1f);
    expect_irq(e, 0, "with RESULT pending and not enabled");
    e.wr(RegIrqEnable, 32'h1);
    expect_irq(e, 1, "with RESULT pending and enabled afterwards");
    e.wr(RegIrqStatus, 32'h0);
    e.wr(RegIrqStatus, 32'h1e);
    e.expect_reg(RegIrqStatus, 32'h1, 32'h1f);
    expect_irq(e, 1, "after clearing the other bits");
    e.wr(RegIrqEnable, 32'h1e);
    e.expect_reg(RegIrqEnable, 32'h1e, 32'h1f);
    expect_irq(e, 0, "with RESULT pending and its enable cleared");
    pop_result(e, c);
    e.wr(RegIrqStatus, 32'h1);
    e.expect_reg(RegIrqStatus, 0, 32'h1f);
    e.wr(RegIrqEnable, 32'h1);
    expect_irq(e, 0, "after RESULT was cleared");
    raw_cmd(e, "acl_del rule=9", c);
    wait_results(e, 1);
    e.expect_reg(RegIrqStatus, 32'h3, 32'h1f);
    expect_irq(e, 1, "with RESULT and REJECT pending");
    e.wr(RegIrqStatus, 32'h1);
    e.expect_reg(RegIrqStatus, 32'h2, 32'h1f);
    expect_irq(e, 0, "with only REJECT pending and not enabled");
    e.wr(RegIrqEnable, 32'h2);
    expect_irq(e, 1, "with REJECT pending and enabled");
    e.wr(RegIrqStatus, 32'h2);
    expect_irq(e, 0, "after REJECT was cleared");
    pop_result(e, c);
    e.wr(RegIrqEnable, 0);
    e.finish();
  endtask

  // Reset in mid-traffic with registers programmed, a result waiting and half a command in the FIFO.
  // Accesses in the first cycle after reset, INIT_DONE as an interrupt, and credit packets built from
  // the reset values and then from new ones.
  static task automatic reset_regs(tb_env e);
    tb_cmd c = new;
    tb_cmd stale;
    tb_axil_req first_read = new;
    tb_axil_req first_write = new;
    bit [1:0] resp;
    bit [31:0] data;
    longint unsigned irq_rise = 0;
    longint unsigned busy_seen = 0;
    longint unsigned idle_seen = 0;
    longint unsigned t0;
    e.setup_engine();
    e.wr(RegHopLimit, 32'h21);
    e.model.reg_hop_limit = 8'h21;
    e.wr(RegScratch, 32'h1357_9bdf);
    e.wr(RegIrqEnable, 32'h1f);
    e.open_queue_(qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1), -1);
    e.open_queue_(qcfg(2, 2, 2, 128, OpMax, TypeU16, 0, DestSink, 1), -1);
    e.w_pass = 30;
    e.traffic_on = 1;
    e.tick(3000);

    // a result that is never read, and the first four words of a queue_open
    stale = new;
    stale.parse("stat_read global=1 id=FramesIn");
    stale.tag = 16'h7001;
    stale.encode();
    foreach (stale.words[i]) e.axil_write(RegCmdFifo, stale.words[i], resp);
    wait_results(e, 1);
    stale = new;
    stale.parse("queue_open qid=9 fanin=2 slots=4 bytes=64 line_base=128 ctx_base=64 ret_base=64");
    stale.tag = 16'h7002;
    stale.encode();
    for (int i = 0; i < 4; i++) e.axil_write(RegCmdFifo, stale.words[i], resp);
    e.tick(e.rng.range(1, 200));

    @(negedge e.vif.clk);
    e.vif.rst_n = 1'b0;
    e.tick(8);
    c.parse("commit");
    c.tag = e.cmd_tag;
    e.cmd_tag++;
    e.model.issue_cmd(c);
    c.encode();
    first_write.write = 1;
    first_write.addr  = RegCmdFifo;
    first_write.data  = c.words[0];
    e.armed_w.push_back(first_write);
    first_read.addr = RegScratch;
    e.armed_r.push_back(first_read);
    e.outstanding.push_back(c);
    fork
      begin
        while (e.vif.irq !== 1'b1) e.tick();
        irq_rise = e.cycle;
      end
    join_none
    @(negedge e.vif.clk);
    e.vif.rst_n = 1'b1;
    while (!first_read.done || !first_write.done) e.tick();
    if (first_write.start_cycle != e.reset_end_cycle || first_read.start_cycle != e.reset_end_cycle)
      e.error("TB: first accesses did not start in the first cycle after reset");
    if (first_write.resp != 2'b00)
      e.error($sformatf("CMD_FIFO write in the first cycle after reset returned %0d", first_write.resp));
    if (first_read.resp != 2'b00 || first_read.rdata != 0)
      e.error($sformatf("SCRATCH read in the first cycle after reset gives 0x%08x resp %0d",
                        first_read.rdata, first_read.resp));
    e.wr(RegIrqEnable, 32'h10);

    // INIT_DONE raises irq_o at the end of the walk
    do begin
      t0 = e.cycle;
      e.rd(RegStatus, data);
      if (data[0]) busy_seen = t0;
      else idle_seen = e.cycle;
      if (e.cycle - e.reset_end_cycle > 20000) e.finish_fail("initialization walk never ends");
    end while (data[0]);
    e.tick(8);
    if (irq_rise == 0) e.error("irq_o did not rise with INIT_DONE enabled after the walk");
    else if (irq_rise + 2 < busy_seen)
      e.error($sformatf("irq_o rose at cycle %0d, while STATUS.INIT_BUSY read 1 at cycle %0d", irq_rise,
                        busy_seen));
    else if (irq_rise > idle_seen + 4)
      e.error($sformatf("irq_o rose at cycle %0d, after INIT_BUSY read 0 at cycle %0d", irq_rise,
                        idle_seen));
    e.expect_reg(RegIrqStatus, 32'h10, 32'h1e);

    // registers are back at reset; the commit is the only result and the half command is gone
    e.expect_reg(RegScratch, 0);
    e.expect_reg(RegHopLimit, 64, 32'hff);
    e.expect_reg(RegSrcAddr0, 0);
    e.expect_reg(RegSrcAddr3, 0);
    e.expect_reg(RegEthDstHi, 0);
    e.expect_reg(RegEthSrcLo, 0, 32'hffff);
    e.expect_reg(RegIrqEnable, 32'h10, 32'h1f);
    e.sync();
    e.expect_reg(RegResCount, 0);
    e.expect_reg(RegResHdr, 0, 32'h8000_0000);
    e.expect_reg(RegCmdSpace, CmdFifoWords);
    e.expect_reg(RegVersion, 1);
    e.wr(RegIrqStatus, 32'h1f);
    e.wr(RegIrqEnable, 0);
    e.w_pass = 0;

    // credit packets with the reset values of the address registers
    e.cmd_($sformatf("sid_add %s/64 behav=REDUCE arg=qid:8,pid:6,seq:16", ip6_str(e.reduce_sid)));
    e.cmd_($sformatf("sid_add %s/64 behav=CREDIT arg=qid:8", ip6_str(e.credit_sid)));
    e.cmd_("acl_add prio=255 src=::/0 qid=0-255 pid=0-63 permit");
    e.cmd_("commit");
    e.sync();
    e.open_queue_(qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1), 12);
    e.run_traffic(60000);
    e.drain();

    // and with new values
    e.program_regs();
    e.wr(RegHopLimit, 32'h7);
    e.model.reg_hop_limit = 8'h7;
    set_limit(e, 1, 12);
    e.run_traffic(60000);
    e.finish();
  endtask

  // contribution with every header field chosen by the test
  static function tb_srv6 contribution(tb_env e, bit [127:0] sa, bit [127:0] next_sid, int qid,
                                       int pid, int seq, int tag, int pay_bytes);
    tb_srv6 s = new;
    bit [127:0] d = e.reduce_sid;
    d[63:56] = 8'(qid);
    d[55:50] = 6'(pid);
    d[49:34] = 16'(seq);
    s.sa = sa;
    s.segs.push_back(next_sid);
    s.segs.push_back(d);
    s.segments_left = 1;
    s.tag = 16'(tag);
    for (int i = 0; i < pay_bytes; i++) s.payload.push_back(e.rng.next8());
    return s;
  endfunction

  static function bytes_t truncated(tb_srv6 s, int size);
    bytes_t f = s.build();
    while (f.size() > size) void'(f.pop_back());
    return f;
  endfunction

  // Frames that fail several checks at once are counted by the first (Checks and errors), frames that
  // miss one classification condition pass untouched, a LOCATOR match ignores its SRH, and a Replicate
  // skips the DA check. A latch raises irq_o, and counters read twice agree.
  static task automatic check_order(tb_env e);
    tb_producer p;
    tb_producer r;
    tb_srv6 s;
    bytes_t f;
    bit [127:0] deny_sa = 128'h2001_0db8_0bad_0000_0000_0000_0000_0001;
    bit [127:0] up2;
    int big_qid;
    int seq;
    if (e.model.num_queues >= 256) e.finish_fail("check_order needs a build with fewer than 256 queues");
    big_qid = e.model.num_queues + 3;
    e.setup_engine();
    group(e, 1, 2, 128'hfc00_000d_0001_0000_0000_0000_0000_0000);
    e.cmd_("acl_add prio=10 src=2001:db8:bad::/48 qid=0-255 pid=0-63 deny");
    e.cmd_("commit");
    e.sync();
    e.open_queue_(qcfg(1, 2, 4, 64), 8);
    e.open_queue_(qcfg(2, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 2), 8);
    e.open_queue_(qcfg(3, 2, 4, 64), 0);
    e.cmd_("queue_close qid=3");
    e.sync();
    e.run_traffic(60000);
    e.drain();
    p = e.producer(1, 0);
    r = e.producer(2, 0);
    up2 = e.model.queues[2].cfg.up_prefix;
    enable_queue(e, 1, 0);
    enable_queue(e, 2, 0);

    // REDUCE, first failing check decides
    s = contribution(e, p.sa, p.next_sid, big_qid, 0, 0, 1, 64);
    s.segments_left = 0;
    s.da_from_list = 0;
    s.da = s.segs[1];
    e.send(s.build());  // malformed before qid range
    e.send(contribution(e, deny_sa, p.next_sid, big_qid, 0, 0, 1, 64).build());  // qid range
    e.send(contribution(e, deny_sa, p.next_sid, 3, 0, 0, 1, 64).build());  // ACL before closed
    e.send(contribution(e, p.sa, p.next_sid, 3, 5, 0, 9, 64).build());  // closed before pid, tag
    e.send(contribution(e, p.sa, p.next_sid, 1, 5, p.seq, 9, 128).build());  // pid before tag
    e.send(contribution(e, p.sa, p.next_sid, 1, 0, p.seq + 3, 9, 128).build());  // tag before length
    s = contribution(e, p.sa, p.next_sid, 1, 0, p.seq, 9, 64);
    s.length_delta = 8;
    e.send(s.build());  // tag before the late length check
    e.drain(500);

    // classification: each misses one condition and passes untouched
    s = contribution(e, p.sa, p.next_sid, 1, 0, p.seq, 1, 64);
    s.ip_version = 4;
    e.send(s.build());
    s.ip_version = 6;
    s.routing_type = 3;
    e.send(s.build());
    s.routing_type = 4;
    s.ip_next = 60;
    e.send(s.build());
    s.ip_next = 43;
    s.ethertype = 16'h88b5;
    e.send(s.build());
    s.ethertype = 16'h86dd;
    e.send(truncated(s, 64));
    s = new;
    s.segs.push_back(128'hfc00_000a_0001_0077_0000_0000_0000_0000);
    s.last_entry = 8;
    for (int i = 0; i < 40; i++) s.payload.push_back(8'(i));
    e.send(truncated(s, 64));  // a LOCATOR frame of one beat is not looked up either

    // a LOCATOR match is unmatched whatever its SRH holds
    e.send(s.build());
    e.send(truncated(s, 70));

    // REPLICATE skips the DA check and allows SL 0
    s = new;
    s.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
    s.segments_left = 0;
    s.da_from_list = 0;
    s.da = {e.repl_sid[127:64], 8'd1, 56'h77};
    for (int i = 0; i < 100; i++) s.payload.push_back(8'(i));
    e.send(s.build());
    s.segs.push_back(128'hfc00_000a_0009_0002_0000_0000_0000_0000);
    s.segments_left = 1;
    e.send(s.build());
    // malformed before the empty group, empty group before the stated length
    s.da[63:56] = 8'd77;
    s.last_entry = 8;
    e.send(s.build());
    s.last_entry = -1;
    s.length_delta = 40000;
    e.send(s.build());

    // CREDIT, first failing check decides
    f = e.credit_frame(big_qid, 1, 1, up2);
    f[57] = 8'd1;
    e.send(f);  // malformed before qid range
    e.send(e.credit_frame(big_qid, 7, 1, up2));  // qid range before tag
    e.send(e.credit_frame(3, 7, 1, up2));  // closed before tag
    e.send(e.credit_frame(1, 7, 1, 128'h2001_0db8_00aa_0000_0000_0000_0000_0000));  // not up first
    e.send(e.credit_frame(2, 7, 1, 128'h2001_0db8_00aa_0000_0000_0000_0000_0000));  // tag before SA
    f = e.credit_frame(2, 1, 1, 128'h2001_0db8_00aa_0000_0000_0000_0000_0000);
    for (int i = 0; i < 8; i++) f.push_back(8'h0);
    put16(f, 18, get16(f, 18) + 8);
    e.send(f);  // SA before the stated length
    f = e.credit_frame(2, 1, 1, up2);
    for (int i = 0; i < 8; i++) f.push_back(8'h0);
    put16(f, 18, get16(f, 18) + 8);
    put16(f, 78, 5);
    e.send(f);  // stated length before the record
    f = e.credit_frame(2, 1, 1, up2);
    put16(f, 80, 9);
    f.push_back(8'h0);
    e.send(f);  // received length before the record
    e.drain(500);

    // a length error at the decision comes before a sequence gap and latches; later checks see the latch
    e.wr(RegIrqStatus, 32'h1f);
    e.wr(RegIrqEnable, 32'h8);
    expect_irq(e, 0, "before the latch");
    e.send(contribution(e, p.sa, p.next_sid, 1, 0, p.seq + 2, 1, 128).build());
    e.drain(500);
    e.expect_reg(RegIrqStatus, 32'h8, 32'h8);
    expect_irq(e, 1, "with LATCH pending and enabled");
    e.send(contribution(e, p.sa, p.next_sid, 1, 0, p.seq, 9, 64).build());  // latched before tag
    e.send(contribution(e, p.sa, p.next_sid, 1, 5, p.seq, 1, 64).build());  // pid before latched
    e.send(contribution(e, deny_sa, p.next_sid, 1, 0, p.seq, 1, 64).build());  // ACL before latched
    s = contribution(e, p.sa, p.next_sid, 1, 0, p.seq, 1, 64);
    s.last_entry = 8;
    e.send(s.build());  // malformed first
    e.drain(500);
    e.wr(RegIrqStatus, 32'h8);
    expect_irq(e, 0, "after LATCH was cleared");
    e.wr(RegIrqEnable, 0);

    // a sequence gap that also finds G - seq at 0 counts as a gap
    e.replay(1, 2);
    enable_queue(e, 1, 0);
    e.tick(100);
    e.send(contribution(e, p.sa, p.next_sid, 1, 0, 4, 2, 64).build());
    e.drain(500);
    e.replay(1, 3);

    // ARG bits below the layout are ignored, in CREDIT frames and in contributions from here on
    for (int i = 0; i < 2; i++) begin
      bit [55:0] low = {e.rng.next32(), 24'(e.rng.next32())};
      f = e.credit_frame(2, 1, 1, up2);
      for (int b = 0; b < 7; b++) begin
        f[47+b] = low[55-8*b-:8];
        f[71+b] = low[55-8*b-:8];
      end
      e.send(f);
    end
    set_limit(e, 1, 8);
    set_limit(e, 2, 8);
    enable_queue(e, 2, 1);
    begin
      arg_bits_gen g = new;
      g.qids = '{1, 2};
      e.gen = g;
    end
    e.run_traffic(60000);
    e.drain();
    e.check_counters(e.queues_used);
    e.finish();
  endtask

  // queue_open, stat_read, sid_add and group_set at the edges of every field: the first value outside
  // each range is refused, the last one inside is taken and the queues placed at the ends of the pool,
  // context, return SID and guard ranges run. A refused open leaves its queue closed.
  static task automatic param_edges(tb_env e);
    int nq = e.model.num_queues;
    int pl = e.model.pool_lines;
    int mf = e.model.max_fanin;
    string at0 = "line_base=0 ctx_base=0 ret_base=0 guard_base=0";
    string text;
    tb_qcfg a;
    tb_qcfg b;
    tb_qcfg w;
    tb_producer x = new;
    e.setup_engine();

    // refused
    e.cmd_({"queue_open qid=5 fanin=2 slots=257 bytes=64 ", at0});
    e.cmd_({"queue_open qid=5 fanin=2 slots=4 bytes=0 ", at0});
    e.cmd_({"queue_open qid=5 fanin=2 slots=4 bytes=2112 ", at0});
    e.cmd_({"queue_open qid=5 fanin=2 slots=4 bytes=64 op=6 ", at0});
    e.cmd_({"queue_open qid=5 fanin=2 slots=4 bytes=64 op=7 ", at0});
    e.cmd_({"queue_open qid=5 fanin=2 slots=4 bytes=64 op=MAX type=U32_SAT ", at0});
    e.cmd_({"queue_open qid=5 fanin=2 slots=4 bytes=64 dest=3 ", at0});
    e.cmd_({"queue_open qid=5 fanin=2 slots=4 bytes=64 credit_batch=0 ", at0});
    e.cmd_({"queue_open qid=5 fanin=127 slots=4 bytes=64 ", at0});
    e.cmd_("queue_open qid=5 fanin=2 slots=4 bytes=64 line_base=0 ret_base=0 ctx_base=4095");
    e.cmd_({"queue_open qid=5 fanin=2 slots=4 bytes=64 type=S16_SAT ",
            "line_base=0 ctx_base=0 ret_base=0 guard_base=1021"});
    e.cmd_({"queue_open qid=5 fanin=2 slots=4 bytes=64 up=fc00:a:9:5::/64 up_plen=65 ", at0});
    if (nq < 256) e.cmd_($sformatf("stat_read qid=%0d id=ContribOk", nq));
    e.cmd_("stat_read qid=1 id=FramesIn");
    e.cmd_("stat_read qid=1 id=ErrUnmatched");
    e.cmd_("stat_read qid=1 id=ReplFrames");
    e.cmd_("stat_read global=1 id=18");
    e.cmd_("sid_add fc00:8000::/16 behav=LOCATOR arg=none");
    e.cmd_("sid_add fc00:a:5:6::/65 behav=LOCATOR arg=none");
    e.cmd_("sid_del fc00:a:5:6::/65");
    e.cmd_("sid_add fc00:a:5:7::/64 behav=CREDIT arg=qid:8,pid:6");
    e.sync();

    // taken
    e.cmd_("stat_read global=1 qid=255 id=FramesIn");
    e.cmd_("stat_read global=1 id=AggDropped");
    e.cmd_("stat_read qid=1 id=AggDropped");
    e.cmd_("sid_add fc00::/16 behav=LOCATOR arg=none");
    e.cmd_("sid_del fc00::/16");
    text = "group_set gid=9 base=1920";
    for (int i = 0; i < 64; i++) text = {text, $sformatf(" child=fc00:d:9:%0x::", i)};
    e.cmd_(text);
    e.cmd_("commit");
    e.sync();

    // queues at the ends of every range
    a = qcfg(nq - 1, mf, 2, 64, OpSum, TypeS32, 1, DestUp, 1, 16'hffff);
    a.line_base = pl - 8;
    a.ctx_base = NumCtx - mf;
    a.ret_base = NumChildren - mf;
    a.guard_base = GuardLines - 2;
    a.up_credits = 2;
    e.open_queue_(a, 10);
    b = qcfg(nq - 2, 1, 4, 64, OpSum, TypeU16, 1, DestSink, 2, 0);
    b.line_base = pl - 24;
    e.open_queue_(b, 10);
    w = qcfg(0, 2, 2, 2048, OpXor, TypeU32, 0, DestSink, 1, 7);
    w.line_base = 0;
    e.open_queue_(w, 6);
    // a busy queue keeps its descriptor
    e.cmd_($sformatf("queue_open qid=%0d fanin=1 slots=2 bytes=128 %s", nq - 1, at0));
    e.sync();
    e.run_traffic(100000);
    e.drain();

    // the queue whose opens were refused is still closed
    x.qid = 5;
    x.pid = 0;
    x.sid = e.reduce_sid;
    x.next_sid = 128'hfc00_000c_0000_0005_0000_0000_0000_0000;
    x.sa = 128'h2001_0db8_0000_0040_0000_0005_0000_0000;
    for (int i = 0; i < 3; i++) e.send(craft(e, x, i, 1, 64));
    e.queues_used.push_back(5);
    e.finish();
  endtask

  // The up prefix length is checked whatever the destination, and a refused open leaves the queue closed
  static task automatic open_up_plen(tb_env e);
    tb_producer x = new;
    e.setup_engine();
    e.cmd_("queue_open qid=6 fanin=2 slots=4 bytes=64 dest=sink up_plen=65");
    e.cmd_("queue_open qid=7 fanin=2 slots=4 bytes=64 local_gid=1 up_plen=127");
    e.cmd_("queue_open qid=8 fanin=2 slots=4 bytes=64 up=fc00:a:9:8::/64 dest=sink up_plen=65");
    e.sync();
    x.pid = 0;
    x.sid = e.reduce_sid;
    x.next_sid = 128'hfc00_000c_0000_0006_0000_0000_0000_0000;
    x.sa = 128'h2001_0db8_0000_0040_0000_0006_0000_0000;
    for (int q = 6; q <= 8; q++) begin
      x.qid = q;
      e.send(craft(e, x, 0, 1, 64));
      e.queues_used.push_back(q);
    end
    e.finish();
  endtask

  // A commit held by transit frames on a stopped output: STATUS.COMMIT_BUSY, no result for it or for
  // the commands behind it, no RESULT interrupt, then the results in command order with the new version
  static task automatic commit_hold(tb_env e);
    bit [127:0] pfx = 128'hfc00_000a_0002_0040_0000_0000_0000_0000;
    bit [31:0] data;
    e.setup_engine();
    for (int round = 0; round < 3; round++) begin
      int version = e.model.version;
      tb_cmd commit;
      tb_cmd behind[$];
      tb_cmd c;
      int frames = e.rng.range(2, 5);
      e.egr.ready_pct = 0;
      for (int i = 0; i < frames; i++)
        e.send(transit_frame(e, pfx + (128'(round) << 64), round, 16 * round + i));
      wait_sent(e);
      e.wr(RegIrqStatus, 32'h1f);
      raw_cmd(e, "commit", commit);
      raw_cmd(e, "stat_read global=1 id=FramesIn", c);
      behind.push_back(c);
      raw_cmd(e, $sformatf("sid_add fc00:a:2:5%0d::/64 behav=LOCATOR arg=none", round), c);
      behind.push_back(c);
      raw_cmd(e, "commit", c);
      behind.push_back(c);
      e.tick(100);
      for (int k = 0; k < 6; k++) begin
        e.expect_reg(RegStatus, 32'h2, 32'h2);
        e.expect_reg(RegResCount, 0);
        e.expect_reg(RegIrqStatus, 32'h0, 32'h1);
        // STATUS has just shown COMMIT_BUSY, so the new version is live
        e.rd(RegVersion, data);
        if (data != version + 1)
          e.error($sformatf("VERSION reads %0d while the commit from %0d drains", data, version));
        e.tick(e.rng.range(200, 600));
      end
      e.egr.ready_pct = 100;
      pop_result(e, commit);
      e.expect_reg(RegResData0, version + 1);
      foreach (behind[i]) pop_result(e, behind[i]);
      e.expect_reg(RegResData0, version + 2);
      e.expect_reg(RegVersion, version + 2);
      e.expect_reg(RegStatus, 32'h0, 32'h6);
    end
    e.egr.ready_pct = 70;
    e.finish();
  endtask

  // COMPLETIONS AND EVENTS CLOSE TOGETHER
  // Contribution that states the queue's payload but carries only extra bytes of it, so at fan-in 1 it
  // passes its decision, completes its slot and fails the length check at tlast. With no extra bytes
  // the frame ends at its header (94 bytes, two beats).
  static function bytes_t short_contrib(tb_env e, tb_producer p, int extra = 0);
    return craft(e, p, p.seq, p.epoch, extra, p.cfg.bytes - extra);
  endfunction

  // Every complete slot of a sink queue is eligible at once, so after the output has drained no
  // aggregate of these queues may still be due.
  static function void expect_sent(tb_env e, int qids[$], int round);
    foreach (qids[i]) begin
      tb_queue q = e.model.queues[qids[i]];
      foreach (q.agg_q[k])
      if (!q.agg_q[k].optional) begin
        e.error($sformatf(
                "round %0d: q%0d: aggregate of slot %0d (from frame %0d) not sent after the output drained",
                round,
                qids[i],
                q.agg_q[k].slot,
                q.agg_q[k].src_index
                ));
        break;
      end
    end
  endfunction

  // Back to back with m_axis_tready low: a 256-byte pass-through frame, three good contributions that
  // complete slots of queue 1, a one-beat pass-through frame, then truncated completing contributions of
  // queues 2 and 3 two cycles apart. The output is released while the engine works through them, 30
  // cycles after the frames are handed to the driver in the first round and 16 to 46 cycles in the
  // others. Every aggregate of queue 1 must leave, and queues 2 and 3 latch without an aggregate and are
  // replayed for the next round.
  static task automatic trunc_hold(tb_env e);
    int rounds = 12;
    int epoch = 1;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    e.open_queue_(qcfg(1, 1, 8, 64), 0);
    e.open_queue_(qcfg(2, 1, 4, 64), 0);
    e.open_queue_(qcfg(3, 1, 4, 64), 0);
    for (int round = 0; round < rounds; round++) begin
      tb_producer p = e.producer(1, 0);
      e.egr.ready_pct = 0;
      e.send(plain_frame(e.rng, 256, 16'h0800, 2 * round));
      for (int k = 0; k < 3; k++) e.send(p.make(e.rng));
      e.send(plain_frame(e.rng, 60, 16'h0800, 2 * round + 1));
      e.send(short_contrib(e, e.producer(2, 0)));
      e.send(short_contrib(e, e.producer(3, 0)));
      e.tick((round == 0) ? 30 : 16 + 3 * (round - 1));
      e.egr.ready_pct = 100;
      wait_sent(e);
      e.drain(300);
      expect_sent(e, '{1}, round);
      epoch++;
      e.replay(2, epoch);
      e.replay(3, epoch);
    end
    e.finish();
  endtask

  // Rounds of back-to-back frames: good contributions of four queues, truncated two-beat contributions
  // that complete (or, now and then, open) a slot of other queues at fan-in 1 and 2, and pass-through
  // frames. The frames are grouped in units, the good ones of a queue or the truncated ones of one to
  // three queues, sent in random order. In about half of the rounds the output is stopped when the burst
  // is handed to the driver and released 10 to 60 cycles later, the burst begins the way trunc_hold's
  // does, and the units are sent whole. In the others the output runs a stall pattern, and the units are
  // sent whole or interleaved frame by frame. The latched queues are replayed between rounds.
  static task automatic trunc_mix(tb_env e);
    string patterns[5] = '{"random", "bubble", "alternate", "boundary", "beat1"};
    int rounds = 6;
    int good[$];
    int victims[$];
    int epoch = 1;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    for (int q = 1; q <= 4; q++) begin
      e.open_queue_(qcfg(q, (q % 2) ? 1 : 2, 8, (q == 4) ? 128 : 64, OpSum, TypeU32), 0);
      good.push_back(q);
    end
    for (int q = 5; q <= 12; q++) begin
      e.open_queue_(qcfg(q, (q < 9) ? 1 : 2, 2, 64), 0);
      victims.push_back(q);
    end
    for (int round = 0; round < rounds; round++) begin
      bytes_t units[$][$];
      int kind[$];  // 0 good at fan-in 1, 1 other good, 2 truncated, 3 pass-through
      bytes_t cut[$][$];
      int hit[$];
      bit hold = e.rng.chance(50);
      bit whole = hold || e.rng.chance(50);
      int mark = 16 * round;

      // frames in units whose own order is kept: a slot's good arrivals before its completing one
      foreach (good[i]) begin
        bytes_t unit[$];
        int fanin = e.model.queues[good[i]].cfg.fanin;
        int n = e.rng.range(0, 3);
        for (int k = 0; k < n; k++)
          for (int pid = 0; pid < fanin; pid++) begin
            tb_producer p = e.producer(good[i], pid);
            if (p.used < p.credits) unit.push_back(p.make(e.rng));
          end
        if (unit.size() > 0) begin
          units.push_back(unit);
          kind.push_back((fanin == 1) ? 0 : 1);
        end
      end
      foreach (victims[i]) begin
        bytes_t unit[$];
        tb_producer p0 = e.producer(victims[i], 0);
        int extra = e.rng.chance(70) ? 0 : e.rng.range(1, 33);
        if (e.rng.chance(25)) continue;
        if (e.model.queues[victims[i]].cfg.fanin == 1) unit.push_back(short_contrib(e, p0, extra));
        else begin
          tb_producer p1 = e.producer(victims[i], 1);
          bit first = e.rng.range(0, 1);
          tb_producer ahead = first ? p1 : p0;
          tb_producer last = first ? p0 : p1;
          if (e.rng.chance(80)) unit.push_back(ahead.make(e.rng));
          unit.push_back(short_contrib(e, last, extra));
        end
        cut.push_back(unit);
        hit.push_back(victims[i]);
      end
      // truncated contributions of one to three queues in a row
      while (cut.size() > 0) begin
        bytes_t unit[$];
        for (int k = e.rng.range(1, 3); k > 0 && cut.size() > 0; k--) begin
          foreach (cut[0][j]) unit.push_back(cut[0][j]);
          cut.delete(0);
        end
        units.push_back(unit);
        kind.push_back(2);
      end
      for (int k = e.rng.range(1, 3); k > 0; k--) begin
        bytes_t unit[$];
        unit.push_back(plain_frame(e.rng, e.rng.range(20, 300), 16'h0800, mark++));
        units.push_back(unit);
        kind.push_back(3);
      end

      // one burst, the units in random order, each whole or interleaved frame by frame
      if (hold) begin
        // A pass-through frame at the head of the stopped output holds the first aggregate back, and
        // good completions of a fan-in 1 queue, maybe a one-beat frame, and truncated ones follow.
        stall_stop(e, 0);
        e.send(plain_frame(e.rng, e.rng.range(64, 320), 16'h0800, mark++));
        for (int want = 0; want <= 2; want += 2) begin
          foreach (kind[u])
          if (kind[u] == want) begin
            foreach (units[u][j]) e.send(units[u][j]);
            units.delete(u);
            kind.delete(u);
            break;
          end
          if (want == 0 && e.rng.chance(50)) e.send(plain_frame(e.rng, 60, 16'h0800, mark++));
        end
      end else stall_pattern(e, patterns[e.rng.range(0, 4)]);
      while (units.size() > 0) begin
        int u = e.rng.range(0, units.size() - 1);
        e.send(units[u].pop_front());
        while (whole && units[u].size() > 0) e.send(units[u].pop_front());
        if (units[u].size() == 0) begin
          units.delete(u);
          kind.delete(u);
        end
      end
      if (hold) begin
        e.tick(e.rng.range(10, 60));
        stall_pattern(e, "none");
      end
      wait_sent(e);
      e.drain(300);
      stall_pattern(e, "none");
      e.drain(100);
      expect_sent(e, good, round);
      epoch++;
      foreach (hit[i]) e.replay(hit[i], epoch);
    end
    e.finish();
  endtask

  // A queue_replay or queue_close of queue 1 while its aggregate (three beats) is on m_axis and the
  // output has stopped after beat 0. No result may be posted while the aggregate has beats left, and the
  // aggregate must finish once the output is released. In some rounds a second slot is staged behind it.
  static task automatic drain_on_output(tb_env e);
    tb_qcfg a = qcfg(1, 1, 4, 64);
    int epoch = 1;
    int rounds = 4;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    e.open_queue_(a, 0);
    e.record_kinds = 1;
    for (int round = 0; round < rounds; round++) begin
      tb_producer p = e.producer(1, 0);
      bit close = round % 2;
      string text;
      int base;
      tb_cmd c;
      bit got = 0;
      longint unsigned stop;
      longint unsigned left_cycle = 0;
      e.stall_da = p.next_sid;
      e.stall_da_on = 1;
      e.send(p.make(e.rng));
      if (round >= 2) e.send(p.make(e.rng));
      wait_stall(e, "the aggregate");
      base = e.egr.frames;
      e.tick(e.rng.range(2, 20));
      epoch++;
      text = close ? "queue_close qid=1" : $sformatf("queue_replay qid=1 epoch=%0d", epoch);
      e.cmd(text, c);

      // no result while the aggregate waits on the stopped output
      stop = e.cycle + e.rng.range(800, 1500);
      while (e.cycle < stop && !got) begin
        e.poll_result(got);
        if (got)
          e.error($sformatf(
                  "round %0d: '%s' result read at cycle %0d while the aggregate of q1 has beats left on m_axis",
                  round,
                  text,
                  e.cycle
                  ));
        e.tick(e.rng.range(4, 40));
      end
      if (!e.egr.in_frame || e.egr.frames != base)
        e.error("TB: the aggregate left m_axis while tready was low");

      // output released: the result only after the aggregate's tlast handshake
      e.egr.ready_pct = 100;
      stop = e.cycle + 20000;
      while (!got && e.cycle < stop) begin
        longint unsigned asked = e.cycle;
        if (left_cycle == 0 && e.egr.frames > base) left_cycle = e.egr.last_beat_cycle;
        e.poll_result(got);
        if (got && (left_cycle == 0 || asked <= left_cycle))
          e.error($sformatf(
                  "round %0d: '%s' result read by a request at cycle %0d, the aggregate's last beat left at cycle %0d",
                  round,
                  text,
                  asked,
                  left_cycle
                  ));
      end
      if (!got) e.finish_fail($sformatf("round %0d: no result for '%s'", round, text));
      e.drain(300);
      if (e.egr.frames <= base || e.out_kind[base] != "aggregate")
        e.error($sformatf("round %0d: the aggregate that had started on m_axis did not finish", round));
      if (close) begin
        a.epoch = epoch;
        e.open_queue_(a, 0);
      end else foreach (e.producers[i]) if (e.producers[i].qid == 1) e.producers[i].restart(epoch);
    end
    set_limit(e, 1, 6);
    e.traffic_on = 1;
    e.finish();
  endtask

  // Truncated contributions, one per queue and back to back, on every queue but 0 at fan-in 2: each
  // gives ContribOk and ErrLength of its queue two cycles after the one before. Per-queue stat_read
  // commands are written during the burst; each read lies between the counts before and after the
  // burst, and every count matches the model at the end. The queues are replayed between rounds.
  static task automatic cnt_burst(tb_env e);
    int nq = e.model.num_queues;
    int rounds = 2;
    int reads = 40;
    int epoch = 1;
    int ids[4] = '{CntContribOk, CntErrLength, CntErrInactive, CntAggSent};
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("reads=%d", reads));
    e.setup_engine();
    for (int q = 1; q < nq; q++) e.open_queue_(qcfg(q, 2, 2, 64), 0);
    for (int round = 0; round < rounds; round++) begin
      tb_cmd rd[$];
      longint lo[$];
      int lead = e.rng.range(0, 6);
      for (int k = 0; k < reads; k++) begin
        tb_cmd c = new;
        int q = e.rng.range(1, nq - 1);
        c.parse($sformatf("stat_read qid=%0d id=%0d", q, ids[e.rng.range(0, 3)]));
        rd.push_back(c);
        lo.push_back(e.model.qcnt_lo[q][c.stat_id]);
      end
      for (int k = 0; k < lead; k++) e.cmd_obj(rd[k]);
      for (int q = 1; q < nq; q++) e.send(short_contrib(e, e.producer(q, e.rng.range(0, 1))));
      for (int k = lead; k < reads; k++) e.cmd_obj(rd[k]);
      wait_sent(e);
      e.sync();
      foreach (rd[k]) begin
        int q = rd[k].cfg.qid;
        longint hi = e.model.qcnt_hi[q][rd[k].stat_id];
        if (rd[k].got_status == StatusOk && (longint'(rd[k].got_data) < lo[k] || longint'(rd[k].got_data) > hi))
          e.error($sformatf(
                  "round %0d: %s of q%0d read %0d during the burst, expected %0d..%0d",
                  round,
                  cnt_name(rd[k].stat_id),
                  q,
                  rd[k].got_data,
                  lo[k],
                  hi
                  ));
      end
      e.drain(200);
      epoch++;
      for (int q = 1; q < nq; q++) e.replay(q, epoch);
    end
    e.finish();
  endtask

  // REGISTER RULES
  static function bit [31:0] cmd_word(int opcode, int length, int tag);
    return {4'(opcode), 12'(length), 16'(tag)};
  endfunction

  static function bit [31:0] res_word(int opcode, int status, int tag);
    return {1'b1, 3'b000, 4'(opcode), 8'(status), 16'(tag)};
  endfunction

  // pops the oldest result, which must read exactly as given, and its data
  static task automatic expect_result(tb_env e, int opcode, int status, int tag, longint unsigned data,
                                      input bit [11:0] addr = RegResHdr, input int timeout = 5000);
    bit [31:0] hdr;
    bit [31:0] d0;
    bit [31:0] d1;
    longint unsigned start = e.cycle;
    forever begin
      e.rd(addr, hdr);
      if (hdr[31] || e.cycle - start > timeout) break;
      if (hdr != 0) e.error($sformatf("RES_HDR reads 0x%08x with valid 0", hdr));
      e.tick(2);
    end
    if (hdr != res_word(opcode, status, tag)) begin
      e.error($sformatf("result reads 0x%08x at 0x%03x, expected 0x%08x", hdr, addr,
                        res_word(opcode, status, tag)));
      return;
    end
    e.rd(RegResData0, d0);
    e.rd(RegResData1, d1);
    if ({d1, d0} != 64'(data))
      e.error($sformatf("result 0x%08x carries data 0x%016x, expected 0x%016x", hdr, {d1, d0}, data));
  endtask

  // command through the model, written at any address of CMD_FIFO's word; the result is checked whole
  static task automatic model_cmd(tb_env e, string text, bit [11:0] addr, output tb_cmd c);
    bit [1:0] resp;
    c = new;
    c.parse(text);
    e.fill_defaults(c);
    c.tag = e.cmd_tag;
    e.cmd_tag = (e.cmd_tag + 1) & 16'hffff;
    e.model.issue_cmd(c);
    c.encode();
    foreach (c.words[i]) begin
      e.axil_write(addr, c.words[i], resp);
      if (resp != 2'b00) e.error($sformatf("CMD_FIFO write of '%s' returned %0d", text, resp));
    end
  endtask

  static task automatic model_result(tb_env e, tb_cmd c, longint unsigned data,
                                     bit [11:0] addr = RegResHdr);
    int errors = e.model.errors;
    expect_result(e, (c.opcode_override >= 0) ? c.opcode_override : c.opcode, c.exp_status, c.tag, data,
                  addr);
    if (e.model.errors == errors) begin
      c.got_status = c.exp_status;
      e.model.cmd_done(c);
    end
  endtask

  // Undefined bits, address bits 1:0, reads of CMD_FIFO, RESULT as an event, command framing by the
  // length field, result data of every kind of result, and zero strobes on a full command FIFO
  static task automatic reg_rules(tb_env e);
    bit [11:0] part_regs[4] = '{RegEthDstLo, RegEthSrcLo, RegHopLimit, RegIrqEnable};
    bit [31:0] part_mask[4] = '{32'hffff, 32'hffff, 32'hff, 32'h1f};
    bit [31:0] param;
    bit [31:0] data;
    bit [1:0] resp;
    tb_cmd c;
    tb_cmd stat;
    tb_cmd more[$];
    int tag;
    int written;
    e.wait_init();
    param = e.model.num_queues | ($clog2(e.model.pool_lines) << 9) | (e.model.max_fanin << 13);

    // whole words: undefined bits read 0 and ignore writes
    e.expect_reg(RegId, IdRelease);
    e.expect_reg(RegParam, param);
    e.expect_reg(RegStatus, 0);
    e.expect_reg(RegIrqStatus, 32'h10);
    e.expect_reg(RegResHdr, 0);
    e.expect_reg(RegCmdSpace, CmdFifoWords);
    e.expect_reg(RegResCount, 0);
    e.expect_reg(RegVersion, 0);
    foreach (part_regs[i]) begin
      e.wr(part_regs[i], '1);
      e.expect_reg(part_regs[i], part_mask[i]);
    end
    e.wr(RegIrqEnable, 0);
    e.wr(RegHopLimit, 64);
    e.wr(RegIrqStatus, 32'hffff_ffe0);
    e.expect_reg(RegIrqStatus, 32'h10);

    // address bits 1:0 are ignored, also by the registers with side effects
    for (int off = 1; off < 4; off++) begin
      e.wr(RegScratch + 12'(off), 32'h600d_0000 + off);
      e.expect_reg(RegScratch, 32'h600d_0000 + off);
      e.expect_reg(RegScratch + 12'(4 - off), 32'h600d_0000 + off);
      e.expect_reg(RegId + 12'(off), IdRelease);
      e.expect_reg(RegParam + 12'(off), param);
      e.wr(RegHopLimit + 12'(off), 8'h30 + off);
      e.expect_reg(RegHopLimit + 12'(4 - off), 8'h30 + off);
    end
    e.wr(RegHopLimit, 64);
    for (int off = 1; off < 4; off++) begin
      model_cmd(e, "commit", RegCmdFifo + 12'(off), c);
      more.push_back(c);
    end
    wait_results(e, 3);
    e.expect_reg(RegResCount + 12'(3), 3);
    e.expect_reg(RegCmdSpace + 12'(1), CmdFifoWords);
    e.expect_reg(RegIrqStatus + 12'(2), 32'h11);
    e.wr(RegIrqStatus + 12'(3), 32'h1);
    e.expect_reg(RegIrqStatus, 32'h10);
    foreach (more[i]) begin
      model_result(e, more[i], i + 1, RegResHdr + 12'(3 - i));
      e.expect_reg(RegResData0 + 12'(i + 1), i + 1);
      e.expect_reg(RegResCount + 12'(i + 1), 2 - i);
    end
    e.expect_reg(RegVersion + 12'(2), 3);
    more.delete();

    // a read of CMD_FIFO returns 0 at every address of its word
    for (int off = 0; off < 4; off++) begin
      e.axil_read(RegCmdFifo + 12'(off), data, resp);
      if (data != 0 || resp != 2'b00)
        e.error($sformatf("read of CMD_FIFO at 0x%03x gives 0x%08x resp %0d", RegCmdFifo + off, data,
                          resp));
    end
    e.expect_reg(RegCmdSpace, CmdFifoWords);
    e.expect_reg(RegResCount, 0);

    // RESULT marks each posted result, not the level of RESULT_VALID
    model_cmd(e, "stat_read global=1 id=FramesIn", RegCmdFifo, c);
    more.push_back(c);
    model_cmd(e, "stat_read global=1 id=ReplFrames", RegCmdFifo, c);
    more.push_back(c);
    wait_results(e, 2);
    e.expect_reg(RegIrqStatus, 32'h11);
    e.wr(RegIrqStatus, 32'h1);
    e.expect_reg(RegStatus, 32'h4);
    e.expect_reg(RegIrqStatus, 32'h10);
    e.tick(200);
    e.expect_reg(RegIrqStatus, 32'h10);
    model_result(e, more[0], 0);
    e.expect_reg(RegStatus, 32'h4);
    e.expect_reg(RegIrqStatus, 32'h10);
    model_result(e, more[1], 0);
    e.tick(50);
    e.expect_reg(RegIrqStatus, 32'h10);
    more.delete();

    // counts in data bits 47:0, the rest 0; frames first so that the count is not 0
    e.w_reduce = 0;
    e.w_pass = 1;
    e.traffic_on = 1;
    e.tick(1500);
    e.traffic_on = 0;
    e.drain(500);
    model_cmd(e, "stat_read global=1 id=FramesIn", RegCmdFifo, stat);
    model_result(e, stat, e.model.cnt_lo[CntFramesIn]);
    if (e.model.cnt_lo[CntFramesIn] == 0) e.error("TB: no frames were sent");
    model_cmd(e, "stat_read global=1 qid=3 id=PassThrough", RegCmdFifo, c);
    model_result(e, c, e.model.cnt_lo[CntPassThrough]);

    // result data is 0 for every result but an accepted commit or stat_read, read after one that was not
    begin
      string zero_data[$] = '{
          "sid_add fc00:a:7::/64 behav=LOCATOR arg=none",
          "sid_add fc00:a:7::/64 behav=LOCATOR arg=none",
          "sid_del fc00:a:7:1::/64",
          "acl_add prio=4 src=2001:db8::/32 qid=0-3 pid=0-1 permit",
          "acl_add prio=4 src=2001:db8::/32 qid=0-3 pid=0-1 permit",
          "acl_del prio=4",
          "acl_del prio=5",
          "group_set gid=3 base=40 child=fc00:d:3:1::",
          "group_set gid=3 base=2047 child=fc00:d:3:1:: child=fc00:d:3:2::",
          "queue_open qid=2 fanin=2 slots=4 bytes=64 line_base=0 ctx_base=0 ret_base=0",
          "queue_open qid=2 fanin=2 slots=4 bytes=64 line_base=0 ctx_base=0 ret_base=0",
          "queue_replay qid=2 epoch=1",
          "queue_close qid=2",
          "queue_close qid=2",
          "queue_replay qid=2 epoch=3",
          "stat_read global=1 id=18",
          "stat_read qid=1 id=FramesIn",
          "stat_read global=1 id=FramesIn len=3",
          "commit len=2",
          "commit opcode=11",
          "commit opcode=12 len=4",
          "commit opcode=13",
          "commit opcode=14 len=2",
          "commit opcode=15",
          "commit opcode=0"
      };
      foreach (zero_data[i]) begin
        model_cmd(e, "stat_read global=1 id=FramesIn", RegCmdFifo, stat);
        model_result(e, stat, e.model.cnt_lo[CntFramesIn]);
        model_cmd(e, zero_data[i], RegCmdFifo, c);
        model_result(e, c, 0);
      end
      model_cmd(e, "commit", RegCmdFifo, c);
      model_result(e, c, 4);
    end

    // framing: exactly the words of the length field, whatever the status; a length of 0 is the header
    tag = 16'h5100;
    e.wr(RegIrqStatus, 32'h1f);
    begin
      bit [31:0] words[$] = '{
          cmd_word(OpcCommit, 0, tag),
          cmd_word(OpcStatRead, 0, tag + 1),
          cmd_word(12, 0, tag + 2),
          cmd_word(12, 3, tag + 3),
          cmd_word(OpcCommit, 1, 16'h5f00),
          cmd_word(OpcCommit, 1, 16'h5f01),
          cmd_word(OpcAclDel, 4, tag + 4),
          cmd_word(OpcCommit, 1, 16'h5f02),
          cmd_word(OpcCommit, 1, 16'h5f03),
          cmd_word(OpcCommit, 1, 16'h5f04),
          cmd_word(OpcQueueOpen, 2, tag + 5),
          32'h0000_0002,
          cmd_word(OpcCommit, 1, tag + 6),
          cmd_word(OpcStatRead, 2, tag + 7),
          32'h0001_0000,
          cmd_word(OpcCommit, 1, tag + 8)
      };
      foreach (words[i]) begin
        e.axil_write(RegCmdFifo, words[i], resp);
        if (resp != 2'b00) e.error($sformatf("CMD_FIFO write %0d of the framing run returned %0d", i, resp));
      end
    end
    expect_result(e, OpcCommit, StatusBadLength, tag, 0);
    expect_result(e, OpcStatRead, StatusBadLength, tag + 1, 0);
    expect_result(e, 12, StatusBadOpcode, tag + 2, 0);
    expect_result(e, 12, StatusBadOpcode, tag + 3, 0);
    expect_result(e, OpcAclDel, StatusBadLength, tag + 4, 0);
    expect_result(e, OpcQueueOpen, StatusBadLength, tag + 5, 0);
    // the version follows the commits through the model
    c = new;
    c.parse("commit");
    e.model.issue_cmd(c);
    e.model.cmd_done(c);
    expect_result(e, OpcCommit, StatusOk, tag + 6, 5);
    expect_result(e, OpcStatRead, StatusOk, tag + 7, e.model.cnt_lo[CntFramesIn]);
    c = new;
    c.parse("commit");
    e.model.issue_cmd(c);
    e.model.cmd_done(c);
    expect_result(e, OpcCommit, StatusOk, tag + 8, 6);
    e.tick(100);
    e.expect_reg(RegResHdr, 0);
    e.expect_reg(RegVersion, 6);
    e.expect_reg(RegIrqStatus, 32'h3, 32'h3);
    e.wr(RegIrqStatus, 32'h1f);

    // a full command FIFO: zero strobes are still OKAY and drop nothing, any strobe set gets SLVERR
    for (int i = 0; i < ResFifoEntries; i++) e.wr(RegCmdFifo, cmd_word(13, 1, 16'h6000 + i));
    wait_results(e, ResFifoEntries);
    written = 0;
    for (int i = 0; i < CmdFifoWords + 16; i++) begin
      e.axil_write(RegCmdFifo, cmd_word(13, 1, 16'h6100 + i), resp);
      if (resp != 2'b00) break;
      written++;
    end
    if (resp != 2'b10) e.error($sformatf("CMD_FIFO write to a full FIFO returned %0d", resp));
    e.expect_reg(RegStatus, 32'hc);
    e.wr(RegIrqStatus, 32'h4);
    e.axil_write(RegCmdFifo, cmd_word(13, 1, 16'h6fff), resp, 4'h0);
    if (resp != 2'b00) e.error($sformatf("CMD_FIFO write with zero strobes to a full FIFO returned %0d", resp));
    e.expect_reg(RegIrqStatus, 32'h0, 32'h4);
    e.axil_write(RegCmdFifo, cmd_word(13, 1, 16'h6ffe), resp, 4'h8);
    if (resp != 2'b10) e.error($sformatf("CMD_FIFO write with strobe 1000 to a full FIFO returned %0d", resp));
    e.expect_reg(RegIrqStatus, 32'h4, 32'h4);
    e.axil_write(RegCmdFifo + 12'(2), cmd_word(13, 1, 16'h6ffd), resp);
    if (resp != 2'b10) e.error($sformatf("CMD_FIFO write at 0x00e to a full FIFO returned %0d", resp));
    for (int i = 0; i < ResFifoEntries; i++) expect_result(e, 13, StatusBadOpcode, 16'h6000 + i, 0);
    for (int i = 0; i < written; i++) expect_result(e, 13, StatusBadOpcode, 16'h6100 + i, 0);
    e.tick(100);
    e.expect_reg(RegResHdr, 0);
    e.expect_reg(RegStatus, 0);
    e.wr(RegIrqStatus, 32'h1f);
    e.finish();
  endtask

  // write and read offered together after delay cycles
  static task automatic axil_pair(tb_env e, bit [11:0] waddr, bit [31:0] wdata, bit [11:0] raddr, int delay,
                                  output tb_axil_req w, output tb_axil_req r);
    w = new;
    w.write = 1;
    w.addr = waddr;
    w.data = wdata;
    w.aw_delay = delay;
    w.w_delay = delay;
    r = new;
    r.write = 0;
    r.addr = raddr;
    r.ar_delay = delay;
    e.axil.wq.push_back(w);
    e.axil.rq.push_back(r);
    while (!w.done || !r.done) e.tick();
  endtask

  static task automatic axil_delayed_read(tb_env e, bit [11:0] addr, int delay, output tb_axil_req r);
    r = new;
    r.write = 0;
    r.addr = addr;
    r.ar_delay = delay;
    e.axil.rq.push_back(r);
    while (!r.done) e.tick();
  endtask

  // a write and a read taken in one cycle; a pair the engine takes in different cycles is retried
  static task automatic same_cycle(tb_env e, bit [11:0] waddr, bit [31:0] wdata, bit [11:0] raddr,
                                   output tb_axil_req w, output tb_axil_req r);
    for (int attempt = 0; attempt < 4; attempt++) begin
      axil_pair(e, waddr, wdata, raddr, attempt, w, r);
      if (w.taken() == r.taken()) return;
    end
    e.error($sformatf("write to 0x%03x and read of 0x%03x were never taken in one cycle (cycles %0d, %0d)",
                      waddr, raddr, w.taken(), r.taken()));
  endtask

  // pass-through frame of a fixed size, so that every round drains in the same time
  static function bytes_t held_frame(int mark);
    tb_srv6 s = new;
    s.segs.push_back(128'h2001_0db8_00ee_0000_0000_0000_0000_0001);
    s.segs.push_back({64'hfc00_000a_0002_0040, 32'h0, 32'(mark)});
    s.segments_left = 1;
    s.tag = 16'd1;
    for (int i = 0; i < 100; i++) s.payload.push_back(8'(i));
    return s.build();
  endfunction

  // One round: a commit held by a frame on the stopped output, behind it one long rejected command that
  // fills the FIFO; the output is released and a CMD_FIFO write and a STATUS read are offered together
  // delay cycles later.
  static task automatic cmd_leave_trial(tb_env e, int delay, ref int round, output bit full);
    int length = 600;
    int body = 0;
    int tag = 16'h7400 + round;
    bit [1:0] resp;
    bit [31:0] irq;
    tb_cmd commit;
    tb_axil_req w;
    tb_axil_req r;
    e.egr.ready_pct = 0;
    e.send(held_frame(round));
    wait_sent(e);
    e.tick(60);
    model_cmd(e, "commit", RegCmdFifo, commit);
    e.wr(RegCmdFifo, cmd_word(13, length, tag));
    forever begin
      e.axil_write(RegCmdFifo, 0, resp);
      if (resp != 2'b00) break;
      body++;
    end
    e.expect_reg(RegStatus, 32'ha, 32'ha);
    e.wr(RegIrqStatus, 32'h4);
    e.egr.ready_pct = 100;
    axil_pair(e, RegCmdFifo, 0, RegStatus, delay, w, r);
    e.rd(RegIrqStatus, irq);
    full = r.rdata[3];
    $display("CMD_SWEEP delay %0d: write at +%0d CMD_FULL %0b resp %0d CMD_OVERFLOW %0b", delay,
             w.taken() - w.start_cycle, r.rdata[3], w.resp, irq[2]);
    if (w.taken() != r.taken())
      e.error($sformatf("CMD sweep %0d: write and read taken in different cycles", delay));
    if (r.rdata[3] && w.resp != 2'b10)
      e.error($sformatf(
              "CMD sweep %0d: STATUS read with the write shows CMD_FULL, but the write returned %0d",
              delay,
              w.resp
              ));
    else if (!r.rdata[3] && w.resp != 2'b00)
      e.error($sformatf("CMD sweep %0d: STATUS read with the write shows room, but the write returned %0d",
                        delay, w.resp));
    if (irq[2] != (w.resp == 2'b10))
      e.error($sformatf("CMD sweep %0d: CMD_OVERFLOW is %0b after a write that returned %0d", delay, irq[2],
                        w.resp));
    if (w.resp == 2'b00) body++;
    while (body < length - 1) begin
      e.axil_write(RegCmdFifo, 0, resp);
      if (resp == 2'b00) body++;
      else e.tick(8);
    end
    model_result(e, commit, commit.exp_data);
    expect_result(e, 13, StatusBadOpcode, tag, 0);
    e.wr(RegIrqStatus, 32'h1f);
    round++;
  endtask

  // Requests that meet on the register port: a read and a write of one register, an event against its
  // clear, a RES_HDR read against a result being posted, a CMD_FIFO write against a word leaving the
  // full FIFO. The last three sweep the request across the event one cycle at a time.
  static task automatic reg_same_cycle(tb_env e);
    bit [11:0] rw_regs[5] = '{RegScratch, RegSrcAddr0, RegEthSrcHi, RegHopLimit, RegIrqEnable};
    bit [31:0] rw_mask[5] = '{'1, '1, '1, 32'hff, 32'h1f};
    tb_axil_req w;
    tb_axil_req r;
    bit [31:0] data;
    bit [1:0] resp;
    int seen[string];
    int tag;
    e.wait_init();

    // read and write of one register in one cycle: the read sees the old value
    foreach (rw_regs[i]) begin
      bit [31:0] old_value = 32'h1357_0000 + i;
      bit [31:0] new_value = 32'h0eca_0000 ^ (32'h0101_0101 * (i + 1));
      e.wr(rw_regs[i], old_value);
      same_cycle(e, rw_regs[i], new_value, rw_regs[i] + 12'(i % 4), w, r);
      if (r.rdata != (old_value & rw_mask[i]))
        e.error($sformatf("read of 0x%03x taken with a write gives 0x%08x, expected 0x%08x", rw_regs[i],
                          r.rdata, old_value & rw_mask[i]));
      e.expect_reg(rw_regs[i], new_value & rw_mask[i]);
    end
    e.wr(RegIrqEnable, 0);
    e.wr(RegHopLimit, 64);

    // IRQ_STATUS read with its clear: the value before the clear
    e.wr(RegCmdFifo, cmd_word(14, 1, 16'h7000));
    expect_result(e, 14, StatusBadOpcode, 16'h7000, 0);
    e.expect_reg(RegIrqStatus, 32'h13);
    same_cycle(e, RegIrqStatus, 32'h1f, RegIrqStatus, w, r);
    if (r.rdata != 32'h13) e.error($sformatf("IRQ_STATUS read with its clear gives 0x%08x, expected 0x13", r.rdata));
    e.expect_reg(RegIrqStatus, 0);

    // CMD_FIFO read with a push: 0, and the word is pushed once
    same_cycle(e, RegCmdFifo, cmd_word(14, 1, 16'h7001), RegCmdFifo, w, r);
    if (r.rdata != 0 || w.resp != 2'b00)
      e.error($sformatf("CMD_FIFO read with a push gives 0x%08x, push resp %0d", r.rdata, w.resp));
    expect_result(e, 14, StatusBadOpcode, 16'h7001, 0);

    // RES_HDR read with a write to it: pops once
    e.wr(RegCmdFifo, cmd_word(14, 1, 16'h7002));
    e.wr(RegCmdFifo, cmd_word(14, 1, 16'h7003));
    wait_results(e, 2);
    same_cycle(e, RegResHdr, '1, RegResHdr, w, r);
    if (r.rdata != res_word(14, StatusBadOpcode, 16'h7002))
      e.error($sformatf("RES_HDR read with a write to it gives 0x%08x", r.rdata));
    e.expect_reg(RegResCount, 1);
    expect_result(e, 14, StatusBadOpcode, 16'h7003, 0);
    e.expect_reg(RegResHdr, 0);
    e.wr(RegIrqStatus, 32'h1f);

    // RESULT and REJECT against their clear: the IRQ_STATUS read taken with the clear shows the bits
    // before it; an event in the clear's cycle keeps its bit
    tag = 16'h7100;
    for (int d = 0; d < 8; d++) begin
      bit [31:0] after;
      string key;
      e.wr(RegCmdFifo, cmd_word(14, 1, tag + d));
      axil_pair(e, RegIrqStatus, 32'h3, RegIrqStatus, d, w, r);
      e.tick(60);
      e.rd(RegIrqStatus, after);
      key = $sformatf("%0d->%0d", r.rdata[1:0], after[1:0]);
      $display("IRQ_SWEEP delay %0d: clear at +%0d read %0b after %0b", d, w.taken() - r.start_cycle,
               r.rdata[1:0], after[1:0]);
      if (w.taken() != r.taken()) e.error($sformatf("IRQ sweep %0d: clear and read in different cycles", d));
      if (r.rdata[0] != r.rdata[1] || after[0] != after[1])
        e.error($sformatf("IRQ sweep %0d: RESULT and REJECT differ for a rejected command (read %0b, then %0b)",
                          d, r.rdata[1:0], after[1:0]));
      else if (r.rdata[1:0] == 2'b00 && after[1:0] == 2'b00)
        e.error($sformatf("IRQ sweep %0d: the result was posted in the cycle of the clear and its bits were lost",
                          d));
      else if (r.rdata[1:0] == 2'b11 && after[1:0] == 2'b11)
        e.error($sformatf("IRQ sweep %0d: a write of 1 left RESULT and REJECT set", d));
      seen[key] = seen.exists(key) ? seen[key] + 1 : 1;
      expect_result(e, 14, StatusBadOpcode, tag + d, 0);
      e.wr(RegIrqStatus, 32'h1f);
    end
    if (!seen.exists("0->3") || !seen.exists("3->0"))
      e.error("IRQ sweep: the clear never came both before and after the result");

    // RES_HDR read as the result is posted: before the post it reads 0 and the result waits
    seen.delete();
    tag = 16'h7200;
    for (int d = 0; d < 8; d++) begin
      bit [31:0] second;
      bit [31:0] want = res_word(14, StatusBadOpcode, tag + d);
      e.wr(RegCmdFifo, cmd_word(14, 1, tag + d));
      axil_delayed_read(e, RegResHdr, d, r);
      e.tick(60);
      e.rd(RegResHdr, second);
      $display("RES_SWEEP delay %0d: first 0x%08x second 0x%08x", d, r.rdata, second);
      if (r.rdata == want && second == 0) seen["popped"] = 1;
      else if (r.rdata == 0 && second == want) seen["waited"] = 1;
      else
        e.error($sformatf("RES_HDR sweep %0d: reads 0x%08x then 0x%08x, expected 0x%08x exactly once", d,
                          r.rdata, second, want));
      e.expect_reg(RegResCount, 0);
    end
    if (!seen.exists("popped") || !seen.exists("waited"))
      e.error("RES_HDR sweep: the read never came both before and after the result");
    e.wr(RegIrqStatus, 32'h1f);

    // CMD_FIFO write as a word leaves the full FIFO: STATUS read in that cycle shows CMD_FULL, and the
    // write gets SLVERR exactly when the FIFO is full. The first word leaves when a held commit ends, some
    // time after the output is released, so the write's delay is bisected down to the last cycle in
    // which the FIFO is full and the first in which it has room.
    begin
      bit full;
      int full_at = 0;
      int room_at = 2048;
      int round = 0;
      cmd_leave_trial(e, full_at, round, full);
      if (!full) e.error("CMD sweep: the FIFO already had room when the write came with the release");
      forever begin
        cmd_leave_trial(e, room_at, round, full);
        if (!full || room_at >= 8192) break;
        full_at = room_at;
        room_at *= 2;
      end
      if (full) e.error("CMD sweep: the FIFO stayed full for 8192 cycles after the release");
      while (room_at - full_at > 1) begin
        int mid = (full_at + room_at) / 2;
        cmd_leave_trial(e, mid, round, full);
        if (full) full_at = mid;
        else room_at = mid;
      end
      $display("CMD_BOUNDARY full at +%0d, room at +%0d after %0d rounds", full_at, room_at, round);
    end
    e.finish();
  endtask

  // One round of an interrupt event against its clear: the clear and an IRQ_STATUS read are taken in one
  // cycle, and IRQ_STATUS is read again once the event is surely over. Returns the bit as first read.
  static task automatic irq_meet_check(tb_env e, string what, int bit_index, int delay, tb_axil_req w,
                                       tb_axil_req r, bit [31:0] after, ref int seen[string]);
    bit first = r.rdata[bit_index];
    bit last = after[bit_index];
    $display("IRQ_MEET %s delay %0d: read %0b after %0b", what, delay, first, last);
    if (w.taken() != r.taken())
      e.error($sformatf("%s sweep %0d: clear and read taken in different cycles", what, delay));
    else if (!first && !last)
      e.error($sformatf("%s sweep %0d: the event came in the cycle of its clear and the bit was lost", what,
                        delay));
    else if (first && last) e.error($sformatf("%s sweep %0d: a write of 1 left the bit set", what, delay));
    seen[$sformatf("%s %0b", what, first)] = 1;
  endtask

  // INIT_DONE and LATCH against a write of 1 to their IRQ_STATUS bit: the write is swept across the end of
  // the initialization walk (bisected, with a reset per round) and across the decision of a contribution
  // that latches its queue (one cycle at a time, around the 18 cycles of the decision).
  static task automatic irq_meet(tb_env e);
    tb_axil_req w;
    tb_axil_req r;
    bit [31:0] after;
    int seen[string];
    int before_at = 0;
    int after_at = 512;
    int epoch = 1;
    tb_producer p;

    // INIT_DONE
    for (int round = 0; round < 40; round++) begin
      int delay;
      if (round == 0) delay = before_at;
      else if (!seen.exists("INIT_DONE 1")) delay = after_at;
      else if (after_at - before_at > 1) delay = (before_at + after_at) / 2;
      else break;
      @(negedge e.vif.clk);
      e.vif.rst_n = 1'b0;
      e.tick(8);
      @(negedge e.vif.clk);
      e.vif.rst_n = 1'b1;
      axil_pair(e, RegIrqStatus, 32'h10, RegIrqStatus, delay, w, r);
      e.wait_init();
      e.tick(8);
      e.rd(RegIrqStatus, after);
      irq_meet_check(e, "INIT_DONE", 4, delay, w, r, after, seen);
      if (round == 0 && r.rdata[4]) e.error("INIT_DONE sweep: the walk had ended by the first cycle");
      if (round > 0) begin
        if (r.rdata[4]) after_at = delay;
        else begin
          before_at = delay;
          if (delay == after_at) after_at *= 2;
        end
      end
      if (after_at > 65536) begin
        e.error("INIT_DONE sweep: the walk never ended in the read");
        break;
      end
    end
    if (!seen.exists("INIT_DONE 0") || !seen.exists("INIT_DONE 1") || after_at - before_at != 1)
      e.error("INIT_DONE sweep: the clear never came both just before and just after the walk's end");
    $display("IRQ_MEET INIT_DONE boundary: before +%0d, after +%0d", before_at, after_at);

    // LATCH: a sequence gap latches the queue at its decision
    e.setup_engine();
    e.open_queue_(qcfg(1, 2, 4, 64), 0);
    e.sync();
    p = e.producer(1, 0);
    for (int delay = 8; delay < 28; delay++) begin
      epoch++;
      e.replay(1, epoch);
      enable_queue(e, 1, 0);
      e.wr(RegIrqStatus, 32'h1f);
      e.send(craft(e, p, 2, epoch, 64));
      axil_pair(e, RegIrqStatus, 32'h8, RegIrqStatus, delay, w, r);
      e.drain(200);
      e.rd(RegIrqStatus, after);
      irq_meet_check(e, "LATCH", 3, delay, w, r, after, seen);
    end
    if (!seen.exists("LATCH 0") || !seen.exists("LATCH 1"))
      e.error("LATCH sweep: the clear never came both before and after the latch");
    e.wr(RegIrqStatus, 32'h1f);
    e.finish();
  endtask

  // CORNER CASES UNDER RANDOM TIMING
  // Rounds of dense random traffic with random events: table batches that flip SID, ACL and group results,
  // committed under traffic; a replay of queue 2 while a producer that has used every credit it holds
  // waits for a credit packet on its way; latching errors and replays; a parent held at zero credits
  // while queues 1 and 3 fill every slot; and changes of the output's stall pattern. Queue 0 has fan-in 1
  // and two slots, and its producer sends as soon as a credit packet arrives, so its slots are refilled
  // around their emission. Every round ends drained, with the model's end checks, the credit invariant and
  // every counter.
  static task automatic corner_stress(tb_env e);
    corner_gen g = new;
    int rounds = 6;
    int events = 8;
    int wait_max = 600;  // longest wait between events
    int fmax = (e.model.max_fanin < 8) ? e.model.max_fanin : 8;
    tb_qcfg cfg[4];
    string patterns[$] = '{"mixed", "random", "boundary", "beat1", "bubble", "alternate", "long", "none"};
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("wait_max=%d", wait_max));
    e.setup_engine();
    e.axil.skew = 1;

    // groups of the Replicate traffic and of the moved SIDs, the moved SIDs and the ACL probe rules
    group(e, 1, 3, 128'hfc00_000d_0001_0000_0000_0000_0000_0000);
    group(e, 2, 2, 128'hfc00_000d_0002_0000_0000_0000_0000_0000);
    foreach (g.move_qids[m]) begin
      group(e, g.move_qids[m], 2, {64'hfc00_000d_00f0_0000 | 64'(m), 64'h0});
      g.move_sid[m] = {64'hfc00_000a_0001_0030 | 64'(m), 64'h0};
      g.move_behav[m] = (m == 0) ? BehavReduce : BehavReplicate;
      e.cmd_($sformatf("sid_add %s/64 behav=%s", ip6_str(g.move_sid[m]), behav_name(g.move_behav[m])));
    end
    foreach (g.acl_qids[k]) begin
      g.probe_rule[k] = 8 + k;
      g.probe_permit[k] = (k == 0);
      e.cmd_(acl_text(g.probe_rule[k], g.probe_src(k), 64, g.acl_qids[k], g.acl_qids[k], 0, 0,
                      g.probe_permit[k]));
    end
    for (int r = 0; r < 8; r++) g.free_rules.push_back(r);
    for (int k = 0; k < 8; k++) begin
      g.hot.push_back({64'hfc00_000e_0002_0000 | 64'(k), 64'h0});
      g.hot_len.push_back(64);
      g.hot_on.push_back(0);
    end
    for (int k = 0; k < 4; k++) begin
      g.hot.push_back({64'hfc00_000e_0003_0000 | 64'(k << 8), 64'h0});
      g.hot_len.push_back(56);
      g.hot_on.push_back(0);
    end
    // nested prefixes from /32 to /64 in one small cluster, so that one batch changes several trie levels
    while (g.hot.size() < 24) begin
      int lens[13] = '{32, 36, 40, 44, 48, 52, 56, 58, 60, 61, 62, 63, 64};
      int plen = lens[e.rng.range(0, 12)];
      bit [127:0] pfx = g.cluster_addr(e.rng) & prefix_mask(plen);
      bit taken = 0;
      foreach (g.hot[k]) if (g.hot[k] == pfx && g.hot_len[k] == plen) taken = 1;
      if (taken) continue;
      g.hot.push_back(pfx);
      g.hot_len.push_back(plen);
      g.hot_on.push_back(0);
    end
    e.cmd_("commit");
    e.sync();
    e.repl_gids = '{1, 2};

    // queue 0: fan-in 1, two slots, credit batch 1, producer without credit delay, to a sink, a parent
    // that always has credits or the local group 1
    // queue 1: parent with one credit at open
    // queue 2: credit packets reach the producers late
    // queue 3: parent with no credit at open, held until a round releases it
    case (e.rng.range(0, 3))
      0: begin
        cfg[0] = qcfg(0, 1, 2, 64, OpXor, TypeU32, 0, DestUp, 1);
        cfg[0].up_credits = 65535;
      end
      1: begin
        cfg[0] = qcfg(0, 1, 2, 64, OpXor, TypeU32, 0, DestLocal, 1);
        cfg[0].local_gid = 1;
      end
      default: cfg[0] = qcfg(0, 1, 2, 64, OpXor, TypeU32, 0, DestSink, 1);
    endcase
    cfg[1] = qcfg(1, e.rng.range(2, fmax), 4, 64, OpSum, TypeS32, 1, DestUp, e.rng.range(1, 2));
    cfg[1].up_credits = 1;
    cfg[2] = qcfg(2, e.rng.range(2, fmax), e.rng.range(2, 6), 128, OpSum, TypeU16, 0, DestSink, 1);
    cfg[2].cbatch = e.rng.range(1, cfg[2].slots / 2);
    cfg[3] = qcfg(3, e.rng.range(2, fmax), e.rng.range(2, 5), 64, OpMin, TypeS32, 0, DestUp, 1);
    cfg[3].cbatch = e.rng.range(1, cfg[3].slots / 2);
    cfg[3].up_credits = 0;
    foreach (cfg[q]) begin
      cfg[q].epoch = e.rng.range(1, 30000);
      g.epoch[q] = cfg[q].epoch;
      e.open_queue_(cfg[q], -1);
      value_mode(e, q, e.rng.range(0, 5));
      foreach (e.producers[i]) if (e.producers[i].qid == q) g.plain.push_back(e.producers[i]);
    end
    e.parent_hold[3] = 1;
    foreach (g.acl_qids[k]) begin
      e.open_queue_(qcfg(g.acl_qids[k], 1, 2, 64, OpSum, TypeU32, 0, DestSink, 1, 100 + k), -1);
      e.producer(g.acl_qids[k], 0).sa = g.probe_src(k) | 128'h1;
    end
    foreach (g.move_qids[m]) begin
      e.open_queue_(qcfg(g.move_qids[m], 1, 2, 64, OpXor, TypeU32, 0, DestSink, 1, 200 + m), -1);
      e.producer(g.move_qids[m], 0).sid = g.move_sid[m];
    end
    vary_headers(e, 1);

    for (int round = 0; round < rounds; round++) begin
      e.ing.gap_pct = e.rng.chance(50) ? 0 : e.rng.range(1, 15);
      e.ing.idle_pct = e.rng.chance(50) ? 0 : e.rng.range(1, 15);
      e.credit_delay_q[2] = e.rng.range(60, 400);
      e.parent_delay_lo = e.rng.range(5, 60);
      e.parent_delay_hi = e.parent_delay_lo + e.rng.range(0, 200);
      stall_pattern(e, patterns[e.rng.range(0, patterns.size() - 1)]);
      if (e.egr.stall_mode == StallRandom && e.egr.ready_pct < 100) e.egr.ready_pct = e.rng.range(15, 90);
      e.gen = g;
      e.traffic_on = 1;
      for (int ev = 0; ev < events; ev++) begin
        int pick = e.rng.range(0, 99);
        corner_wait(e, g, e.rng.range(30, wait_max));
        if (pick < 30) corner_batch(e, g);
        else if (pick < 45) corner_inflight_replay(e, g);
        else if (pick < 58) corner_latch(e, g);
        else if (pick < 66) corner_replay(e, g, g.plain_qid(e.rng));
        else if (pick < 71) corner_reopen(e, g, cfg[g.plain_qid(e.rng)]);
        else if (pick < 90) corner_parent(e, g, e.rng.chance(50) ? 1 : 3);
        else begin
          stall_pattern(e, patterns[e.rng.range(0, patterns.size() - 1)]);
          if (e.egr.stall_mode == StallRandom && e.egr.ready_pct < 100)
            e.egr.ready_pct = e.rng.range(15, 90);
        end
      end
      corner_wait(e, g, e.rng.range(100, 1000));

      // end of the round: latched queues replayed, parents released, output always ready
      while (g.latched.size() > 0) corner_replay(e, g, g.latched[0]);
      for (int q = 1; q <= 3; q += 2) begin
        e.parent_hold[q] = 0;
        e.parent_release(q);
        e.prio_q.push_back(e.wrap(e.credit_frame(q, e.model.queues[q].epoch, cfg[q].slots,
                                                 cfg[q].up_prefix)));
      end
      stall_pattern(e, "none");
      e.traffic_on = 0;
      e.gen = null;
      e.drain(1500);
      e.model.resolve_probes();
      e.apply_rollbacks();
      e.model.final_check();
      e.check_credit_invariant();
      e.check_counters(e.queues_used);
      e.note($sformatf("corner_stress: round %0d drained", round));
      if (e.model.errors > 0) e.finish_fail("errors");
      e.parent_hold[3] = 1;
    end
    e.parent_hold[3] = 0;
    g.ambiguous = e.model.amb_q.size() + e.model.repl_amb_q.size() + e.model.probes_done.size();
    $display(
        "CORNER dest0=%0d fanin=%0d,%0d,%0d slots=%0d,%0d batch=%0d,%0d,%0d rounds=%0d commits=%0d ambiguous=%0d probes=%0d inflight_replays=%0d stopped_replays=%0d replays=%0d reopens=%0d latches=%0d zero_full=%0d refill_early=%0d",
        cfg[0].dest, cfg[1].fanin, cfg[2].fanin, cfg[3].fanin, cfg[2].slots, cfg[3].slots,
        cfg[1].cbatch, cfg[2].cbatch, cfg[3].cbatch, rounds, g.commits, g.ambiguous,
        e.model.probes_done.size(), g.inflight_replays, g.stopped_replays, g.replays, g.reopens, g.latches, g.zero_full, g.refill_early);
    // every corner must have been reached
    if (g.commits == 0 || g.ambiguous == 0 || g.inflight_replays == 0 || g.latches == 0 ||
        g.zero_full == 0)
      e.error("corner_stress: a corner case was not reached");
    e.finish();
  endtask

  static function string behav_name(int behav);
    string name = "REPLICATE";
    if (behav == BehavReduce) name = "REDUCE";
    return name;
  endfunction

  // Waits, and samples a parent queue with every slot complete and no parent credit left
  static task automatic corner_wait(tb_env e, corner_gen g, int cycles);
    for (int t = 0; t < cycles; t += 8) begin
      e.tick(8);
      for (int qid = 1; qid <= 3; qid += 2) begin
        tb_queue q = e.model.queues[qid];
        if (q.open && !q.latched && !q.busy && q.completed - q.agg_seen == q.cfg.slots &&
            q.parent_avail <= q.agg_seen)
          g.zero_full++;
      end
    end
  endtask

  // One batch: locator prefixes added or deleted, ACL probe rules moved to the opposite action, a
  // Replicate group rewritten, the moved SIDs swapped between REDUCE and REPLICATE, and the commit
  static task automatic corner_batch(tb_env e, corner_gen g);
    string batch[$];
    foreach (g.hot[k]) begin
      if (!e.rng.chance(40)) continue;
      if (g.hot_on[k]) batch.push_back($sformatf("sid_del %s/%0d", ip6_str(g.hot[k]), g.hot_len[k]));
      else batch.push_back($sformatf("sid_add %s/%0d behav=LOCATOR", ip6_str(g.hot[k]), g.hot_len[k]));
      g.hot_on[k] = !g.hot_on[k];
    end
    foreach (g.acl_qids[k]) begin
      int rule;
      if (!e.rng.chance(50)) continue;
      rule = g.free_rules.pop_front();
      g.probe_permit[k] = !g.probe_permit[k];
      batch.push_back($sformatf("acl_del prio=%0d", g.probe_rule[k]));
      batch.push_back(acl_text(rule, g.probe_src(k), 64, g.acl_qids[k], g.acl_qids[k], 0, 0,
                               g.probe_permit[k]));
      g.free_rules.push_back(g.probe_rule[k]);
      g.probe_rule[k] = rule;
    end
    if (e.rng.chance(60)) begin
      int gid = e.rng.range(1, 2);
      string text = $sformatf("group_set gid=%0d", gid);
      int children = e.rng.range(1, 3);
      g.serial++;
      for (int i = 0; i < children; i++)
        text = {text, " child=", ip6_str({16'hfc00, 16'h000d, 16'(gid), 16'(g.serial), 16'(i), 48'h0})};
      batch.push_back(text);
    end
    batch.shuffle();
    foreach (g.move_qids[m]) begin
      int at;
      if (!e.rng.chance(50)) continue;
      at = e.rng.range(0, batch.size());
      g.move_behav[m] = (g.move_behav[m] == BehavReduce) ? BehavReplicate : BehavReduce;
      batch.insert(at, $sformatf("sid_del %s/64", ip6_str(g.move_sid[m])));
      batch.insert(e.rng.range(at + 1, batch.size()), $sformatf(
                   "sid_add %s/64 behav=%s", ip6_str(g.move_sid[m]), behav_name(g.move_behav[m])));
    end
    batch.push_back("commit");
    e.note($sformatf("corner_stress: batch of %0d commands", batch.size()));
    foreach (batch[i]) e.cmd_(batch[i]);
    e.sync();
    g.commits++;
  endtask

  // A replay of queue 2 while one of its producers has used every credit it holds and a credit packet
  // is on its way to it
  static task automatic corner_inflight_replay(tb_env e, corner_gen g);
    longint unsigned start = e.cycle;
    bit found = 0;
    while (!found && e.cycle - start < 4000) begin
      foreach (e.deliveries[i]) begin
        tb_producer p = e.deliveries[i].producer;
        if (p.qid == 2 && p.used >= p.credits && e.deliveries[i].epoch == p.epoch) found = 1;
      end
      if (!found) e.tick();
    end
    if (found) g.inflight_replays++;
    e.tick(e.rng.range(0, 8));
    corner_replay(e, g, 2, e.rng.chance(50));
  endtask

  // A sequence gap or repeat, a stated length that differs, or a frame longer than it states; the queue
  // latches and its producers stop until it is replayed
  static task automatic corner_latch(tb_env e, corner_gen g, int qid = -1);
    tb_producer p;
    int kind = e.rng.range(0, 3);
    int bytes;
    if (qid < 0) qid = g.plain_qid(e.rng);
    foreach (g.latched[i]) if (g.latched[i] == qid) return;
    p = e.producer(qid, e.rng.range(0, e.model.queues[qid].cfg.fanin - 1));
    bytes = p.cfg.bytes;
    e.note($sformatf("corner_stress: latching error %0d on q%0d p%0d", kind, qid, p.pid));
    if (kind == 1 && p.seq == 0) kind = 0;
    if (kind == 3 && p.used >= p.credits) kind = 0;
    case (kind)
      0: e.send(craft(e, p, p.seq + 1 + e.rng.range(0, 3), p.epoch, bytes));
      1: e.send(craft(e, p, p.seq - 1, p.epoch, bytes));
      2: e.send(craft(e, p, p.seq, p.epoch, bytes + 64));
      default: e.send(craft(e, p, p.seq, p.epoch, bytes + 64, -64));
    endcase
    enable_queue(e, qid, 0);
    g.latched.push_back(qid);
    g.latches++;
  endtask

  // A replay to a new epoch, which clears a latch. With stop set the output stops first, so credit
  // packets of freed slots wait in the engine when the replay arrives, and starts again before its result.
  static task automatic corner_replay(tb_env e, corner_gen g, int qid, bit stop = 0);
    int old_epoch = g.epoch[qid];
    g.epoch[qid] = (g.epoch[qid] + e.rng.range(1, 5)) % 65536;
    enable_queue(e, qid, 0);
    if (stop) begin
      stall_mode_e mode = e.egr.stall_mode;
      int pct = e.egr.ready_pct;
      tb_cmd c;
      e.egr.stall_mode = StallRandom;
      e.egr.ready_pct = 0;
      e.tick(e.rng.range(20, 300));
      e.cmd($sformatf("queue_replay qid=%0d epoch=%0d", qid, g.epoch[qid]), c);
      e.tick(e.rng.range(0, 300));
      e.egr.stall_mode = mode;
      e.egr.ready_pct = pct;
      e.sync();
      if (c.got_status == StatusOk) begin
        foreach (e.producers[i]) if (e.producers[i].qid == qid) e.producers[i].restart(g.epoch[qid]);
        enable_queue(e, qid, 1);
        e.parent_owed[qid] = 0;
      end
      g.stopped_replays++;
    end else e.replay(qid, g.epoch[qid]);
    // contributions of the old epoch still on their way
    if (e.rng.chance(30)) begin
      tb_producer p = e.producer(qid, 0);
      e.send(craft(e, p, e.rng.range(0, 3), old_epoch, p.cfg.bytes));
    end
    for (int i = g.latched.size() - 1; i >= 0; i--) if (g.latched[i] == qid) g.latched.delete(i);
    g.replays++;
  endtask

  // A close with contributions in flight, then an open at a new epoch on the same resources
  static task automatic corner_reopen(tb_env e, corner_gen g, tb_qcfg cfg);
    int qid = cfg.qid;
    enable_queue(e, qid, 0);
    e.cmd_($sformatf("queue_close qid=%0d", qid));
    e.sync();
    for (int i = g.latched.size() - 1; i >= 0; i--) if (g.latched[i] == qid) g.latched.delete(i);
    e.tick(e.rng.range(0, 200));
    g.epoch[qid] = (g.epoch[qid] + e.rng.range(1, 5)) % 65536;
    cfg.epoch = g.epoch[qid];
    e.open_queue_(cfg, -1);
    void'(e.queues_used.pop_back());
    e.parent_owed[qid] = 0;
    g.reopens++;
  endtask

  // Holds a parent, or releases it with a credit record of 1 to slots credits
  static task automatic corner_parent(tb_env e, corner_gen g, int qid);
    tb_queue q = e.model.queues[qid];
    if (!e.parent_hold[qid]) begin
      e.parent_hold[qid] = 1;
      return;
    end
    e.parent_hold[qid] = 0;
    e.parent_release(qid);
    // a record of another epoch or from outside the up prefix adds nothing
    case (e.rng.range(0, 5))
      0: e.prio_q.push_back(e.wrap(e.credit_frame(qid, q.epoch ^ 16'h8000, q.cfg.slots,
                                                  q.cfg.up_prefix)));
      1: e.prio_q.push_back(e.wrap(e.credit_frame(qid, q.epoch, q.cfg.slots,
                                                  q.cfg.up_prefix ^ {64'h1_0000, 64'h0})));
      default: ;
    endcase
    e.prio_q.push_back(e.wrap(e.credit_frame(qid, q.epoch, e.rng.range(1, q.cfg.slots),
                                             q.cfg.up_prefix)));
  endtask

  // Credit records to two parent queues back to back at the full input rate, with and without a replay of
  // one of the queues just before, in every order. Each record is accepted and counted in CreditIn.
  static task automatic credit_pair(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1, 100);
    tb_qcfg b = qcfg(3, 2, 2, 64, OpMin, TypeS32, 0, DestUp, 1, 200);
    int epoch[4];
    int rounds = 24;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    e.open_queue_(a, 0);
    e.open_queue_(b, 0);
    e.parent_on = 0;
    epoch[1] = 100;
    epoch[3] = 200;
    // +busy=1: pass-through frames at the full input rate and a slow output around the records
    if ($test$plusargs("busy")) begin
      e.w_reduce = 0;
      e.w_pass = 100;
      e.egr.ready_pct = 50;
      e.traffic_on = 1;
    end
    for (int r = 0; r < rounds; r++) begin
      int first = (r % 2) ? 3 : 1;
      int second = (r % 4 < 2) ? 4 - first : first;
      tb_qcfg c;
      // a replay of one of them every third round, its result read just before the records
      if (r % 3 == 2) begin
        int q = (r % 6 == 2) ? first : 4 - first;
        epoch[q]++;
        e.replay(q, epoch[q]);
      end
      e.tick(e.rng.range(0, 300));
      e.prio_q.push_back(e.wrap(e.credit_frame(first, epoch[first], 1, (first == 1) ? a.up_prefix :
                                               b.up_prefix)));
      e.prio_q.push_back(e.wrap(e.credit_frame(second, epoch[second], 1, (second == 1) ?
                                               a.up_prefix : b.up_prefix)));
      if (e.traffic_on) begin
        e.tick(e.rng.range(100, 400));
        if (r % 4 != 3) continue;
        e.traffic_on = 0;
        e.drain(300);
      end else e.drain(100);
      e.note($sformatf("credit_pair: round %0d, q%0d then q%0d", r, first, second));
      e.check_counters(e.queues_used);
      if (e.model.errors > 0) e.finish_fail("errors");
      if ($test$plusargs("busy")) e.traffic_on = 1;
    end
    e.traffic_on = 0;
    e.finish();
  endtask

  // A contribution longer than it states latches its parent queue at tlast. Parent credit records sent
  // afterwards, at several distances, must be dropped as inactive until the replay, and the records
  // after the replay accepted.
  static task automatic late_latch_credit(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1, 100);
    int epoch = 100;
    int gaps[4] = '{100, 400, 1000, 3000};
    // +waiting=1: no parent credit at open, one slot complete and waiting, and the late error completes
    // the next slot
    if ($test$plusargs("waiting")) a.up_credits = 0;
    e.setup_engine();
    e.open_queue_(a, 0);
    e.parent_on = 0;
    foreach (gaps[k]) begin
      tb_producer p0 = e.producer(1, 0);
      tb_producer p1 = e.producer(1, 1);
      if ($test$plusargs("waiting")) begin
        e.send(p0.make(e.rng));
        e.send(p1.make(e.rng));
        e.send(p1.make(e.rng));
      end
      e.send(craft(e, p0, p0.seq, p0.epoch, 128, -64));
      e.drain(200);
      e.tick(gaps[k]);
      for (int i = 0; i < 3; i++) e.send(e.credit_frame(1, epoch, 1, a.up_prefix));
      e.drain(200);
      e.note($sformatf("late_latch_credit: records %0d cycles after the latch", gaps[k]));
      e.check_counters(e.queues_used);
      epoch++;
      e.replay(1, epoch);
      e.send(e.credit_frame(1, epoch, 1, a.up_prefix));
      e.drain(200);
      e.check_counters(e.queues_used);
    end
    e.finish();
  endtask

  // PROBE COUNTERS
  // The per-queue counters that a probe moves are compared with the model by their change since the
  // previous read, so the spans left by earlier frames that may go either way cannot hide a wrong outcome.
  static int probe_ids[6] = '{CntContribOk, CntCreditIn, CntErrInactive, CntErrStale, CntErrLength,
                              CntAggSent};
  static longint unsigned probe_seen[int];
  static longint probe_lo[int];
  static longint probe_hi[int];

  static task automatic probe_mark(tb_env e, int qid);
    foreach (probe_ids[k]) begin
      longint unsigned value;
      int id = probe_ids[k];
      read_counter(e, qid, id, value);
      probe_seen[id] = value;
      probe_lo[id] = e.model.qcnt_lo[qid][id];
      probe_hi[id] = e.model.qcnt_hi[qid][id];
    end
  endtask

  // returns the change of ErrInactive
  static task automatic probe_check(tb_env e, int qid, string what, output longint inactive);
    foreach (probe_ids[k]) begin
      longint unsigned value;
      int id = probe_ids[k];
      longint change;
      longint lo;
      longint hi;
      read_counter(e, qid, id, value);
      change = longint'(value - probe_seen[id]);
      lo = e.model.qcnt_lo[qid][id] - probe_lo[id];
      hi = e.model.qcnt_hi[qid][id] - probe_hi[id];
      if (change < lo || change > hi)
        e.error($sformatf("%s: %s of q%0d went up by %0d, expected %0d%s", what, cnt_name(id), qid,
                          change, lo, (hi != lo) ? $sformatf("..%0d", hi) : ""));
      if (id == CntErrInactive) inactive = change;
      probe_seen[id] = value;
      probe_lo[id] = e.model.qcnt_lo[qid][id];
      probe_hi[id] = e.model.qcnt_hi[qid][id];
    end
  endtask

  // SRv6 frame of four beats to an address that matches no SID
  static function bytes_t transit_fill(tb_env e, int mark);
    tb_srv6 s = new;
    s.segs.push_back(128'h2001_0db8_00ff_0000_0000_0000_0000_0001);
    s.segs.push_back({64'h2001_0db8_0099_0000, 32'(mark), 32'h0});
    s.segments_left = 1;
    s.flow_label = 20'(mark);
    for (int i = 94; i < 4 * BeatBytes; i++) s.payload.push_back(e.rng.next8());
    return s.build();
  endfunction

  static task automatic wait_in(tb_env e, tb_in_frame f, int timeout, output bit taken);
    longint unsigned start = e.cycle;
    while (f.last_cycle == 0 && e.cycle - start < timeout) e.tick();
    taken = f.last_cycle != 0;
  endtask

  // A contribution that fails its length check at tlast, then a contribution of the other producer or a
  // parent credit record to the same queue 1 to 30 cycles after its last beat. Probes more than 21 cycles
  // after the last beat must be dropped as inactive. +out=free: output ready; stalled: output stopped
  // behind four transit frames; held: output stopped behind twelve, so the output buffer fills
  // and the contribution and probe wait in the ingress FIFO.
  static task automatic latch_bound(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1, 300);
    int epoch = 300;
    string out = "free";
    int fill;
    int mark = 0;
    int reached[int];
    int early_latched = 0;
    int early = 0;
    int held = 0;
    int nearest = 1000;
    int farthest = 0;
    void'($value$plusargs("out=%s", out));
    fill = (out == "held") ? 12 : (out == "stalled") ? 4 : 0;
    a.up_credits = 100;
    e.setup_engine();
    e.open_queue_(a, 0);
    e.parent_on = 0;
    probe_mark(e, 1);
    for (int kind = 0; kind < 2; kind++)
      for (int d = 1; d <= 30; d++) begin
        tb_producer p0 = e.producer(1, 0);
        tb_producer p1 = e.producer(1, 1);
        tb_in_frame bad = e.wrap(craft(e, p0, p0.seq, p0.epoch, 128, -64));
        tb_in_frame probe = e.wrap(kind ? e.credit_frame(1, epoch, 1, a.up_prefix) : p1.make(e.rng));
        longint distance;
        longint inactive;
        bit taken;
        string what;
        string probe_kind;
        if (fill > 0) e.egr.ready_pct = 0;
        for (int i = 0; i < fill; i++) e.send(transit_fill(e, mark++));
        e.tx_q.push_back(bad);
        // back to back at distance 1, else placed after the last beat is seen
        if (d == 1) e.tx_q.push_back(probe);
        wait_in(e, bad, 400, taken);
        if (!taken) begin
          e.egr.ready_pct = 100;
          wait_in(e, bad, 2000, taken);
        end
        if (d > 1) begin
          e.tick(d - 2);
          e.tx_q.push_back(probe);
        end
        wait_in(e, probe, 400, taken);
        if (e.egr.ready_pct == 0 && taken) held++;
        e.tick(60);
        e.egr.ready_pct = 100;
        e.drain(100);
        distance = longint'(probe.first_cycle) - longint'(bad.last_cycle);
        probe_kind = kind ? "credit record" : "contribution";
        what = $sformatf("latch_bound out=%s %s %0d cycles after the last beat", out, probe_kind,
                         distance);
        probe_check(e, 1, what, inactive);
        if (distance <= 21) begin
          early++;
          if (inactive == 1) early_latched++;
        end
        reached[int'(distance)] = 1;
        if (inactive == 1) e.note($sformatf("%s: dropped as inactive", what));
        else e.note($sformatf("%s: taken", what));
        epoch++;
        e.replay(1, epoch);
        probe_mark(e, 1);
      end
    foreach (reached[d]) begin
      if (d < nearest) nearest = d;
      if (d > farthest) farthest = d;
    end
    $display("latch_bound out=%s: %0d distances from %0d to %0d, %0d probes sent with the output stopped, %0d of %0d probes at 21 cycles or less saw the latch",
             out, reached.size(), nearest, farthest, held, early_latched, early);
    for (int d = 1; d <= 30; d++)
      if (!reached.exists(d) && out != "held") e.error($sformatf("TB: no probe at distance %0d", d));
    if (fill > 0 && held < 40) e.error("TB: too few probes were sent with the output stopped");
    e.finish();
  endtask

  // A CREDIT frame decided before a queue_replay (or a queue_close and a queue_open), held in the ingress
  // FIFO behind transit frames that fill the stopped output's buffer until the command has returned. It is
  // counted in CreditIn, and the new epoch still starts with up_credits (1) parent credits, so of two
  // complete slots one aggregate leaves until the parent returns a credit.
  static task automatic credit_decided(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1, 500);
    int epoch = 500;
    string action = "replay";
    int mark = 0;
    int reached = 0;
    void'($value$plusargs("action=%s", action));
    a.up_credits = 1;
    e.setup_engine();
    e.open_queue_(a, 0);
    e.parent_on = 0;
    probe_mark(e, 1);
    for (int r = 0; r < 4; r++) begin
      tb_in_frame record = e.wrap(e.credit_frame(1, epoch, 5 + r, a.up_prefix));
      longint inactive;
      bit taken;
      bit got = 0;
      bit opened = 0;
      tb_cmd c;
      longint unsigned start;
      e.egr.ready_pct = 0;
      for (int i = 0; i < 12; i++) e.send(transit_fill(e, mark++));
      e.tx_q.push_back(record);
      wait_in(e, record, 400, taken);
      if (!taken) e.error("TB: the input did not take the CREDIT frame behind the stopped output");
      // decided 18 cycles after its first beat; past the model's decision window too
      e.tick(50);
      epoch++;
      if (action == "close") e.cmd($sformatf("queue_close qid=1"), c);
      else e.cmd($sformatf("queue_replay qid=1 epoch=%0d", epoch), c);
      start = e.cycle;
      while (e.outstanding.size() > 0 && e.cycle - start < 1500) begin
        e.poll_result(got);
        if (!got) e.tick(4);
      end
      if (e.outstanding.size() == 0) reached++;
      // the queue_open goes in while the frame is still held
      if (action == "close" && e.outstanding.size() == 0) begin
        a.epoch = epoch;
        e.open_queue_(a, 0);
        void'(e.queues_used.pop_back());
        opened = 1;
      end
      e.egr.ready_pct = 100;
      e.sync();
      if (action == "close" && !opened) begin
        a.epoch = epoch;
        e.open_queue_(a, 0);
        void'(e.queues_used.pop_back());
      end
      if (action != "close") begin
        foreach (e.producers[i]) if (e.producers[i].qid == 1) e.producers[i].restart(epoch);
      end
      e.drain(200);
      probe_check(e, 1, $sformatf("credit_decided %s round %0d, record", action, r), inactive);
      if (e.model.qcnt_lo[1][CntCreditIn] != e.model.qcnt_hi[1][CntCreditIn])
        e.error("TB: the record's outcome is not fixed in the model");

      // two complete slots at the new epoch and one parent credit
      for (int k = 0; k < 2; k++) begin
        e.send(e.producer(1, 0).make(e.rng));
        e.send(e.producer(1, 1).make(e.rng));
      end
      e.drain(300);
      probe_check(e, 1, $sformatf("credit_decided %s round %0d, new epoch", action, r), inactive);
      if (e.model.queues[1].agg_seen != 1)
        e.error($sformatf("credit_decided %s round %0d: %0d aggregates left with 1 parent credit",
                          action, r, e.model.queues[1].agg_seen));
      e.send(e.credit_frame(1, epoch, 1, a.up_prefix));
      e.drain(300);
      probe_check(e, 1, $sformatf("credit_decided %s round %0d, parent credit", action, r), inactive);
      if (e.model.queues[1].agg_seen != 2)
        e.error($sformatf("credit_decided %s round %0d: %0d aggregates left with 2 parent credits",
                          action, r, e.model.queues[1].agg_seen));
    end
    if (reached < 4)
      e.error($sformatf("TB: %0d of 4 commands returned while the CREDIT frame was held", reached));
    e.finish();
  endtask

  // Parent credit records of one queue in back-to-back two-beat CREDIT frames at the full input rate,
  // while two other queues are closed and opened again one after another. Each round first holds the
  // output behind transit frames, so that the records wait in the ingress FIFO, and then leaves 0 to 3
  // idle input cycles, each of which moves the releases one cycle against the arrivals. Every record
  // must be counted in CreditIn.
  static task automatic credit_flood(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1, 700);
    tb_qcfg b = qcfg(2, 2, 2, 64, OpSum, TypeS32, 0, DestUp, 1, 10);
    tb_qcfg c = qcfg(3, 2, 2, 64, OpSum, TypeS32, 0, DestUp, 1, 20);
    int frames = 1200;
    int epoch[4];
    int mark = 0;
    void'($value$plusargs("frames=%d", frames));
    e.setup_engine();
    e.open_queue_(a, 0);
    e.open_queue_(b, 0);
    e.open_queue_(c, 0);
    e.parent_on = 0;
    epoch[2] = 10;
    epoch[3] = 20;
    for (int v = 0; v < 4; v++) begin
      e.egr.ready_pct = 0;
      for (int i = 0; i < 12; i++) e.send(transit_fill(e, mark++));
      for (int i = 0; i < frames; i++) e.send(e.credit_frame(1, 700, 1, a.up_prefix));
      e.tick(300);
      e.egr.ready_pct = 100;
      // idle input cycles while the FIFO holds a backlog move the releases against the arrivals
      e.tick(100);
      for (int i = 0; i < v; i++) begin
        e.ing.idle_pct = 100;
        e.tick(1);
        e.ing.idle_pct = 0;
        e.tick(7);
      end
      // A replay or a close reads the descriptor in a cycle free of lookups, which ties its
      // configuration write to the lookup cadence, so the writes come from reopens. The random
      // cycle before each open varies the write against the records.
      for (int r = 0; e.tx_q.size() > 8; r++) begin
        tb_cmd cmd;
        tb_qcfg q = (r % 2) ? c : b;
        e.cmd($sformatf("queue_close qid=%0d", q.qid), cmd);
        e.sync();
        epoch[q.qid]++;
        q.epoch = epoch[q.qid];
        e.tick(e.rng.range(0, 1));
        e.open_queue_(q, 0);
        void'(e.queues_used.pop_back());
      end
      e.drain(300);
      e.note($sformatf("credit_flood: round %0d", v));
      e.check_counters(e.queues_used);
      if (e.model.errors > 0) e.finish_fail("errors");
    end
    e.finish();
  endtask

  // OUTPUT PRIORITY, PARENT CREDIT LIMITS, LARGEST FRAMES
  // Replicate frame with two segments, SL 1, to one group
  static function bytes_t repl_to(tb_env e, int gid, int pay_bytes, int mark);
    tb_srv6 s = new;
    bit [127:0] d = e.repl_sid;
    d[63:56] = 8'(gid);
    d[31:0]  = 32'(mark);
    s.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
    s.segs.push_back(d);
    s.segments_left = 1;
    for (int i = 0; i < pay_bytes; i++) s.payload.push_back(e.rng.next8());
    return s.build();
  endfunction

  // place of an output class in the arbiter's order
  static function int class_rank(string kind);
    case (kind)
      "credit": return 0;
      "aggregate": return 1;
      "replica": return 2;
      "pass": return 3;
      default: return 4;
    endcase
  endfunction

  // A replica is stopped on m_axis after its first beat. Behind it wait the credit packets of the freed
  // slots of ten local queues (one with 16 slots and a credit batch of 1, one with a credit batch of 2,
  // eight with two slots), a sink aggregate, the copies of a Replicate frame and of the local aggregates,
  // and pass-through frames. Once the output is released they must leave by class: credit packets,
  // aggregates, replicas, pass-through frames. A round is judged only when LocalAgg shows that every
  // local aggregate was in the replica buffer before the release, so that its credit job was due. The
  // sink slot's credit packet is left out of the order, because the ports do not show when that slot is
  // freed. In the first round every slot of every local queue completes, 40 aggregates, more than the
  // replica buffer's 32 frame records, so that round checks only that every frame leaves.
  static task automatic out_priority(tb_env e);
    int fanin = (e.model.max_fanin < 8) ? e.model.max_fanin : 8;
    tb_qcfg a = qcfg(1, 1, 4, 64, OpSum, TypeU32, 0, DestSink, 1);
    tb_qcfg locals[$];
    int carry[$];  // freed slots of each local queue below its credit batch
    bit [127:0] plug_child = 128'hfc00_000d_0005_0000_0000_0000_0000_0000;
    int rounds = 10;
    int judged = 0;
    int most_jobs = 0;
    int most_queues = 0;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    group(e, 3, 1, 128'hfc00_000d_0003_0000_0000_0000_0000_0000);
    group(e, 4, 2, 128'hfc00_000d_0004_0000_0000_0000_0000_0000);
    group(e, 5, 1, plug_child);
    e.cmd_("commit");
    e.sync();
    locals.push_back(qcfg(2, fanin, 16, 64, OpOr, TypeU32, 0, DestLocal, 1));
    locals.push_back(qcfg(3, fanin, 8, 128, OpXor, TypeS16, 0, DestLocal, 2));
    for (int q = 4; q < 12; q++) locals.push_back(qcfg(q, fanin, 2, 64, OpAnd, TypeU16, 0, DestLocal, 1));
    // the test sends every contribution itself
    e.open_queue_(a, -1);
    foreach (locals[i]) begin
      locals[i].local_gid = 3;
      e.open_queue_(locals[i], -1);
      carry.push_back(0);
    end
    e.record_kinds = 1;
    for (int round = 0; round < rounds; round++) begin
      tb_producer p = e.producer(1, 0);
      int count[$];  // slots completed behind the plug, per local queue
      int jobs = 0;
      int slots_done = 0;
      int queues_with_jobs = 0;
      bit agg = e.rng.chance(70) && p.can_send();
      bit repl = e.rng.chance(70);
      int npass = e.rng.range(0, 3);
      int base;
      int want[4];
      int got[4];
      int last_rank = 0;
      int bad = -1;
      bit all_in = 1;
      string order = "";
      longint unsigned local_before[$];

      foreach (locals[i]) begin
        int k = (round == 0) ? locals[i].slots : e.rng.range(0, (i == 0) ? 8 : 2);
        foreach (e.producers[j])
        if (e.producers[j].qid == locals[i].qid && e.producers[j].credits - e.producers[j].used < k)
          k = e.producers[j].credits - e.producers[j].used;
        count.push_back(k);
        slots_done += k;
        if ((carry[i] + k) / locals[i].cbatch > 0) queues_with_jobs++;
        jobs += (carry[i] + k) / locals[i].cbatch;
        carry[i] = (carry[i] + k) % locals[i].cbatch;
      end

      // the plug
      e.stall_da = plug_child;
      e.stall_da_on = 1;
      e.send(repl_to(e, 5, 300, round));
      wait_stall(e, "the plug replica");
      base = e.egr.frames;
      foreach (locals[i]) begin
        longint unsigned v;
        read_counter(e, locals[i].qid, CntLocalAgg, v);
        local_before.push_back(v);
      end

      // Replicate before pass-through, so that it is not held behind them at the output buffer's head
      if (repl) e.send(repl_to(e, 4, e.rng.range(1, 200), 1000 + round));
      for (int i = 0; i < npass; i++)
        e.send(plain_frame(e.rng, e.rng.range(60, 128), 16'h0800, 32'h5000_0000 + 8 * round + i));
      foreach (locals[i])
        for (int j = 0; j < count[i]; j++)
          foreach (e.producers[k])
          if (e.producers[k].qid == locals[i].qid) e.send(e.producers[k].make(e.rng));
      wait_sent(e);
      e.tick(400);
      if (agg) e.send(p.make(e.rng));
      wait_sent(e);
      e.tick(1000);
      foreach (locals[i]) begin
        longint unsigned v;
        read_counter(e, locals[i].qid, CntLocalAgg, v);
        if (v - local_before[i] != longint'(count[i])) begin
          all_in = 0;
          $display("NOTE round %0d: LocalAgg of q%0d grew by %0d of %0d before the release", round,
                   locals[i].qid, v - local_before[i], count[i]);
        end
      end
      if (e.egr.frames != base) e.error("TB: a frame left while the output was stopped");

      e.egr.ready_pct = 100;
      e.drain(600);
      want = '{jobs * fanin + (agg ? 1 : 0), agg ? 1 : 0, slots_done + (repl ? 2 : 0), npass};
      got = '{0, 0, 0, 0};
      if (!e.out_kind.exists(base) || e.out_kind[base] != "replica")
        e.error($sformatf("round %0d: the plug did not leave as a replica", round));
      for (int f = base + 1; f < e.egr.frames; f++) begin
        int r = class_rank(e.out_kind[f]);
        bit sink_credit = r == 0 && e.out_da[f] == p.ret_sid;
        order = {order, " ", (e.out_kind[f] == "") ? "?" : e.out_kind[f], sink_credit ? "(q1)" : ""};
        if (r > 3) continue;
        got[r]++;
        if (sink_credit) continue;
        if (r < last_rank && bad < 0) bad = f - base;
        if (r > last_rank) last_rank = r;
      end
      for (int r = 0; r < 4; r++)
      if (got[r] != want[r])
        e.error($sformatf(
                "round %0d: %0d credit, %0d aggregate, %0d replica and %0d pass-through frames after the plug, expected %0d, %0d, %0d and %0d",
                round, got[0], got[1], got[2], got[3], want[0], want[1], want[2], want[3]));
      if (!all_in) begin
        $display("NOTE round %0d not judged", round);
      end else begin
        judged++;
        if (jobs > most_jobs) most_jobs = jobs;
        if (queues_with_jobs > most_queues) most_queues = queues_with_jobs;
        if (bad >= 0)
          e.error($sformatf(
                  "round %0d: output frame %0d after the plug breaks the class order (credit, aggregate, replica, pass-through):%s",
                  round, bad, order));
      end
      e.note($sformatf("round %0d order:%s", round, order));
    end
    $display("PRIORITY rounds=%0d judged=%0d most_jobs_held=%0d most_queues_with_jobs=%0d", rounds, judged,
             most_jobs, most_queues);
    if (judged == 0) e.error("out_priority: no round had every local aggregate in the replica buffer");
    e.finish();
  endtask

  // Parent credit counts at the limit of 65,535: a record that carries the count past the limit, record
  // counts of 2^16 and above, and at open and at replay exactly up_credits aggregates before a record
  static task automatic parent_sat(tb_env e);
    int start[5] = '{65535, 0, 0, 0, 3};
    int unsigned records[4][$] = '{'{1, 32'hffff_ffff}, '{32'h0001_0000}, '{32'h0001_0003}, '{65535, 1}};
    int sent = 8;
    e.setup_engine();
    e.parent_on = 0;
    for (int q = 1; q <= 5; q++) begin
      tb_qcfg c = qcfg(q, 1, (q == 5) ? 8 : 4, 64, OpSum, TypeS32, 0, DestUp, 1);
      c.up_credits = start[q-1];
      e.open_queue_(c, 0);
    end
    for (int q = 1; q <= 4; q++)
      foreach (records[q-1][i])
        e.send(e.credit_frame(q, 1, int'(records[q-1][i]), e.model.queues[q].cfg.up_prefix));
    wait_sent(e);
    e.tick(200);
    for (int q = 1; q <= 5; q++) set_limit(e, q, sent);
    e.traffic_on = 1;
    for (int round = 0; round < 2; round++) begin
      int base = e.model.queues[5].agg_seen;
      wait_producers_done(e, 5);
      e.tick(2000);
      if (e.model.queues[5].agg_seen - base != 3)
        e.error($sformatf("round %0d: q5 sent %0d aggregates on up_credits 3, expected exactly 3", round,
                          e.model.queues[5].agg_seen - base));
      e.send(e.credit_frame(5, e.model.queues[5].epoch, 2, e.model.queues[5].cfg.up_prefix));
      e.tick(2000);
      if (e.model.queues[5].agg_seen - base != 5)
        e.error($sformatf("round %0d: q5 sent %0d aggregates after a record of 2, expected exactly 5",
                          round, e.model.queues[5].agg_seen - base));
      // leave credits over, which the replay must not keep
      e.send(e.credit_frame(5, e.model.queues[5].epoch, 10, e.model.queues[5].cfg.up_prefix));
      e.tick(2000);
      if (e.model.queues[5].agg_seen - base != sent)
        e.error($sformatf("round %0d: q5 sent %0d of its %0d aggregates", round,
                          e.model.queues[5].agg_seen - base, sent));
      if (round == 0) begin
        e.replay(5, 2);
        set_limit(e, 5, sent);
      end
    end
    e.finish();
  endtask

  // Replicate frames at the size of the replica buffer: 32,768 bytes with headers of 94 and 190 bytes,
  // two of them back to back, 32,767 bytes, and 32,769 bytes (a length mismatch), each followed by a
  // pass-through frame. Between them a local queue's aggregates compete for the buffer's space. The
  // output is always ready in the first half and stalled in the second.
  static task automatic repl_max(tb_env e);
    int sizes[$] = '{32768, 32767, 32769, 32768, 32768, 20000, 32768, 32768};
    int nsegs[$] = '{2, 2, 2, 8, 2, 8, 8, 2};
    int fanin = (e.model.max_fanin < 2) ? e.model.max_fanin : 2;
    tb_qcfg c = qcfg(1, fanin, 4, 256, OpSum, TypeU32, 0, DestLocal, 1);
    longint unsigned start;
    e.setup_engine();
    group(e, 3, 2, 128'hfc00_000d_0003_0000_0000_0000_0000_0000);
    group(e, 4, 3, 128'hfc00_000d_0004_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    c.local_gid = 4;
    e.open_queue_(c, 16);
    e.traffic_on = 1;
    foreach (sizes[i]) begin
      tb_srv6 s = new;
      bit [127:0] d = e.repl_sid;
      d[63:56] = 8'd3;
      d[31:0]  = 32'(i);
      for (int k = 0; k < nsegs[i]; k++) s.segs.push_back({64'hfc00_000f_0000_0000 | 64'(k), 64'(i)});
      s.segments_left = nsegs[i] - 1;
      s.segs[s.segments_left] = d;
      while (s.header_bytes() + s.payload.size() < sizes[i]) s.payload.push_back(e.rng.next8());
      if (i == sizes.size() / 2) e.egr.stall_mode = StallMixed;
      e.send(s.build());
      // frame 4 follows frame 3 with nothing between them
      if (i != 3) begin
        e.send(plain_frame(e.rng, e.rng.range(60, 400), 16'h0800, 32'h6000_0000 + i));
        wait_sent(e, 200000);
        e.tick(e.rng.range(0, 2000));
      end
    end
    start = e.cycle;
    while ((!e.sources_idle() || e.model.mandatory_pending() > 0) && e.cycle - start < 150000) e.tick(64);
    if (e.model.mandatory_pending() > 0)
      e.finish_fail($sformatf(
                    "repl_max: %0d expected frames still pending 150,000 cycles after the last Replicate frame was taken",
                    e.model.mandatory_pending()));
    e.egr.stall_mode = StallRandom;
    e.egr.ready_pct = 100;
    e.finish();
  endtask

  // AggDropped against what the ports show. A sink queue at fan-in 1 and a credit batch of 1 completes
  // one to three slots, in most rounds behind a pass-through frame stopped on m_axis, and then latches
  // on a sequence gap. A slot whose credit packet leaves without its aggregate was freed into the emit
  // buffer and dropped there, so the growth of AggDropped must be at least the slots freed and not sent,
  // and at most the complete slots not sent. The queue is replayed between rounds.
  static task automatic agg_dropped(tb_env e);
    tb_qcfg a = qcfg(1, 1, 4, 64, OpSum, TypeU32, 0, DestSink, 1);
    int rounds = 8;
    int epoch = 1;
    int exact = 0;
    longint unsigned total = 0;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    e.open_queue_(a, -1);
    for (int round = 0; round < rounds; round++) begin
      tb_producer p = e.producer(1, 0);
      tb_queue q = e.model.queues[1];
      int n = e.rng.range(1, 3);
      bit stopped = (round % 4) != 3;
      int credits_before = q.credit_seen[0];
      int sent_before = q.agg_seen;
      int done_before = q.completed;
      int low;
      int high;
      longint unsigned dropped_old;
      longint unsigned dropped_new;
      read_counter(e, 1, CntAggDropped, dropped_old);
      if (stopped) begin
        bytes_t plug = plain_frame(e.rng, 300, 16'h0800, 32'h7000_0000 + round);
        e.stall_da = get128(plug, 38);
        e.stall_da_on = 1;
        e.send(plug);
        wait_stall(e, "the plug");
      end
      for (int i = 0; i < n; i++) e.send(p.make(e.rng));
      wait_sent(e);
      e.tick(e.rng.chance(50) ? 1000 : e.rng.range(0, 30));
      e.send(craft(e, p, p.seq + 1, p.epoch, a.bytes));
      wait_sent(e);
      e.tick(1000);
      e.egr.ready_pct = 100;
      e.drain(600);
      low = (q.credit_seen[0] - credits_before) - (q.agg_seen - sent_before);
      high = (q.completed - done_before) - (q.agg_seen - sent_before);
      read_counter(e, 1, CntAggDropped, dropped_new);
      e.note($sformatf("round %0d: AggDropped grew by %0d, bounds %0d..%0d", round, dropped_new - dropped_old, low, high));
      if (!q.latched) e.error($sformatf("TB: round %0d did not latch q1 in the model", round));
      if (dropped_new - dropped_old < longint'(low) || dropped_new - dropped_old > longint'(high))
        e.error($sformatf(
                "round %0d: AggDropped of q1 grew by %0d, expected %0d to %0d (%0d complete, %0d credit packets, %0d aggregates sent)",
                round, dropped_new - dropped_old, low, high, q.completed - done_before,
                q.credit_seen[0] - credits_before, q.agg_seen - sent_before));
      if (low == high) exact++;
      total += dropped_new - dropped_old;
      epoch++;
      e.replay(1, epoch);
    end
    $display("DROPPED rounds=%0d exact=%0d aggregates_dropped=%0d", rounds, exact, total);
    e.finish();
  endtask

  // 2,048-byte contributions whose headers differ between the producers of a slot, from 94 to 190
  // bytes, so that an aggregate (the completing contribution's header and 32 data lines) reaches 35
  // beats, to a parent, a local group and a sink, under mixed output stalls. Traffic class, hop limit,
  // SRH flags and TLV bytes are random, so every header byte that the aggregate keeps differs between
  // the producers.
  static task automatic agg_big_hdr(tb_env e);
    int fanin = (e.model.max_fanin < 2) ? e.model.max_fanin : 2;
    tb_qcfg a = qcfg(1, fanin, 2, 2048, OpSum, TypeS32, 1, DestUp, 1);
    tb_qcfg b = qcfg(2, fanin, 2, 2048, OpMax, TypeU16, 0, DestLocal, 1);
    tb_qcfg c = qcfg(3, fanin, 2, 2048, OpXor, TypeU32, 0, DestSink, 1);
    int contribs = 10;
    void'($value$plusargs("contribs=%d", contribs));
    e.setup_engine();
    group(e, 7, 2, 128'hfc00_000d_0007_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    b.local_gid = 7;
    e.open_queue_(a, contribs);
    e.open_queue_(b, contribs);
    e.open_queue_(c, contribs);
    vary_headers(e, 1);
    foreach (e.producers[i]) begin
      e.producers[i].long_hdr_pct = 50;
      e.producers[i].hdr_noise = 1;
    end
    value_mode(e, 1, 1);
    e.egr.stall_mode = StallMixed;
    e.ing.gap_pct = 5;
    e.burst_len = 2;
    e.run_traffic(300000);
    e.egr.stall_mode = StallRandom;
    e.egr.ready_pct = 100;
    e.finish();
  endtask

  // Cycles from the last word of a command until STATUS shows its result, with nothing else outstanding
  static task automatic timed_result(tb_env e, string text, output int cycles);
    bit [31:0] status;
    longint unsigned start;
    e.sync();
    e.cmd_(text);
    start = e.cycle;
    do e.rd(RegStatus, status); while (!status[2] && e.cycle - start < 20000);
    cycles = int'(e.cycle - start);
    e.sync();
  endtask

  // A Producer ACL figure, with room for the command decode and the register reads that see the result
  static function void acl_time(tb_env e, string what, int cycles, int figure);
    $display("ACL_ADD %s cycles=%0d figure=%0d", what, cycles, figure);
    if (cycles > figure + 64)
      e.error($sformatf("%s took %0d cycles to its result, the figure is %0d", what, cycles, figure));
  endfunction

  // HEADER MATRIX
  // Frame of one behavior (0 REDUCE, 1 REPLICATE, 2 CREDIT, 3 LOCATOR, 4 transit) with one header or
  // length fault. Kinds 0 to 7 and 13 break the SRH, 8 and 9 are well formed at the edges, 10 has no
  // payload, 11 is longer and 12 shorter than its IPv6 length states.
  static function bytes_t hm_frame(tb_env e, int behav, int kind, bit [127:0] da, bit [127:0] next,
                                   bit [127:0] sa, int tag, bytes_t pay);
    tb_srv6 s = new;
    bytes_t f;
    int extra = e.rng.chance(40) ? 1 : e.rng.range(2, 130);
    s.sa  = sa;
    s.tag = 16'(tag);
    s.payload = pay;
    if (behav != 2) s.segs.push_back(next);
    s.segs.push_back(da);
    s.segments_left = s.segs.size() - 1;
    case (kind)
      // values whose low bits look valid, to catch a field cut short
      0: begin
        int le[4] = '{8, 9, 15, 255};
        s.last_entry = le[e.rng.range(0, 3)];
      end
      1: begin
        int sl[4] = '{0, 9, 16, 255};
        s.segments_left = sl[e.rng.range(0, 3)];
        if (s.segments_left == 0) s.segments_left = s.segs.size();
        s.da_from_list = 0;
        s.da = da;
      end
      2: s.hdr_ext_len = 2 * s.segs.size() - 2;
      3, 8: begin
        while (s.segs.size() < 8) s.segs.push_front({64'hfc00_000f_0000_0000, e.rng.next32(), 32'h0});
        s.segs[7] = da;
        if (behav != 2) s.segs[6] = next;
        s.segments_left = 7;
        if (kind == 3) s.tlv_bytes = 8;
      end
      4: s.length_delta = -(s.payload.size() + 8);
      6: begin
        s.da_from_list = 0;
        s.da = da;
        s.segs[s.segs.size()-1] = da ^ 128'h1;
      end
      7: begin
        if (behav == 2) s.segs.push_front({64'hfc00_000f_0000_0001, 64'h0});
        else begin
          s.segs[0] = da;
          s.segs[1] = next;
        end
        s.segments_left = (behav == 2) ? 1 : 0;
      end
      9: s.tlv_bytes = 16;
      10: s.payload.delete();
      11: begin
        for (int i = 0; i < extra; i++) s.payload.push_back(e.rng.next8());
        s.length_delta = -extra;
      end
      12: s.length_delta = extra;
      13: begin
        // an SRH of more than 192 bytes whose length in eight bits would look valid
        int hel[6] = '{24, 31, 47, 63, 127, 255};
        s.tlv_bytes = 8 * (hel[e.rng.range(0, 5)] + 1) - 8 - 16 * s.segs.size();
      end
      default: ;
    endcase
    f = s.build();
    if (kind == 5) begin
      int h = s.header_bytes();
      while (f.size() >= h) void'(f.pop_back());
    end
    return f;
  endfunction

  // A frame that is never looked up although its DA is a local SID
  static function bytes_t hm_unlooked(tb_env e, int kind, bit [127:0] da, bit [127:0] next);
    tb_srv6 s = new;
    bytes_t f;
    s.segs.push_back(next);
    s.segs.push_back(da);
    s.segments_left = 1;
    for (int i = 0; i < e.rng.range(64, 200); i++) s.payload.push_back(e.rng.next8());
    case (kind)
      0: begin
        // a VLAN tag ahead of the IPv6 EtherType
        f = s.build();
        f.insert(12, 8'h81);
        f.insert(13, 8'h00);
        f.insert(14, 8'h00);
        f.insert(15, 8'(e.rng.range(1, 255)));
        return f;
      end
      1: begin
        s.ip_next = 8'd17;
        s.length_delta = e.rng.chance(50) ? 64 : -40;
      end
      2: s.ip_version = 4'd4;
      3: begin
        f = s.build();
        while (f.size() > 64) void'(f.pop_back());
        return f;
      end
      4: s.ip_next = 8'd0;
      default: s.routing_type = 8'd3;
    endcase
    return s.build();
  endfunction

  // Every SRH and length fault on every behavior, on transit frames and on frames that are not looked up,
  // between contributions and under output backpressure. The ACL permits only the producers, so it would
  // drop the CREDIT and REPLICATE frames if it classified them. Replicate frames of exactly 32,768 bytes
  // must be copied.
  static task automatic hdr_matrix(tb_env e);
    tb_producer p;
    tb_producer r;
    bit [127:0] up2;
    bit [127:0] repl_da = e.repl_sid;
    bit [127:0] loc_da = 128'hfc00_000a_0001_0077_0000_0000_0000_0000;
    bit [127:0] next = 128'hfc00_000a_0009_0001_0000_0000_0000_0000;
    bytes_t rec;
    int edge_qids[$];
    int rounds = 3;
    void'($value$plusargs("rounds=%d", rounds));
    repl_da[63:56] = 8'd3;
    edge_qids = '{e.model.num_queues - 1, e.model.num_queues % 256};
    e.setup_engine(0);
    group(e, 3, 2, 128'hfc00_000d_0003_0000_0000_0000_0000_0000);
    e.cmd_("commit");
    e.sync();
    e.open_queue_(qcfg(1, 2, 4, 64), 0);
    e.open_queue_(qcfg(2, 2, 4, 128, OpMin, TypeS16, 0, DestUp, 2), 0);
    p = e.producer(1, 0);
    r = e.producer(2, 1);
    up2 = e.model.queues[2].cfg.up_prefix | 128'h1;
    push_n(rec, 2, 2);
    push_n(rec, e.model.queues[2].epoch, 2);
    push_n(rec, 1, 4);
    push_n(rec, 0, 8);

    // no rule at all: contributions are denied, CREDIT and REPLICATE frames are not classified
    for (int i = 0; i < 12; i++) begin
      bytes_t pay;
      for (int k = 0; k < e.rng.range(0, 200); k++) pay.push_back(e.rng.next8());
      case (i % 3)
        0: e.send(craft(e, p, p.seq, p.epoch, 64));
        1: e.send(hm_frame(e, 1, 9, repl_da | 128'(i), next, {e.rng.next32(), 96'h1}, 0, pay));
        default:
        e.send(hm_frame(e, 2, 8, e.credit_sid | (128'd2 << 56), next, up2, e.model.queues[2].epoch,
                        rec));
      endcase
      e.tick(e.rng.range(0, 20));
    end
    e.drain(600);
    e.check_counters(e.queues_used);

    // the producers permitted, every other source denied
    // each add timed with no lookups
    begin
      int cycles;
      timed_result(e, "acl_add prio=0 src=2001:db8:0:40::/64 qid=1-2 pid=0-1 permit", cycles);
      acl_time(e, "acl_add without lookups", cycles, 514);
      timed_result(e, $sformatf("acl_add prio=1 src=2001:db8:0:40::/64 qid=%0d-255 pid=0-0 permit",
                                e.model.num_queues - 1), cycles);
      acl_time(e, "acl_add without lookups", cycles, 514);
      timed_result(e, "acl_add prio=2 src=::/0 qid=0-255 pid=0-63 deny", cycles);
      acl_time(e, "acl_add without lookups", cycles, 514);
      timed_result(e, "acl_add prio=3 src=3fff::/16 qid=0-255 pid=0-63 deny", cycles);
      timed_result(e, "acl_del prio=3", cycles);
      acl_time(e, "acl_del", cycles, 2);
    end
    e.queues_used = '{0, 1, 2, e.model.num_queues - 1};
    e.cmd_("commit");
    e.sync();
    vary_headers(e, 1);
    for (int round = 0; round < rounds; round++) begin
      bytes_t frames[$];
      e.note($sformatf("hdr_matrix: round %0d", round));
      case (round % 3)
        0: begin
          stall_pattern(e, "random");
          e.ing.gap_pct = 0;
        end
        1: begin
          stall_pattern(e, "boundary");
          e.ing.gap_pct = 30;
        end
        default: begin
          stall_pattern(e, "alternate");
          e.ing.gap_pct = 0;
        end
      endcase
      for (int behav = 0; behav < 5; behav++)
        for (int kind = 0; kind < 14; kind++) begin
          bytes_t pay;
          bit [127:0] da;
          bit [127:0] sa = {e.rng.next32(), e.rng.next32(), 64'h1};
          int tag = e.rng.range(0, 65535);
          // a REDUCE length fault latches its queue, which the latching tests cover
          if (behav == 0 && kind >= 8 && kind != 13) continue;
          for (int k = 0; k < e.rng.range(0, 300); k++) pay.push_back(e.rng.next8());
          case (behav)
            0: begin
              tb_producer x = (kind % 2) ? r : p;
              da = x.da();
              sa = x.sa;
              tag = x.epoch;
              pay.delete();
              for (int k = 0; k < x.cfg.bytes; k++) pay.push_back(e.rng.next8());
              frames.push_back(hm_frame(e, behav, kind, da, x.next_sid, sa, tag, pay));
              continue;
            end
            1: da = repl_da | 128'(e.rng.next32());
            2: begin
              da = e.credit_sid | (128'd2 << 56) | 128'(e.rng.next32());
              sa = up2;
              tag = e.model.queues[2].epoch;
              pay = rec;
            end
            3: da = loc_da | {64'h0, e.rng.next32(), e.rng.next32()};
            default: da = {64'h2001_0db8_00ee_0000 | 64'(e.rng.range(0, 65535)), e.rng.next32(), 32'h0};
          endcase
          frames.push_back(hm_frame(e, behav, kind, da, next, sa, tag, pay));
        end
      for (int kind = 0; kind < 6; kind++) frames.push_back(hm_unlooked(e, kind, p.da(), p.next_sid));
      // qid at NumQueues, which must not reach queue 0, and the last queue, which is closed
      foreach (edge_qids[k]) begin
        tb_producer x = new;
        x.qid = edge_qids[k];
        x.pid = 0;
        x.sid = e.reduce_sid;
        x.next_sid = p.next_sid;
        x.sa = p.sa;
        frames.push_back(craft(e, x, 0, 1, 64));
        frames.push_back(e.credit_frame(edge_qids[k], 1, 1, up2));
      end
      // two beats, one byte into the second: looked up, and the SRH is cut
      frames.push_back(truncated(contribution(e, p.sa, p.next_sid, 1, 0, p.seq, p.epoch, 64), 65));
      frames.shuffle();
      set_limit(e, 1, 6);
      set_limit(e, 2, 6);
      e.traffic_on = 1;
      foreach (frames[i]) begin
        e.send(frames[i]);
        if (e.rng.chance(60)) e.tick(e.rng.range(1, 40));
      end
      e.run_traffic(100000);
      e.drain(1000);
      e.check_counters(e.queues_used);
    end

    // Replicate frames of exactly the replica buffer, with short and long headers, and one byte more
    stall_pattern(e, "bubble");
    e.ing.gap_pct = 0;
    for (int i = 0; i < 6; i++) begin
      bytes_t pay;
      int h = (i % 2) ? 190 : 94;
      for (int k = 0; k < 32768 - h; k++) pay.push_back(e.rng.next8());
      if (i >= 4) pay.push_back(8'h5a);
      e.send(hm_frame(e, 1, (i % 2) ? 8 : -1, repl_da | 128'(i), next, {e.rng.next32(), 96'h7}, 0, pay));
    end
    // a transit frame longer than the replica buffer that states more than it holds
    begin
      bytes_t pay;
      for (int k = 0; k < 33000; k++) pay.push_back(e.rng.next8());
      e.send(hm_frame(e, 4, 12, {64'h2001_0db8_00ee_ffff, 64'h0}, next, 128'h1, 0, pay));
    end
    e.drain(2000);
    e.finish();
  endtask

  // HELD BELOW THE LIMIT
  // Beats a Replicate frame takes in the output buffer: its header beats as received, then the payload
  // realigned to a beat boundary
  static function int hb_repl_beats(const ref bytes_t f);
    tb_hdr h = new(f);
    return (h.hdr_bytes + BeatBytes - 1) / BeatBytes + (f.size() - h.hdr_bytes + BeatBytes - 1) / BeatBytes;
  endfunction

  // One frame that must never wait at the input: a contribution with a credit, a CREDIT frame, or a frame
  // that one of the checks drops
  static function bytes_t hb_free_frame(tb_env e, tb_producer prods[$], bit [127:0] up2, int mark,
                                       bit two_beats = 0);
    tb_srv6 s = new;
    bytes_t f;
    tb_producer p = prods[e.rng.range(0, prods.size() - 1)];
    int pick = e.rng.range(0, 13);
    // two-beat frames only: a lookup every two cycles
    if (two_beats && pick >= 4 && pick <= 8) pick = 9 + pick % 5;
    if (pick < 3 && p.can_send() && !two_beats) return p.make(e.rng);
    case (pick)
      0, 1, 2, 3: f = e.credit_frame(2, e.model.queues[2].epoch, 1, up2);
      4: f = malformed(e, p, e.rng.range(0, 7));
      5: f = craft(e, p, p.seq, p.epoch + 1, p.cfg.bytes);
      6: begin
        f = craft(e, p, p.seq, p.epoch, p.cfg.bytes);
        put128(f, 22, {64'h2001_0db8_0bad_0000, 64'(mark)});
      end
      7: begin
        tb_producer x = new;
        x.qid = 3;
        x.pid = 0;
        x.sid = e.reduce_sid;
        x.next_sid = p.next_sid;
        x.sa = p.sa;
        f = craft(e, x, 0, 1, 64);
      end
      8: begin
        tb_producer x = new;
        x.qid = p.qid;
        x.pid = p.cfg.fanin;
        x.sid = e.reduce_sid;
        x.next_sid = p.next_sid;
        x.sa = p.sa;
        f = craft(e, x, 0, p.epoch, p.cfg.bytes);
      end
      9: begin
        s.segs.push_back({64'hfc00_000a_0001_0055, 32'(mark), 32'h0});
        s.segments_left = 0;
        for (int i = 0; i < e.rng.range(8, 50); i++) s.payload.push_back(e.rng.next8());
        f = s.build();
      end
      10, 11: begin
        // Replicate to an empty group, or stating more than the replica buffer holds
        bit [127:0] d = e.repl_sid;
        d[63:56] = (pick == 10) ? 8'd77 : 8'd3;
        d[31:0]  = 32'(mark);
        s.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
        s.segs.push_back(d);
        s.segments_left = 1;
        for (int i = 0; i < e.rng.range(0, 30); i++) s.payload.push_back(e.rng.next8());
        if (pick == 11) s.length_delta = 40000;
        f = s.build();
      end
      12: f = e.credit_frame(2, e.model.queues[2].epoch + 1, 1, up2);
      default: f = e.credit_frame(3, 1, 1, up2);
    endcase
    return f;
  endfunction

  // The output stops, and pass-through and Replicate frames of 31 beats in all wait for it, spread through
  // a run at the full input rate of frames that never wait: contributions while their credits last, CREDIT
  // frames and frames dropped by every non-latching check. The input must take every beat (Input
  // backpressure). One round also runs a table batch, whose commit waits for the output.
  static task automatic hold_below(tb_env e);
    tb_producer prods[$];
    bit [127:0] up2;
    int from[$];
    int to[$];
    string names[$];
    int rounds = 4;
    int run = 1500;
    int budget = 31;
    string release_by[4] = '{"none", "alternate", "bubble", "boundary"};
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("run=%d", run));
    void'($value$plusargs("budget=%d", budget));
    e.setup_engine();
    group(e, 3, 2, 128'hfc00_000d_0003_0000_0000_0000_0000_0000);
    e.cmd_("acl_add prio=10 src=2001:db8:bad::/48 qid=0-255 pid=0-63 deny");
    e.cmd_("commit");
    e.sync();
    e.open_queue_(qcfg(1, 2, 8, 64, OpSum, TypeU32), 0);
    begin
      tb_qcfg c = qcfg(2, 2, 4, 128, OpMax, TypeS32, 0, DestUp, 2);
      c.up_credits = 1;
      e.open_queue_(c, 0);
    end
    e.open_queue_(qcfg(3, 2, 2, 64), 0);
    e.cmd_("queue_close qid=3");
    e.sync();
    enable_queue(e, 3, 0);
    e.queues_used = '{1, 2, 3};
    foreach (e.producers[i]) if (e.producers[i].qid != 3) prods.push_back(e.producers[i]);
    set_limit(e, 1, -1);
    set_limit(e, 2, -1);
    e.repl_gids = '{3};
    up2 = e.model.queues[2].cfg.up_prefix;
    vary_headers(e, 1);
    e.ing.gap_pct = 0;
    e.ing.idle_pct = 0;
    e.record_kinds = 1;
    e.clear_port_log();
    e.port_log_on = 1;
    for (int round = 0; round < rounds; round++) begin
      bytes_t frames[$];
      int held_beats = 0;
      int held_frames = 0;
      int out_before;
      int mark = 1000 * round;
      // nothing of the traffic is left in the engine when the output stops
      stall_pattern(e, "none");
      e.drain(600);
      e.egr.ready_pct = 0;
      e.tick(20);
      out_before = e.egr.frames;
      // frames that never wait, in the order their producers made them
      while (frames.size() < run / 2) frames.push_back(hb_free_frame(e, prods, up2, mark++, round == 2));
      // pass-through and Replicate frames of 31 beats spread through them
      while (held_beats < budget) begin
        bytes_t f;
        int beats;
        if (round % 2 == 1 && e.rng.chance(50)) begin
          f = e.repl_frame();
          while (f.size() > 2 * BeatBytes + 40) void'(f.pop_back());
          put16(f, 18, f.size() - 54);
          beats = hb_repl_beats(f);
        end else begin
          f = plain_frame(e.rng, e.rng.range(14, 4 * BeatBytes), e.rng.chance(50) ? 16'h0800 : 16'h86dd,
                          mark++);
          beats = (f.size() + BeatBytes - 1) / BeatBytes;
        end
        if (held_beats + beats > budget) continue;
        held_beats += beats;
        held_frames++;
        frames.insert(e.rng.range(0, frames.size()), f);
      end
      from.push_back(e.log_stall.size());
      names.push_back($sformatf("round%0d", round));
      foreach (frames[i]) e.send(frames[i]);
      if (round == 2) begin
        int cycles;
        e.tick(40);
        timed_result(e, "acl_add prio=100 src=3fff:1::/64 qid=0-255 pid=0-63 deny", cycles);
        acl_time(e, "acl_add with lookups", cycles, 1026);
        e.cmd_($sformatf("sid_add fc00:e:%0x::/64 behav=LOCATOR arg=none", round));
        e.cmd_("commit");
      end
      while (e.tx_q.size() > 0 || !e.ing.idle()) e.tick();
      to.push_back(e.log_stall.size());
      e.tick(200);
      if (e.egr.frames != out_before) e.error("TB: hold_below: a frame left while the output was stopped");
      $display("HOLD_BELOW round=%0d held_frames=%0d held_beats=%0d frames=%0d cycles=%0d", round,
               held_frames, held_beats, frames.size(), to[round] - from[round]);
      stall_pattern(e, release_by[round%4]);
      e.drain(1000);
      e.sync();
    end
    stall_pattern(e, "none");
    e.drain(1000);
    e.port_log_on = 0;
    foreach (names[k]) stall_figures(e, names[k], from[k], to[k]);
    stall_figures(e, "all", 0, e.log_stall.size(), 0);
    e.finish();
  endtask

  // Replicate frames that wait in the output buffer because the replica buffer is full: a frame of 32 KB
  // or a line or two less has sent the first beat of its first copy when the output stops. Fifteen
  // two-beat Replicate frames follow, 30 beats held at the ports, so the input must take them all (Input
  // backpressure).
  static task automatic hold_repl(tb_env e);
    bit [127:0] child0 = 128'hfc00_000d_0005_0000_0000_0000_0000_0000;
    bit [127:0] repl_da = e.repl_sid;
    int from[$];
    int to[$];
    string names[$];
    int followers = 15;
    void'($value$plusargs("followers=%d", followers));
    repl_da[63:56] = 8'd5;
    e.setup_engine();
    group(e, 5, 2, child0);
    e.cmd_("commit");
    e.sync();
    e.ing.gap_pct = 0;
    e.record_kinds = 1;
    e.clear_port_log();
    e.port_log_on = 1;
    for (int round = 0; round < 3; round++) begin
      tb_srv6 s = new;
      longint unsigned start;
      stall_pattern(e, "none");
      e.drain(300);
      s.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
      s.segs.push_back(repl_da | 128'(round));
      s.segments_left = 1;
      // 32,768 bytes, less 0, 64 or 128, so the buffer keeps almost nothing free
      for (int k = 0; k < 32768 - 94 - 64 * round; k++) s.payload.push_back(e.rng.next8());
      e.stall_da = child0;
      e.stall_da_on = 1;
      e.send(s.build());
      wait_stall(e, "the first copy");
      e.tick(50);
      from.push_back(e.log_stall.size());
      names.push_back($sformatf("full%0d", round));
      for (int i = 0; i < followers; i++) begin
        tb_srv6 t = new;
        t.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
        t.segs.push_back(repl_da | 128'(1000 * round + i + 16));
        t.segments_left = 1;
        for (int k = 0; k < e.rng.range(1, 34); k++) t.payload.push_back(e.rng.next8());
        e.send(t.build());
      end
      start = e.cycle;
      while ((e.tx_q.size() > 0 || !e.ing.idle()) && e.cycle - start < 3000) e.tick();
      to.push_back(e.log_stall.size());
      $display("HOLD_REPL round=%0d taken=%0d of %0d stall_run=%0d", round,
               followers - e.tx_q.size() - (e.ing.idle() ? 0 : 1), followers, e.ing.stall_run);
      stall_pattern(e, "none");
      e.drain(1000);
    end

    // Replicate frames that fail the length check at tlast leave at their discard, so thirty of them
    // behind a waiting pass-through frame must not hold the input either
    for (int round = 0; round < 2; round++) begin
      longint unsigned start;
      stall_pattern(e, "none");
      e.drain(300);
      e.egr.ready_pct = 0;
      e.tick(20);
      from.push_back(e.log_stall.size());
      names.push_back($sformatf("discard%0d", round));
      e.send(plain_frame(e.rng, e.rng.range(260, 320), 16'h0800, 32'hd15c_0000 + round));
      for (int i = 0; i < 30; i++) begin
        tb_srv6 t = new;
        t.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
        t.segs.push_back(repl_da | 128'(2000 * (round + 1) + i));
        t.segments_left = 1;
        for (int k = 0; k < e.rng.range(2, 34); k++) t.payload.push_back(e.rng.next8());
        t.length_delta = round ? 1 : -1;
        e.send(t.build());
      end
      start = e.cycle;
      while ((e.tx_q.size() > 0 || !e.ing.idle()) && e.cycle - start < 3000) e.tick();
      to.push_back(e.log_stall.size());
      $display("HOLD_REPL discard round=%0d left=%0d stall_run=%0d", round, e.tx_q.size(), e.ing.stall_run);
      stall_pattern(e, "none");
      e.drain(1000);
    end
    e.port_log_on = 0;
    foreach (from[k]) stall_figures(e, names[k], from[k], to[k], 0);
    e.finish();
  endtask

  // RESET AND ACCESS TIMING
  // Issues one request on its channel and checks the edge that takes it: the second after it is presented,
  // or the fourth after rst_ni rises for one presented in the first cycle after it (Reset and
  // initialization).
  static task automatic timed_access(tb_env e, tb_axil_req r, string what);
    if (r.write) e.axil.wq.push_back(r);
    else e.axil.rq.push_back(r);
    while (!r.done) e.tick();
    timed_check(e, r, what);
  endtask

  static function void timed_check(tb_env e, tb_axil_req r, string what);
    longint unsigned due = (r.start_cycle == e.reset_end_cycle) ? r.start_cycle + 3 : r.start_cycle + 2;
    if (r.aborted) begin
      e.error($sformatf("TB: %s was cut by a reset", what));
      return;
    end
    if (r.write && r.aw_cycle != r.w_cycle)
      e.error($sformatf("%s: address taken at +%0d and data at +%0d after it was presented", what,
                        r.aw_cycle - r.start_cycle, r.w_cycle - r.start_cycle));
    else if (r.taken() != due)
      e.error($sformatf("%s: taken %0d edges after it was presented at cycle %0d, expected %0d", what,
                        r.taken() - r.start_cycle, r.start_cycle, due - r.start_cycle));
    if (r.resp != 0) e.error($sformatf("%s: response %0d", what, r.resp));
  endfunction

  static function tb_axil_req axil_req(bit write, bit [11:0] addr, bit [31:0] data = 0);
    tb_axil_req r = new;
    r.write = write;
    r.addr  = addr;
    r.data  = data;
    return r;
  endfunction

  // A command written word by word, each word timed
  static task automatic timed_cmd(tb_env e, string text);
    tb_cmd c = new;
    c.parse(text);
    e.fill_defaults(c);
    c.tag = e.cmd_tag;
    e.cmd_tag = (e.cmd_tag + 1) & 16'hffff;
    e.model.issue_cmd(c);
    c.encode();
    e.outstanding.push_back(c);
    foreach (c.words[i]) timed_access(e, axil_req(1, RegCmdFifo, c.words[i]), {"CMD_FIFO word of ", text});
  endtask

  // Reset in mid-traffic, twice. A read and a write presented in the first cycle after it are taken at the
  // fourth edge, and every later access at the second, during the walk, under traffic and with the
  // response channels back-pressured. No result is posted while INIT_BUSY reads 1, VERSION reads 0, and
  // the group table and the queues are empty after the walk: Replicate frames to a group set before the
  // reset are unmatched, and contributions to a queue opened before it are inactive.
  static task automatic reset_access(tb_env e);
    bit [127:0] repl_da = e.repl_sid;
    repl_da[63:56] = 8'd3;
    for (int round = 0; round < 2; round++) begin
      tb_axil_req first_r = axil_req(0, RegStatus);
      tb_axil_req first_w = axil_req(1, RegScratch, 32'h5a5a_0000 + round);
      tb_producer p;
      bit busy = 1;
      int polls = 0;
      e.axil.bready_pct = 100;
      e.axil.rready_pct = 100;
      // the local SIDs and the rule are set up again after each reset
      if (round == 0) e.setup_engine();
      group(e, 3, 2, 128'hfc00_000d_0003_0000_0000_0000_0000_0000);
      e.cmd_("commit");
      e.sync();
      e.open_queue_(qcfg(1, 2, 4, 64, OpSum, TypeU32, 0, DestUp, 1), -1);
      p = e.producer(1, 0);
      e.repl_gids = '{3};
      e.w_pass = 30;
      e.w_repl = 20;
      e.egr.ready_pct = round ? 40 : 100;
      e.traffic_on = 1;
      e.tick(e.rng.range(1000, 2500));
      // the second reset is low across a single rising edge
      e.armed_r.push_back(first_r);
      e.armed_w.push_back(first_w);
      @(negedge e.vif.clk);
      e.vif.rst_n = 1'b0;
      if (round == 0) e.tick(6);
      @(negedge e.vif.clk);
      e.vif.rst_n = 1'b1;
      // a frame offered from the first cycle after reset waits for the walk
      e.send(plain_frame(e.rng, 150, 16'h0800, 32'hfeed_0000 + round));
      while (!first_r.done || !first_w.done) e.tick();
      if (first_r.start_cycle != e.reset_end_cycle || first_w.start_cycle != e.reset_end_cycle)
        e.error("TB: the first accesses were not presented in the first cycle after reset");
      timed_check(e, first_r, "STATUS read in the first cycle after reset");
      timed_check(e, first_w, "SCRATCH write in the first cycle after reset");
      if (!first_r.rdata[0]) e.error("STATUS.INIT_BUSY reads 0 in the first cycle after reset");

      // during the walk: every access at the second edge, VERSION 0, and a command that waits
      begin
        tb_axil_req r = axil_req(0, RegVersion);
        timed_access(e, r, "VERSION read during the walk");
        if (r.rdata != 0) e.error($sformatf("VERSION reads %0d after reset", r.rdata));
        r = axil_req(0, RegScratch);
        timed_access(e, r, "SCRATCH read during the walk");
        if (r.rdata != first_w.data)
          e.error($sformatf("SCRATCH reads 0x%08x after the first write", r.rdata));
      end
      timed_cmd(e, "commit");
      while (busy) begin
        tb_axil_req r = axil_req(0, RegStatus);
        timed_access(e, r, "STATUS read during the walk");
        busy = r.rdata[0];
        polls++;
        if (busy && r.rdata[2]) e.error("STATUS.RESULT_VALID reads 1 while INIT_BUSY reads 1");
        if (busy && e.seen_ready && e.first_ready_cycle < r.start_cycle)
          e.error("s_axis_tready was high while STATUS.INIT_BUSY still reads 1");
        if (busy && e.seen_out_valid && e.first_out_valid_cycle < r.start_cycle)
          e.error("m_axis_tvalid was high while STATUS.INIT_BUSY still reads 1");
        if (e.cycle - e.reset_end_cycle > 20000) begin
          e.error("the initialization walk does not end");
          break;
        end
      end
      e.note($sformatf("reset_access: walk ended after %0d STATUS reads", polls));
      e.sync();

      // tables and queues are empty: set up again without the group and without the queue, and in the
      // second round without the rule, so the contributions are denied rather than inactive
      e.setup_engine(round == 0);
      for (int i = 0; i < 6; i++) begin
        tb_srv6 s = new;
        s.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
        s.segs.push_back(repl_da | 128'(i));
        s.segments_left = 1;
        for (int k = 0; k < e.rng.range(1, 200); k++) s.payload.push_back(e.rng.next8());
        e.send(s.build());
        e.send(craft(e, p, i, 1, 64));
      end
      e.drain(500);
      e.queues_used = '{1};
      e.check_counters(e.queues_used);
      if (round == 1) begin
        e.cmd_("acl_add prio=255 src=::/0 qid=0-255 pid=0-63 permit");
        e.cmd_("commit");
        e.sync();
      end

      // later accesses under traffic, with the responses back-pressured
      e.open_queue_(qcfg(2, 2, 4, 128, OpXor, TypeU32, 0, DestSink, 2), -1);
      e.w_pass = 30;
      e.w_repl = 0;
      e.egr.ready_pct = 60;
      e.traffic_on = 1;
      e.axil.bready_pct = 50;
      e.axil.rready_pct = 50;
      for (int i = 0; i < 40; i++) begin
        bit [11:0] addrs[6] = '{RegId, RegStatus, RegScratch, RegVersion, RegCmdSpace, RegIrqEnable};
        e.tick(e.rng.range(0, 30));
        case (e.rng.range(0, 3))
          0: timed_access(e, axil_req(1, RegScratch, e.rng.next32()), "SCRATCH write");
          1: timed_cmd(e, "stat_read global=1 id=FramesIn");
          default: timed_access(e, axil_req(0, addrs[e.rng.range(0, 5)]), "register read");
        endcase
      end
      e.axil.bready_pct = 100;
      e.axil.rready_pct = 100;
      e.sync();
      set_limit(e, 2, 20);
      set_limit(e, 1, 0);
      e.w_pass = 0;
      e.run_traffic(100000);
      e.drain(1000);
      e.check_counters(e.queues_used);
    end
    e.finish();
  endtask

  // CHECK ORDER ON A DRAINING QUEUE
  // A replay is held by its queue's aggregate, stopped on m_axis after beat 0. Frames decided meanwhile are
  // counted by the first check they fail (Checks and errors): a pid at or above the fan-in and a denied
  // source as ACL deny, a malformed SRH as such, and every other contribution and CREDIT frame as inactive,
  // whatever its tag, seq, length or source. None of them latches the queue.
  static task automatic drain_order(tb_env e);
    tb_qcfg a = qcfg(1, 2, 2, 1024, OpSum, TypeS32, 0, DestUp, 1);
    int ids[$] = '{CntErrAclDeny, CntErrInactive, CntErrStale, CntErrLength, CntErrSeq, CntErrNoCredit,
                   CntContribOk, CntCreditIn};
    tb_producer p0;
    tb_producer p1;
    int epoch = 1;
    a.up_credits = 100;
    e.setup_engine();
    e.cmd_("acl_add prio=10 src=2001:db8:bad::/48 qid=0-255 pid=0-63 deny");
    e.cmd_("commit");
    e.sync();
    e.parent_on = 0;
    e.open_queue_(a, 0);
    e.open_queue_(qcfg(2, 2, 4, 64), 0);
    p0 = e.producer(1, 0);
    p1 = e.producer(1, 1);
    for (int iter = 0; iter < 3; iter++) begin
      longint unsigned counts0[$];
      longint unsigned counts1[$];
      longint unsigned mal0;
      longint unsigned mal1;
      int expect_delta[$] = '{3, 10, 0, 0, 0, 0, 2, 0};  // the two contributions of the held aggregate
      bytes_t f;
      bit [127:0] up = e.model.queues[1].cfg.up_prefix;
      bit [31:0] status;
      foreach (ids[k]) begin
        longint unsigned v;
        read_counter(e, 1, ids[k], v);
        counts0.push_back(v);
      end
      begin
        tb_cmd c;
        e.cmd("stat_read global=1 id=ErrMalformed", c);
        e.sync();
        mal0 = c.got_data;
      end
      e.stall_da = p0.next_sid;
      e.stall_da_on = 1;
      e.send(p0.make(e.rng));
      e.send(p1.make(e.rng));
      wait_stall(e, "the aggregate");
      epoch++;
      e.cmd_($sformatf("queue_replay qid=1 epoch=%0d", epoch));
      e.tick(e.rng.range(100, 300));
      e.model.queues[1].drain_held = 1;
      // ACL deny: pid at the fan-in at either epoch, and a denied source
      begin
        tb_producer x = new;
        x.qid = 1;
        x.pid = a.fanin;
        x.sid = e.reduce_sid;
        x.next_sid = p0.next_sid;
        x.sa = p0.sa;
        e.send(craft(e, x, 0, epoch - 1, a.bytes));
        e.send(craft(e, x, 0, epoch, a.bytes));
      end
      f = craft(e, p1, p1.seq, epoch - 1, a.bytes);
      put128(f, 22, {64'h2001_0db8_0bad_0001, 64'h1});
      e.send(f);
      e.send(malformed(e, p0, e.rng.range(0, 7)));
      // inactive: old and new epoch, another tag, a stated length, a gap and a repeat
      e.send(craft(e, p0, p0.seq, epoch - 1, a.bytes));
      e.send(craft(e, p1, 0, epoch, a.bytes));
      e.send(craft(e, p0, p0.seq, epoch + 7, a.bytes));
      e.send(craft(e, p1, p1.seq, epoch - 1, 64));
      e.send(craft(e, p0, p0.seq + 3, epoch - 1, a.bytes));
      e.send(craft(e, p1, p1.seq - 1, epoch - 1, a.bytes));
      // inactive CREDIT frames: the live tag, the new one, a source outside up, a stated length
      e.send(e.credit_frame(1, epoch - 1, 2, up));
      e.send(e.credit_frame(1, epoch, 2, up));
      e.send(e.credit_frame(1, epoch - 1, 2, 128'h2001_0db8_00aa_0000_0000_0000_0000_0000));
      f = e.credit_frame(1, epoch - 1, 2, up);
      for (int i = 0; i < 8; i++) f.push_back(8'h0);
      put16(f, 18, get16(f, 18) + 8);
      e.send(f);
      wait_sent(e);
      e.tick(100);
      e.rd(RegStatus, status);
      if (status[2])
        e.error("TB: drain_order: the replay returned while its aggregate was stopped on m_axis");
      e.model.queues[1].drain_held = 0;
      e.egr.ready_pct = 100;
      e.sync();
      foreach (ids[k]) begin
        longint unsigned v;
        read_counter(e, 1, ids[k], v);
        counts1.push_back(v);
      end
      begin
        tb_cmd c;
        e.cmd("stat_read global=1 id=ErrMalformed", c);
        e.sync();
        mal1 = c.got_data;
      end
      foreach (ids[k])
        if (counts1[k] - counts0[k] != expect_delta[k])
          e.error($sformatf("drain_order round %0d: %s of q1 grew by %0d, expected %0d", iter,
                            cnt_name(ids[k]), counts1[k] - counts0[k], expect_delta[k]));
      if (mal1 - mal0 != 1)
        e.error($sformatf("drain_order round %0d: ErrMalformed grew by %0d, expected 1", iter,
                          mal1 - mal0));
      foreach (e.producers[i]) if (e.producers[i].qid == 1) e.producers[i].restart(epoch);
      set_limit(e, 1, 4);
      set_limit(e, 2, 4);
      e.run_traffic(50000);
      e.drain(500);
    end
    e.finish();
  endtask

  // COMMANDS, TABLE VERSIONS AND QUEUE STATE
  static function bit [127:0] child_sid(int gid, int tag, int i);
    return {16'hfc00, 16'h000d, 16'(gid), 16'(tag), 16'(i), 48'h0};
  endfunction

  static function string group_text(int gid, int base, int count, int tag);
    string text = $sformatf("group_set gid=%0d base=%0d", gid, base);
    for (int i = 0; i < count; i++) text = {text, " child=", ip6_str(child_sid(gid, tag, i))};
    return text;
  endfunction

  // frame to a SID with a gid in its ARG, SL 1
  static function bytes_t sid_frame(tb_env e, bit [127:0] sid, int gid, int bytes);
    tb_srv6 s = new;
    bit [127:0] d = sid;
    d[63:56] = 8'(gid);
    d[31:0]  = 32'(e.pass_mark++);
    s.segs.push_back(128'hfc00_000a_0009_0001_0000_0000_0000_0000);
    s.segs.push_back(d);
    s.segments_left = 1;
    for (int i = 0; i < bytes; i++) s.payload.push_back(e.rng.next8());
    return s.build();
  endfunction

  // one RES_HDR read; taken is the cycle in which the engine took it
  static task automatic read_result(tb_env e, output bit [31:0] hdr, output longint unsigned taken);
    tb_axil_req r = new;
    r.write = 0;
    r.addr  = RegResHdr;
    e.axil.rq.push_back(r);
    while (!r.done) e.tick();
    hdr   = r.rdata;
    taken = r.ar_cycle;
  endtask

  // a popped result that must be the one of c; the model applies it
  static task automatic take_result(tb_env e, tb_cmd c, bit [31:0] hdr);
    c.got_status = hdr[23:16];
    if (hdr[27:24] != c.opcode || hdr[15:0] != 16'(c.tag))
      e.error($sformatf("result 0x%08x is not the one of '%s' (tag %0d)", hdr, c.text, c.tag));
    else if (c.got_status != c.exp_status)
      e.error($sformatf("'%s' returned status %0d, expected %0d", c.text, c.got_status, c.exp_status));
    else e.model.cmd_done(c);
  endtask

  // a command object written without waiting for its result
  static task automatic raw_obj(tb_env e, tb_cmd c);
    bit [1:0] resp;
    e.fill_defaults(c);
    c.tag = e.cmd_tag;
    e.cmd_tag = (e.cmd_tag + 1) & 16'hffff;
    e.model.issue_cmd(c);
    c.encode();
    foreach (c.words[i]) begin
      e.axil_write(RegCmdFifo, c.words[i], resp);
      if (resp != 2'b00) e.error($sformatf("CMD_FIFO write of '%s' returned %0d", c.text, resp));
    end
  endtask

  static function int replicas_out(tb_env e);
    return e.out_count.exists("replica") ? e.out_count["replica"] : 0;
  endfunction

  // A commit waits for the last copy of every Replicate frame and local aggregate of the old version.
  // Even rounds hold the copies of a Replicate frame, odd rounds those of a local queue's aggregate, on a
  // stopped output while a group_set moves the group to new child entries and a commit is written. Once
  // the commit's result has been read, the old entries are written again for another group, which the
  // fabric manager may do at that point, so a copy made from them after the result has the wrong DA.
  static task automatic commit_copies(tb_env e);
    int rounds = 6;
    int base[2];
    int count[2];
    int tag = 1;
    int area = 0;
    int flipped_first = 0;
    tb_qcfg a = qcfg(1, 1, 2, 512, OpSum, TypeU32, 0, DestLocal, 1);
    tb_producer p;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    for (int k = 0; k < 2; k++) begin
      base[k]  = 1000 + 16 * area++;
      count[k] = e.rng.range(3, 8);
      e.cmd_(group_text(5 + k, base[k], count[k], tag++));
    end
    e.cmd_("commit");
    e.sync();
    a.local_gid = 6;
    e.open_queue_(a, 0);
    p = e.producer(1, 0);
    for (int r = 0; r < rounds; r++) begin
      int k = r % 2;
      int gid = 5 + k;
      int old_base = base[k];
      int old_count = count[k];
      int want;
      int copies0 = replicas_out(e);
      bit [31:0] hdr;
      bit got = 0;
      bit early = 0;
      longint unsigned taken;
      longint unsigned left_cycle = 0;
      longint unsigned stop;
      tb_cmd g;
      tb_cmd commit;

      // the copies wait for a stopped output
      e.egr.stall_mode = StallRandom;
      e.egr.ready_pct = 0;
      if (k == 0) e.send(sid_frame(e, e.repl_sid, gid, e.rng.range(200, 1500)));
      else begin
        stop = e.cycle + 20000;
        while (p.used >= p.credits && e.cycle < stop) e.tick(8);
        if (p.used >= p.credits) e.finish_fail("TB: the producer of the local queue has no credit");
        e.send(p.make(e.rng));
      end
      wait_sent(e);
      e.tick(e.rng.range(100, 300));

      // the group moves, and the commit must wait for the old copies
      base[k]  = 1000 + 16 * area++;
      count[k] = e.rng.range(1, 8);
      raw_cmd(e, group_text(gid, base[k], count[k], tag++), g);
      pop_result(e, g);
      raw_cmd(e, "commit", commit);
      for (int i = 0; i < 6 && !got; i++) begin
        e.tick(e.rng.range(150, 300));
        read_result(e, hdr, taken);
        if (hdr[31]) begin
          got = 1;
          // a local aggregate not yet in the replica buffer at the flip takes the new group
          if (k == 0)
            e.error($sformatf(
                    "round %0d: commit result posted while %0d copies of a Replicate frame of the old version wait for m_axis",
                    r,
                    old_count
                    ));
          early = 1;
          flipped_first++;
          take_result(e, commit, hdr);
        end
      end
      if (replicas_out(e) != copies0) e.error($sformatf("round %0d: a copy left while m_axis_tready was low", r));

      // released: the result only once the last copy has been taken on m_axis. No other frame follows
      // the copies, so the last output beat is the last copy's.
      want = early ? count[k] : old_count;
      case (e.rng.range(0, 3))
        0: e.egr.ready_pct = e.rng.range(20, 70);
        1: e.egr.stall_mode = StallBubble;
        2: e.egr.stall_mode = StallBeat1;
        default: e.egr.stall_mode = StallAlternate;
      endcase
      if (e.egr.stall_mode != StallRandom) e.egr.ready_pct = 100;
      stop = e.cycle + 40000;
      while (!got && e.cycle < stop) begin
        read_result(e, hdr, taken);
        if (left_cycle == 0 && replicas_out(e) - copies0 >= want) left_cycle = e.egr.last_beat_cycle;
        if (hdr[31]) begin
          got = 1;
          if (left_cycle == 0 || taken <= left_cycle)
            e.error($sformatf(
                    "round %0d: commit result read at cycle %0d, when %0d of the %0d copies of the old version had left (last at cycle %0d)",
                    r,
                    taken,
                    replicas_out(e) - copies0,
                    want,
                    left_cycle
                    ));
          take_result(e, commit, hdr);
          e.rd(RegResData0, hdr);
          if (hdr != e.model.version)
            e.error($sformatf("round %0d: commit returned version %0d, expected %0d", r, hdr,
                              e.model.version));
        end
      end
      if (!got) e.finish_fail($sformatf("round %0d: no commit result", r));

      // the old child entries are free now and are written for group 7
      raw_cmd(e, group_text(7, old_base, old_count, tag++), g);
      pop_result(e, g);
      e.cmd_("commit");
      e.sync();
      e.note($sformatf("round %0d: %0d copies, commit result read at %0d, last copy at %0d", r, want,
                       taken, left_cycle));
      e.egr.stall_mode = StallRandom;
      e.egr.ready_pct  = 100;
      e.drain(500);
    end
    $display("COMMIT_COPIES rounds=%0d local_after_flip=%0d", rounds, flipped_first);
    e.finish();
  endtask

  // Rejected commands change nothing: a delete with a bit below its length, adds that are duplicates,
  // carry a bit below the length, a wrong layout or one word too many, group_set with a length that
  // disagrees with its count, acl_add and acl_del one word too long, a queue_open one word too long, and a
  // commit of two words. Then fields that the BAD_PARAM list does not name are taken: a guard base past
  // the guard memory for a queue that is not signed saturating, credit_batch of slots/2 rounded down with
  // odd slots, and an up prefix with bits set below its length.
  static task automatic cmd_reject(tb_env e);
    bit [127:0] s30 = 128'hfc00_000a_0030_0000_0000_0000_0000_0000;
    bit [127:0] s31 = 128'hfc00_000a_0031_0000_0000_0000_0000_0000;
    bit [127:0] s32 = 128'hfc00_000a_0032_0000_0000_0000_0000_0000;
    bit [127:0] s33 = 128'hfc00_000a_0033_0000_0000_0000_0000_0000;
    bit [127:0] deny_sa = 128'h2001_0db8_0000_0093_0000_0000_0000_0001;
    bit [127:0] transit[3] = '{s31, s32, s33};
    tb_qcfg a = qcfg(1, 2, 4, 64);
    tb_qcfg gq = qcfg(4, 2, 4, 128, OpSum, TypeU32, 1, DestSink, 2);
    tb_qcfg oq = qcfg(5, 2, 5, 64, OpMax, TypeS32, 0, DestSink, 2);
    tb_qcfg uq = qcfg(6, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1);
    tb_producer p;
    tb_producer x = new;
    e.setup_engine();
    e.open_queue_(a, 16);
    e.cmd_(group_text(5, 1200, 2, 1));
    e.cmd_("sid_add fc00:a:30::/48 behav=REPLICATE arg=gid:8");
    e.cmd_("acl_add prio=20 src=2001:db8:0:93::/64 qid=0-255 pid=0-63 deny");
    e.cmd_("commit");
    e.sync();
    e.w_pass = 30;
    e.traffic_on = 1;

    // SID table, groups, ACL and queues
    e.cmd_("sid_del fc00:a:30:1::/48");
    e.cmd_("sid_del fc00:a:30::/48 len=5");
    e.cmd_("sid_add fc00:a:30::/48 behav=LOCATOR arg=none");
    e.cmd_("sid_add fc00:a:30::/48 behav=CREDIT arg=qid:8");
    e.cmd_("sid_add fc00:a:31:1::/48 behav=LOCATOR arg=none");
    e.cmd_("sid_add fc00:a:32::/48 behav=LOCATOR arg=none len=6");
    e.cmd_("sid_add fc00:a:33::/48 behav=LOCATOR arg=gid:8");
    e.cmd_({group_text(5, 1200, 3, 2), " len=15"});
    e.cmd_({group_text(5, 1200, 3, 3), " len=13"});
    e.cmd_("acl_del prio=20 len=3");
    e.cmd_("acl_add prio=21 src=2001:db8:0:95::/64 qid=0-255 pid=0-63 deny len=6");
    e.cmd_("acl_del prio=21");
    e.cmd_("queue_open qid=3 fanin=2 slots=4 bytes=64 len=11");
    e.cmd_("commit");
    e.sync();

    // Replicate frames still go to the old children, the rejected adds left no prefix, the deny rule
    // is live and queue 3 is closed
    p = e.producer(1, 0);
    x.qid = 3;
    x.pid = 0;
    x.sid = e.reduce_sid;
    x.next_sid = 128'hfc00_000c_0000_0003_0000_0000_0000_0000;
    x.sa = 128'h2001_0db8_0000_0040_0000_0003_0000_0000;
    for (int i = 0; i < 6; i++) begin
      bytes_t f = craft(e, p, p.seq, p.epoch, 64);
      put128(f, 22, deny_sa);
      e.tick(e.rng.range(20, 200));
      e.send(sid_frame(e, s30, 5, e.rng.range(0, 300)));
      e.send(sid_frame(e, transit[i%3], 0, e.rng.range(0, 100)));
      e.send(f);
      if (i < 2) e.send(craft(e, x, i, 1, 64));
    end
    e.tick(2000);

    // the refused adds now succeed, and a commit of the wrong length makes nothing live
    e.cmd_("sid_add fc00:a:31::/48 behav=LOCATOR arg=none");
    e.cmd_("sid_add fc00:a:32::/48 behav=LOCATOR arg=none");
    e.cmd_("sid_add fc00:a:33::/48 behav=LOCATOR arg=none");
    e.cmd_("acl_add prio=21 src=2001:db8:0:95::/64 qid=0-255 pid=0-63 deny");
    e.cmd_("commit len=2");
    e.sync();
    e.expect_reg(RegVersion, e.model.version);
    for (int i = 0; i < 6; i++) begin
      e.tick(e.rng.range(20, 200));
      e.send(sid_frame(e, transit[i%3], 0, e.rng.range(0, 100)));
    end
    e.tick(1500);
    e.cmd_("commit");
    e.sync();
    for (int i = 0; i < 6; i++) begin
      e.tick(e.rng.range(20, 200));
      e.send(sid_frame(e, transit[i%3], 0, e.rng.range(0, 100)));
      e.send(sid_frame(e, s30, 5, e.rng.range(0, 300)));
    end

    // fields outside the BAD_PARAM list
    gq.guard_base = GuardLines - 1;
    e.open_queue_(gq, 10);
    e.cmd_("queue_open qid=5 fanin=2 slots=5 bytes=64 credit_batch=3");
    e.open_queue_(oq, 12);
    uq.up_prefix = 128'hfc00_000a_0009_0006_0000_0000_0000_0000;
    uq.up_plen = 48;
    e.open_queue_(uq, 12);
    e.open_queue_(qcfg(3, 2, 4, 64, OpXor, TypeU16), 8);
    e.run_traffic(60000);
    // parent credit records from inside the /48 but outside its /64, and from outside the /48
    e.send(e.credit_frame(6, uq.epoch, 2, 128'hfc00_000a_0009_0077_0000_0000_0000_0000));
    e.send(e.credit_frame(6, uq.epoch, 2, 128'hfc00_000a_0008_0006_0000_0000_0000_0000));
    e.queues_used = '{1, 3, 4, 5, 6};
    e.finish();
  endtask

  // Queue commands are not versioned. Inside an open batch a replay, a close and an open take effect at
  // their results, before the commit. Behind a commit that waits for the output, a close, a replay and an
  // open run only after the commit's result, so contributions decided meanwhile meet the old queue state:
  // those to the open queues are combined and their aggregates leave, a new-epoch one is stale, and one
  // to the queue being opened is inactive. Each of these counts is read and compared exactly.
  static task automatic queue_cmd_order(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64);
    tb_qcfg b = qcfg(2, 2, 4, 128, OpXor, TypeU32, 0, DestSink, 2);
    tb_qcfg c3 = qcfg(3, 2, 4, 64, OpMax, TypeS16, 0, DestSink, 1, 7);
    bit [127:0] pfx = 128'hfc00_000a_0040_0000_0000_0000_0000_0000;
    bit [127:0] transit = 128'hfc00_000a_0041_0000_0000_0000_0000_0000;
    int rounds = 2;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    e.open_queue_(a, 0);
    e.open_queue_(b, 0);
    e.traffic_on = 1;
    for (int r = 0; r < rounds; r++) begin
      int epoch_b = 20 + 2 * r;
      longint unsigned ok1;
      longint unsigned ok2;
      longint unsigned sent1;
      longint unsigned sent2;
      longint unsigned stale2;
      longint unsigned inact3;
      longint unsigned v;
      tb_cmd g;
      tb_cmd commit;
      tb_cmd close1;
      tb_cmd replay2;
      tb_cmd open3;
      tb_producer x = new;
      tb_producer p;

      // inside a batch: a pending LOCATOR, then queue commands that act at once
      e.cmd_($sformatf("sid_add %s/64 behav=LOCATOR arg=none", ip6_str(pfx + (128'(r) << 64))));
      e.sync();
      e.replay(1, 2 + r);
      set_limit(e, 1, 8);
      e.cmd_("queue_close qid=2");
      e.sync();
      b.epoch = epoch_b - 1;
      b.op = (r % 2) ? OpAnd : OpOr;
      e.open_queue_(b, 8);
      for (int i = 0; i < 4; i++) begin
        e.tick(e.rng.range(10, 100));
        e.send(transit_frame(e, pfx + (128'(r) << 64), 0, 40 * r + i));
      end
      wait_producers_done(e, 1);
      wait_producers_done(e, 2);
      e.drain(500);
      e.cmd_("commit");
      e.sync();
      for (int i = 0; i < 4; i++) e.send(transit_frame(e, pfx + (128'(r) << 64), 0, 40 * r + 10 + i));

      // queue 3 is opened behind the commit below, so its return SIDs go first
      if (r > 0) begin
        e.cmd_("queue_close qid=3");
        e.sync();
      end
      c3.epoch = 7 + r;
      if (c3.ret_base < 0) begin
        g = new;
        c3.ret_base = e.next_child;
        e.next_child += c3.fanin;
        g.opcode = OpcGroupSet;
        g.text = "group_set (return SIDs of q3)";
        g.gid = 255;
        g.child_base = c3.ret_base;
        for (int i = 0; i < c3.fanin; i++) g.children.push_back(e.ret_sid_of(3, i));
        e.cmd_obj(g);
      end
      e.drain(300);
      read_counter(e, 1, CntContribOk, ok1);
      read_counter(e, 2, CntContribOk, ok2);
      read_counter(e, 1, CntAggSent, sent1);
      read_counter(e, 2, CntAggSent, sent2);
      read_counter(e, 2, CntErrStale, stale2);
      read_counter(e, 3, CntErrInactive, inact3);

      // behind a commit held by transit frames on a stopped output
      e.egr.ready_pct = 0;
      for (int i = 0; i < 3; i++) e.send(transit_frame(e, transit, 0, 40 * r + 20 + i));
      wait_sent(e);
      raw_cmd(e, "commit", commit);
      raw_cmd(e, "queue_close qid=1", close1);
      raw_cmd(e, $sformatf("queue_replay qid=2 epoch=%0d", epoch_b), replay2);
      open3 = new;
      open3.opcode = OpcQueueOpen;
      open3.cfg = c3.copy();
      open3.text = "queue_open qid=3 behind a commit";
      raw_obj(e, open3);
      c3 = open3.cfg.copy();
      for (int pid = 0; pid < 2; pid++) begin
        p = e.producer(1, pid);
        e.send(p.make(e.rng));
        e.send(p.make(e.rng));
        p = e.producer(2, pid);
        e.send(p.make(e.rng));
        e.send(craft(e, p, 0, epoch_b, 128));
      end
      x.qid = 3;
      x.sid = e.reduce_sid;
      x.next_sid = 128'hfc00_000c_0000_0003_0000_0000_0000_0000;
      x.sa = 128'h2001_0db8_0000_0040_0000_0003_0000_0000;
      for (int pid = 0; pid < 2; pid++) begin
        x.pid = pid;
        e.send(craft(e, x, 0, c3.epoch, 64));
      end
      wait_sent(e);
      for (int i = 0; i < 4; i++) begin
        e.tick(e.rng.range(200, 400));
        e.expect_reg(RegStatus, 32'h2, 32'h2);
        e.expect_reg(RegResCount, 0);
      end
      e.egr.ready_pct = e.rng.range(40, 100);
      pop_result(e, commit, 20000);
      pop_result(e, close1, 20000);
      pop_result(e, replay2, 20000);
      foreach (e.producers[i])
      if (e.producers[i].qid == 2) begin
        e.producers[i].restart(epoch_b);
        e.producers[i].limit = 0;
      end
      pop_result(e, open3, 20000);
      e.add_producers(c3, 0);
      e.egr.ready_pct = 100;

      // counts of the frames decided while the commands waited
      read_counter(e, 1, CntContribOk, v);
      if (v != ok1 + 4) e.error($sformatf("round %0d: ContribOk of q1 grew by %0d, expected 4", r, v - ok1));
      read_counter(e, 1, CntAggSent, v);
      if (v != sent1 + 2) e.error($sformatf("round %0d: AggSent of q1 grew by %0d, expected 2", r, v - sent1));
      read_counter(e, 2, CntContribOk, v);
      if (v != ok2 + 2) e.error($sformatf("round %0d: ContribOk of q2 grew by %0d, expected 2", r, v - ok2));
      read_counter(e, 2, CntAggSent, v);
      if (v != sent2 + 1) e.error($sformatf("round %0d: AggSent of q2 grew by %0d, expected 1", r, v - sent2));
      read_counter(e, 2, CntErrStale, v);
      if (v != stale2 + 2) e.error($sformatf("round %0d: ErrStale of q2 grew by %0d, expected 2", r, v - stale2));
      read_counter(e, 3, CntErrInactive, v);
      if (v != inact3 + 2)
        e.error($sformatf("round %0d: ErrInactive of q3 grew by %0d, expected 2", r, v - inact3));

      set_limit(e, 2, 6);
      set_limit(e, 3, 6);

      // queue 1 is closed until the next round opens it again
      p = e.producer(1, 0);
      e.send(craft(e, p, p.seq, p.epoch, 64));
      wait_producers_done(e, 2);
      wait_producers_done(e, 3);
      e.drain(500);
      if (r + 1 < rounds) begin
        a.epoch = 10 + r;
        e.open_queue_(a, 0);
      end
    end
    e.queues_used = '{1, 2, 3};
    e.finish();
  endtask

  // A replay, or a close and an open on the same resources, of a parent queue that holds one sent slot
  // (one pending grant at credit_batch 2), two complete slots waiting for a parent credit and one slot
  // that one producer has filled. The new epoch starts from empty slots, no pending grant and the one
  // parent credit of up_credits: of four new complete slots exactly one leaves before the parent returns
  // a credit, none of the old slots ever leaves, and no credit packet comes before the second free.
  static task automatic replay_clear(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 128, OpSum, TypeU32, 0, DestUp, 2);
    int epoch = 1;
    int rounds = 4;
    void'($value$plusargs("rounds=%d", rounds));
    a.up_credits = 1;
    e.setup_engine();
    e.open_queue_(a, 0);
    e.open_queue_(qcfg(2, 2, 4, 64, OpSum, TypeS32, 0, DestUp, 1), -1);
    e.w_pass = 20;
    e.traffic_on = 1;
    for (int r = 0; r < rounds; r++) begin
      tb_producer p0 = e.producer(1, 0);
      tb_producer p1 = e.producer(1, 1);
      longint unsigned sent0;
      longint unsigned v;
      e.parent_hold[1] = 1;
      e.egr.ready_pct = e.rng.range(30, 80);
      for (int i = 0; i < 4; i++) begin
        e.send(p0.make(e.rng));
        if (i < 3) e.send(p1.make(e.rng));
      end
      wait_sent(e);
      e.tick(e.rng.range(300, 800));

      epoch++;
      if (r % 2 == 0) e.replay(1, epoch);
      else begin
        e.cmd_("queue_close qid=1");
        e.sync();
        a.epoch = epoch;
        e.open_queue_(a, 0);
        e.parent_owed[1] = 0;
      end
      read_counter(e, 1, CntAggSent, sent0);

      // the new epoch
      p0 = e.producer(1, 0);
      p1 = e.producer(1, 1);
      for (int i = 0; i < 4; i++) begin
        e.send(p0.make(e.rng));
        e.send(p1.make(e.rng));
      end
      wait_sent(e);
      e.tick(e.rng.range(400, 800));
      read_counter(e, 1, CntAggSent, v);
      if (v != sent0 + 1)
        e.error($sformatf(
                "round %0d: %0d aggregates of the new epoch left with one parent credit, expected 1",
                r,
                v - sent0
                ));
      e.parent_hold[1] = 0;
      e.parent_release(1);
      e.egr.ready_pct = 100;
      wait_queue_quiet(e, 1);
    end
    set_limit(e, 2, 0);
    e.finish();
  endtask

  static task automatic read_global(tb_env e, int id, output longint unsigned value);
    tb_cmd c;
    e.cmd($sformatf("stat_read global=1 id=%0d", id), c);
    e.sync();
    value = c.got_data;
  endtask

  // Commands run one at a time: a queue_replay or queue_close held by its queue's aggregate on a stopped
  // m_axis holds the sid_add, group_set, commit and stat_read written behind it. While it drains, the
  // version does not change and COMMIT_BUSY stays 0, so transit frames to the pending prefix pass
  // through and Replicate frames are copied to the group's old children (two or three, where the new
  // entry has the other count). A contribution of the draining queue is dropped as inactive, and those of another queue are
  // combined. Each of these is read and compared exactly once the output has been released.
  static task automatic cmd_behind_drain(tb_env e);
    tb_qcfg a = qcfg(1, 1, 4, 64);
    int epoch = 1;
    int rounds = 4;
    int base = 1300;
    int children = 2;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    e.open_queue_(a, 0);
    e.open_queue_(qcfg(2, 2, 4, 64, OpMin, TypeU16), 0);
    e.cmd_(group_text(5, base, 2, 0));
    e.cmd_("commit");
    e.sync();
    for (int r = 0; r < rounds; r++) begin
      tb_producer p = e.producer(1, 0);
      bit close = r % 2;
      bit [127:0] pfx = 128'hfc00_000a_0050_0000_0000_0000_0000_0000 + (128'(r) << 64);
      int version = e.model.version;
      int n_transit = e.rng.range(1, 3);
      int n_repl = e.rng.range(1, 3);
      longint unsigned inactive1;
      longint unsigned ok2;
      longint unsigned pass;
      longint unsigned unmatched;
      longint unsigned copies;
      longint unsigned v;
      tb_cmd c;
      tb_cmd b0;
      tb_cmd b1;
      tb_cmd b2;
      tb_cmd b3;
      string text;
      bit [31:0] data;
      e.drain(300);
      read_counter(e, 1, CntErrInactive, inactive1);
      read_counter(e, 2, CntContribOk, ok2);
      read_global(e, CntPassThrough, pass);
      read_global(e, CntErrUnmatched, unmatched);
      read_global(e, CntReplicaSent, copies);

      // the aggregate of q1 stops m_axis after its first beat, and the queue command waits for it
      e.stall_da = p.next_sid;
      e.stall_da_on = 1;
      e.send(p.make(e.rng));
      wait_stall(e, "the aggregate");
      e.tick(e.rng.range(2, 20));
      epoch++;
      text = close ? "queue_close qid=1" : $sformatf("queue_replay qid=1 epoch=%0d", epoch);
      raw_cmd(e, text, c);
      raw_cmd(e, $sformatf("sid_add %s/64 behav=LOCATOR arg=none", ip6_str(pfx)), b0);
      raw_cmd(e, group_text(5, base + 8, 5 - children, r + 1), b1);
      raw_cmd(e, "commit", b2);
      raw_cmd(e, "stat_read global=1 id=FramesIn", b3);
      e.tick(50);

      // frames decided while the command drains
      e.send(craft(e, p, p.seq, p.epoch, 64));
      for (int pid = 0; pid < 2; pid++) e.send(e.producer(2, pid).make(e.rng));
      for (int i = 0; i < n_transit; i++) e.send(transit_frame(e, pfx, 0, 50 * r + i));
      for (int i = 0; i < n_repl; i++) e.send(sid_frame(e, e.repl_sid, 5, e.rng.range(0, 60)));
      for (int i = 0; i < 6; i++) begin
        e.tick(e.rng.range(100, 250));
        e.rd(RegStatus, data);
        if (data[1])
          e.error($sformatf("round %0d: COMMIT_BUSY reads 1 while '%s' drains ahead of the commit", r, text));
        e.expect_reg(RegResCount, 0);
        e.expect_reg(RegVersion, version);
      end

      // released: the results in command order, then the counts
      e.egr.ready_pct = e.rng.range(50, 100);
      pop_result(e, c, 20000);
      pop_result(e, b0, 20000);
      pop_result(e, b1, 20000);
      pop_result(e, b2, 20000);
      pop_result(e, b3, 20000);
      e.egr.ready_pct = 100;
      if (close) begin
        a.epoch = epoch;
        e.open_queue_(a, 0);
      end else foreach (e.producers[i]) if (e.producers[i].qid == 1) e.producers[i].restart(epoch);
      base += 8;
      e.drain(500);
      read_counter(e, 1, CntErrInactive, v);
      if (v != inactive1 + 1)
        e.error($sformatf("round %0d: ErrInactive of q1 grew by %0d, expected 1", r, v - inactive1));
      read_counter(e, 2, CntContribOk, v);
      if (v != ok2 + 2) e.error($sformatf("round %0d: ContribOk of q2 grew by %0d, expected 2", r, v - ok2));
      read_global(e, CntPassThrough, v);
      if (v != pass + n_transit)
        e.error($sformatf("round %0d: PassThrough grew by %0d, expected %0d", r, v - pass, n_transit));
      read_global(e, CntErrUnmatched, v);
      if (v != unmatched) e.error($sformatf("round %0d: ErrUnmatched grew by %0d, expected 0", r, v - unmatched));
      read_global(e, CntReplicaSent, v);
      if (v != copies + children * n_repl)
        e.error($sformatf("round %0d: ReplicaSent grew by %0d, expected %0d", r, v - copies,
                          children * n_repl));
      children = 5 - children;
    end
    e.finish();
  endtask

  // cycles from the last word of a stat_read to the first RES_COUNT read that shows its result
  static task automatic stat_latency(tb_env e, string text, output tb_cmd c, output int cycles,
                                     output longint unsigned seen);
    bit [31:0] data;
    longint unsigned start;
    raw_cmd(e, text, c);
    start = e.cycle;
    do e.rd(RegResCount, data); while (data == 0 && e.cycle - start < 20000);
    seen = e.cycle;
    cycles = int'(seen - start);
    pop_result(e, c);
    e.rd(RegResData0, data);
    c.got_data[31:0] = data;
    e.rd(RegResData1, data);
    c.got_data[63:32] = data;
  endtask

  // A global stat_read never waits, also during a run of per-queue ingress events at one per cycle
  // (truncated two-beat contributions, one per queue and back to back, each counted in ContribOk and
  // ErrLength of its queue). Its result must be posted within the latency of a quiet read plus
  // eight cycles, before the run ends, and its count must lie between the counts before and after the
  // run. A per-queue read in the same place may wait for the run, and its latency is only printed.
  static task automatic stat_global(tb_env e);
    int nq = e.model.num_queues;
    int rounds = 3;
    int quiet = 0;
    int global_max = 0;
    int queue_max = 0;
    void'($value$plusargs("rounds=%d", rounds));
    e.wait_init();
    e.expect_reg(RegParam, e.model.num_queues | ($clog2(e.model.pool_lines) << 9) | (e.model.max_fanin << 13));
    e.setup_engine();
    for (int q = 1; q < nq; q++) e.open_queue_(qcfg(q, 2, 2, 64), 0);
    for (int i = 0; i < 3; i++) begin
      tb_cmd c;
      int cycles;
      longint unsigned seen;
      stat_latency(e, "stat_read global=1 id=ContribOk", c, cycles, seen);
      if (cycles > quiet) quiet = cycles;
    end
    for (int r = 0; r < rounds; r++) begin
      longint lo = e.model.cnt_lo[CntContribOk];
      longint unsigned run_end;
      int lead = (r == 0) ? 0 : e.rng.range(8, 30);
      bit per_queue = (r == rounds - 1);
      tb_cmd c;
      int cycles;
      longint unsigned seen;
      for (int q = 1; q < nq; q++) e.send(short_contrib(e, e.producer(q, e.rng.range(0, 1))));
      while (e.ing.idle()) e.tick();
      e.tick(lead);
      if (per_queue)
        stat_latency(e, $sformatf("stat_read qid=%0d id=ContribOk", e.rng.range(1, nq - 1)), c, cycles, seen);
      else stat_latency(e, "stat_read global=1 id=ContribOk", c, cycles, seen);
      wait_sent(e);
      run_end = e.cycle;
      if (per_queue) begin
        if (cycles > queue_max) queue_max = cycles;
      end else begin
        if (cycles > global_max) global_max = cycles;
        if (cycles > quiet + 8)
          e.error($sformatf("round %0d: a global stat_read took %0d cycles during the run, %0d when quiet",
                            r, cycles, quiet));
        if (seen >= run_end)
          e.error($sformatf("round %0d: the global stat_read posted its result only after the run", r));
        if (longint'(c.got_data) < lo || longint'(c.got_data) > e.model.cnt_hi[CntContribOk])
          e.error($sformatf("round %0d: global ContribOk read %0d during the run, expected %0d..%0d", r,
                            c.got_data, lo, e.model.cnt_hi[CntContribOk]));
      end
      e.drain(200);
      for (int q = 1; q < nq; q++) e.replay(q, 2 + r);
    end
    $display("STAT_GLOBAL quiet=%0d global_in_run=%0d queue_in_run=%0d", quiet, global_max, queue_max);
    e.finish();
  endtask

  // A full result FIFO holds the execution of commands, not only their results. Behind 32 unread
  // results, a queue_close (or queue_replay), a sid_add and a commit take no effect: the version stays,
  // contributions of the queue are combined and their aggregates leave, and transit frames to the
  // pending prefix pass through. Once the results are popped the commands run in order. Then a queue
  // latched by a sequence gap is still open, so queue_open of it is QUEUE_BUSY, and after a close it opens.
  static task automatic res_full_hold(tb_env e);
    tb_qcfg a = qcfg(1, 2, 4, 64);
    tb_qcfg b = qcfg(2, 2, 4, 64, OpSum, TypeS32, 0, DestSink, 1);
    int epoch = 1;
    int rounds = 3;
    void'($value$plusargs("rounds=%d", rounds));
    e.setup_engine();
    e.open_queue_(a, 0);
    e.open_queue_(b, 0);
    for (int r = 0; r < rounds; r++) begin
      bit close = r % 2;
      bit [127:0] pfx = 128'hfc00_000a_0060_0000_0000_0000_0000_0000 + (128'(r) << 64);
      int version = e.model.version;
      longint unsigned ok1;
      longint unsigned inactive1;
      longint unsigned sent1;
      longint unsigned pass;
      longint unsigned unmatched;
      longint unsigned v;
      tb_cmd fill[$];
      tb_cmd c;
      tb_cmd b0;
      tb_cmd b1;
      string text;
      bit [31:0] data;
      e.drain(300);
      read_counter(e, 1, CntContribOk, ok1);
      read_counter(e, 1, CntErrInactive, inactive1);
      read_counter(e, 1, CntAggSent, sent1);
      read_global(e, CntPassThrough, pass);
      read_global(e, CntErrUnmatched, unmatched);

      // 32 results wait, then the commands
      for (int i = 0; i < ResFifoEntries; i++) begin
        raw_cmd(e, "stat_read global=1 id=FramesIn", c);
        fill.push_back(c);
      end
      wait_results(e, ResFifoEntries);
      epoch++;
      text = close ? "queue_close qid=1" : $sformatf("queue_replay qid=1 epoch=%0d", epoch);
      raw_cmd(e, text, c);
      raw_cmd(e, $sformatf("sid_add %s/64 behav=LOCATOR arg=none", ip6_str(pfx)), b0);
      raw_cmd(e, "commit", b1);
      e.tick(100);
      for (int pid = 0; pid < 2; pid++) begin
        tb_producer p = e.producer(1, pid);
        e.send(p.make(e.rng));
        e.send(p.make(e.rng));
      end
      for (int i = 0; i < 2; i++) e.send(transit_frame(e, pfx, 0, 60 * r + i));
      wait_sent(e);
      for (int i = 0; i < 4; i++) begin
        e.tick(e.rng.range(100, 200));
        e.rd(RegStatus, data);
        if (data[1]) e.error($sformatf("round %0d: COMMIT_BUSY reads 1 behind a full result FIFO", r));
        e.expect_reg(RegResCount, ResFifoEntries);
        e.expect_reg(RegVersion, version);
      end

      // popped: the held commands run in order
      foreach (fill[i]) pop_result(e, fill[i]);
      pop_result(e, c, 20000);
      pop_result(e, b0, 20000);
      pop_result(e, b1, 20000);
      if (close) begin
        a.epoch = epoch;
        e.open_queue_(a, 0);
      end else foreach (e.producers[i]) if (e.producers[i].qid == 1) e.producers[i].restart(epoch);
      e.drain(500);
      read_counter(e, 1, CntContribOk, v);
      if (v != ok1 + 4) e.error($sformatf("round %0d: ContribOk of q1 grew by %0d, expected 4", r, v - ok1));
      read_counter(e, 1, CntAggSent, v);
      if (v != sent1 + 2) e.error($sformatf("round %0d: AggSent of q1 grew by %0d, expected 2", r, v - sent1));
      read_counter(e, 1, CntErrInactive, v);
      if (v != inactive1)
        e.error($sformatf("round %0d: ErrInactive of q1 grew by %0d, expected 0", r, v - inactive1));
      read_global(e, CntPassThrough, v);
      if (v != pass + 2) e.error($sformatf("round %0d: PassThrough grew by %0d, expected 2", r, v - pass));
      read_global(e, CntErrUnmatched, v);
      if (v != unmatched) e.error($sformatf("round %0d: ErrUnmatched grew by %0d, expected 0", r, v - unmatched));
    end

    // a latched queue is open: QUEUE_BUSY, then a close and an open
    begin
      tb_producer p = e.producer(2, 0);
      e.send(craft(e, p, p.seq + 3, p.epoch, 64));
      wait_sent(e);
      e.tick(200);
      e.cmd_("queue_open qid=2 fanin=1 slots=2 bytes=64 line_base=0 ctx_base=0 ret_base=0");
      e.cmd_("queue_close qid=2");
      e.sync();
      b.epoch = 40;
      b.op = OpXor;
      e.open_queue_(b, 6);
      set_limit(e, 1, 6);
      e.traffic_on = 1;
    end
    e.finish();
  endtask

  // length of the commands that cmd_storm writes with a wrong one, by kind
  static function int right_len(int kind);
    case (kind)
      0, 1: return CmdLenSidAdd;
      2: return CmdLenSidDel;
      3: return CmdLenAclAdd;
      5: return CmdLenGroupSetBase + 4;
      7: return -1;
      8: return CmdLenCommit;
      6: return CmdLenStatRead;
      9: return CmdLenQueueReplay;
      10: return CmdLenQueueClose;
      default: return CmdLenAclDel;
    endcase
  endfunction

  // Commands of every kind at random, taken and refused, written back to back under mixed traffic and
  // output stalls: LOCATOR prefixes of /44 to /64 in one block that transit frames aim at, ACL rules for
  // sources that no producer uses, groups that Replicate frames use, statistics reads, replays, closes
  // and reopens of queues with traffic, refused queue commands, unknown opcodes and wrong lengths. Every
  // status comes from the model, and every result must come in command order with its tag.
  static task automatic cmd_storm(tb_env e);
    int steps = 160;
    int nq = e.model.num_queues;
    bit [63:0] block = 64'hfc00_000a_0070_0000;
    bit [63:0] known[$];
    int known_len[$];
    int tag = 1;
    tb_qcfg cfgs[$];
    tb_qcfg c;
    int kind;
    int fault;
    int plen;
    int k;
    int len;
    int slen;
    int qlo;
    int qhi;
    int plo;
    int phi;
    int gid;
    int epoch;
    int qid;
    bit whole;
    bit [127:0] pfx;
    bit [127:0] src;
    bit [127:0] d;
    string text;
    string tail;
    string arg;
    string action;
    string tally = "";
    tb_cmd cmd;
    int seen[int];
    void'($value$plusargs("steps=%d", steps));
    e.setup_engine();
    e.cmd_(group_text(5, 1400, 2, 0));
    e.cmd_(group_text(6, 1408, 3, 0));
    e.cmd_("commit");
    e.sync();
    cfgs.push_back(qcfg(1, 2, 4, 64));
    cfgs.push_back(qcfg(2, 2, 4, 128, OpMax, TypeU16, 0, DestUp, 2));
    cfgs.push_back(qcfg(3, 1, 2, 64, OpXor, TypeU32));
    foreach (cfgs[i]) e.open_queue_(cfgs[i], -1);
    e.repl_gids = '{5, 6};
    e.w_reduce = 60;
    e.w_pass = 20;
    e.w_repl = 20;
    e.ing.gap_pct = 10;
    e.egr.stall_mode = StallMixed;
    e.traffic_on = 1;
    for (int s = 0; s < steps; s++) begin
      kind = e.rng.range(0, 11);
      fault = e.rng.range(0, 9);
      plen = e.rng.range(44, 64);
      text = "";
      tail = "";

      // frames into the block, some inside the prefixes written so far
      for (int i = e.rng.range(0, 2); i > 0; i--) begin
        d = {block | 64'(e.rng.range(0, 32'hf_ffff)), 64'h0};
        if (known.size() > 0 && e.rng.chance(60)) begin
          k = e.rng.range(0, known.size() - 1);
          d[127:64] = known[k] | (64'(e.rng.next32()) & ~(prefix_mask(known_len[k]) >> 64));
        end
        e.send(transit_frame(e, d, 0, 1000 + s));
      end

      // a wrong length or an unknown opcode on some commands
      if (fault == 0) begin
        len = e.rng.chance(30) ? 0 : e.rng.range(1, 11);
        if (len == right_len(kind)) len++;
        tail = $sformatf(" len=%0d", len);
      end else if (fault == 1) tail = $sformatf(" opcode=%0d", e.rng.chance(20) ? 0 : e.rng.range(11, 15));
      pfx = {block | 64'(e.rng.next32() & 32'hf_ffff), 64'h0} & prefix_mask(plen);
      c = cfgs[e.rng.range(0, cfgs.size() - 1)];
      epoch = (e.model.cmd_epoch[c.qid] + e.rng.range(1, 5)) & 16'hffff;
      case (kind)
        0, 1: begin
          arg = "none";
          if (fault == 4) arg = "qid:8";
          if (known.size() > 0 && e.rng.chance(20)) begin
            k = e.rng.range(0, known.size() - 1);
            pfx = {known[k], 64'h0};
            plen = known_len[k];
          end
          if (fault == 2) plen = e.rng.chance(50) ? 15 : 65;
          if (fault == 3 && plen < 64) pfx[127-plen] = 1'b1;
          text = $sformatf("sid_add %s/%0d behav=LOCATOR arg=%s%s", ip6_str(pfx), plen, arg, tail);
          if (fault > 4) begin
            known.push_back(pfx[127:64]);
            known_len.push_back(plen);
          end
        end
        2: begin
          if (known.size() > 0 && e.rng.chance(70)) begin
            k = e.rng.range(0, known.size() - 1);
            pfx = {known[k], 64'h0};
            plen = known_len[k];
          end
          if (fault == 3 && plen < 64) pfx[127-plen] = 1'b1;
          text = $sformatf("sid_del %s/%0d%s", ip6_str(pfx), plen, tail);
        end
        3: begin
          slen = e.rng.range(52, 64);
          src = {64'h2001_0db8_0000_f000 | 64'(e.rng.range(0, 4095)), 64'h0} & prefix_mask(slen);
          qlo = e.rng.range(1, 255);
          qhi = e.rng.range(qlo, 255);
          plo = e.rng.range(0, 63);
          phi = e.rng.range(plo, 63);
          action = "deny";
          if (e.rng.chance(50)) action = "permit";
          if (fault == 2) qhi = qlo - 1;
          if (fault == 3) phi = e.rng.range(64, 255);
          if (fault == 4 && slen < 64) src[127-slen] = 1'b1;
          text = $sformatf("acl_add prio=%0d src=%s/%0d qid=%0d-%0d pid=%0d-%0d %s%s", e.rng.range(100, 131),
                           ip6_str(src), slen, qlo, qhi, plo, phi, action, tail);
        end
        4: text = $sformatf("acl_del prio=%0d%s", e.rng.range(100, 131), tail);
        5: begin
          gid = e.rng.range(5, 6);
          tag = tag + 1;
          if (fault == 2) begin
            text = group_text(gid, 2046, 3, tag);
            text = {text, tail};
          end else if (fault == 3) begin
            len = 13 + 2 * e.rng.range(0, 1);
            text = group_text(gid, 1400, 3, tag);
            text = {text, $sformatf(" len=%0d", len)};
          end else if (fault < 2) begin
            k = 1416 + 4 * e.rng.range(0, 100);
            text = group_text(gid, k, 1, tag);
            text = {text, tail};
          end else begin
            k = e.rng.range(1, 4);
            text = group_text(gid, e.next_child, k, tag);
            e.next_child += 4;
          end
        end
        6: begin
          whole = e.rng.chance(40);
          qid = e.rng.chance(90) ? e.rng.range(0, nq - 1) : e.rng.range(nq, 255);
          text = $sformatf("stat_read qid=%0d id=%0d global=%0d", qid, e.rng.range(0, 20), whole);
          if (fault < 2) text = {text, tail};
        end
        7: text = $sformatf("commit opcode=%0d len=%0d", e.rng.chance(20) ? 0 : e.rng.range(11, 15), e.rng.range(0, 4));
        8: begin
          text = "commit";
          if (fault < 2) text = {text, tail};
          e.cmd_(text);
          e.sync();
          text = "";
        end
        9: begin
          if (fault < 2) text = {$sformatf("queue_replay qid=%0d epoch=%0d", c.qid, epoch), tail};
          else if (fault == 2) text = $sformatf("queue_replay qid=%0d epoch=%0d", c.qid, e.model.cmd_epoch[c.qid]);
          else if (fault == 3) text = $sformatf("queue_replay qid=%0d epoch=%0d", e.rng.range(nq, 255), epoch);
          else e.replay(c.qid, epoch);
        end
        10: begin
          if (fault < 2) text = {$sformatf("queue_close qid=%0d", c.qid), tail};
          else begin
            e.cmd_($sformatf("queue_close qid=%0d", c.qid));
            e.sync();
            c.epoch = epoch;
            e.open_queue_(c, -1);
          end
        end
        default: begin
          case (fault % 4)
            0: text = $sformatf("queue_open qid=%0d fanin=1 slots=2 bytes=64 line_base=0 ctx_base=0 ret_base=0", c.qid);
            1: text = $sformatf("queue_close qid=%0d", e.rng.range(8, nq - 1));
            2: text = $sformatf("queue_replay qid=%0d epoch=3", e.rng.range(8, nq - 1));
            default: text = $sformatf("queue_close qid=%0d", e.rng.range(nq, 255));
          endcase
        end
      endcase
      if (text != "") begin
        e.cmd(text, cmd);
        if (!seen.exists(cmd.exp_status)) seen[cmd.exp_status] = 0;
        seen[cmd.exp_status]++;
      end
      e.tick(e.rng.range(0, 60));
    end
    e.cmd_("commit");
    e.sync();
    foreach (seen[st]) tally = {tally, $sformatf(" status%0d=%0d", st, seen[st])};
    $display("CMD_STORM%s", tally);
    e.egr.stall_mode = StallRandom;
    e.egr.ready_pct = 100;
    foreach (cfgs[i]) set_limit(e, cfgs[i].qid, 6);
    e.finish();
  endtask

  // A command takes the words of its length field even when that is longer than the command FIFO: an
  // unknown opcode of 700 words, a sid_add of 4,095 words and a group_set whose count needs 4,095, each
  // followed by a commit. The words behind each header hold command headers, which must be taken as
  // data. Every word must be taken with OKAY, and each command posts one result in order.
  static task automatic cmd_long_len(tb_env e);
    int lens[3] = '{700, 4095, 4095};
    int opcodes[3] = '{12, OpcSidAdd, OpcGroupSet};
    int statuses[3] = '{StatusBadOpcode, StatusBadLength, StatusBadLength};
    tb_cmd c;
    e.setup_engine();
    e.w_pass = 1;
    e.w_reduce = 0;
    e.traffic_on = 1;
    for (int k = 0; k < 3; k++) begin
      int tag = 16'h7000 + 16 * k;
      e.wr(RegCmdFifo, cmd_word(opcodes[k], lens[k], tag));
      if (opcodes[k] == OpcGroupSet) e.wr(RegCmdFifo, 32'h0040_0005);  // gid 5, count 64, base 0
      for (int i = (opcodes[k] == OpcGroupSet) ? 2 : 1; i < lens[k]; i++)
        e.wr(RegCmdFifo, cmd_word(OpcCommit, 1, tag + 1 + (i % 8)));
      c = new;
      c.parse("commit");
      e.model.issue_cmd(c);
      e.wr(RegCmdFifo, cmd_word(OpcCommit, 1, tag + 9));
      expect_result(e, opcodes[k], statuses[k], tag, 0, RegResHdr, 20000);
      e.model.cmd_done(c);
      expect_result(e, OpcCommit, StatusOk, tag + 9, e.model.version, RegResHdr, 20000);
      e.expect_reg(RegResHdr, 0);
      e.expect_reg(RegCmdSpace, CmdFifoWords);
    end
    e.expect_reg(RegVersion, e.model.version);
    e.finish();
  endtask

  static task automatic run(tb_env e, string name);
    case (name)
      "smoke_pass": smoke_pass(e);
      "credit_flood": credit_flood(e);
      "regs": regs(e);
      "reduce_basic": reduce_basic(e);
      "rand_mix": rand_mix(e);
      "backpressure": backpressure(e);
      "ops_all": ops_all(e);
      "err_nonlatch": err_nonlatch(e);
      "err_latch": err_latch(e);
      "err_overlong": err_overlong(e);
      "reset_mid": reset_mid(e);
      "latency": latency(e);
      "intake": intake(e);
      "hitless": hitless(e);
      "root_local": root_local(e);
      "repl_two_level": repl_two_level(e);
      "latch_staged": latch_staged(e);
      "parent_zero": parent_zero(e);
      "fanin1": fanin1(e);
      "agg_rate": agg_rate(e);
      "replay_inflight": replay_inflight(e);
      "back_to_back": back_to_back(e);
      "close_reopen": close_reopen(e);
      "sr_pass_ahead": sr_pass_ahead(e);
      "sr_order": sr_order(e);
      "sr_old_epoch": sr_old_epoch(e);
      "sr_repl_len": sr_repl_len(e);
      "sr_group_commit": sr_group_commit(e);
      "pcap_case": pcap_case(e);
      "model_check": model_check(e);
      "acl_move": acl_move(e);
      "acl_random": acl_random(e);
      "acl_shapes": acl_shapes(e);
      "local_group_commit": local_group_commit(e);
      "replay_same_epoch": replay_same_epoch(e);
      "status_order": status_order(e);
      "replay_early": replay_early(e);
      "local_inbuf": local_inbuf(e);
      "refill_waiting": refill_waiting(e);
      "big_frames": big_frames(e);
      "slots256": slots256(e);
      "table_full": table_full(e);
      "credit_big": credit_big(e);
      "seq_wrap": seq_wrap(e);
      "chaos": chaos(e);
      "replay_race": replay_race(e);
      "reopen_first": reopen_first(e);
      "local_replay": local_replay(e);
      "repl_pressure": repl_pressure(e);
      "input_stall": input_stall(e);
      "init_cmds": init_cmds(e);
      "local_empty": local_empty(e);
      "intake_wide": intake_wide(e);
      "commit_passthrough": commit_passthrough(e);
      "commit_replica": commit_replica(e);
      "stall_out": stall_out(e);
      "stall_hold": stall_hold(e);
      "reset_stalled": reset_stalled(e);
      "reg_access": reg_access(e);
      "reset_regs": reset_regs(e);
      "check_order": check_order(e);
      "param_edges": param_edges(e);
      "commit_hold": commit_hold(e);
      "open_up_plen": open_up_plen(e);
      "trunc_hold": trunc_hold(e);
      "trunc_mix": trunc_mix(e);
      "drain_on_output": drain_on_output(e);
      "cnt_burst": cnt_burst(e);
      "reg_rules": reg_rules(e);
      "reg_same_cycle": reg_same_cycle(e);
      "irq_meet": irq_meet(e);
      "corner_stress": corner_stress(e);
      "credit_pair": credit_pair(e);
      "late_latch_credit": late_latch_credit(e);
      "latch_bound": latch_bound(e);
      "credit_decided": credit_decided(e);
      "out_priority": out_priority(e);
      "parent_sat": parent_sat(e);
      "repl_max": repl_max(e);
      "agg_big_hdr": agg_big_hdr(e);
      "agg_dropped": agg_dropped(e);
      "hdr_matrix": hdr_matrix(e);
      "hold_below": hold_below(e);
      "reset_access": reset_access(e);
      "drain_order": drain_order(e);
      "hold_repl": hold_repl(e);
      "commit_copies": commit_copies(e);
      "cmd_reject": cmd_reject(e);
      "queue_cmd_order": queue_cmd_order(e);
      "replay_clear": replay_clear(e);
      "cmd_behind_drain": cmd_behind_drain(e);
      "stat_global": stat_global(e);
      "res_full_hold": res_full_hold(e);
      "cmd_storm": cmd_storm(e);
      "cmd_long_len": cmd_long_len(e);
      default: e.finish_fail({"unknown test ", name});
    endcase
  endtask
endclass

// Traffic at the full input rate during a table batch: bulk contributions at fan-in 8, two-beat frames
// at the batch's prefixes, at the rest of the table and at transit addresses, contributions whose ACL
// result or SID the batch changes, and Replicate frames to the groups it rewrites
class hitless_gen extends tb_gen;
  int n = 0;
  int bulk_pct = 50;  // share of frames, about three fifths of the input beats
  tb_producer bulk[$];
  bit [127:0] hot[$];
  int hot_len[$];
  bit [127:0] cold[$];
  int cold_len[$];
  int probe_qids[$];
  int move_qids[$];
  int repl_gids[$];

  // a random benchmark prefix; its length is pushed on lens
  static function bit [127:0] bench_prefix(tb_rng rng, const ref bit [127:0] locs[256],
                                            ref int lens[$]);
    int plen = rng.range(40, 64);
    lens.push_back(plen);
    return (locs[rng.range(0, 255)] | {40'h0, 24'(rng.next32()), 64'h0}) & prefix_mask(plen);
  endfunction

  function bytes_t producer_frame(tb_env env, int qids[$]);
    bytes_t none;
    tb_producer p;
    if (qids.size() == 0) return none;
    p = env.producer(qids[env.rng.range(0, qids.size()-1)], 0);
    if (p == null || !p.can_send() || env.model.queues[p.qid].probe_pending) return none;
    env.gen_key = p.qid * 64 + p.pid;
    return p.make(env.rng);
  endfunction

  function bytes_t bulk_frame(tb_env env);
    bytes_t none;
    for (int t = 0; t < 8 && bulk.size() > 0; t++) begin
      tb_producer p = bulk[env.rng.range(0, bulk.size() - 1)];
      if (p.can_send()) return p.make(env.rng);
    end
    return none;
  endfunction

  virtual function bytes_t next(tb_env env);
    tb_srv6 s = new;
    int pick;
    bit [127:0] d;
    bytes_t f;
    n++;
    // bulk contributions, then the frames that tell the versions apart
    if (env.rng.chance(bulk_pct)) f = bulk_frame(env);
    if (f.size() > 0) return f;
    pick = env.rng.range(0, 99);
    if (pick < 6) f = producer_frame(env, probe_qids);
    else if (pick < 9) f = producer_frame(env, move_qids);
    if (f.size() > 0) return f;
    if (pick >= 9 && pick < 13 && repl_gids.size() > 0) begin
      d = env.repl_sid;
      d[63:56] = 8'(repl_gids[env.rng.range(0, repl_gids.size()-1)]);
      d[31:0] = 32'(n);
    end else if (pick < 70 && hot.size() > 0) begin
      int k = env.rng.range(0, hot.size() - 1);
      d = hot[k] | ({64'(env.rng.next64()), 64'h0} & ~prefix_mask(hot_len[k]));
      d[63:0] = {32'(n), 32'h0};
    end else if (pick < 97 && cold.size() > 0) begin
      int k = env.rng.range(0, cold.size() - 1);
      d = cold[k] | ({64'(env.rng.next64()), 64'h0} & ~prefix_mask(cold_len[k]));
      d[63:0] = {32'(n), 32'h0};
    end else d = {64'h2001_0db8_0099_0000, 32'(n), 32'h0};
    s.segs.push_back(128'h2001_0db8_00ff_0000_0000_0000_0000_0001);
    s.segs.push_back(d);
    s.segments_left = 1;
    for (int i = 0; i < env.rng.range(1, 64 - 32); i++) s.payload.push_back(env.rng.next8());
    return s.build();
  endfunction
endclass

// Contributions from sources inside, beside and just outside the ACL's rule prefixes. A producer whose
// contribution is denied sends the same seq again. Fan-in 4 queues get only sources that the live rules
// and the rules after the batch decide alike, because only fan-in 1 contributions are modelled when the
// two versions of a commit disagree.
class acl_shapes_gen extends tb_gen;
  tb_acl_rule shapes[$];
  tb_acl_rule target[256];
  tb_producer producers[$];
  tb_producer last;
  int over_fanin = 0;

  function bit [63:0] source(tb_env env);
    tb_acl_rule r = shapes[env.rng.range(0, shapes.size() - 1)];
    bit [63:0] mask = prefix_mask(r.plen) >> 64;
    bit [63:0] unit = (r.plen == 0) ? 64'h0 : (64'h1 << (64 - r.plen));
    bit [63:0] key = r.prefix | (env.rng.next64() & ~mask);
    case (env.rng.range(0, 9))
      0, 1, 2, 3: return key;
      4: return r.prefix;
      5, 6: return key ^ unit;
      7: return r.prefix - 1;
      8: return r.prefix + unit;
      default: return env.rng.next64();
    endcase
  endfunction

  // both versions that a frame sent now can meet decide it alike
  function bit stable(tb_env env, bit [63:0] sa, int qid, int pid);
    bit live = env.model.acl_permit(env.model.acl_live, sa, qid, pid);
    if (env.model.commit_window && env.model.acl_permit(env.model.acl_next, sa, qid, pid) != live)
      return 0;
    return env.model.acl_permit(target, sa, qid, pid) == live;
  endfunction

  // a denied contribution left the model's expected seq where it was
  function void follow_model(tb_env env, tb_producer p);
    tb_queue q = env.model.queues[p.qid];
    if (p.seq == q.exp_seq[p.pid]) return;
    p.seq  = (p.seq - 1) & 16'hffff;
    p.used = p.used - 1;
    p.sent = p.sent - 1;
    if (p.seq != q.exp_seq[p.pid])
      env.error($sformatf("TB: q%0d p%0d sends seq %0d, the model expects %0d", p.qid, p.pid, p.seq,
                          q.exp_seq[p.pid]));
  endfunction

  virtual function bytes_t next(tb_env env);
    bytes_t none;
    tb_producer p;
    bit [63:0] key;
    if (last != null) follow_model(env, last);
    last = null;
    p = producers[env.rng.range(0, producers.size() - 1)];
    if (env.model.queues[p.qid].probe_pending) return none;
    for (int t = 0; t < 4; t++) begin
      key = source(env);
      if (p.cfg.fanin == 1 || stable(env, key, p.qid, p.pid)) break;
      if (t == 3) return none;
    end

    // a pid at the fan-in, denied whatever the rules say
    if (env.rng.chance(8) && stable(env, key, p.qid, p.cfg.fanin)) begin
      tb_producer x = new;
      x.qid = p.qid;
      x.pid = p.cfg.fanin;
      x.sid = p.sid;
      x.next_sid = p.next_sid;
      x.sa = {key, env.rng.next64()};
      x.epoch = p.epoch;
      x.cfg = p.cfg;
      over_fanin++;
      return x.make(env.rng);
    end

    if (!p.can_send()) return none;
    p.sa = {key, env.rng.next64()};
    last = p;
    env.gen_key = p.qid * 64 + p.pid;
    return p.make(env.rng);
  endfunction
endclass

// Traffic of the input_stall test, by phase: (a) frames that are never looked up, one to three beats;
// (b) 64-byte contributions from producers picked at random; (c) a mix of those with transit SRv6 frames
// and 512-byte contributions; (d) two-beat transit frames, a lookup every two cycles; (e) 64-byte
// contributions and two-beat Replicate frames to groups of one and two children; (f) the mix of (c) with
// Replicate frames added, which the test sends to an output that is ready half of the time
class input_stall_gen extends tb_gen;
  string phase = "a";
  tb_producer short_producers[$];
  tb_producer long_producers[$];
  int n = 0;

  function bytes_t plain(tb_env env);
    bit [15:0] types[3] = '{16'h0800, 16'h0806, 16'h88cc};
    tb_srv6 s = new;
    n++;
    if (env.rng.chance(50))
      return plain_frame(env.rng, env.rng.range(14, 192), types[env.rng.range(0, 2)], n);
    // IPv6 without an SRH: another next header, or a routing header of another type
    case (env.rng.range(0, 2))
      0: s.ip_next = 8'd17;
      1: s.ip_next = 8'd59;
      default: s.routing_type = 8'd3;
    endcase
    s.flow_label = 20'(n);
    for (int i = env.rng.range(0, 130); i > 0; i--) s.payload.push_back(env.rng.next8());
    return s.build();
  endfunction

  // SRv6 frame whose DA matches no SID
  function bytes_t transit(tb_env env, int max_payload);
    tb_srv6 s = new;
    n++;
    s.segs.push_back(128'h2001_0db8_00ff_0000_0000_0000_0000_0001);
    s.segs.push_back({64'h2001_0db8_0099_0000 | 64'(env.rng.range(0, 255)), 32'(n), 32'h0});
    s.segments_left = 1;
    for (int i = env.rng.range(0, max_payload); i > 0; i--) s.payload.push_back(env.rng.next8());
    return s.build();
  endfunction

  function bytes_t replicate(tb_env env);
    tb_srv6 s = new;
    bit [127:0] d = env.repl_sid;
    n++;
    d[63:56] = 8'(env.rng.range(20, 21));
    d[31:0] = 32'(n);
    s.segs.push_back(128'h2001_0db8_00ff_0000_0000_0000_0000_0001);
    s.segs.push_back(d);
    s.segments_left = 1;
    for (int i = env.rng.range(0, 34); i > 0; i--) s.payload.push_back(env.rng.next8());
    return s.build();
  endfunction

  function bytes_t contribution(tb_env env, ref tb_producer list[$]);
    bytes_t none;
    tb_producer ready[$];
    for (int t = 0; t < 8; t++) begin
      tb_producer p = list[env.rng.range(0, list.size() - 1)];
      if (p.can_send()) return p.make(env.rng);
    end
    foreach (list[i]) if (list[i].can_send()) ready.push_back(list[i]);
    if (ready.size() == 0) return none;
    return ready[env.rng.range(0, ready.size() - 1)].make(env.rng);
  endfunction

  virtual function bytes_t next(tb_env env);
    bytes_t f;
    int pick = env.rng.range(0, 99);
    case (phase)
      "a": return plain(env);
      "b": return contribution(env, short_producers);
      "c": begin
        if (pick < 35) f = contribution(env, short_producers);
        else if (pick < 50) f = contribution(env, long_producers);
        else if (pick < 75) f = transit(env, env.rng.chance(50) ? 34 : 300);
        if (f.size() == 0) f = plain(env);
        return f;
      end
      "d": return transit(env, 34);
      "f": begin
        if (pick < 30) f = contribution(env, short_producers);
        else if (pick < 40) f = contribution(env, long_producers);
        else if (pick < 60) f = replicate(env);
        if (f.size() == 0) f = transit(env, env.rng.chance(50) ? 34 : 300);
        return f;
      end
      default: begin
        if (pick < 75) f = contribution(env, short_producers);
        if (f.size() == 0) f = replicate(env);
        return f;
      end
    endcase
  endfunction
endclass

// Traffic of the output-stall tests, by weight: pass-through frames of many lengths, contributions of
// the producers that hold a credit, and Replicate frames to groups of several children
class stall_gen extends tb_gen;
  int w_pass = 0;
  int w_reduce = 0;
  int w_repl = 0;
  int gids[$];
  int n = 0;

  // lengths around beat boundaries, and now and then longer than the output buffer
  function int length(tb_rng rng, int least, int most);
    int len;
    case (rng.range(
        0, 5
    ))
      0: len = rng.range(14, 64);
      1: len = 64 * rng.range(1, 8) - 1 + rng.range(0, 2);
      2: len = rng.range(65, 600);
      3: len = rng.range(600, 1600);
      4: len = rng.chance(30) ? rng.range(2048, 4200) : rng.range(129, 256);
      default: len = 64 * rng.range(2, 4) - 1 + rng.range(0, 2);
    endcase
    if (len < least) len = least;
    if (len > most) len = most;
    return len;
  endfunction

  function bytes_t pass(tb_env env);
    tb_srv6 s = new;
    int len = length(env.rng, 14, 4200);
    int kind = env.rng.range(0, 2);
    n++;
    if (kind == 0 || len < 94) return plain_frame(env.rng, len, 16'h0800, 32'h5a00_0000 + n);
    // IPv6 without an SRH, or SRv6 to an address that matches no SID
    if (kind == 1) s.ip_next = 8'd17;
    s.flow_label = 20'(n);
    s.segs.push_back(128'h2001_0db8_00ff_0000_0000_0000_0000_0001);
    s.segs.push_back({64'h2001_0db8_0099_0000 | 64'(env.rng.range(0, 255)), 32'(n), 32'h0});
    s.segments_left = 1;
    for (int i = 94; i < len; i++) s.payload.push_back(env.rng.next8());
    return s.build();
  endfunction

  function bytes_t replicate(tb_env env);
    tb_srv6 s = new;
    bit [127:0] d = env.repl_sid;
    int len = length(env.rng, 94, env.rng.chance(10) ? 3000 : 1600);
    n++;
    d[63:56] = 8'(gids[env.rng.range(0, gids.size()-1)]);
    d[31:0]  = 32'(n);
    s.segs.push_back(128'h2001_0db8_00ff_0000_0000_0000_0000_0001);
    s.segs.push_back(d);
    s.segments_left = 1;
    for (int i = 94; i < len; i++) s.payload.push_back(env.rng.next8());
    return s.build();
  endfunction

  virtual function bytes_t next(tb_env env);
    bytes_t f;
    int pick = env.rng.range(0, w_pass + w_reduce + w_repl - 1);
    if (pick < w_reduce) begin
      f = env.reduce_frame();
      if (f.size() > 0 || w_pass + w_repl == 0) return f;
      pick = w_reduce + env.rng.range(0, w_pass + w_repl - 1);
    end
    if (pick < w_reduce + w_pass) return pass(env);
    return replicate(env);
  endfunction
endclass

// Contributions of the producers of some queues with random ARG bits below the REDUCE layout, in the DA
// and in Segment List[1]
class arg_bits_gen extends tb_gen;
  int qids[$];

  virtual function bytes_t next(tb_env env);
    bytes_t none;
    bytes_t f;
    tb_producer ready[$];
    tb_producer p;
    bit [33:0] low;
    foreach (env.producers[i])
    if (env.producers[i].qid inside {qids} && env.producers[i].can_send())
      ready.push_back(env.producers[i]);
    if (ready.size() == 0) return none;
    p = ready[env.rng.range(0, ready.size() - 1)];
    env.gen_key = p.qid * 64 + p.pid;
    low = {2'(env.rng.next32()), env.rng.next32()};
    f = p.make(env.rng);
    for (int k = 0; k < 2; k++) begin
      int da_end = (k == 0) ? 53 : 93;
      f[da_end-4] = {f[da_end-4][7:2], low[33:32]};
      for (int b = 0; b < 4; b++) f[da_end-b] = low[8*b+:8];
    end
    return f;
  endfunction
endclass

// Traffic of corner_stress: contributions of queues 0 to 3, contributions whose ACL result or SID a batch
// changes, two-beat frames at the locator prefixes that batches add and delete, Replicate frames to the
// groups that batches rewrite, and pass-through frames
class corner_gen extends tb_gen;
  int n = 0;
  tb_producer plain[$];
  int acl_qids[2] = '{8, 9};
  int move_qids[2] = '{12, 13};
  bit [127:0] move_sid[2];
  int move_behav[2];
  int probe_rule[2];
  bit probe_permit[2];
  int free_rules[$];
  bit [127:0] hot[$];
  int hot_len[$];
  bit hot_on[$];
  int epoch[int];
  int latched[$];
  int serial = 0;

  // what was reached
  int commits = 0;
  int ambiguous = 0;
  int inflight_replays = 0;
  int stopped_replays = 0;  // of the replays of queue 2, those issued with the output stopped
  int replays = 0;
  int reopens = 0;
  int latches = 0;
  int zero_full = 0;
  int refill_early = 0;  // queue 0 contributions sent while the last aggregate of their slot had not left

  function bit [127:0] probe_src(int k);
    return {64'h2001_0db8_0077_0000 | 64'(k), 64'h0};
  endfunction

  function int plain_qid(tb_rng rng);
    return rng.range(0, 3);
  endfunction

  // queue 0's producer first half of the time, so that it sends as soon as a credit packet arrives
  function bytes_t plain_frame(tb_env env);
    bytes_t none;
    for (int t = 0; t < 8 && plain.size() > 0; t++) begin
      tb_producer p = plain[env.rng.range(0, plain.size() - 1)];
      if (t == 0 && env.rng.chance(50)) p = plain[0];
      if (!p.can_send()) continue;
      if (p.qid == 0) begin
        tb_queue q = env.model.queues[0];
        foreach (q.agg_q[i]) if (q.agg_q[i].slot == p.used % p.cfg.slots) refill_early++;
      end
      env.gen_key = p.qid * 64 + p.pid;
      return p.make(env.rng);
    end
    return none;
  endfunction

  // a fan-in 1 producer whose frame may become a probe: one at a time per queue
  function bytes_t probe_frame(tb_env env, int qid);
    bytes_t none;
    tb_producer p = env.producer(qid, 0);
    if (p == null || !p.can_send() || env.model.queues[qid].probe_pending) return none;
    env.gen_key = p.qid * 64 + p.pid;
    return p.make(env.rng);
  endfunction

  // an address under fc00:e::/32 whose other four bytes are 0 or 1 each
  function bit [127:0] cluster_addr(tb_rng rng);
    return {32'hfc00_000e, 8'(rng.range(0, 1)), 8'(rng.range(0, 1)), 8'(rng.range(0, 1)),
            8'(rng.range(0, 1)), 64'h0};
  endfunction

  function bytes_t hot_frame(tb_env env);
    tb_srv6 s = new;
    int k = env.rng.range(0, hot.size() - 1);
    bit [127:0] fill = (hot_len[k] < 64 && env.rng.chance(70)) ? cluster_addr(env.rng) :
        {64'(env.rng.next64()), 64'h0};
    bit [127:0] d = hot[k] | (fill & ~prefix_mask(hot_len[k]));
    d[63:0] = {32'(n), 32'h0};
    s.segs.push_back(128'h2001_0db8_00ff_0000_0000_0000_0000_0001);
    s.segs.push_back(d);
    s.segments_left = 1;
    for (int i = 0; i < env.rng.range(1, 32); i++) s.payload.push_back(env.rng.next8());
    return s.build();
  endfunction

  virtual function bytes_t next(tb_env env);
    int pick = env.rng.range(0, 99);
    bytes_t f;
    n++;
    if (pick < 45) f = plain_frame(env);
    else if (pick < 48) f = probe_frame(env, acl_qids[env.rng.range(0, 1)]);
    else if (pick < 51) f = probe_frame(env, move_qids[env.rng.range(0, 1)]);
    else if (pick < 78) f = hot_frame(env);
    else if (pick < 84) f = env.repl_frame();
    else f = env.pass_frame();
    if (f.size() == 0 && env.rng.chance(50)) f = hot_frame(env);
    return f;
  endfunction
endclass
