// Per-queue producer grants in two-port memories: G, pending frees and batches waiting.
module pna_credit_grant
  import pna_pkg::*;
  import pna_credit_pkg::*;
#(
    parameter  int unsigned NumQueues = 256,
    localparam int unsigned QAddrW    = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             queue_event_valid_i,
    input pna_queue_event_t queue_event_i,

    input logic            slot_free_valid_i,
    input logic [QidW-1:0] slot_free_qid_i,

    input  logic [   QidW-1:0] g_rd_qid_i,
    output logic [CreditW-1:0] g_rd_o,

    // Job service takes one batch of a queue; its size follows in the next cycle
    output logic                 take_ready_o,
    input  logic                 take_valid_i,
    input  logic [   QAddrW-1:0] take_qid_i,
    output logic [  CbatchW-1:0] take_batch_o,
    output logic [NumQueues-1:0] job_pending_o,
    output logic [NumQueues-1:0] open_o
);

  `include "pna_assert.svh"

  // FLAGS IN FLOPS
  // A fresh queue has been opened or replayed and not updated since, so its count word is stale
  // and reads as pend 0, G = slots, no batch waiting. This keeps the queue event out of the
  // count memory, whose one write port the update pipeline may use in every cycle.
  logic [NumQueues-1:0] open_q;
  logic [NumQueues-1:0] fresh_q;
  logic [NumQueues-1:0] pending_q;

  logic [   QAddrW-1:0] queue_event_qid;
  logic                 queue_event_init;

  assign queue_event_qid  = QAddrW'(queue_event_i.qid);
  assign queue_event_init = queue_event_valid_i && (queue_event_i.kind != QueueEventClose);

  // Every stage drops an update of a queue that has a queue_event in the same cycle: the queue_event rewrites all
  // of the queue's state, so the update would have no effect that survives.
  function automatic logic hit_by_queue_event(logic [QAddrW-1:0] qid);
    return queue_event_valid_i && (queue_event_qid == qid);
  endfunction

  // STATIC WORD
  // Written only by open and replay, read beside the count word.
  pna_credit_gcfg_t cfg_wdata;
  pna_credit_gcfg_t cfg_word;

  assign cfg_wdata = '{batch: queue_event_i.cfg.credit_batch, slots: queue_event_i.cfg.slots};

  // F0: FREE
  logic              f0_valid_q;
  logic [QAddrW-1:0] f0_qid_q;
  logic              f0_live;
  logic [QAddrW-1:0] free_in;

  assign free_in = QAddrW'(slot_free_qid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f0_valid_q <= 1'b0;
      f0_qid_q   <= '0;
    end else begin
      f0_valid_q <= slot_free_valid_i && open_q[free_in] && !hit_by_queue_event(free_in);
      f0_qid_q   <= free_in;
    end
  end

  assign f0_live = f0_valid_q && !hit_by_queue_event(f0_qid_q);

  // P0: READ
  // One update a cycle. A free goes at once; a take waits while frees arrive back to back, which
  // ends because the producers run out of credits.
  logic              p0_valid;
  logic [QAddrW-1:0] p0_qid;

  assign take_ready_o = !f0_live;
  assign p0_valid     = f0_live || take_valid_i;
  assign p0_qid       = f0_live ? f0_qid_q : take_qid_i;

  logic              p1_valid_q;
  logic              p1_take_q;
  logic [QAddrW-1:0] p1_qid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_take_q  <= 1'b0;
      p1_qid_q   <= '0;
    end else begin
      p1_valid_q <= p0_valid;
      p1_take_q  <= !f0_live;
      p1_qid_q   <= p0_qid;
    end
  end

  pna_ram_1r1w #(
      .Depth(NumQueues),
      .Width(GcfgW)
  ) u_cfg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (queue_event_init),
      .waddr_i(queue_event_qid),
      .wdata_i(cfg_wdata),
      .re_i   (p0_valid),
      .raddr_i(p0_qid),
      .rdata_o(cfg_word)
  );

  // P1: MODIFY AND WRITE
  // The memory returns the word as it was before the previous cycle's write, so that write is
  // forwarded. Older writes are already in the memory.
  pna_credit_gcnt_t              cnt_word;
  pna_credit_gcnt_t              cur;
  pna_credit_gcnt_t              nxt;
  logic                          p1_write;
  logic                          full;

  logic                          wr_valid_q;
  logic             [QAddrW-1:0] wr_qid_q;
  pna_credit_gcnt_t              wr_word_q;

  pna_ram_1r1w #(
      .Depth(NumQueues),
      .Width(GcntW)
  ) u_cnt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (p1_write),
      .waddr_i(p1_qid_q),
      .wdata_i(nxt),
      .re_i   (p0_valid),
      .raddr_i(p0_qid),
      .rdata_o(cnt_word)
  );

  assign p1_write = p1_valid_q && !hit_by_queue_event(p1_qid_q);

  always_comb begin
    if (fresh_q[p1_qid_q]) begin
      cur = '{pend: '0, g: CreditW'(cfg_word.slots), jobs: '0};
    end else if (wr_valid_q && (wr_qid_q == p1_qid_q)) begin
      cur = wr_word_q;
    end else begin
      cur = cnt_word;
    end
  end

  assign full = (cur.pend + 1'b1) == cfg_word.batch;

  always_comb begin
    nxt = cur;
    if (p1_take_q) begin
      nxt.jobs = cur.jobs - 1'b1;
    end else if (full) begin
      nxt.pend = '0;
      nxt.g    = cur.g + CreditW'(cfg_word.batch);
      nxt.jobs = cur.jobs + 1'b1;
    end else begin
      nxt.pend = cur.pend + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_qid_q   <= '0;
      wr_word_q  <= '0;
    end else begin
      wr_valid_q <= p1_write;
      if (p1_write) begin
        wr_qid_q  <= p1_qid_q;
        wr_word_q <= nxt;
      end
    end
  end

  assign take_batch_o = cfg_word.batch;

  // FLAG UPDATE
  // The write stage sets the job flag from the count it writes. A queue event clears it at once,
  // and never meets a write of its own queue, which it drops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= '0;
      fresh_q   <= '0;
      pending_q <= '0;
    end else begin
      if (p1_write) begin
        fresh_q[p1_qid_q]   <= 1'b0;
        pending_q[p1_qid_q] <= (nxt.jobs != '0);
      end
      if (queue_event_valid_i) begin
        open_q[queue_event_qid]    <= (queue_event_i.kind != QueueEventClose);
        fresh_q[queue_event_qid]   <= 1'b1;
        pending_q[queue_event_qid] <= 1'b0;
      end
    end
  end

  // A queue is hidden from job service in the cycle its queue_event clears its batches.
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      job_pending_o[q] = pending_q[q] && !(queue_event_valid_i && (queue_event_qid == QAddrW'(q)));
    end
  end

  assign open_o = open_q;

  // G READ
  // pna_ctx reads G through copies with their own read port: G as last written, and slots for a
  // fresh queue. A closed queue reads as zero, so no word left from before reset is seen.
  logic [ QAddrW-1:0] g_rd_qid;
  logic [CreditW-1:0] g_word;
  logic [ SlotsW-1:0] g_slots;
  logic               g_open_q;
  logic               g_fresh_q;

  assign g_rd_qid = QAddrW'(g_rd_qid_i);

  pna_ram_1r1w #(
      .Depth(NumQueues),
      .Width(CreditW)
  ) u_g (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (p1_write),
      .waddr_i(p1_qid_q),
      .wdata_i(nxt.g),
      .re_i   (1'b1),
      .raddr_i(g_rd_qid),
      .rdata_o(g_word)
  );

  pna_ram_1r1w #(
      .Depth(NumQueues),
      .Width(SlotsW)
  ) u_g_slots (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (queue_event_init),
      .waddr_i(queue_event_qid),
      .wdata_i(queue_event_i.cfg.slots),
      .re_i   (1'b1),
      .raddr_i(g_rd_qid),
      .rdata_o(g_slots)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_open_q  <= 1'b0;
      g_fresh_q <= 1'b0;
    end else begin
      g_open_q  <= open_q[g_rd_qid];
      g_fresh_q <= fresh_q[g_rd_qid];
    end
  end

  always_comb begin
    if (!g_open_q) begin
      g_rd_o = '0;
    end else if (g_fresh_q) begin
      g_rd_o = CreditW'(g_slots);
    end else begin
      g_rd_o = g_word;
    end
  end

  // ASSERTIONS
  `PNA_ASSERT(free_qid_in_range, slot_free_valid_i |-> (32'(slot_free_qid_i) < NumQueues))
  `PNA_ASSERT(free_of_open_queue, (slot_free_valid_i && !hit_by_queue_event(free_in
                                  )) |-> open_q[free_in])
  `PNA_ASSERT(queue_event_qid_in_range,
              queue_event_valid_i |-> (32'(queue_event_i.qid) < NumQueues))
  `PNA_ASSERT(g_rd_qid_in_range, 32'(g_rd_qid_i) < NumQueues)
  `PNA_ASSERT(open_batch_nonzero, queue_event_init |-> (queue_event_i.cfg.credit_batch != '0))
  `PNA_ASSERT(take_when_ready, take_valid_i |-> take_ready_o)
  `PNA_ASSERT(take_has_job, take_valid_i |-> job_pending_o[take_qid_i])
  `PNA_ASSERT(take_not_in_flight,
              take_valid_i |-> !(p1_valid_q && p1_take_q && (p1_qid_q == take_qid_i)))
  `PNA_ASSERT(take_of_waiting_batch, (p1_write && p1_take_q) |-> (cur.jobs != '0))
  `PNA_ASSERT(jobs_no_wrap, (p1_write && !p1_take_q && full) |-> (cur.jobs != '1))
  `PNA_ASSERT(pend_below_batch, (p1_write && !p1_take_q) |-> (cur.pend < cfg_word.batch))
  `PNA_COVER(write_forwarded,
             p1_write && !fresh_q[p1_qid_q] && wr_valid_q && (wr_qid_q == p1_qid_q))
  `PNA_COVER(take_after_free, p1_write && p1_take_q && wr_valid_q && (wr_qid_q == p1_qid_q))
  `PNA_COVER(free_after_take,
             p1_write && !p1_take_q && wr_valid_q && (wr_qid_q == p1_qid_q) && $past(p1_take_q))

  // ---------------------------------------------------------------------------
  // GRANT MODEL CHECKS
  // ---------------------------------------------------------------------------
  // A plain per-queue model, updated at the ports: G grows by credit_batch for every credit_batch
  // frees, and a queue event restarts it. Once no update of a queue has arrived for three cycles,
  // its job flag and a read of its G must match the model. These are the properties of the
  // credit_grant proof.
`ifndef SYNTHESIS
  logic [NumQueues-1:0][CbatchW-1:0] chk_pend_q;
  logic [NumQueues-1:0][CbatchW-1:0] chk_batch_q;
  logic [NumQueues-1:0][CreditW-1:0] chk_g_q;
  logic [NumQueues-1:0][  JobsW-1:0] chk_jobs_q;
  logic [NumQueues-1:0][        1:0] chk_age_q;  // cycles since the last update, saturating at 3
  logic [NumQueues-1:0]              chk_quiet;
  logic [NumQueues-1:0]              chk_has_jobs;
  logic [NumQueues-1:0]              chk_free;  // a free and a take of one queue can meet
  logic [NumQueues-1:0]              chk_take;
  logic [NumQueues-1:0]              chk_full;
  logic                              chk_rd_valid_q;
  logic [  CreditW-1:0]              chk_rd_g_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_pend_q     <= '0;
      chk_batch_q    <= '0;
      chk_g_q        <= '0;
      chk_jobs_q     <= '0;
      chk_age_q      <= '0;
      chk_rd_valid_q <= 1'b0;
      chk_rd_g_q     <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (hit_by_queue_event(QAddrW'(q))) begin
          chk_pend_q[q]  <= '0;
          chk_batch_q[q] <= queue_event_i.cfg.credit_batch;
          chk_g_q[q]     <= CreditW'(queue_event_i.cfg.slots);
          chk_jobs_q[q]  <= '0;
          chk_age_q[q]   <= '0;
        end else begin
          if (chk_free[q]) begin
            chk_pend_q[q] <= chk_full[q] ? '0 : chk_pend_q[q] + 1'b1;
            if (chk_full[q]) begin
              chk_g_q[q] <= chk_g_q[q] + CreditW'(chk_batch_q[q]);
            end
          end
          chk_jobs_q[q] <= chk_jobs_q[q] + JobsW'(chk_free[q] && chk_full[q]) - JobsW'(chk_take[q]);
          if (chk_free[q] || chk_take[q]) begin
            chk_age_q[q] <= '0;
          end else if (chk_age_q[q] != 2'd3) begin
            chk_age_q[q] <= chk_age_q[q] + 2'd1;
          end
        end
      end
      chk_rd_valid_q <= chk_quiet[g_rd_qid] && !hit_by_queue_event(g_rd_qid);
      chk_rd_g_q     <= open_q[g_rd_qid] ? chk_g_q[g_rd_qid] : '0;
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      chk_free[q] = slot_free_valid_i && (free_in == QAddrW'(q)) && open_q[q];
      chk_take[q] = take_valid_i && (take_qid_i == QAddrW'(q));
      chk_full[q] = (chk_pend_q[q] + 1'b1) == chk_batch_q[q];
      chk_quiet[q] = (chk_age_q[q] == 2'd3) && !hit_by_queue_event(QAddrW'(q)) && !chk_free[q] &&
          !chk_take[q];
      chk_has_jobs[q] = (chk_jobs_q[q] != '0);
    end
  end

  `PNA_ASSERT(grant_g_matches_model, chk_rd_valid_q |-> (g_rd_o == chk_rd_g_q))
  `PNA_ASSERT(grant_jobs_match_model, ((pending_q ^ chk_has_jobs) & chk_quiet) == '0)
  `PNA_COVER(grant_model_compared, chk_rd_valid_q && (chk_rd_g_q != '0))
`endif

endmodule
