// Per-queue producer grants: G, pending frees and the count of batches waiting to be sent.
module pna_credit_grant
  import pna_pkg::*;
  import pna_credit_pkg::*;
#(
    parameter  int unsigned NumQueues = 256,
    localparam int unsigned QAddrW    = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     qev_valid_i,
    input pna_qev_t qev_i,

    input logic            slot_free_valid_i,
    input logic [QidW-1:0] slot_free_qid_i,

    input  logic [   QidW-1:0] g_rd_qid_i,
    output logic [CreditW-1:0] g_rd_o,

    // Job service takes one batch of a queue
    input  logic                 take_valid_i,
    input  logic [   QAddrW-1:0] take_qid_i,
    output logic [  CbatchW-1:0] take_batch_o,
    output logic [NumQueues-1:0] job_pending_o,
    output logic [NumQueues-1:0] open_o
);

  `include "pna_assert.svh"

  // STATE
  logic [NumQueues-1:0] open_q;
  logic [  CbatchW-1:0] batch_q[NumQueues];
  logic [  CbatchW-1:0] pend_q [NumQueues];
  logic [  CreditW-1:0] g_q    [NumQueues];
  logic [    JobsW-1:0] jobs_q [NumQueues];

  logic [   QAddrW-1:0] qev_q;
  logic [   QAddrW-1:0] free_q;

  assign qev_q  = QAddrW'(qev_i.qid);
  assign free_q = QAddrW'(slot_free_qid_i);

  // Every stage drops an event of a queue that has a qev in the same cycle: the qev rewrites all of
  // the queue's state, so the event would have no effect that survives.
  function automatic logic hit_by_qev(logic [QAddrW-1:0] qid);
    return qev_valid_i && (qev_q == qid);
  endfunction

  // FREE PIPELINE
  // F1 reads the pending count, F2 updates it and detects a full batch.
  logic               f1_valid_q;
  logic [ QAddrW-1:0] f1_qid_q;
  logic               f2_valid_q;
  logic [ QAddrW-1:0] f2_qid_q;
  logic [CbatchW-1:0] f2_pend_q;
  logic [CbatchW-1:0] f2_batch_q;
  logic               f2_full;
  logic [CbatchW-1:0] f2_pend_next;
  logic               f2_write;
  logic [CbatchW-1:0] f1_pend;

  assign f2_full      = (f2_pend_q + 1'b1) == f2_batch_q;
  assign f2_pend_next = f2_full ? '0 : f2_pend_q + 1'b1;
  assign f2_write     = f2_valid_q && !hit_by_qev(f2_qid_q);

  // the older free of the same queue writes its count at the end of this cycle
  assign f1_pend      = (f2_valid_q && (f2_qid_q == f1_qid_q)) ? f2_pend_next : pend_q[f1_qid_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f1_qid_q   <= '0;
      f2_valid_q <= 1'b0;
      f2_qid_q   <= '0;
      f2_pend_q  <= '0;
      f2_batch_q <= '0;
    end else begin
      f1_valid_q <= slot_free_valid_i && open_q[free_q] && !hit_by_qev(free_q);
      f1_qid_q   <= free_q;
      f2_valid_q <= f1_valid_q && !hit_by_qev(f1_qid_q);
      f2_qid_q   <= f1_qid_q;
      f2_pend_q  <= f1_pend;
      f2_batch_q <= batch_q[f1_qid_q];
    end
  end

  // G PIPELINE
  // G1 reads G, G2 adds the batch, G3 writes G and counts one more batch waiting.
  logic               g1_valid_q;
  logic [ QAddrW-1:0] g1_qid_q;
  logic [CbatchW-1:0] g1_batch_q;
  logic               g2_valid_q;
  logic [ QAddrW-1:0] g2_qid_q;
  logic [CbatchW-1:0] g2_batch_q;
  logic [CreditW-1:0] g2_val_q;
  logic               g3_valid_q;
  logic [ QAddrW-1:0] g3_qid_q;
  logic [CreditW-1:0] g3_sum_q;
  logic               g3_write;
  logic [CreditW-1:0] g1_val;
  logic [CreditW-1:0] g2_base;

  assign g3_write = g3_valid_q && !hit_by_qev(g3_qid_q);
  assign g1_val   = (g3_valid_q && (g3_qid_q == g1_qid_q)) ? g3_sum_q : g_q[g1_qid_q];
  assign g2_base  = (g3_valid_q && (g3_qid_q == g2_qid_q)) ? g3_sum_q : g2_val_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
      g1_qid_q   <= '0;
      g1_batch_q <= '0;
      g2_valid_q <= 1'b0;
      g2_qid_q   <= '0;
      g2_batch_q <= '0;
      g2_val_q   <= '0;
      g3_valid_q <= 1'b0;
      g3_qid_q   <= '0;
      g3_sum_q   <= '0;
    end else begin
      g1_valid_q <= f2_write && f2_full;
      g1_qid_q   <= f2_qid_q;
      g1_batch_q <= f2_batch_q;
      g2_valid_q <= g1_valid_q && !hit_by_qev(g1_qid_q);
      g2_qid_q   <= g1_qid_q;
      g2_batch_q <= g1_batch_q;
      g2_val_q   <= g1_val;
      g3_valid_q <= g2_valid_q && !hit_by_qev(g2_qid_q);
      g3_qid_q   <= g2_qid_q;
      g3_sum_q   <= g2_base + CreditW'(g2_batch_q);
    end
  end

  // PER-QUEUE UPDATE
  // Batch counts are counted up and down locally, so no shared adder sits in the take path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      for (int unsigned q = 0; q < NumQueues; q++) begin
        batch_q[q] <= '0;
        pend_q[q]  <= '0;
        g_q[q]     <= '0;
        jobs_q[q]  <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        logic inc;
        logic dec;
        inc = g3_write && (g3_qid_q == QAddrW'(q));
        dec = take_valid_i && (take_qid_i == QAddrW'(q));

        if (qev_valid_i && (qev_q == QAddrW'(q))) begin
          open_q[q] <= (qev_i.kind != QevClose);
          pend_q[q] <= '0;
          jobs_q[q] <= '0;
          if (qev_i.kind != QevClose) begin
            batch_q[q] <= qev_i.cfg.credit_batch;
            g_q[q]     <= CreditW'(qev_i.cfg.slots);
          end
        end else begin
          if (f2_write && (f2_qid_q == QAddrW'(q))) begin
            pend_q[q] <= f2_pend_next;
          end
          if (inc) begin
            g_q[q] <= g3_sum_q;
          end
          if (inc && !dec) begin
            jobs_q[q] <= jobs_q[q] + 1'b1;
          end else if (dec && !inc) begin
            jobs_q[q] <= jobs_q[q] - 1'b1;
          end
        end
      end
    end
  end

  // OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_rd_o <= '0;
    end else begin
      g_rd_o <= g_q[QAddrW'(g_rd_qid_i)];
    end
  end

  // A queue is hidden from job service in the cycle its qev clears its batches.
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      job_pending_o[q] = (jobs_q[q] != '0) && !(qev_valid_i && (qev_q == QAddrW'(q)));
    end
  end

  assign take_batch_o = batch_q[take_qid_i];
  assign open_o = open_q;

  // ASSERTIONS
  `PNA_ASSERT(free_qid_in_range, slot_free_valid_i |-> (32'(slot_free_qid_i) < NumQueues))
  `PNA_ASSERT(free_of_open_queue, (slot_free_valid_i && !hit_by_qev(free_q)) |-> open_q[free_q])
  `PNA_ASSERT(qev_qid_in_range, qev_valid_i |-> (32'(qev_i.qid) < NumQueues))
  `PNA_ASSERT(g_rd_qid_in_range, 32'(g_rd_qid_i) < NumQueues)
  `PNA_ASSERT(open_batch_nonzero,
              (qev_valid_i && (qev_i.kind != QevClose)) |-> (qev_i.cfg.credit_batch != '0))
  `PNA_ASSERT(take_has_job, take_valid_i |-> job_pending_o[take_qid_i])
  `PNA_ASSERT(jobs_no_wrap, g3_write |-> (jobs_q[g3_qid_q] != '1))
  `PNA_ASSERT(pend_below_batch, f2_valid_q |-> (f2_pend_q < f2_batch_q))

endmodule
