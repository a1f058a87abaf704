// Cover points of the test plan's corner cases, bound into pna_top.
module pna_cov_top
  import pna_pkg::*;
#(
    parameter int unsigned NumQueues = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input logic s_axis_tvalid_i,
    input logic s_axis_tready_i,
    input logic m_axis_tvalid_i,
    input logic m_axis_tready_i,

    input logic commit_i,
    input logic lkup_valid_i,

    input logic          dec_valid_i,
    input pna_decision_t dec_i,

    input logic          acc_valid_i,
    input pna_acc_beat_t acc_beat_i,
    input logic          acc_cmpl_valid_i,
    input pna_acc_cmpl_t acc_cmpl_i,

    input logic           queue_event_valid_i,
    input pna_queue_event_t       queue_event_i,
    input logic           credit_packet_valid_i,
    input logic           credit_packet_ready_i,
    input pna_credit_packet_t      credit_packet_i,
    input logic           credit_intake_valid_i,
    input logic [NumQueues-1:0] parent_credit_avail_i,
    input logic           slot_free_valid_i,
    input logic [QidW-1:0] slot_free_qid_i,

    // Aggregate held by the emit buffer
    input logic             emit_alloc_i,
    input logic             emit_freed_i,
    input logic             emit_done_i,
    input logic [QidW-1:0]  emit_qid_i,
    input logic [SlotW-1:0] emit_slot_i,

    input logic rpl_in_valid_i,
    input logic rpl_in_ready_i,
    input logic rpl_out_valid_i,
    input logic local_aggregate_valid_i,
    input logic local_aggregate_ready_i
);

  `include "pna_assert.svh"

  localparam int unsigned LookupDepth = 16;  // issue to result, one more than the 15-cycle limit
  // A credit packet that left the emitter this many cycles ago is taken to be still on its way to the
  // producer. The top-level producer models answer well inside this window.
  localparam int unsigned FlightCycles = 256;
  localparam int unsigned AgeW = $clog2(FlightCycles + 1);

  // ---------------------------------------------------------------------------
  // COMMIT INSIDE THE LOOKUP PIPELINE
  // ---------------------------------------------------------------------------
  logic [LookupDepth-1:1] lookup_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_age_q <= '0;
    end else begin
      lookup_age_q <= {lookup_age_q[LookupDepth-2:1], lkup_valid_i};
    end
  end

  // Lookup ages 1 to 14 sit between the root table and the result register
  `PNA_COVER(commit_at_lookup_age_1, commit_i && lookup_age_q[1])
  `PNA_COVER(commit_at_lookup_age_2, commit_i && lookup_age_q[2])
  `PNA_COVER(commit_at_lookup_age_3, commit_i && lookup_age_q[3])
  `PNA_COVER(commit_at_lookup_age_4, commit_i && lookup_age_q[4])
  `PNA_COVER(commit_at_lookup_age_5, commit_i && lookup_age_q[5])
  `PNA_COVER(commit_at_lookup_age_6, commit_i && lookup_age_q[6])
  `PNA_COVER(commit_at_lookup_age_7, commit_i && lookup_age_q[7])
  `PNA_COVER(commit_at_lookup_age_8, commit_i && lookup_age_q[8])
  `PNA_COVER(commit_at_lookup_age_9, commit_i && lookup_age_q[9])
  `PNA_COVER(commit_at_lookup_age_10, commit_i && lookup_age_q[10])
  `PNA_COVER(commit_at_lookup_age_11, commit_i && lookup_age_q[11])
  `PNA_COVER(commit_at_lookup_age_12, commit_i && lookup_age_q[12])
  `PNA_COVER(commit_at_lookup_age_13, commit_i && lookup_age_q[13])
  `PNA_COVER(commit_at_lookup_age_14, commit_i && lookup_age_q[14])

  commit_any_lookup_in_flight : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                                commit_i && (lookup_age_q != '0));
  commit_under_replicas : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                          commit_i && rpl_out_valid_i);

  // ---------------------------------------------------------------------------
  // REPLAY WITH A CREDIT IN FLIGHT
  // ---------------------------------------------------------------------------
  logic            replay;
  logic            sent_valid_q;
  logic [QidW-1:0] sent_qid_q;
  logic [AgeW-1:0] sent_age_q;

  assign replay = queue_event_valid_i && (queue_event_i.kind == QueueEventReplay);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_valid_q <= 1'b0;
      sent_qid_q   <= '0;
      sent_age_q   <= '0;
    end else if (credit_packet_valid_i && credit_packet_ready_i) begin
      sent_valid_q <= 1'b1;
      sent_qid_q   <= credit_packet_i.qid;
      sent_age_q   <= '0;
    end else if (sent_valid_q) begin
      sent_valid_q <= sent_age_q < AgeW'(FlightCycles);
      sent_age_q   <= sent_age_q + 1'b1;
    end
  end

  replay_credit_presented : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                            replay && credit_packet_valid_i && (credit_packet_i.qid == queue_event_i.qid));
  replay_credit_in_flight : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                            replay && sent_valid_q && (sent_qid_q == queue_event_i.qid));

  // ---------------------------------------------------------------------------
  // SLOT REFILLED WHILE IT EMITS
  // ---------------------------------------------------------------------------
  // The slot is free once its last line is in the emit buffer, so the next round can be written
  // while the aggregate is still on the output.
  refill_while_emitting : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                          acc_valid_i && acc_beat_i.first && emit_alloc_i &&
                                          emit_freed_i && !emit_done_i &&
                                          (acc_beat_i.qid == emit_qid_i) &&
                                          (acc_beat_i.slot == emit_slot_i));
  refill_on_free : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   slot_free_valid_i && dec_valid_i &&
                                   (dec_i.steer == SteerAccum) && dec_i.first &&
                                   (dec_i.qid == slot_free_qid_i));

  // ---------------------------------------------------------------------------
  // PARENT CREDITS AT ZERO WITH EVERY SLOT FULL
  // ---------------------------------------------------------------------------
  // Complete, unsent slots per queue: a completion that passed its length checks adds one, a slot
  // release takes one, and a queue event clears the count.
  localparam int unsigned QidSpace = 1 << QidW;

  logic [SlotsW-1:0]   slots_q [QidSpace];
  logic [SlotsW-1:0]   unsent_q[QidSpace];
  pna_dest_e           dest_q  [QidSpace];
  logic [QidSpace-1:0] parent_credit_avail;
  logic                cmpl_ok;
  logic                all_full;

  assign parent_credit_avail = QidSpace'(parent_credit_avail_i);

  assign cmpl_ok = acc_cmpl_valid_i && acc_cmpl_i.ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < QidSpace; q++) begin
        slots_q[q]  <= '0;
        unsent_q[q] <= '0;
        dest_q[q]   <= DestSink;
      end
    end else begin
      if (cmpl_ok) begin
        unsent_q[acc_cmpl_i.qid] <= unsent_q[acc_cmpl_i.qid] + 1'b1;
      end
      if (slot_free_valid_i) begin
        unsent_q[slot_free_qid_i] <= unsent_q[slot_free_qid_i] - 1'b1;
      end
      if (cmpl_ok && slot_free_valid_i && (acc_cmpl_i.qid == slot_free_qid_i)) begin
        unsent_q[slot_free_qid_i] <= unsent_q[slot_free_qid_i];
      end
      if (queue_event_valid_i) begin
        unsent_q[queue_event_i.qid] <= '0;
        slots_q[queue_event_i.qid]  <= queue_event_i.cfg.slots;
        dest_q[queue_event_i.qid]   <= queue_event_i.cfg.dest;
      end
    end
  end

  assign all_full = cmpl_ok && (unsent_q[acc_cmpl_i.qid] + 1'b1 == slots_q[acc_cmpl_i.qid]);

  parent_zero_all_full : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                         all_full && (dest_q[acc_cmpl_i.qid] == DestUp) &&
                                         !parent_credit_avail[acc_cmpl_i.qid]);
  all_slots_full : cover property (@(posedge clk_i) disable iff (!rst_ni) all_full);

  // ---------------------------------------------------------------------------
  // FAN-IN 1 AND SLOT SHAPES
  // ---------------------------------------------------------------------------
  logic accept;

  assign accept = dec_valid_i && (dec_i.steer == SteerAccum);

  fanin_one : cover property (@(posedge clk_i) disable iff (!rst_ni)
                              accept && dec_i.first && dec_i.complete);
  largest_slot : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                 accept && dec_i.complete && (dec_i.lines == LinesW'(32)));
  last_of_256_slots : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                      accept && (dec_i.slot == SlotW'(255)));
  group_of_64 : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                dec_valid_i && (dec_i.steer == SteerRepl) &&
                                (dec_i.grp.count == 64));

  // ---------------------------------------------------------------------------
  // OPERATIONS, DROPS AND QUEUE EVENTS
  // ---------------------------------------------------------------------------
  covergroup cg_completion @(posedge clk_i iff (rst_ni && accept && dec_i.complete));
    option.per_instance = 1;
    op: coverpoint dec_i.op {bins value[] = {OpSum, OpMin, OpMax, OpAnd, OpOr, OpXor};}
    lane_type: coverpoint dec_i.typ {bins value[] = {TypeS32, TypeU32, TypeS16, TypeU16};}
    op_type: cross op, lane_type;
  endgroup

  covergroup cg_saturating @(posedge clk_i iff (rst_ni && accept && dec_i.complete && dec_i.sat));
    option.per_instance = 1;
    sum_type: coverpoint dec_i.typ {bins value[] = {TypeS32, TypeU32, TypeS16, TypeU16};}
  endgroup

  covergroup cg_drop @(posedge clk_i iff (rst_ni && dec_valid_i && (dec_i.err != ErrNone)));
    option.per_instance = 1;
    error: coverpoint dec_i.err {
      bins value[] = {ErrMalformed, ErrUnmatched, ErrAclDeny, ErrInactive, ErrStale, ErrLength, ErrSeq,
                      ErrNoCredit};
    }
  endgroup

  covergroup cg_queue_event @(posedge clk_i iff (rst_ni && queue_event_valid_i));
    option.per_instance = 1;
    kind: coverpoint queue_event_i.kind {bins value[] = {QueueEventOpen, QueueEventReplay, QueueEventClose};}
  endgroup

  cg_completion  completion_types = new();
  cg_saturating  saturating_types = new();
  cg_drop        drop_classes = new();
  cg_queue_event queue_events = new();

  credit_intake : cover property (@(posedge clk_i) disable iff (!rst_ni) credit_intake_valid_i);

  // ---------------------------------------------------------------------------
  // BACKPRESSURE
  // ---------------------------------------------------------------------------
  input_stalled : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                  s_axis_tvalid_i && !s_axis_tready_i);
  output_stalled : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                   m_axis_tvalid_i && !m_axis_tready_i);
  replica_buffer_full : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                        rpl_in_valid_i && !rpl_in_ready_i);
  local_aggregate_held : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                         local_aggregate_valid_i && !local_aggregate_ready_i);

endmodule

bind pna_top pna_cov_top #(
    .NumQueues(NumQueues)
) u_cov (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .s_axis_tvalid_i  (s_axis_tvalid_i),
    .s_axis_tready_i  (s_axis_tready_o),
    .m_axis_tvalid_i  (m_axis_tvalid_o),
    .m_axis_tready_i  (m_axis_tready_i),
    .commit_i         (commit),
    .lkup_valid_i     (lkup_valid),
    .dec_valid_i      (dec_valid),
    .dec_i            (dec),
    .acc_valid_i      (acc_valid),
    .acc_beat_i       (acc_beat),
    .acc_cmpl_valid_i (acc_cmpl_valid),
    .acc_cmpl_i       (acc_cmpl),
    .queue_event_valid_i      (queue_event_valid),
    .queue_event_i            (queue_event),
    .credit_packet_valid_i     (credit_packet_valid),
    .credit_packet_ready_i     (credit_packet_ready),
    .credit_packet_i           (credit_packet),
    .credit_intake_valid_i      (credit_intake_valid),
    .parent_credit_avail_i    (parent_credit_avail),
    .slot_free_valid_i(slot_free_valid),
    .slot_free_qid_i  (slot_free_qid),
    .emit_alloc_i     (u_emit.u_ctl.alloc_q),
    .emit_freed_i     (u_emit.u_ctl.freed_q),
    .emit_done_i      (u_emit.u_ctl.done_q),
    .emit_qid_i       (u_emit.u_ctl.qid_q),
    .emit_slot_i      (u_emit.u_ctl.slot_q),
    .rpl_in_valid_i   (rpl_in_valid),
    .rpl_in_ready_i   (rpl_in_ready),
    .rpl_out_valid_i  (rpl_out_valid),
    .local_aggregate_valid_i     (local_aggregate_valid),
    .local_aggregate_ready_i     (local_aggregate_ready)
);
