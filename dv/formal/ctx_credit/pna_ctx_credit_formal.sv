// Formal harness of pna_credit_grant with the decision's credit rule: credits granted and used
// against a per-producer and per-queue model.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_ctx_credit_formal
  import pna_pkg::*;
  import pna_credit_pkg::*;
#(
    parameter  int unsigned NumQueues = 2,
    parameter  int unsigned Slots     = 4,
    parameter  int unsigned Batch     = 2,
    localparam int unsigned Producers = 2,
    localparam int unsigned QAddrW    = (NumQueues > 1) ? $clog2(NumQueues) : 1,
    localparam int unsigned PAddrW    = $clog2(Producers),
    localparam int unsigned SlotCntW  = $clog2(Slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue events: open and replay restart a queue, close stops it
    input logic                               queue_event_valid_i,
    input pna_queue_event_kind_e              queue_event_kind_i,
    input logic                  [QAddrW-1:0] queue_event_qid_i,

    // The decision reads G of one queue every cycle and may decide a contribution of the queue
    // read in the previous cycle
    input logic [QAddrW-1:0] g_rd_qid_i,
    input logic              dec_valid_i,
    input logic [PAddrW-1:0] dec_pid_i,

    // A completed slot is sent and freed
    input logic              free_valid_i,
    input logic [QAddrW-1:0] free_qid_i,

    // Job service takes a batch of grants
    input logic              take_valid_i,
    input logic [QAddrW-1:0] take_qid_i
);

  // ---------------------------------------------------------------------------
  // QUEUE EVENTS
  // ---------------------------------------------------------------------------
  pna_queue_event_t queue_event;

  always_comb begin
    queue_event                  = '0;
    queue_event.kind             = queue_event_kind_i;
    queue_event.qid              = QidW'(queue_event_qid_i);
    queue_event.cfg.slots        = SlotsW'(Slots);
    queue_event.cfg.credit_batch = CbatchW'(Batch);
    queue_event.cfg.fanin        = FaninW'(Producers);
  end

  logic queue_event_ok;

  assign queue_event_ok = queue_event_valid_i && (queue_event_kind_i inside {QueueEventOpen, QueueEventReplay, QueueEventClose});

  logic [NumQueues-1:0] queue_event_hit;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      queue_event_hit[q] = queue_event_ok && (32'(queue_event_qid_i) == q);
    end
  end

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  // Producers (pna_ctx): a producer's credits used are its contributions taken, which is its
  // expected sequence. Its lead is the contributions it has made to slots not yet complete; a slot
  // completes when every producer has contributed to it. Completed slots are freed in order.
  // Grants (the specification's rule): each freed slot adds one pending grant, and credit_batch
  // pending grants raise G by credit_batch and queue one credit job.
  logic [NumQueues-1:0] m_open_q;
  logic [NumQueues-1:0][Producers-1:0][CreditW-1:0] m_used_q;
  logic [NumQueues-1:0][Producers-1:0][SlotCntW-1:0] m_lead_q;
  logic [NumQueues-1:0][SlotCntW-1:0] m_unfreed_q;
  logic [NumQueues-1:0][CreditW-1:0] m_freed_q;  // freed at the port
  logic [NumQueues-1:0][CreditW-1:0] m_granted_q;  // freed and counted in G or pend
  logic [NumQueues-1:0][CbatchW-1:0] m_pend_q;
  logic [NumQueues-1:0][CreditW-1:0] m_g_q;
  logic [NumQueues-1:0][JobsW-1:0] m_jobs_q;
  logic [NumQueues-1:0][CreditW-1:0] m_taken_q;  // batches sent to the producers
  logic [NumQueues-1:0] m_ever_q;  // opened since reset
  logic [NumQueues-1:0] m_open_prev_q;  // one cycle earlier
  logic [NumQueues-1:0][CreditW-1:0] m_g_prev_q;
  logic [NumQueues-1:0][CreditW-1:0] m_granted_prev_q;
  logic [NumQueues-1:0][CbatchW-1:0] m_pend_prev_q;

  // A free reaches the grant memory two cycles after the port, and a take one cycle after. A
  // queue event in between drops it, as it restarts the queue.
  logic d1_valid_q;
  logic [QAddrW-1:0] d1_qid_q;
  logic d2_valid_q;
  logic [QAddrW-1:0] d2_qid_q;
  logic t1_valid_q;
  logic [QAddrW-1:0] t1_qid_q;
  logic [1:0] recent_queue_event_q[NumQueues];

  logic free;
  logic take;
  logic dec;
  logic [QAddrW-1:0] rd_qid_q;
  logic [CreditW-1:0] g_rd;
  logic take_ready;
  logic [CbatchW-1:0] take_batch;
  logic [NumQueues-1:0] job_pending;
  logic [NumQueues-1:0] open;

  // A producer sends with a credit it has been sent (slots plus the batches taken), or once
  // without one, which the decision must refuse unless G holds a grant not yet sent
  logic [NumQueues-1:0][CreditW-1:0] m_known;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      m_known[q] = CreditW'(Slots) + CreditW'(32'(m_taken_q[q]) * Batch);
    end
  end

  assign free = free_valid_i && (32'(free_qid_i) < NumQueues) && m_open_q[free_qid_i] &&
      (m_unfreed_q[free_qid_i] != '0) && !queue_event_hit[free_qid_i];
  assign take = take_valid_i && (32'(take_qid_i) < NumQueues) && take_ready &&
      job_pending[take_qid_i] && !(t1_valid_q && (t1_qid_q == take_qid_i)) &&
      !queue_event_hit[take_qid_i];
  assign dec = dec_valid_i && (32'(rd_qid_q) < NumQueues) && m_open_q[rd_qid_q] &&
      (recent_queue_event_q[rd_qid_q] == '0) && !queue_event_hit[rd_qid_q] && (32'(dec_pid_i) < Producers) &&
      (m_used_q[rd_qid_q][dec_pid_i] != m_known[rd_qid_q] + 1'b1);

  // The decision's rule: a contribution is taken only while G minus the credits used is above zero
  logic [CreditW-1:0] dec_used;
  logic               dec_accept;
  logic               dec_complete;

  assign dec_used   = m_used_q[rd_qid_q][dec_pid_i];
  assign dec_accept = dec && (g_rd != dec_used);

  always_comb begin
    dec_complete = 1'b1;
    for (int unsigned p = 0; p < Producers; p++) begin
      if ((32'(dec_pid_i) != p) && (m_lead_q[rd_qid_q][p] <= m_lead_q[rd_qid_q][dec_pid_i])) begin
        dec_complete = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_open_q         <= '0;
      m_used_q         <= '0;
      m_lead_q         <= '0;
      m_unfreed_q      <= '0;
      m_freed_q        <= '0;
      m_granted_q      <= '0;
      m_pend_q         <= '0;
      m_jobs_q         <= '0;
      m_taken_q        <= '0;
      m_ever_q         <= '0;
      m_open_prev_q    <= '0;
      m_granted_prev_q <= '0;
      m_pend_prev_q    <= '0;
      d1_valid_q       <= 1'b0;
      d1_qid_q         <= '0;
      d2_valid_q       <= 1'b0;
      d2_qid_q         <= '0;
      t1_valid_q       <= 1'b0;
      t1_qid_q         <= '0;
      rd_qid_q         <= '0;
      for (int unsigned q = 0; q < NumQueues; q++) begin
        m_g_q[q]                <= CreditW'(Slots);
        m_g_prev_q[q]           <= CreditW'(Slots);
        recent_queue_event_q[q] <= '0;
      end
    end else begin
      rd_qid_q         <= g_rd_qid_i;
      m_open_prev_q    <= m_open_q;
      m_g_prev_q       <= m_g_q;
      m_granted_prev_q <= m_granted_q;
      m_pend_prev_q    <= m_pend_q;
      d1_valid_q       <= free;
      d1_qid_q         <= free_qid_i;
      d2_valid_q       <= d1_valid_q && !queue_event_hit[d1_qid_q];
      d2_qid_q         <= d1_qid_q;
      t1_valid_q       <= take;
      t1_qid_q         <= take_qid_i;
      for (int unsigned q = 0; q < NumQueues; q++) begin
        recent_queue_event_q[q] <= {recent_queue_event_q[q][0], queue_event_hit[q]};

        // Producers and frees
        if (dec_accept && (32'(rd_qid_q) == q)) begin
          m_used_q[q][dec_pid_i] <= m_used_q[q][dec_pid_i] + 1'b1;
          if (dec_complete) begin
            for (int unsigned p = 0; p < Producers; p++) begin
              if (32'(dec_pid_i) != p) begin
                m_lead_q[q][p] <= m_lead_q[q][p] - 1'b1;
              end
            end
          end else begin
            m_lead_q[q][dec_pid_i] <= m_lead_q[q][dec_pid_i] + 1'b1;
          end
        end
        m_unfreed_q[q] <= m_unfreed_q[q] +
            SlotCntW'(dec_accept && dec_complete && (32'(rd_qid_q) == q)) -
            SlotCntW'(free && (32'(free_qid_i) == q));
        if (free && (32'(free_qid_i) == q)) begin
          m_freed_q[q] <= m_freed_q[q] + 1'b1;
        end

        // Grants, as they land
        if (d2_valid_q && (32'(d2_qid_q) == q) && !queue_event_hit[q]) begin
          m_granted_q[q] <= m_granted_q[q] + 1'b1;
          if (32'(m_pend_q[q]) + 1 == Batch) begin
            m_pend_q[q] <= '0;
            m_g_q[q]    <= m_g_q[q] + CreditW'(Batch);
            m_jobs_q[q] <= m_jobs_q[q] + 1'b1;
          end else begin
            m_pend_q[q] <= m_pend_q[q] + 1'b1;
          end
        end else if (t1_valid_q && (32'(t1_qid_q) == q) && !queue_event_hit[q]) begin
          m_jobs_q[q]  <= m_jobs_q[q] - 1'b1;
          m_taken_q[q] <= m_taken_q[q] + 1'b1;
        end

        if (queue_event_hit[q]) begin
          m_open_q[q]    <= (queue_event_kind_i != QueueEventClose);
          m_ever_q[q]    <= m_ever_q[q] || (queue_event_kind_i != QueueEventClose);
          m_used_q[q]    <= '0;
          m_lead_q[q]    <= '0;
          m_unfreed_q[q] <= '0;
          m_freed_q[q]   <= '0;
          m_granted_q[q] <= '0;
          m_pend_q[q]    <= '0;
          m_g_q[q]       <= CreditW'(Slots);
          m_jobs_q[q]    <= '0;
          m_taken_q[q]   <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  pna_credit_grant #(
      .NumQueues(NumQueues)
  ) u_grant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .queue_event_valid_i(queue_event_ok),
      .queue_event_i      (queue_event),
      .slot_free_valid_i  (free),
      .slot_free_qid_i    (QidW'(free_qid_i)),
      .g_rd_qid_i         (QidW'(g_rd_qid_i)),
      .g_rd_o             (g_rd),
      .take_ready_o       (take_ready),
      .take_valid_i       (take),
      .take_qid_i         (take_qid_i),
      .take_batch_o       (take_batch),
      .job_pending_o      (job_pending),
      .open_o             (open)
  );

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
  // G as read, for the queue read in the previous cycle, and the frees it counts
  logic               exp_open;
  logic [CreditW-1:0] exp_g;
  logic [CreditW-1:0] exp_granted;
  logic [CbatchW-1:0] exp_pend;

  assign exp_open    = (32'(rd_qid_q) < NumQueues) && m_open_prev_q[rd_qid_q];
  assign exp_g       = m_g_prev_q[rd_qid_q];
  assign exp_granted = m_granted_prev_q[rd_qid_q];
  assign exp_pend    = m_pend_prev_q[rd_qid_q];

  // G read is slots plus credit_batch for every credit_batch slots freed, and zero once closed
  `PNA_ASSERT(credit_g_exact, g_rd == (exp_open ? exp_g : '0))

  // At every decision, credits granted minus credits used equals the slots ahead of the producer
  // that are free, less the grants still pending. No producer has used more credits than granted,
  // and none holds a slot that is not yet free.
  logic [CreditW-1:0] dec_free_ahead;

  assign dec_free_ahead = CreditW'(Slots) - (dec_used - exp_granted);

  `PNA_ASSERT(credit_free_ahead,
              dec -> ((g_rd - dec_used) == (dec_free_ahead - CreditW'(exp_pend))))
  `PNA_ASSERT(credit_used_covered, dec -> (32'(CreditW'(g_rd - dec_used)) <= Slots))
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    for (genvar p = 0; p < Producers; p++) begin : g_producer
      `PNA_ASSERT(credit_no_overrun, 32'(CreditW'(m_used_q[q][p] - m_freed_q[q])) <= Slots)
    end
    `PNA_ASSERT(credit_open_exact, open[q] == m_open_q[q])
    `PNA_ASSERT(credit_jobs_exact, !queue_event_hit[q] -> (job_pending[q] == (m_jobs_q[q] != '0)))
  end
  `PNA_ASSERT(credit_take_batch, t1_valid_q -> (32'(take_batch) == Batch))

  // ---------------------------------------------------------------------------
  // INVARIANTS FOR THE INDUCTION
  // ---------------------------------------------------------------------------
  // Memories as packed copies, which the properties can index
  pna_credit_gcnt_t [NumQueues-1:0] cnt_mem;
  pna_credit_gcfg_t [NumQueues-1:0] cfg_mem;
  logic [NumQueues-1:0][CreditW-1:0] g_mem;
  logic [NumQueues-1:0][SlotsW-1:0] g_slots_mem;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      cnt_mem[q]     = u_grant.u_cnt.mem_q[q];
      cfg_mem[q]     = u_grant.u_cfg.mem_q[q];
      g_mem[q]       = u_grant.u_g.mem_q[q];
      g_slots_mem[q] = u_grant.u_g_slots.mem_q[q];
    end
  end

  pna_credit_gcfg_t shape;

  assign shape = '{batch: CbatchW'(Batch), slots: SlotsW'(Slots)};

  // Model: a producer leads by at most the slots free to it, and one producer has not yet
  // contributed to the next slot to complete. Grants never pass frees.
  for (genvar q = 0; q < NumQueues; q++) begin : g_model
    logic lagging;
    always_comb begin
      lagging = 1'b0;
      for (int unsigned p = 0; p < Producers; p++) begin
        if (m_lead_q[q][p] == '0) lagging = 1'b1;
      end
    end
    `PNA_ASSERT(inv_lagging, lagging)
    for (genvar p = 0; p < Producers; p++) begin : g_producer
      `PNA_ASSERT(inv_lead, 32'(m_lead_q[q][p]) + 32'(m_unfreed_q[q]) <= Slots)
      `PNA_ASSERT(inv_used_granted,
                  (m_open_q[q] && !recent_queue_event_q[q][0]) ->
                                    (32'(CreditW'(m_g_prev_q[q] - m_used_q[q][p])) <= Slots))
      `PNA_ASSERT(inv_used_now, m_open_q[q] -> (32'(CreditW'(m_g_q[q] - m_used_q[q][p])) <= Slots))
      `PNA_ASSERT(inv_known, 32'(CreditW'(m_known[q] + 1'b1 - m_used_q[q][p])) <= Slots + 1)
      `PNA_ASSERT(
          inv_used,
          m_used_q[q][p] == (m_freed_q[q] + CreditW'(m_unfreed_q[q]) + CreditW'(m_lead_q[q][p])))
    end
    `PNA_ASSERT(inv_granted,
                (32'(CreditW'(m_freed_q[q] - m_granted_q[q])) ==
                              32'(d1_valid_q && (d1_qid_q == q)) + 32'(d2_valid_q && (d2_qid_q == q))))
    `PNA_ASSERT(inv_pend, (32'(m_pend_q[q]) < Batch) && (32'(m_pend_prev_q[q]) < Batch))
    `PNA_ASSERT(inv_g_prev,
                m_g_prev_q[q] + CreditW'(m_pend_prev_q[q]) == CreditW'(Slots) + m_granted_prev_q[q])
    `PNA_ASSERT(inv_step,
                !recent_queue_event_q[q][0] ->
                          ((m_open_prev_q[q] == m_open_q[q]) &&
                           (((m_granted_q[q] == m_granted_prev_q[q]) &&
                             (m_pend_q[q] == m_pend_prev_q[q])) ||
                            ((m_granted_q[q] == m_granted_prev_q[q] + 1'b1) &&
                             ((m_pend_q[q] == m_pend_prev_q[q] + 1'b1) ||
                              ((m_pend_q[q] == '0) && (32'(m_pend_prev_q[q]) == Batch - 1)))))))
    `PNA_ASSERT(inv_g, m_g_q[q] + CreditW'(m_pend_q[q]) == CreditW'(Slots) + m_granted_q[q])
    `PNA_ASSERT(inv_closed,
                !m_open_q[q] -> ((m_used_q[q] == '0) && (m_lead_q[q] == '0) &&
                                              (m_unfreed_q[q] == '0) && (m_freed_q[q] == '0) &&
                                              (m_jobs_q[q] == '0)))
    `PNA_ASSERT(inv_ever, m_open_q[q] -> m_ever_q[q])
    `PNA_ASSERT(inv_jobs,
                (m_g_q[q] == (m_known[q] + CreditW'(32'(m_jobs_q[q]) * Batch))) &&
                          (32'(m_jobs_q[q]) * Batch <= Slots + 1))

    // Grant memories
    `PNA_ASSERT(inv_fresh,
                (m_open_q[q] && u_grant.fresh_q[q]) ->
                           ((m_pend_q[q] == '0) && (m_g_q[q] == CreditW'(Slots)) && (m_jobs_q[q] == '0)))
    `PNA_ASSERT(inv_word,
                (m_open_q[q] && !u_grant.fresh_q[q]) ->
                          ((cnt_mem[q].pend == m_pend_q[q]) && (cnt_mem[q].g == m_g_q[q]) &&
                           (cnt_mem[q].jobs == m_jobs_q[q]) && (g_mem[q] == m_g_q[q])))
    `PNA_ASSERT(inv_cfg, m_ever_q[q] -> ((cfg_mem[q] == shape) && (32'(g_slots_mem[q]) == Slots)))
    `PNA_ASSERT(inv_pending, u_grant.pending_q[q] == (m_open_q[q] && (m_jobs_q[q] != '0)))
  end

  // Update pipeline: the free in stage F0, the free or take in stage P1, and the last write
  `PNA_ASSERT(inv_f0,
              (u_grant.f0_valid_q == d1_valid_q) && (d1_valid_q -> (u_grant.f0_qid_q == d1_qid_q)))
  `PNA_ASSERT(inv_p1_free, (u_grant.p1_valid_q && !u_grant.p1_take_q) == d2_valid_q)
  `PNA_ASSERT(inv_p1_take, (u_grant.p1_valid_q && u_grant.p1_take_q) == t1_valid_q)
  `PNA_ASSERT(
      inv_p1_qid,
      (d2_valid_q -> (u_grant.p1_qid_q == d2_qid_q)) && (t1_valid_q -> (u_grant.p1_qid_q == t1_qid_q)))
  `PNA_ASSERT(inv_p1_one, !(d2_valid_q && t1_valid_q))
  `PNA_ASSERT(
      inv_p1_open,
      u_grant.p1_valid_q -> (m_ever_q[u_grant.p1_qid_q] && (u_grant.cfg_word == shape) && ((u_grant.cnt_word == cnt_mem[u_grant.p1_qid_q]) || (u_grant.wr_valid_q && (u_grant.wr_qid_q == u_grant.p1_qid_q)))))
  `PNA_ASSERT(inv_p1_live, (d2_valid_q || t1_valid_q) -> m_open_q[u_grant.p1_qid_q])
  `PNA_ASSERT(inv_d1_live, d1_valid_q -> m_open_q[d1_qid_q])
  `PNA_ASSERT(inv_take_job, t1_valid_q -> (m_jobs_q[t1_qid_q] != '0))
  `PNA_ASSERT(inv_write, u_grant.wr_valid_q -> (cnt_mem[u_grant.wr_qid_q] == u_grant.wr_word_q))

endmodule
