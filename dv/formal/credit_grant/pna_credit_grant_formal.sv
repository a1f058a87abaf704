// Formal harness of pna_credit_grant against a per-queue grant model.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_credit_grant_formal
  import pna_pkg::*;
  import pna_credit_pkg::*;
#(
    parameter int unsigned NumQueues = 2,
    parameter int unsigned Slots = 4,
    parameter int unsigned Batch = 2,
    parameter int unsigned Settle = 4,  // cycles without an update before G is compared
    localparam int unsigned QAddrW = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          queue_event_valid_i,
    input pna_queue_event_t              queue_event_i,
    input logic                          slot_free_valid_i,
    input logic             [  QidW-1:0] slot_free_qid_i,
    input logic             [  QidW-1:0] g_rd_qid_i,
    input logic                          take_valid_i,
    input logic             [QAddrW-1:0] take_qid_i
);

  logic [  CreditW-1:0] g_rd;
  logic                 take_ready;
  logic [  CbatchW-1:0] take_batch;
  logic [NumQueues-1:0] job_pending;
  logic [NumQueues-1:0] open;

  pna_credit_grant #(
      .NumQueues(NumQueues)
  ) u_grant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .queue_event_valid_i(queue_event_valid_i),
      .queue_event_i      (queue_event_i),
      .slot_free_valid_i  (slot_free_valid_i),
      .slot_free_qid_i    (slot_free_qid_i),
      .g_rd_qid_i         (g_rd_qid_i),
      .g_rd_o             (g_rd),
      .take_ready_o       (take_ready),
      .take_valid_i       (take_valid_i),
      .take_qid_i         (take_qid_i),
      .take_batch_o       (take_batch),
      .job_pending_o      (job_pending),
      .open_o             (open)
  );

  // ---------------------------------------------------------------------------
  // GRANT MODEL
  // ---------------------------------------------------------------------------
  // A queue event restarts the queue, and a free counts only if it arrives after the last event.
  // Every credit_batch frees grant one batch (G grows by credit_batch) and queue one credit job.
  logic [NumQueues-1:0] m_open_q;
  logic [NumQueues-1:0][SlotsW-1:0] m_slots_q;
  logic [NumQueues-1:0][CbatchW-1:0] m_batch_q;
  logic [NumQueues-1:0][CbatchW-1:0] m_pend_q;
  logic [NumQueues-1:0][CreditW-1:0] m_g_q;
  logic [NumQueues-1:0][JobsW-1:0] m_jobs_q;
  logic [NumQueues-1:0][SlotsW-1:0] m_owed_q;  // freed and not yet sent back to the producers

  function automatic logic ev_hits(int unsigned q);
    return queue_event_valid_i && (32'(queue_event_i.qid) == q);
  endfunction

  logic [NumQueues-1:0] m_free;
  logic [NumQueues-1:0] m_take;
  logic [NumQueues-1:0] m_batch_done;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      m_free[q] = slot_free_valid_i && (32'(slot_free_qid_i) == q);
      m_take[q] = take_valid_i && (32'(take_qid_i) == q);
      m_batch_done[q] = m_free[q] && ((m_pend_q[q] + 1'b1) == m_batch_q[q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_open_q  <= '0;
      m_slots_q <= '0;
      m_batch_q <= '0;
      m_pend_q  <= '0;
      m_g_q     <= '0;
      m_jobs_q  <= '0;
      m_owed_q  <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (ev_hits(q)) begin
          m_open_q[q]  <= (queue_event_i.kind != QueueEventClose);
          m_slots_q[q] <= queue_event_i.cfg.slots;
          m_batch_q[q] <= queue_event_i.cfg.credit_batch;
          m_pend_q[q]  <= '0;
          m_g_q[q]     <= CreditW'(queue_event_i.cfg.slots);
          m_jobs_q[q]  <= '0;
          m_owed_q[q]  <= '0;
        end else begin
          if (m_free[q]) begin
            m_pend_q[q] <= m_batch_done[q] ? '0 : m_pend_q[q] + 1'b1;
          end
          if (m_batch_done[q]) begin
            m_g_q[q] <= m_g_q[q] + CreditW'(m_batch_q[q]);
          end
          m_jobs_q[q] <= m_jobs_q[q] + JobsW'(m_batch_done[q]) - JobsW'(m_take[q]);
          m_owed_q[q] <= m_owed_q[q] + SlotsW'(m_free[q]) -
              (m_take[q] ? SlotsW'(m_batch_q[q]) : '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RULES OF USE
  // ---------------------------------------------------------------------------
  // One queue shape per proof, with credit_batch at most half the slots
  `PNA_ASSUME(queue_event_in_range, queue_event_valid_i -> (32'(queue_event_i.qid) < NumQueues))
  `PNA_ASSUME(
      queue_event_kind_known,
      queue_event_valid_i -> (queue_event_i.kind inside {QueueEventOpen, QueueEventReplay, QueueEventClose}))
  `PNA_ASSUME(queue_event_slots, queue_event_valid_i -> (32'(queue_event_i.cfg.slots) == Slots))
  `PNA_ASSUME(queue_event_batch,
              queue_event_valid_i -> (32'(queue_event_i.cfg.credit_batch) == Batch))

  // A slot is freed only in an open queue, and the slots freed and not yet granted back to the
  // producers never exceed the queue's slots, because every filled slot used a credit.
  logic [QAddrW-1:0] free_q;

  assign free_q = QAddrW'(slot_free_qid_i);

  `PNA_ASSUME(free_in_range, slot_free_valid_i -> (32'(slot_free_qid_i) < NumQueues))
  `PNA_ASSUME(free_of_open_queue, (slot_free_valid_i && !ev_hits(32'(free_q)
              )) -> (m_open_q[free_q] && (m_owed_q[free_q] < m_slots_q[free_q])))
  `PNA_ASSUME(g_rd_in_range, 32'(g_rd_qid_i) < NumQueues)

  // Job service takes a batch only when offered, and never the same queue in two cycles running.
  logic              take_prev_q;
  logic [QAddrW-1:0] take_prev_qid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_prev_q     <= 1'b0;
      take_prev_qid_q <= '0;
    end else begin
      take_prev_q     <= take_valid_i;
      take_prev_qid_q <= take_qid_i;
    end
  end

  `PNA_ASSUME(take_when_offered, take_valid_i -> (take_ready && job_pending[take_qid_i]))
  `PNA_ASSUME(take_not_twice, take_valid_i -> !(take_prev_q && (take_prev_qid_q == take_qid_i)))

  // FIRST CYCLE IN RESET
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Once no update has arrived for Settle cycles, every read of G and every job flag matches the
  // model, so a free or a batch lost or counted twice in the forwarding shows up. A queue event
  // hides the job flag at once, so its own cycle is not compared.
  logic [2:0] quiet_q;
  logic [QAddrW-1:0] rd_q;
  logic settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
      rd_q    <= '0;
    end else begin
      rd_q <= QAddrW'(g_rd_qid_i);
      if (queue_event_valid_i || slot_free_valid_i || take_valid_i) begin
        quiet_q <= '0;
      end else if (quiet_q != '1) begin
        quiet_q <= quiet_q + 3'd1;
      end
    end
  end

  assign settled = (32'(quiet_q) >= Settle) && !queue_event_valid_i;

  `PNA_ASSERT(grant_g_exact, settled -> (g_rd == (m_open_q[rd_q] ? m_g_q[rd_q] : '0)))
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_checks
    `PNA_ASSERT(grant_jobs_exact, settled -> (job_pending[q] == (m_jobs_q[q] != '0)))
    `PNA_ASSERT(grant_open_exact, open[q] == m_open_q[q])
  end
  `PNA_ASSERT(grant_take_batch, $past(take_valid_i && rst_ni) -> (take_batch == m_batch_q[$past
              (take_qid_i)]))

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // These tie the grant memories, the update pipeline and the G read port to the model in every
  // cycle, so that the properties above follow by induction. A queue's count word is the memory
  // word, or the fresh word after an open or replay, with the update in the write stage and the
  // free in F0 still to be applied.
  localparam pna_credit_gcfg_t CfgWord = '{batch: CbatchW'(Batch), slots: SlotsW'(Slots)};

  function automatic pna_credit_gcnt_t apply_free(pna_credit_gcnt_t word);
    pna_credit_gcnt_t next = word;
    if ((word.pend + 1'b1) == CbatchW'(Batch)) begin
      next.pend = '0;
      next.g    = word.g + CreditW'(Batch);
      next.jobs = word.jobs + 1'b1;
    end else begin
      next.pend = word.pend + 1'b1;
    end
    return next;
  endfunction

  function automatic pna_credit_gcnt_t apply_take(pna_credit_gcnt_t word);
    pna_credit_gcnt_t next = word;
    next.jobs = word.jobs - 1'b1;
    return next;
  endfunction

  // Last cycle's writes, for the registered reads of the G port
  logic              prev_write_q;
  logic [QAddrW-1:0] prev_write_qid_q;
  logic              prev_queue_event_q;
  logic [QAddrW-1:0] prev_queue_event_qid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_write_q           <= 1'b0;
      prev_write_qid_q       <= '0;
      prev_queue_event_q     <= 1'b0;
      prev_queue_event_qid_q <= '0;
    end else begin
      prev_write_q           <= u_grant.p1_write;
      prev_write_qid_q       <= u_grant.p1_qid_q;
      prev_queue_event_q     <= queue_event_valid_i;
      prev_queue_event_qid_q <= QAddrW'(queue_event_i.qid);
    end
  end

  // Memory words, copied out because an assertion can not read a memory of another module
  pna_credit_gcnt_t [NumQueues-1:0]              cnt_mem;
  pna_credit_gcfg_t [NumQueues-1:0]              cfg_mem;
  logic             [NumQueues-1:0][CreditW-1:0] g_mem;
  logic             [NumQueues-1:0][ SlotsW-1:0] slots_mem;

  for (genvar q = 0; q < NumQueues; q++) begin : g_memories
    assign cnt_mem[q]   = u_grant.u_cnt.mem_q[q];
    assign cfg_mem[q]   = u_grant.u_cfg.mem_q[q];
    assign g_mem[q]     = u_grant.u_g.mem_q[q];
    assign slots_mem[q] = u_grant.u_g_slots.mem_q[q];
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_invariants
    localparam logic [QAddrW-1:0] Q = QAddrW'(q);

    pna_credit_gcnt_t stored;
    pna_credit_gcnt_t after_p1;
    pna_credit_gcnt_t after_f0;
    pna_credit_gcnt_t model;

    assign stored = u_grant.fresh_q[q] ? '{pend: '0, g: CreditW'(Slots), jobs: '0} : cnt_mem[q];
    assign after_p1 = !(u_grant.p1_valid_q && (u_grant.p1_qid_q == Q)) ? stored :
        u_grant.p1_take_q ? apply_take(
        stored
    ) : apply_free(
        stored
    );
    assign after_f0 = (u_grant.f0_valid_q && (u_grant.f0_qid_q == Q)) ? apply_free(
        after_p1
    ) : after_p1;
    assign model = '{pend: m_pend_q[q], g: m_g_q[q], jobs: m_jobs_q[q]};

    `PNA_ASSERT(inv_shape,
                m_open_q[q] -> ((32'(m_slots_q[q]) == Slots) && (32'(m_batch_q[q]) == Batch)))
    `PNA_ASSERT(inv_owed,
                m_open_q[q] -> ((32'(m_owed_q[q]) == 32'(m_pend_q[q]) +
                32'(m_jobs_q[q]) * Batch) && (32'(m_owed_q[q]) <= Slots) &&
                (32'(m_pend_q[q]) < Batch)))
    `PNA_ASSERT(inv_count_word, m_open_q[q] -> (after_f0 == model))
    `PNA_ASSERT(inv_word_bounds,
                (m_open_q[q] && !u_grant.fresh_q[q]) -> (
                (32'(cnt_mem[q].jobs) <= Slots / Batch) && (32'(cnt_mem[q].pend) < Batch)))
    `PNA_ASSERT(inv_config_words,
                m_open_q[q] -> ((cfg_mem[q] == CfgWord) && (32'(slots_mem[q]) == Slots)))
    `PNA_ASSERT(inv_g_copy, (m_open_q[q] && !u_grant.fresh_q[q]) -> (g_mem[q] == cnt_mem[q].g))
    `PNA_ASSERT(
        inv_job_flag,
        m_open_q[q] -> (u_grant.pending_q[q] == (!u_grant.fresh_q[q] && (cnt_mem[q].jobs != '0))))
    `PNA_ASSERT(inv_closed,
                !m_open_q[q] -> (!u_grant.pending_q[q] && (m_jobs_q[q] == '0) &&
                (m_pend_q[q] == '0) && (m_owed_q[q] == '0)))
  end

  // The pipeline holds only updates of open queues, and its reads return the current words
  `PNA_ASSERT(inv_f0_open, u_grant.f0_valid_q -> u_grant.open_q[u_grant.f0_qid_q])
  `PNA_ASSERT(inv_p1_open, u_grant.p1_valid_q -> u_grant.open_q[u_grant.p1_qid_q])
  `PNA_ASSERT(inv_p1_take, (u_grant.p1_valid_q && u_grant.p1_take_q) == take_prev_q)
  `PNA_ASSERT(inv_p1_take_queue, take_prev_q -> (u_grant.p1_qid_q == take_prev_qid_q))
  `PNA_ASSERT(inv_p1_config, u_grant.p1_valid_q -> (u_grant.cfg_word == CfgWord))
  `PNA_ASSERT(
      inv_p1_read,
      (u_grant.p1_valid_q && !u_grant.fresh_q[u_grant.p1_qid_q] && !(u_grant.wr_valid_q && (u_grant.wr_qid_q == u_grant.p1_qid_q))) -> (u_grant.cnt_word == cnt_mem[u_grant.p1_qid_q]))
  `PNA_ASSERT(
      inv_forward,
      (u_grant.wr_valid_q && !u_grant.fresh_q[u_grant.wr_qid_q]) -> (u_grant.wr_word_q == cnt_mem[u_grant.wr_qid_q]))

  // The G port reads the words of last cycle
  `PNA_ASSERT(
      inv_g_read,
      (u_grant.g_open_q && !u_grant.g_fresh_q && !(prev_write_q && (prev_write_qid_q == rd_q))) -> (u_grant.g_word == g_mem[rd_q]))
  `PNA_ASSERT(
      inv_g_slots_read,
      (u_grant.g_open_q && u_grant.g_fresh_q && !(prev_queue_event_q && (prev_queue_event_qid_q == rd_q))) -> (u_grant.g_slots == slots_mem[rd_q]))
  `PNA_ASSERT(
      inv_g_open_read,
      !(prev_queue_event_q && (prev_queue_event_qid_q == rd_q)) -> (u_grant.g_open_q == u_grant.open_q[rd_q]))
  `PNA_ASSERT(
      inv_g_fresh_read,
      !((prev_queue_event_q && (prev_queue_event_qid_q == rd_q)) || (prev_write_q && (prev_write_qid_q == rd_q))) -> (u_grant.g_fresh_q == u_grant.fresh_q[rd_q]))

  // Quiet cycles empty the pipeline
  `PNA_ASSERT(inv_quiet_f0, (quiet_q >= 3'd1) -> !u_grant.f0_valid_q)
  `PNA_ASSERT(inv_quiet_p1, (quiet_q >= 3'd2) -> !u_grant.p1_valid_q)
  `PNA_ASSERT(inv_quiet_wr, (quiet_q >= 3'd3) -> !u_grant.wr_valid_q)
  `PNA_ASSERT(inv_quiet_write, (quiet_q >= 3'd3) -> !prev_write_q)

endmodule
