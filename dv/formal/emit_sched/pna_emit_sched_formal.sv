// Formal harness of pna_emit_sched: ready counts, flags and next slots against a queue model.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_emit_sched_formal
  import pna_pkg::*;
  import pna_emit_pkg::*;
#(
    parameter int unsigned NumQueues = 2,
    parameter int unsigned MaxReady  = 2,  // complete slots a queue holds in the proof
    parameter int unsigned Settle    = 3,  // cycles without an update before flags are compared
    parameter int unsigned MinRun    = 1   // cycles from a start until the emit buffer is idle
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cmpl_rel_valid_i,
    input pna_cmpl_rel_t cmpl_rel_i,
    input logic cmpl_len_valid_i,
    input logic cmpl_len_ok_i,
    input logic cmpl_valid_i,
    input logic [QidW-1:0] cmpl_qid_i,
    input logic cmpl_ok_i,
    input logic cmpl_staged_i,
    input logic queue_event_valid_i,
    input pna_queue_event_t queue_event_i,
    input logic [NumQueues-1:0] q_active_i,
    input logic [NumQueues-1:0] parent_credit_avail_i,
    input logic [ReplLineW:0] local_aggregate_space_i,
    input logic release_i,  // the emit buffer lets its aggregate go
    input logic commit_valid_i,
    input logic commit_readback_i,
    input logic [QidW-1:0] commit_qid_i,
    input logic [SlotW-1:0] commit_next_i
);

  logic                             buf_idle;
  logic                             claim_valid;
  pna_emit_claim_t                  claim;
  logic                             verdict_valid;
  logic            [   RelSeqW-1:0] verdict_seq;
  logic                             verdict_ok;
  logic                             parent_credit_take_valid;
  logic            [      QidW-1:0] parent_credit_take_qid;
  logic                             local_aggregate_resv_valid;
  logic            [ResvLinesW-1:0] local_aggregate_resv_lines;

  pna_emit_sched #(
      .NumQueues(NumQueues)
  ) u_sched (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .cmpl_rel_valid_i            (cmpl_rel_valid_i),
      .cmpl_rel_i                  (cmpl_rel_i),
      .cmpl_len_valid_i            (cmpl_len_valid_i),
      .cmpl_len_ok_i               (cmpl_len_ok_i),
      .cmpl_valid_i                (cmpl_valid_i),
      .cmpl_qid_i                  (cmpl_qid_i),
      .cmpl_ok_i                   (cmpl_ok_i),
      .cmpl_staged_i               (cmpl_staged_i),
      .queue_event_valid_i         (queue_event_valid_i),
      .queue_event_i               (queue_event_i),
      .q_active_i                  (q_active_i),
      .parent_credit_avail_i       (parent_credit_avail_i),
      .local_aggregate_space_i     (local_aggregate_space_i),
      .buf_idle_i                  (buf_idle),
      .claim_valid_o               (claim_valid),
      .claim_o                     (claim),
      .commit_valid_i              (commit_valid_i),
      .commit_readback_i           (commit_readback_i),
      .commit_qid_i                (commit_qid_i),
      .commit_next_i               (commit_next_i),
      .verdict_valid_o             (verdict_valid),
      .verdict_seq_o               (verdict_seq),
      .verdict_ok_o                (verdict_ok),
      .parent_credit_take_valid_o  (parent_credit_take_valid),
      .parent_credit_take_qid_o    (parent_credit_take_qid),
      .local_aggregate_resv_valid_o(local_aggregate_resv_valid),
      .local_aggregate_resv_lines_o(local_aggregate_resv_lines)
  );

  // ---------------------------------------------------------------------------
  // QUEUE MODEL
  // ---------------------------------------------------------------------------
  // A queue event empties the queue. A completion that passed its checks and was not staged adds a
  // ready slot, a start read back from the pool takes one, and every start sets the next slot.
  logic [NumQueues-1:0][ReadyW-1:0] m_ready_q;
  logic [NumQueues-1:0][SlotW-1:0] m_next_q;
  logic [NumQueues-1:0] m_inc;
  logic [NumQueues-1:0] m_dec;
  logic [NumQueues-1:0] m_start;
  logic [NumQueues-1:0] m_event;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      m_event[q] = queue_event_valid_i && (32'(queue_event_i.qid) == q);
      m_inc[q]   = cmpl_valid_i && cmpl_ok_i && !cmpl_staged_i && (32'(cmpl_qid_i) == q);
      m_start[q] = commit_valid_i && (32'(commit_qid_i) == q);
      m_dec[q]   = m_start[q] && commit_readback_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_ready_q <= '0;
      m_next_q  <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (m_event[q]) begin
          m_ready_q[q] <= '0;
          m_next_q[q]  <= '0;
        end else begin
          m_ready_q[q] <= m_ready_q[q] + ReadyW'(m_inc[q]) - ReadyW'(m_dec[q]);
          if (m_start[q]) begin
            m_next_q[q] <= commit_next_i;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RULES OF USE
  // ---------------------------------------------------------------------------
  // Releases, good completions and starts each come at least three cycles apart. A completion with a
  // length error may follow another completion by two cycles.
  logic [1:0] rel_prev_q;
  logic [1:0] cmpl_prev_q;
  logic       cmpl_any_prev_q;
  logic [1:0] start_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_prev_q      <= '0;
      cmpl_prev_q     <= '0;
      cmpl_any_prev_q <= 1'b0;
      start_prev_q    <= '0;
    end else begin
      rel_prev_q      <= {rel_prev_q[0], cmpl_rel_valid_i};
      cmpl_prev_q     <= {cmpl_prev_q[0], cmpl_valid_i && cmpl_ok_i};
      cmpl_any_prev_q <= cmpl_valid_i;
      start_prev_q    <= {start_prev_q[0], commit_valid_i};
    end
  end

  `PNA_ASSUME(releases_spaced, cmpl_rel_valid_i -> (rel_prev_q == '0))
  `PNA_ASSUME(completions_spaced, cmpl_valid_i -> !cmpl_any_prev_q)
  `PNA_ASSUME(good_completions_spaced, (cmpl_valid_i && cmpl_ok_i) -> (cmpl_prev_q == '0))
  `PNA_ASSUME(starts_spaced, commit_valid_i -> (start_prev_q == '0))
  `PNA_ASSUME(release_in_range, cmpl_rel_valid_i -> (32'(cmpl_rel_i.qid) < NumQueues))
  `PNA_ASSUME(cmpl_in_range, cmpl_valid_i -> (32'(cmpl_qid_i) < NumQueues))
  `PNA_ASSUME(commit_in_range, commit_valid_i -> (32'(commit_qid_i) < NumQueues))
  `PNA_ASSUME(queue_event_in_range, queue_event_valid_i -> (32'(queue_event_i.qid) < NumQueues))
  `PNA_ASSUME(
      queue_event_kind_known,
      queue_event_valid_i -> (queue_event_i.kind inside {QueueEventOpen, QueueEventReplay, QueueEventClose}))

  // A release comes two cycles after its queue's open at the earliest, as in the engine, where the
  // first decision of a new queue follows its open by many cycles.
  logic            opened_q;
  logic [QidW-1:0] opened_qid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q     <= 1'b0;
      opened_qid_q <= '0;
    end else begin
      opened_q     <= queue_event_valid_i && (queue_event_i.kind == QueueEventOpen);
      opened_qid_q <= queue_event_i.qid;
    end
  end

  `PNA_ASSUME(release_after_open,
              cmpl_rel_valid_i -> !(opened_q && (cmpl_rel_i.qid == opened_qid_q)))

  // Every length verdict belongs to a release, and few are outstanding.
  logic [RelSeqW-1:0] verdicts_owed;

  assign verdicts_owed = u_sched.rel_cnt_q - u_sched.len_cnt_q;

  `PNA_ASSUME(verdict_has_release, cmpl_len_valid_i -> ((verdicts_owed != '0) || cmpl_rel_valid_i))
  `PNA_ASSUME(verdicts_few, cmpl_rel_valid_i -> (32'(verdicts_owed) < 4))

  // A queue holds at most MaxReady ready slots.
  for (genvar q = 0; q < NumQueues; q++) begin : g_rules
    `PNA_ASSUME(ready_small, m_inc[q] -> (32'(m_ready_q[q]) < MaxReady))
  end

  // Emit buffer, as pna_emit_ctl uses it: a claim takes the idle buffer, the aggregate starts at
  // most once, for the claimed queue, and is dropped without a start if its queue has an event. The
  // buffer is let go after a drop, or MinRun cycles or more after the start, and never in the cycle
  // after the claim, because a drop is registered.
  logic alloc_q;
  logic alloc_held_q;
  logic buf_started_q;
  logic dropped_q;
  logic alloc_cut_q;
  logic [QidW-1:0] alloc_qid_q;
  logic [2:0] run_q;
  logic alloc_event;

  assign buf_idle = !alloc_q;
  assign alloc_event = queue_event_valid_i && (queue_event_i.qid == alloc_qid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q       <= 1'b0;
      alloc_held_q  <= 1'b0;
      buf_started_q <= 1'b0;
      dropped_q     <= 1'b0;
      alloc_cut_q   <= 1'b0;
      alloc_qid_q   <= '0;
      run_q         <= '0;
    end else if (claim_valid) begin
      alloc_q       <= 1'b1;
      alloc_held_q  <= 1'b0;
      buf_started_q <= 1'b0;
      dropped_q     <= 1'b0;
      alloc_cut_q   <= claim.cut;
      alloc_qid_q   <= claim.qid;
      run_q         <= '0;
    end else begin
      alloc_held_q <= alloc_q && !release_i;
      if (release_i) begin
        alloc_q <= 1'b0;
      end
      if (commit_valid_i) begin
        buf_started_q <= 1'b1;
      end
      if (alloc_event && !buf_started_q && !commit_valid_i) begin
        dropped_q <= 1'b1;
      end
      if (buf_started_q && (run_q != '1)) begin
        run_q <= run_q + 3'd1;
      end
    end
  end

  logic start_ok;
  logic release_ok;

  assign start_ok = alloc_q && !buf_started_q && !dropped_q && !alloc_event &&
      (commit_qid_i == alloc_qid_q) && (commit_readback_i == !alloc_cut_q);
  assign release_ok = dropped_q || (!buf_started_q && !commit_valid_i) || (32'(run_q) >= MinRun);

  `PNA_ASSUME(start_of_claim, commit_valid_i -> start_ok)
  `PNA_ASSUME(release_when_done, release_i -> (alloc_held_q && release_ok))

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
  // The holds of the update port are always free again in time, as the unit's comments claim
  `PNA_ASSERT(sched_inc_hold_free, u_sched.inc_hold_valid_q -> !u_sched.ready_inc)
  `PNA_ASSERT(sched_commit_hold_free,
              commit_valid_i -> (!u_sched.commit_hold_valid_q || u_sched.issue_commit))

  // A claim never reads a queue whose start is still waiting for the update port
  `PNA_ASSERT(sched_claim_sees_start,
              claim_valid -> !(u_sched.commit_valid && (u_sched.commit_qid == u_sched.rd_qid_q)))

  // Claims come at least three cycles apart
  logic [1:0] claim_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_prev_q <= '0;
    end else begin
      claim_prev_q <= {claim_prev_q[0], claim_valid};
    end
  end

  `PNA_ASSERT(sched_claims_spaced, claim_valid -> (claim_prev_q == '0))

  // No count wraps, because no update is lost or applied twice
  logic upd_inc;
  logic upd_dec;

  assign upd_inc = u_sched.upd_valid_q && u_sched.upd_inc_q;
  assign upd_dec = u_sched.upd_valid_q && !u_sched.upd_inc_q && u_sched.upd_dec_q;

  `PNA_ASSERT(sched_no_overflow, upd_inc -> (u_sched.upd_old.ready != '1))
  `PNA_ASSERT(sched_no_underflow, upd_dec -> (u_sched.upd_old.ready != '0))

  // After Settle quiet cycles the waiting flags match the model, and a claim read back from the
  // pool names the model's next slot of a queue with a ready slot.
  logic [2:0] quiet_q;
  logic settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (queue_event_valid_i || cmpl_valid_i || commit_valid_i) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 3'd1;
    end
  end

  assign settled = (32'(quiet_q) >= Settle) && !queue_event_valid_i && !cmpl_valid_i && !commit_valid_i;

  for (genvar q = 0; q < NumQueues; q++) begin : g_checks
    `PNA_ASSERT(sched_waiting_exact, settled -> (u_sched.waiting_q[q] == (m_ready_q[q] != '0)))
  end

  logic [QidW-1:0] claim_q;

  assign claim_q = claim.qid;

  `PNA_ASSERT(sched_back_claim_ready, (claim_valid && !claim.cut) -> (m_ready_q[claim_q[0]] != '0))
  `PNA_ASSERT(sched_back_claim_next,
              (settled && claim_valid && !claim.cut) -> (claim.slot == m_next_q[claim_q[0]]))

endmodule
