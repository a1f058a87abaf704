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
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  qev_valid_i,
    input pna_qev_t              qev_i,
    input logic                  slot_free_valid_i,
    input logic     [  QidW-1:0] slot_free_qid_i,
    input logic     [  QidW-1:0] g_rd_qid_i,
    input logic                  take_valid_i,
    input logic     [QAddrW-1:0] take_qid_i
);

  logic [  CreditW-1:0] g_rd;
  logic                 take_ready;
  logic [  CbatchW-1:0] take_batch;
  logic [NumQueues-1:0] job_pending;
  logic [NumQueues-1:0] open;

  pna_credit_grant #(
      .NumQueues(NumQueues)
  ) u_grant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .qev_valid_i      (qev_valid_i),
      .qev_i            (qev_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_qid_i  (slot_free_qid_i),
      .g_rd_qid_i       (g_rd_qid_i),
      .g_rd_o           (g_rd),
      .take_ready_o     (take_ready),
      .take_valid_i     (take_valid_i),
      .take_qid_i       (take_qid_i),
      .take_batch_o     (take_batch),
      .job_pending_o    (job_pending),
      .open_o           (open)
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
    return qev_valid_i && (32'(qev_i.qid) == q);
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
          m_open_q[q]  <= (qev_i.kind != QevClose);
          m_slots_q[q] <= qev_i.cfg.slots;
          m_batch_q[q] <= qev_i.cfg.credit_batch;
          m_pend_q[q]  <= '0;
          m_g_q[q]     <= CreditW'(qev_i.cfg.slots);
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
  `PNA_ASSUME(qev_in_range, qev_valid_i -> (32'(qev_i.qid) < NumQueues))
  `PNA_ASSUME(qev_kind_known, qev_valid_i -> (qev_i.kind inside {QevOpen, QevReplay, QevClose}))
  `PNA_ASSUME(qev_slots, qev_valid_i -> (32'(qev_i.cfg.slots) == Slots))
  `PNA_ASSUME(qev_batch, qev_valid_i -> (32'(qev_i.cfg.credit_batch) == Batch))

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
      if (qev_valid_i || slot_free_valid_i || take_valid_i) begin
        quiet_q <= '0;
      end else if (quiet_q != '1) begin
        quiet_q <= quiet_q + 3'd1;
      end
    end
  end

  assign settled = (32'(quiet_q) >= Settle) && !qev_valid_i;

  `PNA_ASSERT(grant_g_exact, settled -> (g_rd == (m_open_q[rd_q] ? m_g_q[rd_q] : '0)))
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue_checks
    `PNA_ASSERT(grant_jobs_exact, settled -> (job_pending[q] == (m_jobs_q[q] != '0)))
    `PNA_ASSERT(grant_open_exact, open[q] == m_open_q[q])
  end
  `PNA_ASSERT(grant_take_batch, $past(take_valid_i && rst_ni) -> (take_batch == m_batch_q[$past
              (take_qid_i)]))

endmodule
