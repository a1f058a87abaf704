// One build of the register block with its AXI4-Lite master, table manager model and counter model.
module tb_csr_env
  import pna_pkg::*;
#(
    parameter int unsigned NumQueues = 256,
    parameter int unsigned PoolLines = 4096,
    parameter int unsigned MaxFanin = 64,
    parameter string Name = "full"
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  localparam int unsigned NumInit = 2;
  localparam int unsigned Window = 48;  // cycles an event may take to reach its counter
  localparam int unsigned RspBound = 12;  // cycles from a counter read to its value
  localparam int unsigned QueueReadWait = 30;  // cycles a per-queue read may wait after the last event
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [31:0] IdRelease = 32'h504e_4110;  // "PNA", release 1.0
  localparam int QueueIds[12] = '{1, 3, 4, 6, 7, 10, 11, 12, 13, 14, 15, 17};

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic rst_n = 1'b0;
  logic [AxilAddrW-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [AxilDataW-1:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AxilAddrW-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [AxilDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
  logic irq;
  logic [NumInit-1:0] init_busy;
  logic init_done;
  logic cmdw_valid;
  logic cmdw_ready;
  logic [31:0] cmdw;
  logic res_valid;
  logic res_ready;
  pna_result_t res;
  logic [31:0] version;
  logic commit_busy;
  pna_regs_t regs;
  logic latch_ev;
  logic [NumStatSrc-1:0] stat_valid;
  pna_stat_ev_t [NumStatSrc-1:0] stat;
  logic stat_rd_valid;
  logic stat_rd_ready;
  pna_stat_rd_t stat_rd;
  logic stat_rsp_valid;
  logic [CntW-1:0] stat_rsp;

  pna_csr #(
      .NumQueues(NumQueues),
      .PoolLines(PoolLines),
      .MaxFanin (MaxFanin),
      .NumInit  (NumInit)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .irq_o           (irq),
      .init_busy_i     (init_busy),
      .init_done_o     (init_done),
      .cmdw_valid_o    (cmdw_valid),
      .cmdw_ready_i    (cmdw_ready),
      .cmdw_o          (cmdw),
      .res_valid_i     (res_valid),
      .res_ready_o     (res_ready),
      .res_i           (res),
      .version_i       (version),
      .commit_busy_i   (commit_busy),
      .regs_o          (regs),
      .latch_ev_i      (latch_ev),
      .stat_valid_i    (stat_valid),
      .stat_i          (stat),
      .stat_rd_valid_i (stat_rd_valid),
      .stat_rd_ready_o (stat_rd_ready),
      .stat_rd_i       (stat_rd),
      .stat_rsp_valid_o(stat_rsp_valid),
      .stat_rsp_o      (stat_rsp)
  );

  // ---------------------------------------------------------------------------
  // COMMON
  // ---------------------------------------------------------------------------
  int unsigned cyc = 0;

  always @(posedge clk) cyc <= cyc + 1;

  function automatic void fail(string msg);
    errors++;
    $display("[%s %0d] ERROR %s", Name, cyc, msg);
  endfunction

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-LITE MASTER
  // ---------------------------------------------------------------------------
  // Tests queue transfers with their expected outcome; one driver process runs and checks them.
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit latch;  // raise latch_ev_i in the cycle the write is accepted
    bit check;  // compare read data under mask
    logic [31:0] mask;
    logic [1:0] resp;
    string what;
  } axi_req_t;

  axi_req_t axi_q[$];
  logic latch_drv;  // latch event raised by the driver with a write
  logic latch_tst;  // latch event raised by a test

  assign latch_ev = latch_drv || latch_tst;
  bit axi_busy = 1'b0;
  bit axi_manual = 1'b0;  // the test drives the channels itself
  logic [31:0] axi_rdata_last;
  int unsigned axi_delay_max = 2;
  int unsigned bready_pct = 70;
  int unsigned rready_pct = 70;

  function automatic void wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf,
                             logic [1:0] resp = RespOkay, bit latch = 1'b0);
    axi_req_t r;
    r.write = 1'b1;
    r.addr  = addr;
    r.data  = data;
    r.strb  = strb;
    r.latch = latch;
    r.check = 1'b0;
    r.mask  = '0;
    r.resp  = resp;
    r.what  = $sformatf("write %h", addr);
    axi_q.push_back(r);
  endfunction

  function automatic void rd(logic [11:0] addr, logic [31:0] want, string what,
                             logic [31:0] mask = 32'hffff_ffff, bit check = 1'b1);
    axi_req_t r;
    r.write = 1'b0;
    r.addr  = addr;
    r.data  = want;
    r.strb  = '0;
    r.latch = 1'b0;
    r.check = check;
    r.mask  = mask;
    r.resp  = RespOkay;
    r.what  = what;
    axi_q.push_back(r);
  endfunction

  task automatic axi_sync();
    while ((axi_q.size() != 0) || axi_busy) tick();
  endtask

  // Read one register and return its value once every queued transfer has completed
  task automatic read_now(logic [11:0] addr, output logic [31:0] value);
    rd(addr, '0, "", '0, 1'b0);
    axi_sync();
    value = axi_rdata_last;
  endtask

  always @(posedge clk) begin
    if (!rst_n || axi_manual) begin
      if (!rst_n) begin
        axi_busy = 1'b0;
        axi_q.delete();
      end
      if (!axi_manual) begin
        awvalid <= 1'b0;
        wvalid <= 1'b0;
        arvalid <= 1'b0;
        bready <= 1'b0;
        rready <= 1'b0;
        latch_drv <= 1'b0;
      end
    end else begin
      axi_req_t r;
      latch_drv <= 1'b0;
      if (axi_busy) begin
        r = axi_q[0];
        // A latch request stays raised until the write is taken, so it meets the accepting cycle
        if (r.latch && !(awvalid && awready) && awvalid) latch_drv <= 1'b1;
        if (awvalid && awready) awvalid <= 1'b0;
        if (wvalid && wready) wvalid <= 1'b0;
        if (arvalid && arready) arvalid <= 1'b0;
        if (awvalid && awready && !(wvalid && wready)) fail("address taken without data");
        if (wvalid && wready && !(awvalid && awready)) fail("data taken without address");
        if (bvalid && bready) begin
          if (!r.write) fail("write response to a read");
          if (bresp != r.resp)
            fail($sformatf("%s: response %0d, expected %0d", r.what, bresp, r.resp));
          void'(axi_q.pop_front());
          axi_busy = 1'b0;
        end else if (rvalid && rready) begin
          if (r.write) fail("read response to a write");
          if (rresp != r.resp) fail($sformatf("%s: response %0d", r.what, rresp));
          if (r.check && ((rdata & r.mask) !== (r.data & r.mask))) begin
            fail($sformatf(
                 "%s (%h): %h, expected %h", r.what, r.addr, rdata & r.mask, r.data & r.mask));
          end
          axi_rdata_last = rdata;
          void'(axi_q.pop_front());
          axi_busy = 1'b0;
        end
      end
      if (!axi_busy && (axi_q.size() != 0) && ($urandom_range(axi_delay_max) == 0)) begin
        r = axi_q[0];
        axi_busy = 1'b1;
        if (r.write) begin
          awaddr <= r.addr;
          wdata  <= r.data;
          wstrb  <= r.strb;
          // Address and data start together or one ahead of the other
          unique case (r.latch ? 0 : $urandom_range(
              2
          ))
            0: begin
              awvalid <= 1'b1;
              wvalid <= 1'b1;
              latch_drv <= r.latch;
            end
            1: awvalid <= 1'b1;
            default: wvalid <= 1'b1;
          endcase
        end else begin
          araddr  <= r.addr;
          arvalid <= 1'b1;
        end
      end else if (axi_busy) begin
        r = axi_q[0];
        if (r.write && !(awvalid && awready) && !(wvalid && wready)) begin
          if (!awvalid && wvalid) awvalid <= 1'b1;
          if (awvalid && !wvalid) wvalid <= 1'b1;
        end
      end
      bready <= ($urandom_range(99) < bready_pct);
      rready <= ($urandom_range(99) < rready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // INTERRUPT AND COMMAND FIFO MODELS
  // ---------------------------------------------------------------------------
  // IRQ_STATUS is followed from the events driven here; writes are applied at acceptance.
  // One block keeps the order of checks and updates within a cycle fixed.
  logic [IrqBits-1:0] irq_status_model = '0;
  logic [IrqBits-1:0] irq_enable_model = '0;
  bit init_done_prev = 1'b0;
  logic [31:0] cmd_model[$];
  int unsigned cmd_model_count = 0;  // words the FIFO holds
  int unsigned cmdw_ready_pct = 100;
  int unsigned cmd_words_popped = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_model = '0;
      irq_enable_model = '0;
      init_done_prev   = 1'b0;
      cmd_model.delete();
      cmd_model_count = 0;
      cmdw_ready <= 1'b0;
    end else begin
      bit write_taken;
      logic [AxilAddrW-1:0] write_word;  // the byte offset is ignored
      if (irq !== |(irq_status_model & irq_enable_model)) begin
        fail($sformatf(
             "irq_o %b with status %b and enable %b", irq, irq_status_model, irq_enable_model));
      end
      write_taken = awvalid && awready && wvalid && wready && (wstrb != 0);
      write_word  = {awaddr[AxilAddrW-1:2], 2'b00};

      // Command words: a word meets the FIFO as it was before this cycle's read
      if (write_taken && (write_word == RegCmdFifo)) begin
        if (cmd_model_count < CmdFifoWords) begin
          cmd_model.push_back(wdata);
        end else begin
          irq_status_model[IrqCmdOverflow] = 1'b1;
        end
      end
      if (cmdw_valid && cmdw_ready) begin
        if (cmd_model.size() == 0) fail($sformatf("command word %h with none written", cmdw));
        else begin
          logic [31:0] want;
          want = cmd_model.pop_front();
          if (cmdw !== want) fail($sformatf("command word %h, expected %h", cmdw, want));
        end
        cmd_words_popped++;
      end
      cmd_model_count = cmd_model.size();
      cmdw_ready <= ($urandom_range(99) < cmdw_ready_pct);

      // Interrupt sources
      if (write_taken && (write_word == RegIrqStatus)) irq_status_model &= ~wdata[IrqBits-1:0];
      if (write_taken && (write_word == RegIrqEnable)) irq_enable_model = wdata[IrqBits-1:0];
      if (res_valid && res_ready) begin
        irq_status_model[IrqResult] = 1'b1;
        if (res.status != StatusOk) irq_status_model[IrqReject] = 1'b1;
      end
      if (latch_ev) irq_status_model[IrqLatch] = 1'b1;
      if (init_done && !init_done_prev) irq_status_model[IrqInitDone] = 1'b1;
      init_done_prev = init_done;
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT SOURCE
  // ---------------------------------------------------------------------------
  pna_result_t res_send_q[$];
  pna_result_t res_model [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res_send_q.delete();
      res_model.delete();
    end else begin
      if (res_valid && res_ready) begin
        res_model.push_back(res);
        void'(res_send_q.pop_front());
      end
      if (res_valid && !res_ready) begin
        // hold
      end else if (res_send_q.size() != 0) begin
        res_valid <= 1'b1;
        res <= res_send_q[0];
      end else begin
        res_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STATISTICS EVENTS AND COUNTER MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned  at;
    pna_stat_ev_t ev;
  } sched_ev_t;

  longint unsigned glob_model[NumCnt];
  longint unsigned queue_model[NumQueues][NumCnt];
  sched_ev_t port_q[NumStatSrc][$];
  pna_stat_ev_t history[Window][NumStatSrc];
  bit history_valid[Window][NumStatSrc];
  int unsigned events_total = 0;
  int unsigned events_queue = 0;
  int unsigned max_ports_in_cycle = 0;
  bit traffic_on = 1'b0;
  bit burst_on = 1'b0;
  bit min_frames = 1'b0;  // every frame as short as its kind allows
  bit queue_burst_on = 1'b0;
  int unsigned release_skew = 0;
  int unsigned last_queue_ev_cyc = 0;
  int unsigned max_queue_events_in_cycle = 0;

  function automatic bit is_queue_id(int id);
    foreach (QueueIds[i]) if (QueueIds[i] == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void model_clear();
    foreach (glob_model[i]) glob_model[i] = 0;
    foreach (queue_model[q, i]) queue_model[q][i] = 0;
    for (int p = 0; p < NumStatSrc; p++) port_q[p].delete();
    foreach (history_valid[c, p]) history_valid[c][p] = 1'b0;
  endfunction

  function automatic pna_stat_ev_t mk_ev(pna_cnt_e id, bit qid_valid, int unsigned qid);
    pna_stat_ev_t e;
    e.id = id;
    e.qid_valid = qid_valid;
    e.qid = 8'(qid);
    return e;
  endfunction

  function automatic void schedule(int port, int unsigned at, pna_stat_ev_t e);
    sched_ev_t s;
    s.at = at;
    s.ev = e;
    port_q[port].push_back(s);
  endfunction

  // Qids cover the whole field, so the small build also sees qids past its queues
  function automatic int unsigned rand_qid();
    return $urandom_range(255);
  endfunction

  // Ingress frames: beat 0 counts FramesIn, the decision and the release follow in frame order
  int unsigned in_next_start = 0;
  int unsigned eg_next_start = 0;

  localparam int unsigned DecisionDelay = 14;

  function automatic void gen_ingress_frame(int unsigned t0);
    int unsigned len;
    int unsigned kind;
    int unsigned q;
    q = rand_qid();
    kind = $urandom_range(99);
    schedule(1, t0, mk_ev(CntFramesIn, 1'b0, 0));
    if (kind < 20) begin
      len = min_frames ? 1 : $urandom_range(3, 1);  // pass-through, no lookup
    end else if (kind < 50) begin
      len = min_frames ? 3 : $urandom_range(9, 3);  // accepted contribution
      schedule(0, t0 + DecisionDelay, mk_ev(CntContribOk, 1'b1, q));
      if ($urandom_range(99) < 20) schedule(2, t0 + len + 2, mk_ev(CntErrLength, 1'b1, q));
    end else if (kind < 75) begin
      pna_cnt_e errs[8] = '{
          CntErrMalformed,
          CntErrUnmatched,
          CntErrAclDeny,
          CntErrInactive,
          CntErrStale,
          CntErrLength,
          CntErrSeq,
          CntErrNoCredit
      };
      len = min_frames ? 2 : $urandom_range(4, 2);  // dropped at the decision
      schedule(0, t0 + DecisionDelay, mk_ev(errs[$urandom_range(7)], 1'($urandom_range(3) != 0), q
               ));
    end else if (kind < 90) begin
      len = 2;  // credit frame
      if ($urandom_range(99) < 10) schedule(2, t0 + len + 2, mk_ev(CntErrLength, 1'b1, q));
      else
        schedule(4, t0 + len + 3, mk_ev(
                 ($urandom_range(3) == 0) ? CntErrStale : CntCreditIn, 1'b1, q));
    end else begin
      len = min_frames ? 2 : $urandom_range(6, 2);  // replicate frame
      schedule(5, t0 + len + 2, mk_ev(CntReplFrames, 1'b0, 0));
      if ($urandom_range(99) < 10) begin
        schedule(2, t0 + len + 2, mk_ev(CntErrLength, 1'b0, 0));
        schedule(5, t0 + len + 4, mk_ev(CntErrLength, 1'b0, 0));
      end
    end
    in_next_start = t0 + len;
  endfunction

  // Egress frames leave back to back, one event each
  function automatic void gen_egress_frame(int unsigned t0);
    int unsigned len;
    int unsigned kind;
    int unsigned q;
    q = rand_qid();
    kind = $urandom_range(99);
    if (kind < 35) begin
      len = 1;
      schedule(3, t0, mk_ev(CntPassThrough, 1'b0, 0));
    end else if (kind < 50) begin
      len = 2;
      schedule(3, t0, mk_ev(CntReplicaSent, 1'b0, 0));
    end else if (kind < 70) begin
      len = min_frames ? 3 : $urandom_range(9, 3);
      schedule(3, t0, mk_ev(CntAggSent, 1'b1, q));
    end else if (kind < 85) begin
      len = 2;
      schedule(3, t0, mk_ev(CntCreditSent, 1'b1, q));
    end else if (kind < 95) begin
      len = min_frames ? 3 : $urandom_range(9, 3);
      schedule(3, t0, mk_ev(CntLocalAgg, 1'b1, q));
    end else begin
      len = 1;
      schedule(3, t0, mk_ev(CntAggDropped, 1'b1, q));
    end
    eg_next_start = t0 + len;
  endfunction

  // The highest per-queue rate of the engine: back-to-back 2-beat contributions that pass their
  // decision and fail the length check at tlast, each counted in ContribOk and in ErrLength, and
  // one per-queue event from the emitter in every cycle
  function automatic void gen_truncated_frame(int unsigned t0);
    int unsigned q;
    q = $urandom_range(NumQueues - 1);
    schedule(1, t0, mk_ev(CntFramesIn, 1'b0, 0));
    schedule(0, t0 + DecisionDelay, mk_ev(CntContribOk, 1'b1, q));
    schedule(2, t0 + 4 + release_skew, mk_ev(CntErrLength, 1'b1, q));
    in_next_start = t0 + 2;
  endfunction

  function automatic void gen_egress_queue_event(int unsigned t0);
    pna_cnt_e ids[4] = '{CntLocalAgg, CntAggSent, CntCreditSent, CntAggDropped};
    schedule(3, t0, mk_ev(ids[$urandom_range(3)], 1'b1, $urandom_range(NumQueues - 1)));
  endfunction

  // Every port in every cycle, global only, then short bursts of queue events on all ports
  function automatic void gen_burst(int unsigned t0);
    for (int p = 0; p < NumStatSrc; p++) begin
      schedule(p, t0, mk_ev(pna_cnt_e'($urandom_range(NumCnt - 1)), 1'b0, 0));
      if ((t0 % 16) < 2) begin
        schedule(p, t0, mk_ev(pna_cnt_e'(QueueIds[$urandom_range(11)]), 1'b1, rand_qid()));
      end
    end
  endfunction

  function automatic void model_apply(pna_stat_ev_t e);
    glob_model[e.id]++;
    events_total++;
    if (e.qid_valid && is_queue_id(int'(e.id)) && (e.qid < NumQueues)) begin
      queue_model[e.qid][e.id]++;
      events_queue++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_valid <= '0;
    end else begin
      int unsigned slot;
      int unsigned n_ports;
      int unsigned n_queue;
      slot = cyc % Window;
      // Events of the cycle that ended
      n_queue = 0;
      for (int p = 0; p < NumStatSrc; p++) begin
        history_valid[slot][p] = stat_valid[p];
        history[slot][p] = stat[p];
        if (stat_valid[p]) begin
          model_apply(stat[p]);
          if (stat[p].qid_valid && is_queue_id(int'(stat[p].id))) n_queue++;
        end
      end
      if (n_queue > max_queue_events_in_cycle) max_queue_events_in_cycle = n_queue;
      // New frames
      if (traffic_on) begin
        if (cyc + 1 >= in_next_start) gen_ingress_frame(cyc + 1);
        if (cyc + 1 >= eg_next_start) gen_egress_frame(cyc + 1);
      end
      if (burst_on) gen_burst(cyc + 1);
      if (queue_burst_on) begin
        if (cyc + 1 >= in_next_start) gen_truncated_frame(cyc + 1);
        gen_egress_queue_event(cyc + 1);
      end
      // Drive the next cycle, one event per port
      n_ports = 0;
      for (int p = 0; p < NumStatSrc; p++) begin
        if ((port_q[p].size() != 0) && (port_q[p][0].at <= cyc + 1)) begin
          stat_valid[p] <= 1'b1;
          stat[p] <= port_q[p][0].ev;
          if (port_q[p][0].ev.qid_valid && is_queue_id(int'(port_q[p][0].ev.id))) begin
            last_queue_ev_cyc = cyc + 1;
          end
          void'(port_q[p].pop_front());
          n_ports++;
        end else begin
          stat_valid[p] <= 1'b0;
          stat[p] <= mk_ev(
              pna_cnt_e'($urandom_range(NumCnt - 1)), 1'($urandom_range(1)), $urandom_range(255)
          );
        end
      end
      if (n_ports > max_ports_in_cycle) max_ports_in_cycle = n_ports;
    end
  end

  function automatic bit ports_idle();
    for (int p = 0; p < NumStatSrc; p++) if (port_q[p].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Events to one counter in the last Window cycles, from the history ring
  function automatic longint unsigned recent_events(bit global_cnt, int unsigned qid, int id);
    longint unsigned n = 0;
    foreach (history_valid[c, p]) begin
      if (history_valid[c][p] && (int'(history[c][p].id) == id)) begin
        if (global_cnt) n++;
        else if (history[c][p].qid_valid && (history[c][p].qid == qid)) n++;
      end
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // COUNTER READS
  // ---------------------------------------------------------------------------
  // Reads are queued; the driver checks each value against the model at its acceptance,
  // exactly when traffic has stopped, or within the window under traffic.
  typedef struct {
    bit global_cnt;
    int unsigned qid;
    int id;
    bit exact;
  } stat_req_t;

  stat_req_t stat_q[$];
  bit stat_busy = 1'b0;
  bit stat_accepted = 1'b0;
  int unsigned stat_accept_cyc;
  longint unsigned stat_want;
  longint unsigned stat_recent;
  int unsigned stat_reads = 0;
  int unsigned queue_reads_waited = 0;
  bit stat_waited = 1'b0;

  function automatic void queue_read(bit global_cnt, int unsigned qid, int id, bit exact);
    stat_req_t r;
    r.global_cnt = global_cnt;
    r.qid = qid;
    r.id = id;
    r.exact = exact;
    stat_q.push_back(r);
  endfunction

  function automatic void queue_all_counters();
    for (int id = 0; id < NumCnt; id++) queue_read(1'b1, $urandom_range(255), id, 1'b1);
    for (int q = 0; q < NumQueues; q++) begin
      foreach (QueueIds[i]) queue_read(1'b0, q, QueueIds[i], 1'b1);
    end
  endfunction

  task automatic stat_sync();
    while ((stat_q.size() != 0) || stat_busy) tick();
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_rd_valid <= 1'b0;
      stat_busy = 1'b0;
      stat_accepted = 1'b0;
      stat_q.delete();
    end else begin
      stat_req_t r;
      if (stat_busy) begin
        r = stat_q[0];
        // A per-queue read waits only while per-queue events are still being counted
        if (stat_rd_valid && !stat_rd_ready && !r.global_cnt && init_done) begin
          stat_waited = 1'b1;
          if (cyc == last_queue_ev_cyc + QueueReadWait + 1) begin
            fail($sformatf("queue read qid %0d id %0d still waits after the events", r.qid, r.id));
          end
        end
        if (stat_rd_valid && stat_rd_ready) begin
          if (stat_waited) queue_reads_waited++;
          stat_waited = 1'b0;
          stat_rd_valid <= 1'b0;
          stat_accepted = 1'b1;
          stat_accept_cyc = cyc;
          stat_want = r.global_cnt ? glob_model[r.id] : queue_model[r.qid][r.id];
          stat_recent = recent_events(r.global_cnt, r.qid, r.id);
          if (stat_rsp_valid) fail("counter value before its read was taken");
        end else if (stat_rsp_valid) begin
          string where;
          where = $sformatf("counter %s qid %0d id %0d", r.global_cnt ? "global" : "queue", r.qid,
                            r.id);
          if (!stat_accepted) fail($sformatf("%s: value with no read outstanding", where));
          if (r.exact && (stat_rsp !== CntW'(stat_want))) begin
            fail($sformatf("%s: %0d, expected %0d", where, stat_rsp, stat_want));
          end
          if (!r.exact && ((stat_rsp > CntW'(stat_want))
                           || (stat_rsp < CntW'(stat_want - stat_recent)))) begin
            fail($sformatf(
                 "%s under traffic: %0d, expected %0d to %0d",
                 where,
                 stat_rsp,
                 stat_want - stat_recent,
                 stat_want
                 ));
          end
          void'(stat_q.pop_front());
          stat_busy = 1'b0;
          stat_accepted = 1'b0;
          stat_reads++;
        end else if (stat_accepted && (cyc > stat_accept_cyc + RspBound)) begin
          fail($sformatf("counter read of id %0d took over %0d cycles", r.id, RspBound));
          void'(stat_q.pop_front());
          stat_busy = 1'b0;
          stat_accepted = 1'b0;
        end
      end else if (stat_rsp_valid) begin
        fail("counter value with no read outstanding");
      end
      if (!stat_busy && (stat_q.size() != 0)) begin
        r = stat_q[0];
        stat_busy = 1'b1;
        stat_rd_valid <= 1'b1;
        stat_rd.global_cnt <= r.global_cnt;
        stat_rd.qid <= 8'(r.qid);
        stat_rd.id <= pna_cnt_e'(r.id);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  bit in_reset_check = 1'b0;

  // Checked in every cycle of a reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      #1;
      if (awready || wready || arready || bvalid || rvalid || irq) begin
        fail($sformatf(
             "AXI4-Lite output active in reset: awready %b wready %b arready %b bvalid %b rvalid %b irq %b",
             awready,
             wready,
             arready,
             bvalid,
             rvalid,
             irq
             ));
      end
      if (init_done || cmdw_valid || stat_rd_ready || stat_rsp_valid) begin
        fail("engine output active in reset");
      end
    end
  end

  // Asynchronous assertion between clock edges
  task automatic apply_reset(int unsigned cycles);
    #2 rst_n = 1'b0;
    tick(cycles);
    rst_n <= 1'b1;
  endtask

  task automatic wait_init();
    int unsigned start;
    start = cyc;
    while (!init_done) begin
      tick();
      if (cyc > start + 8 * NumQueues * 2 + 200) begin
        fail("initialization did not end");
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  localparam int unsigned NumRw = 11;
  localparam logic [11:0] RwAddr[NumRw] = '{
      RegSrcAddr0,
      RegSrcAddr1,
      RegSrcAddr2,
      RegSrcAddr3,
      RegEthDstHi,
      RegEthDstLo,
      RegEthSrcHi,
      RegEthSrcLo,
      RegHopLimit,
      RegScratch,
      RegIrqEnable
  };
  localparam logic [31:0] RwMask[NumRw] = '{
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'hffff_ffff,
      32'h0000_ffff,
      32'hffff_ffff,
      32'h0000_ffff,
      32'h0000_00ff,
      32'hffff_ffff,
      32'h0000_001f
  };
  localparam logic [31:0] ParamValue = NumQueues | ($clog2(PoolLines) << 9) | (MaxFanin << 13);

  function automatic void queue_reset_values(string when);
    rd(RegId, IdRelease, {"ID ", when});
    rd(RegParam, ParamValue, {"PARAM ", when});
    rd(RegStatus, 32'h0, {"STATUS ", when});
    rd(RegCmdSpace, CmdFifoWords, {"CMD_SPACE ", when});
    rd(RegResHdr, 32'h0, {"RES_HDR ", when});
    rd(RegResData0, 32'h0, {"RES_DATA0 ", when});
    rd(RegResData1, 32'h0, {"RES_DATA1 ", when});
    rd(RegResCount, 32'h0, {"RES_COUNT ", when});
    rd(RegIrqStatus, 32'h1 << IrqInitDone, {"IRQ_STATUS ", when});
    rd(RegVersion, version, {"VERSION ", when});
    rd(RegCmdFifo, 32'h0, {"CMD_FIFO ", when});
    for (int i = 0; i < NumRw; i++) begin
      rd(RwAddr[i], (RwAddr[i] == RegHopLimit) ? 32'd64 : 32'h0, {"read-write register ", when});
    end
  endfunction

  task automatic test_regs();
    logic [31:0] pattern[NumRw];
    queue_reset_values("after reset");
    axi_sync();
    if ((regs.hop_limit != 8'd64) || (regs.src_addr != '0) || (regs.eth_dst != '0)
        || (regs.eth_src != '0)) begin
      fail($sformatf("register outputs after reset: %p", regs));
    end

    // Read-write registers, every bit both ways
    for (int pass = 0; pass < 4; pass++) begin
      for (int i = 0; i < NumRw; i++) begin
        pattern[i] = (pass == 0) ? 32'hffff_ffff : (pass == 1) ? 32'h0 : $urandom();
        wr(RwAddr[i], pattern[i]);
      end
      for (int i = 0; i < NumRw; i++) rd(RwAddr[i], pattern[i] & RwMask[i], "read-write register");
      axi_sync();
      if (regs.src_addr != {pattern[0], pattern[1], pattern[2], pattern[3]})
        fail("regs_o.src_addr");
      if (regs.eth_dst != {pattern[4], pattern[5][15:0]}) fail("regs_o.eth_dst");
      if (regs.eth_src != {pattern[6], pattern[7][15:0]}) fail("regs_o.eth_src");
      if (regs.hop_limit != pattern[8][7:0]) fail("regs_o.hop_limit");
    end
    wr(RegIrqEnable, 32'h0);

    // Writes with no strobe do nothing
    wr(RegScratch, 32'h1234_5678);
    wr(RegScratch, 32'hdead_beef, 4'h0);
    rd(RegScratch, 32'h1234_5678, "SCRATCH after a write without strobes");
    wr(RegScratch, 32'hcafe_f00d, 4'h1);
    rd(RegScratch, 32'hcafe_f00d, "SCRATCH after a partial-strobe write");

    // Read-only registers ignore writes
    foreach (RwAddr[i]) wr(RwAddr[i], 32'h0);
    wr(RegHopLimit, 32'd64);
    wr(RegIrqStatus, 32'h0);
    for (int a = 0; a <= 12'h02c; a += 4) begin
      if (a inside {RegIrqStatus, RegIrqEnable, RegCmdFifo}) continue;
      wr(12'(a), 32'hffff_ffff);
    end
    queue_reset_values("after writes to read-only registers");

    // Unmapped addresses read zero with OKAY and ignore writes
    for (int i = 0; i < 24; i++) begin
      logic [11:0] a;
      a = (i < 4) ? 12'h058 + 12'(4 * i) : 12'(4 * $urandom_range(1023, 23));
      wr(a, $urandom());
      rd(a, 32'h0, "unmapped address");
    end
    queue_reset_values("after unmapped writes");
    axi_sync();

    // Inputs seen in registers
    version <= 32'h8765_4321;
    commit_busy <= 1'b1;
    tick();
    rd(RegVersion, 32'h8765_4321, "VERSION");
    rd(RegStatus, 32'h2, "STATUS with a commit running");
    axi_sync();
    commit_busy <= 1'b0;
    tick();
    rd(RegStatus, 32'h0, "STATUS");
    axi_sync();
  endtask

  task automatic test_cmdfifo();
    axi_delay_max = 0;
    bready_pct = 100;
    cmdw_ready_pct = 0;
    tick(2);
    for (int i = 0; i < CmdFifoWords; i++) begin
      wr(RegCmdFifo, $urandom());
      if ((i % 97) == 0) rd(RegCmdSpace, CmdFifoWords - i - 1, "CMD_SPACE while filling");
    end
    rd(RegCmdSpace, 32'h0, "CMD_SPACE when full");
    rd(RegStatus, 32'h8, "STATUS when full");
    rd(RegIrqStatus, 32'h1 << IrqInitDone, "IRQ_STATUS before overflow");
    wr(RegCmdFifo, 32'hbad0_bad0, 4'hf, RespSlvErr);
    wr(RegCmdFifo, 32'hbad1_bad1, 4'h0, RespOkay);
    rd(RegIrqStatus, (32'h1 << IrqInitDone) | (32'h1 << IrqCmdOverflow),
       "IRQ_STATUS after overflow");
    wr(RegIrqStatus, 32'h1 << IrqCmdOverflow);
    rd(RegIrqStatus, 32'h1 << IrqInitDone, "IRQ_STATUS after clearing overflow");
    axi_sync();

    // Drain with a random consumer; the model checks every word in order
    cmdw_ready_pct = 50;
    tick(4 * CmdFifoWords);
    if (cmd_words_popped != CmdFifoWords) begin
      fail($sformatf("%0d words read back, expected %0d", cmd_words_popped, CmdFifoWords));
    end
    rd(RegCmdSpace, CmdFifoWords, "CMD_SPACE when empty");
    axi_sync();

    // Random writes, strobes and consumer
    axi_delay_max = 2;
    bready_pct = 70;
    for (int i = 0; i < 300; i++) begin
      wr(RegCmdFifo, $urandom(), ($urandom_range(3) == 0) ? 4'h0 : 4'hf);
    end
    while (axi_q.size() != 0) begin
      cmdw_ready_pct = $urandom_range(100);
      tick(20);
    end
    cmdw_ready_pct = 100;
    axi_sync();
    tick(40);
    if (cmd_model.size() != 0) fail($sformatf("%0d command words not delivered", cmd_model.size()));

    // One word per cycle out once the consumer is always ready
    begin
      int unsigned start;
      int unsigned n;
      cmdw_ready_pct = 0;
      tick(2);
      for (int i = 0; i < 64; i++) wr(RegCmdFifo, $urandom());
      axi_sync();
      cmdw_ready_pct = 100;
      tick(2);
      start = cmd_words_popped;
      tick(64);
      n = cmd_words_popped - start;
      if (n < 62) fail($sformatf("command FIFO delivered %0d words in 64 cycles", n));
    end
  endtask

  task automatic test_results();
    pna_result_t r;
    logic [31:0] value;
    rd(RegResHdr, 32'h0, "RES_HDR when empty");
    axi_sync();
    for (int round = 0; round < 3; round++) begin
      int n;
      n = (round == 0) ? 5 : ResFifoEntries + 4;
      for (int i = 0; i < n; i++) begin
        r.opcode = pna_opcode_e'($urandom_range(15));
        r.tag = 16'($urandom());
        r.status = pna_status_e'(($urandom_range(2) == 0) ? $urandom_range(11) : 0);
        r.data = {$urandom(), $urandom()};
        res_send_q.push_back(r);
      end
      tick(n + 8);
      if (round > 0) begin
        if (res_ready) fail("result FIFO ready when full");
        rd(RegResCount, ResFifoEntries, "RES_COUNT when full");
      end else begin
        rd(RegResCount, n, "RES_COUNT");
      end
      rd(RegStatus, 32'h4, "STATUS with results");
      axi_sync();
      while ((res_model.size() != 0) || (res_send_q.size() != 0)) begin
        pna_result_t want;
        if (res_model.size() == 0) begin
          tick();
          continue;
        end
        want = res_model.pop_front();
        rd(RegResHdr, {1'b1, 3'd0, 4'(want.opcode), 8'(want.status), want.tag}, "RES_HDR");
        rd(RegResData0, want.data[31:0], "RES_DATA0");
        rd(RegResData1, want.data[63:32], "RES_DATA1");
        axi_sync();
        if ($urandom_range(3) == 0) begin
          int unsigned waiting;
          read_now(RegResCount, value);
          waiting = res_model.size();
          if ((value < waiting) || (value > waiting + 1)) begin
            fail($sformatf("RES_COUNT %0d with %0d results waiting", value, waiting));
          end
        end
      end
      tick(4);
      rd(RegResHdr, 32'h0, "RES_HDR after the last result");
      rd(RegResData0, r.data[31:0], "RES_DATA0 kept after an empty read");
      rd(RegResData1, r.data[63:32], "RES_DATA1 kept after an empty read");
      rd(RegResCount, 32'h0, "RES_COUNT when empty");
      rd(RegStatus, 32'h0, "STATUS without results");
      axi_sync();
    end
  endtask

  task automatic test_irq();
    logic [31:0] value;
    pna_result_t r;
    wr(RegIrqStatus, 32'h1f);
    rd(RegIrqStatus, 32'h0, "IRQ_STATUS after clearing everything");
    wr(RegIrqEnable, 32'h1f);
    axi_sync();
    r = '{opcode: OpcCommit, tag: 16'h1, status: StatusOk, data: 64'h0};
    res_send_q.push_back(r);
    tick(4);
    rd(RegIrqStatus, 32'h1 << IrqResult, "IRQ_STATUS after a result");
    axi_sync();
    if (!irq) fail("irq_o low with RESULT enabled");
    r.status = StatusBadParam;
    res_send_q.push_back(r);
    tick(4);
    rd(RegIrqStatus, (32'h1 << IrqResult) | (32'h1 << IrqReject), "IRQ_STATUS after a rejection");
    wr(RegIrqEnable, 32'h1 << IrqLatch);
    axi_sync();
    if (irq) fail("irq_o high with only LATCH enabled and no latch");
    latch_tst <= 1'b1;
    tick();
    latch_tst <= 1'b0;
    tick(2);
    if (!irq) fail("irq_o low after a latch");
    wr(RegIrqStatus, 32'h1 << IrqLatch);
    axi_sync();
    tick();
    if (irq) fail("irq_o high after clearing LATCH");
    // A latch in the cycle of the clearing write stays set
    wr(RegIrqStatus, 32'h1 << IrqLatch, 4'hf, RespOkay, 1'b1);
    rd(RegIrqStatus, (32'h1 << IrqResult) | (32'h1 << IrqReject) | (32'h1 << IrqLatch),
       "IRQ_STATUS with a latch in the clearing cycle");
    axi_sync();
    // Random traffic on every source; the model checks irq_o in every cycle
    for (int i = 0; i < 300; i++) begin
      unique case ($urandom_range(
          5
      ))
        0: wr(RegIrqEnable, $urandom());
        1: wr(RegIrqStatus, $urandom());
        2: begin
          r.status = pna_status_e'(($urandom_range(1) == 0) ? 0 : $urandom_range(11));
          res_send_q.push_back(r);
        end
        3: wr(RegIrqStatus, $urandom(), 4'hf, RespOkay, 1'b1);
        4: begin
          latch_tst <= 1'b1;
          tick();
          latch_tst <= 1'b0;
        end
        default: begin
          // Results still on their way would race the read
          axi_sync();
          while (res_send_q.size() != 0) tick();
          tick(2);
          read_now(RegIrqStatus, value);
          if (value[IrqBits-1:0] != irq_status_model) begin
            fail($sformatf("IRQ_STATUS %b, expected %b", value[IrqBits-1:0], irq_status_model));
          end
          if (value[31:IrqBits] != 0) fail("IRQ_STATUS reserved bits set");
        end
      endcase
      axi_sync();
      if (res_model.size() > 20) begin
        while (res_model.size() != 0) begin
          void'(res_model.pop_front());
          rd(RegResHdr, '0, "", '0, 1'b0);
        end
        axi_sync();
      end
    end
  endtask

  // A write and a read presented together, so both are taken in one cycle. The read data and
  // whether the write, the read and a posted result met in one cycle are returned.
  task automatic meet(logic [11:0] waddr, logic [31:0] value, logic [11:0] raddr, bit post,
                      output logic [31:0] data, output bit together);
    int unsigned aw_cyc, ar_cyc, res_cyc;
    bit b_seen, r_seen;
    axi_sync();
    axi_manual = 1'b1;
    aw_cyc = 0;
    ar_cyc = 0;
    res_cyc = 0;
    b_seen = 1'b0;
    r_seen = 1'b0;
    @(negedge clk);
    awaddr  <= waddr;
    wdata   <= value;
    wstrb   <= 4'hf;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    araddr  <= raddr;
    arvalid <= 1'b1;
    bready  <= 1'b1;
    rready  <= 1'b1;
    if (post)
      res_send_q.push_back('{opcode: OpcStatRead, tag: 16'h3a5c, status: StatusOk,
                           data: 64'h0123_4567_89ab_cdef});
    for (int i = 0; (i < 20) && !(b_seen && r_seen); i++) begin
      tick();
      if (awvalid && awready) begin
        aw_cyc = cyc;
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
      end
      if (arvalid && arready) begin
        ar_cyc = cyc;
        arvalid <= 1'b0;
      end
      if (res_valid && res_ready) res_cyc = cyc;
      if (bvalid && bready) begin
        b_seen = 1'b1;
        if (bresp != RespOkay) fail($sformatf("write %h: response %0d", waddr, bresp));
      end
      if (rvalid && rready) begin
        r_seen = 1'b1;
        data   = rdata;
        if (rresp != RespOkay) fail($sformatf("read %h: response %0d", raddr, rresp));
      end
    end
    if (!(b_seen && r_seen)) fail("write and read presented together did not complete");
    together = (aw_cyc == ar_cyc) && (!post || (res_cyc == ar_cyc));
    bready <= 1'b0;
    rready <= 1'b0;
    tick();
    axi_manual = 1'b0;
  endtask

  task automatic test_meet();
    logic [31:0] value;
    bit together;

    // Byte offset ignored on both channels
    for (int offset = 1; offset < 4; offset++) begin
      wr(RegScratch | 12'(offset), 32'h5100_0000 + 32'(offset));
      rd(RegScratch, 32'h5100_0000 + 32'(offset), "SCRATCH after an unaligned write");
      rd(RegHopLimit | 12'(offset), 32'd64, "HOP_LIMIT read at an unaligned address");
      rd(RegId | 12'(offset), IdRelease, "ID read at an unaligned address");
    end
    axi_sync();
    cmdw_ready_pct = 0;
    tick(2);
    wr(RegCmdFifo | 12'h3, 32'h9001_beef);
    rd(RegCmdSpace | 12'h1, CmdFifoWords - 1, "CMD_SPACE after a push at an unaligned address");
    wr(RegIrqStatus | 12'h2, 32'h1 << IrqInitDone);
    rd(RegIrqStatus, 32'h0, "IRQ_STATUS cleared at an unaligned address");
    wr(RegIrqEnable | 12'h1, 32'h1 << IrqLatch);
    rd(RegIrqEnable, 32'h1 << IrqLatch, "IRQ_ENABLE written at an unaligned address");
    wr(RegIrqEnable, 32'h0);
    axi_sync();
    cmdw_ready_pct = 100;
    tick(8);
    if (cmd_model.size() != 0) fail("word pushed at an unaligned address not delivered");
    res_send_q.push_back('{opcode: OpcCommit, tag: 16'h0042, status: StatusOk, data: 64'h77});
    tick(6);
    rd(RegResHdr | 12'h2, {1'b1, 3'd0, 4'(OpcCommit), 8'(StatusOk), 16'h0042},
       "RES_HDR popped at an unaligned address");
    rd(RegResData0 | 12'h3, 32'h77, "RES_DATA0 at an unaligned address");
    rd(RegResCount, 32'h0, "RES_COUNT after the pop");
    void'(res_model.pop_front());
    wr(RegIrqStatus, 32'h1f);
    axi_sync();

    // Read and write of one register in one cycle: the read returns the value before the write
    wr(RegScratch, 32'haaaa_0001);
    meet(RegScratch, 32'hbbbb_0002, RegScratch, 1'b0, value, together);
    if (!together) fail("SCRATCH write and read not taken in one cycle");
    if (value != 32'haaaa_0001) fail($sformatf("SCRATCH read with its write gives %h", value));
    rd(RegScratch, 32'hbbbb_0002, "SCRATCH after the write that met a read");

    // Clearing write and read of IRQ_STATUS in one cycle
    latch_tst <= 1'b1;
    tick();
    latch_tst <= 1'b0;
    tick(2);
    meet(RegIrqStatus, 32'h1 << IrqLatch, RegIrqStatus, 1'b0, value, together);
    if (!together) fail("IRQ_STATUS write and read not taken in one cycle");
    if (value[IrqBits-1:0] != (1 << IrqLatch))
      fail($sformatf("IRQ_STATUS read with its clearing write gives %h", value));
    rd(RegIrqStatus, 32'h0, "IRQ_STATUS after the clear that met a read");

    // RES_HDR read of an empty FIFO in the cycle a result is posted
    meet(RegScratch, 32'hcccc_0003, RegResHdr, 1'b1, value, together);
    if (!together) fail("RES_HDR read and the posted result not in one cycle");
    if (value != 32'h0) fail($sformatf("RES_HDR read as a result is posted gives %h", value));
    rd(RegResCount, 32'h1, "RES_COUNT after the result that met a read");
    rd(RegResHdr, {1'b1, 3'd0, 4'(OpcStatRead), 8'(StatusOk), 16'h3a5c},
       "RES_HDR after the result that met a read");
    rd(RegResData1, 32'h0123_4567, "RES_DATA1 after the result that met a read");
    rd(RegIrqStatus, 32'h1 << IrqResult, "IRQ_STATUS after the result that met a read");
    axi_sync();
    void'(res_model.pop_front());
  endtask

  task automatic run_counter_traffic(int unsigned cycles, bit with_reads);
    int unsigned start;
    traffic_on = 1'b1;
    start = cyc;
    while (cyc < start + cycles) begin
      if (with_reads && (stat_q.size() == 0)) begin
        if ($urandom_range(1) == 0) queue_read(1'b1, 0, $urandom_range(NumCnt - 1), 1'b0);
        else queue_read(1'b0, $urandom_range(NumQueues - 1), QueueIds[$urandom_range(11)], 1'b0);
      end
      tick();
    end
    traffic_on = 1'b0;
    stat_sync();
    while (!ports_idle()) tick();
    tick(Window);
  endtask

  task automatic test_counters();
    model_clear();
    if (stat_rd_ready !== 1'b1) fail("counter reads not ready after initialization");
    // Cleared by the walk from a random start
    queue_all_counters();
    stat_sync();
    run_counter_traffic(6000, 1'b0);
    queue_all_counters();
    stat_sync();
    run_counter_traffic(3000, 1'b1);
    min_frames = 1'b1;
    run_counter_traffic(3000, 1'b1);
    min_frames = 1'b0;
    queue_all_counters();
    stat_sync();
    // All ports in every cycle
    burst_on = 1'b1;
    tick(1500);
    burst_on = 1'b0;
    while (!ports_idle()) tick();
    tick(Window);
    queue_all_counters();
    stat_sync();
    if (max_ports_in_cycle != NumStatSrc) fail("no cycle had an event on every port");
    if (max_queue_events_in_cycle < 4) begin
      fail($sformatf("at most %0d per-queue events met in one cycle", max_queue_events_in_cycle));
    end
    $display("[%s] counters: %0d events, %0d per-queue updates, %0d reads", Name, events_total,
             events_queue, stat_reads);
  endtask

  // Per-queue events at the highest rate in bursts of random length, with a counter read always
  // offered, then every counter compared exactly
  task automatic test_queue_burst();
    int unsigned start;
    int unsigned length;
    int unsigned kind;
    int unsigned reads_before;  // then the reads under the bursts
    model_clear();
    reads_before = stat_reads;
    for (int b = 0; b < 48; b++) begin
      release_skew = $urandom_range(1);
      queue_burst_on = 1'b1;
      start = cyc;
      length = $urandom_range(200, 20);
      while (cyc < start + length) begin
        if (stat_q.size() == 0) begin
          kind = $urandom_range(4);
          unique case (kind)
            0: queue_read(1'b0, $urandom_range(NumQueues - 1), CntContribOk, 1'b0);
            1: queue_read(1'b0, $urandom_range(NumQueues - 1), CntErrLength, 1'b0);
            2: queue_read(1'b0, $urandom_range(NumQueues - 1), CntAggSent, 1'b0);
            3: queue_read(1'b0, $urandom_range(NumQueues - 1), CntCreditSent, 1'b0);
            default: queue_read(1'b1, 0, CntErrLength, 1'b0);
          endcase
        end
        tick();
      end
      queue_burst_on = 1'b0;
      tick($urandom_range(3));
    end
    stat_sync();
    reads_before = stat_reads - reads_before;
    while (!ports_idle()) tick();
    tick(Window);
    queue_all_counters();
    stat_sync();
    if (queue_reads_waited < 32) begin
      fail($sformatf("only %0d per-queue reads waited for events", queue_reads_waited));
    end
    if (reads_before < 48) fail($sformatf("only %0d counter reads under the bursts", reads_before));
    $display(
        "[%s] queue_burst: %0d per-queue updates, %0d reads under the bursts, %0d of them waited",
        Name, events_queue, reads_before, queue_reads_waited);
  endtask

  task automatic test_init();
    // Held initialization: register accesses and command words work, counters and commands wait
    cmdw_ready_pct = 0;
    init_busy <= 2'b10;
    apply_reset(3);
    tick(5);
    if (stat_rd_ready) fail("counter reads ready during the clearing walk");
    tick(8 * NumQueues + 50);
    if (init_done) fail("init_done with a unit still busy");
    rd(RegStatus, 32'h1, "STATUS during initialization");
    wr(RegCmdFifo, 32'h9001_0001);
    rd(RegCmdSpace, CmdFifoWords - 1, "CMD_SPACE during initialization");
    rd(RegIrqStatus, 32'h0, "IRQ_STATUS during initialization");
    wr(RegScratch, 32'h5a5a_a5a5);
    rd(RegScratch, 32'h5a5a_a5a5, "SCRATCH during initialization");
    axi_sync();
    if (!cmdw_valid) fail("command word written during initialization not offered");
    init_busy <= 2'b00;
    tick(3);
    if (!init_done) fail("init_done not raised after the last unit finished");
    rd(RegStatus, 32'h0, "STATUS after initialization");
    rd(RegIrqStatus, 32'h1 << IrqInitDone, "IRQ_STATUS after initialization");
    axi_sync();
    init_busy <= 2'b01;
    tick(3);
    if (!init_done) fail("init_done fell after it was set");
    init_busy <= 2'b00;
    cmdw_ready_pct = 100;
  endtask

  task automatic test_reset();
    // A write and a read presented during reset and in the first cycle after it ends
    axi_manual = 1'b1;
    #2 rst_n = 1'b0;
    tick();
    awaddr  <= RegScratch;
    wdata   <= 32'h0bad_cafe;
    wstrb   <= 4'hf;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    araddr  <= RegHopLimit;
    arvalid <= 1'b1;
    bready  <= 1'b1;
    rready  <= 1'b1;
    tick(2);
    rst_n <= 1'b1;
    begin
      int unsigned release_cyc;
      bit aw_taken, ar_taken, b_seen, r_seen;
      aw_taken = 1'b0;
      ar_taken = 1'b0;
      b_seen   = 1'b0;
      r_seen   = 1'b0;
      tick();
      release_cyc = cyc;
      while (!(b_seen && r_seen)) begin
        tick();
        if (awvalid && awready) begin
          aw_taken = 1'b1;
          awvalid <= 1'b0;
          wvalid  <= 1'b0;
        end
        if (arvalid && arready) begin
          ar_taken = 1'b1;
          arvalid <= 1'b0;
        end
        if (bvalid && bready) begin
          b_seen = 1'b1;
          if (bresp != RespOkay) fail("first write after reset: error response");
        end
        if (rvalid && rready) begin
          r_seen = 1'b1;
          if (rdata != 32'd64) fail($sformatf("first read after reset: %h", rdata));
        end
        if (cyc > release_cyc + 20) begin
          fail("first access after reset never completed");
          break;
        end
      end
      bready <= 1'b0;
      rready <= 1'b0;
    end
    axi_manual = 1'b0;
    rd(RegScratch, 32'h0bad_cafe, "SCRATCH written in the first cycle after reset");
    axi_sync();
    wait_init();

    // Reset in mid-traffic: a write waiting for its response, commands queued, counters busy
    cmdw_ready_pct = 0;
    for (int i = 0; i < 20; i++) wr(RegCmdFifo, $urandom());
    wr(RegIrqEnable, 32'h1f);
    axi_sync();
    res_send_q.push_back('{opcode: OpcCommit, tag: 16'h7, status: StatusOk, data: 64'h5});
    traffic_on = 1'b1;
    tick(300);
    bready_pct = 0;
    wr(RegHopLimit, 32'h11);
    tick(4);
    traffic_on = 1'b0;
    apply_reset(5);
    model_clear();
    bready_pct = 70;
    wait_init();
    tick(4);
    cmdw_ready_pct = 100;
    queue_reset_values("after a reset in mid-traffic");
    axi_sync();
    if (cmdw_valid) fail("command words survived reset");
    queue_all_counters();
    stat_sync();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    string mode;
    finished = 1'b0;
    errors = 0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    init_busy = '1;
    version = 32'h0000_0003;
    commit_busy = 1'b0;
    latch_tst = 1'b0;
    stat_rd = '0;
    if (!$value$plusargs("test=%s", mode)) mode = "regs";

    tick(3);
    rst_n <= 1'b1;
    tick(5);
    if (init_done) fail("init_done with units still busy");
    init_busy <= '0;
    wait_init();
    tick(2);

    unique case (mode)
      "regs": test_regs();
      "cmdfifo": test_cmdfifo();
      "results": test_results();
      "irq": test_irq();
      "counters": test_counters();
      "queue_burst": test_queue_burst();
      "init": test_init();
      "reset": test_reset();
      "meet": test_meet();
      default: fail($sformatf("unknown test %s", mode));
    endcase
    tick(10);
    finished = 1'b1;
  end

endmodule
