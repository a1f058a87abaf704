// Aggregate staging, header rewrite, packer and output arbitration.
module pna_emit
  import pna_pkg::*;
  import pna_emit_pkg::*;
#(
    parameter int unsigned NumQueues = 256,
    parameter int unsigned PoolLines = 4096
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Switch egress
    output logic [    DataW-1:0] m_axis_tdata_o,
    output logic [BeatBytes-1:0] m_axis_tkeep_o,
    output logic                 m_axis_tlast_o,
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,

    // Pass-through frames, with the version of a looked-up frame on its last beat (pna_parse)
    input  logic      pass_valid_i,
    output logic      pass_ready_o,
    input  pna_beat_t pass_i,
    input  logic      pass_retire_i,
    input  logic      pass_ver_i,

    // Replicas, with the version of a frame on the last beat of its last replica (pna_repl)
    input  logic      rpl_valid_i,
    output logic      rpl_ready_o,
    input  pna_beat_t rpl_i,
    input  logic      rpl_retire_i,
    input  logic      rpl_ver_i,

    // Credit packets (pna_credit)
    input  logic               credit_packet_valid_i,
    output logic               credit_packet_ready_o,
    input  pna_credit_packet_t credit_packet_i,
    input  pna_regs_t          regs_i,

    // Completing contributions released (pna_parse)
    input logic          cmpl_rel_valid_i,
    input pna_cmpl_rel_t cmpl_rel_i,
    input logic          cmpl_len_valid_i,
    input logic          cmpl_len_ok_i,

    // Accumulator
    input  logic                      fwd_valid_i,
    input  pna_acc_fwd_t              fwd_i,
    input  logic                      cmpl_valid_i,
    input  pna_acc_cmpl_t             cmpl_i,
    output logic                      readback_req_valid_o,
    input  logic                      readback_req_ready_i,
    output logic          [LineW-1:0] readback_req_line_o,
    input  logic                      readback_rsp_valid_i,
    input  logic          [DataW-1:0] readback_rsp_i,

    // Queue state (pna_ctx)
    input  logic                             queue_event_valid_i,
    input  pna_queue_event_t                 queue_event_i,
    input  logic             [NumQueues-1:0] q_active_i,
    output logic                             agg_tx_busy_o,
    output logic             [     QidW-1:0] agg_tx_qid_o,

    // Credits (pna_credit)
    input  logic [NumQueues-1:0] parent_credit_avail_i,
    output logic                 parent_credit_take_valid_o,
    output logic [     QidW-1:0] parent_credit_take_qid_o,
    output logic                 slot_free_valid_o,
    output logic [     QidW-1:0] slot_free_qid_o,

    // Local aggregates (pna_repl)
    input  logic                      [ReplLineW:0] local_aggregate_space_i,
    output logic                                    local_aggregate_resv_valid_o,
    output logic                      [        5:0] local_aggregate_resv_lines_o,
    output logic                                    local_aggregate_cancel_valid_o,
    output logic                      [        5:0] local_aggregate_cancel_lines_o,
    output logic                                    local_aggregate_valid_o,
    input  logic                                    local_aggregate_ready_i,
    output pna_local_aggregate_beat_t               local_aggregate_o,

    // Version retirement of looked-up pass-through frames and replicated frames that have left
    output logic retire_valid_o,
    output logic retire_ver_o,

    // Statistics
    output logic         stat_valid_o,
    output pna_stat_ev_t stat_o
);

  `include "pna_assert.svh"

  // ---------------------------------------------------------------------------
  // SCHEDULER
  // ---------------------------------------------------------------------------
  logic claim_valid;
  pna_emit_claim_t claim;
  logic buf_idle;
  logic commit_valid;
  logic commit_readback;
  logic [QidW-1:0] commit_qid;
  logic [SlotW-1:0] commit_next;
  logic verdict_valid;
  logic [RelSeqW-1:0] verdict_seq;
  logic verdict_ok;
  logic cmpl_staged;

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
      .cmpl_qid_i                  (cmpl_i.qid),
      .cmpl_ok_i                   (cmpl_i.ok),
      .cmpl_staged_i               (cmpl_staged),
      .queue_event_valid_i         (queue_event_valid_i),
      .queue_event_i               (queue_event_i),
      .q_active_i                  (q_active_i),
      .parent_credit_avail_i       (parent_credit_avail_i),
      .local_aggregate_space_i     (local_aggregate_space_i),
      .buf_idle_i                  (buf_idle),
      .claim_valid_o               (claim_valid),
      .claim_o                     (claim),
      .commit_valid_i              (commit_valid),
      .commit_readback_i           (commit_readback),
      .commit_qid_i                (commit_qid),
      .commit_next_i               (commit_next),
      .verdict_valid_o             (verdict_valid),
      .verdict_seq_o               (verdict_seq),
      .verdict_ok_o                (verdict_ok),
      .parent_credit_take_valid_o  (parent_credit_take_valid_o),
      .parent_credit_take_qid_o    (parent_credit_take_qid_o),
      .local_aggregate_resv_valid_o(local_aggregate_resv_valid_o),
      .local_aggregate_resv_lines_o(local_aggregate_resv_lines_o)
  );

  // ---------------------------------------------------------------------------
  // EMIT BUFFER CONTROL
  // ---------------------------------------------------------------------------
  logic store_clear;
  logic store_wr_valid;
  logic store_wr_live;
  logic store_wr_open;
  logic [BufIdxW-1:0] store_wr_idx;
  logic [DataW-1:0] store_wr_data;
  logic [AggMaxLines-1:0] present;
  logic head_valid;
  logic [1:0] head_full;
  logic [HdrRotW-1:0] head_rot;
  logic [DataW-1:0] head_rewrite;
  logic run;
  logic go;
  logic [LinesW-1:0] lines;
  logic beat_valid;
  logic beat_ready;
  logic beat_later_ready;
  pna_beat_t beat;
  logic beat_first;
  logic beat_later_valid;
  logic local_aggregate_offer;
  logic beat_take;
  logic agg_local;
  logic [QidW-1:0] agg_qid;
  logic [GidW-1:0] agg_gid;
  logic drop_valid;
  logic [QidW-1:0] drop_qid;
  logic agg_sent;

  pna_emit_ctl #(
      .NumQueues(NumQueues)
  ) u_ctl (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .claim_valid_i                 (claim_valid),
      .claim_i                       (claim),
      .buf_idle_o                    (buf_idle),
      .verdict_valid_i               (verdict_valid),
      .verdict_seq_i                 (verdict_seq),
      .verdict_ok_i                  (verdict_ok),
      .commit_valid_o                (commit_valid),
      .commit_readback_o             (commit_readback),
      .commit_qid_o                  (commit_qid),
      .commit_next_o                 (commit_next),
      .fwd_valid_i                   (fwd_valid_i),
      .fwd_i                         (fwd_i),
      .cmpl_valid_i                  (cmpl_valid_i),
      .cmpl_i                        (cmpl_i),
      .cmpl_staged_o                 (cmpl_staged),
      .readback_req_valid_o          (readback_req_valid_o),
      .readback_req_ready_i          (readback_req_ready_i),
      .readback_req_line_o           (readback_req_line_o),
      .readback_rsp_valid_i          (readback_rsp_valid_i),
      .readback_rsp_i                (readback_rsp_i),
      .queue_event_valid_i           (queue_event_valid_i),
      .queue_event_qid_i             (queue_event_i.qid),
      .q_active_i                    (q_active_i),
      .store_clear_o                 (store_clear),
      .store_wr_valid_o              (store_wr_valid),
      .store_wr_live_o               (store_wr_live),
      .store_wr_open_o               (store_wr_open),
      .store_wr_idx_o                (store_wr_idx),
      .store_wr_data_o               (store_wr_data),
      .present_i                     (present),
      .head_full_i                   (head_full),
      .run_o                         (run),
      .go_o                          (go),
      .lines_o                       (lines),
      .beat_valid_i                  (beat_valid),
      .beat_take_i                   (beat_take),
      .beat_first_i                  (beat_first),
      .beat_last_i                   (beat.last),
      .agg_sent_i                    (agg_sent),
      .local_o                       (agg_local),
      .offer_o                       (local_aggregate_offer),
      .qid_o                         (agg_qid),
      .gid_o                         (agg_gid),
      .slot_free_valid_o             (slot_free_valid_o),
      .slot_free_qid_o               (slot_free_qid_o),
      .agg_tx_busy_o                 (agg_tx_busy_o),
      .agg_tx_qid_o                  (agg_tx_qid_o),
      .local_aggregate_cancel_valid_o(local_aggregate_cancel_valid_o),
      .local_aggregate_cancel_lines_o(local_aggregate_cancel_lines_o),
      .drop_valid_o                  (drop_valid),
      .drop_qid_o                    (drop_qid)
  );

  // ---------------------------------------------------------------------------
  // EMIT BUFFER AND PACKER
  // ---------------------------------------------------------------------------
  logic rd_en;
  logic rd_fetch;
  logic [BufIdxW-1:0] rd_idx;
  logic [DataW-1:0] rd_data;

  pna_emit_store u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (store_clear),
      .wr_valid_i    (store_wr_valid),
      .wr_idx_i      (store_wr_idx),
      .wr_data_i     (store_wr_data),
      .wr_live_i     (store_wr_live),
      .wr_open_i     (store_wr_open),
      .rd_en_i       (rd_en),
      .rd_idx_i      (rd_idx),
      .rd_fetch_i    (rd_fetch),
      .rd_data_o     (rd_data),
      .present_o     (present),
      .head_valid_o  (head_valid),
      .head_full_o   (head_full),
      .head_rot_o    (head_rot),
      .head_rewrite_o(head_rewrite)
  );

  pna_emit_pack u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (store_clear),
      .run_i         (run),
      .go_i          (go),
      .lines_i       (lines),
      .present_i     (present),
      .wr_valid_i    (store_wr_live),
      .wr_idx_i      (BufIdxW'(fwd_i.idx)),
      .head_valid_i  (head_valid),
      .head_full_i   (head_full),
      .head_rot_i    (head_rot),
      .head_rewrite_i(head_rewrite),
      .rd_en_o       (rd_en),
      .rd_idx_o      (rd_idx),
      .rd_fetch_o    (rd_fetch),
      .rd_data_i     (rd_data),
      .beat_valid_o  (beat_valid),
      .beat_ready_i  (beat_ready),
      .later_ready_i (beat_later_ready),
      .beat_o        (beat),
      .first_o       (beat_first),
      .later_valid_o (beat_later_valid)
  );

  // ---------------------------------------------------------------------------
  // LOCAL AGGREGATES
  // ---------------------------------------------------------------------------
  // An aggregate of a local queue goes to the replica buffer and never competes for m_axis. Its beat 0
  // is offered one cycle after it is ready, from flops, so the forwarded lines stay off the offer.
  logic agg_valid;
  logic agg_later_valid;
  logic agg_ready;
  logic agg_later_ready;

  assign agg_valid = beat_valid && !agg_local;
  assign agg_later_valid = beat_later_valid && !agg_local;
  assign local_aggregate_valid_o = agg_local && (beat_first ? local_aggregate_offer : beat_later_valid);
  assign local_aggregate_o = '{beat: beat, gid: agg_gid};
  assign beat_ready = agg_local ? (local_aggregate_ready_i && (!beat_first || local_aggregate_offer)) : agg_ready;
  assign beat_later_ready = agg_local ? local_aggregate_ready_i : agg_later_ready;
  assign beat_take = beat_valid && beat_ready;

  // ---------------------------------------------------------------------------
  // CREDIT PACKETS
  // ---------------------------------------------------------------------------
  logic cred_valid;
  logic cred_ready;
  pna_beat_t cred_beat;

  pna_emit_credit_packet u_credit_packet (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .credit_packet_valid_i(credit_packet_valid_i),
      .credit_packet_ready_o(credit_packet_ready_o),
      .credit_packet_i      (credit_packet_i),
      .regs_i               (regs_i),
      .beat_valid_o         (cred_valid),
      .beat_ready_i         (cred_ready),
      .beat_o               (cred_beat)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  logic stat_hold_q;
  logic end_valid;
  pna_emit_src_e end_src;

  pna_emit_arb u_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_i),
      .hold_i           (stat_hold_q),
      .cred_valid_i     (cred_valid),
      .cred_ready_o     (cred_ready),
      .cred_i           (cred_beat),
      .agg_valid_i      (agg_valid),
      .agg_later_i      (agg_later_valid),
      .agg_ready_o      (agg_ready),
      .agg_later_ready_o(agg_later_ready),
      .agg_i            (beat),
      .rpl_valid_i      (rpl_valid_i),
      .rpl_ready_o      (rpl_ready_o),
      .rpl_i            (rpl_i),
      .rpl_retire_i     (rpl_retire_i),
      .rpl_ver_i        (rpl_ver_i),
      .pass_valid_i     (pass_valid_i),
      .pass_ready_o     (pass_ready_o),
      .pass_i           (pass_i),
      .pass_retire_i    (pass_retire_i),
      .pass_ver_i       (pass_ver_i),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tkeep_o   (m_axis_tkeep_o),
      .m_axis_tlast_o   (m_axis_tlast_o),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .end_valid_o      (end_valid),
      .end_src_o        (end_src),
      .retire_valid_o   (retire_valid_o),
      .retire_ver_o     (retire_ver_o),
      .agg_sent_o       (agg_sent)
  );

  // ---------------------------------------------------------------------------
  // STATISTICS
  // ---------------------------------------------------------------------------
  // One event per cycle leaves the port. An m_axis frame end goes straight out; a local aggregate
  // or a drop waits in a one-entry holding register, and while it waits no new m_axis frame
  // starts, so the register is free again before the next such event (at least three cycles on).
  logic side_valid;
  pna_stat_ev_t side_ev;
  pna_stat_ev_t out_ev;
  pna_stat_ev_t stat_hold_ev_q;

  assign side_valid = drop_valid || (local_aggregate_valid_o && local_aggregate_ready_i && beat.last);
  assign side_ev = drop_valid ?
      '{id: CntAggDropped, qid_valid: 1'b1, qid: drop_qid} :
      '{id: CntLocalAgg, qid_valid: 1'b1, qid: agg_qid};

  always_comb begin
    unique case (end_src)
      SrcCredit: out_ev = '{id: CntCreditSent, qid_valid: 1'b1, qid: credit_packet_i.qid};
      SrcAgg:    out_ev = '{id: CntAggSent, qid_valid: 1'b1, qid: agg_qid};
      SrcRepl:   out_ev = '{id: CntReplicaSent, qid_valid: 1'b0, qid: '0};
      default:   out_ev = '{id: CntPassThrough, qid_valid: 1'b0, qid: '0};
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_o <= 1'b0;
      stat_o <= '{id: CntFramesIn, qid_valid: 1'b0, qid: '0};
      stat_hold_q <= 1'b0;
      stat_hold_ev_q <= '{id: CntFramesIn, qid_valid: 1'b0, qid: '0};
    end else begin
      stat_valid_o <= end_valid || stat_hold_q || side_valid;
      if (end_valid) begin
        stat_o <= out_ev;
        if (side_valid) begin
          stat_hold_q <= 1'b1;
          stat_hold_ev_q <= side_ev;
        end
      end else if (stat_hold_q) begin
        stat_o <= stat_hold_ev_q;
        stat_hold_q <= side_valid;
        stat_hold_ev_q <= side_ev;
      end else begin
        stat_o <= side_ev;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(no_lost_event, (side_valid && stat_hold_q) |-> !end_valid)
  `PNA_ASSERT(drop_not_local_end,
              !(drop_valid && local_aggregate_valid_o && local_aggregate_ready_i && beat.last))
  `PNA_ASSERT(local_offer_is_beat, local_aggregate_valid_o |-> beat_valid)
  `PNA_ASSERT(
      local_aggregate_resv_fits,
      local_aggregate_resv_valid_o |-> (local_aggregate_space_i >= (ReplLineW + 1)'(local_aggregate_resv_lines_o)))
  `PNA_ASSERT(read_back_in_pool, readback_req_valid_o |-> (32'(readback_req_line_o) < PoolLines))
  `PNA_ASSERT(no_output_before_init, !init_done_i |-> !m_axis_tvalid_o)
  `PNA_ASSERT_KNOWN(local_aggregate_ready_known, local_aggregate_ready_i)
  `PNA_ASSERT_KNOWN(init_done_known, init_done_i)

  // ---------------------------------------------------------------------------
  // SLOT ORDER INVARIANTS
  // ---------------------------------------------------------------------------
  // A shadow per queue of the completing contributions released and not yet sent, and of the next
  // slot to start, kept from the queue events, the releases and the starts. A queue's aggregates
  // start in slot order, each the oldest released slot not yet sent, and a slot is freed once,
  // after its aggregate has started.
`ifndef SYNTHESIS
  localparam int unsigned QIdxW = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  bit                      shadow_known      [NumQueues];
  int unsigned             shadow_slots      [NumQueues];
  int unsigned             shadow_next       [NumQueues];
  int unsigned             shadow_released   [NumQueues] [$];
  int unsigned             shadow_started    [NumQueues];
  int unsigned             shadow_freed      [NumQueues];

  logic        [QIdxW-1:0] shadow_start_q;
  logic        [QIdxW-1:0] shadow_free_q;
  logic                    start_order_ok;
  logic                    start_released_ok;
  logic                    free_ok;

  assign shadow_start_q = commit_qid[QIdxW-1:0];
  assign shadow_free_q  = slot_free_qid_o[QIdxW-1:0];

  always_comb begin
    start_order_ok = !shadow_known[shadow_start_q] ||
        (32'(u_ctl.slot_q) == shadow_next[shadow_start_q]);
    start_released_ok = !shadow_known[shadow_start_q] ||
        ((shadow_released[shadow_start_q].size() != 0) &&
         (shadow_released[shadow_start_q][0] == 32'(u_ctl.slot_q)));
    free_ok = !shadow_known[shadow_free_q] ||
        (shadow_freed[shadow_free_q] < shadow_started[shadow_free_q]);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (shadow_known[i]) begin
        shadow_known[i] <= 1'b0;
        shadow_released[i].delete();
      end
    end else begin
      if (cmpl_rel_valid_i) begin
        shadow_released[cmpl_rel_i.qid[QIdxW-1:0]].push_back(32'(cmpl_rel_i.slot));
      end
      if (commit_valid) begin
        shadow_next[shadow_start_q] <= (shadow_next[shadow_start_q] + 1 >=
                                        shadow_slots[shadow_start_q]) ? 0 :
            shadow_next[shadow_start_q] + 1;
        shadow_started[shadow_start_q] <= shadow_started[shadow_start_q] + 1;
        if (shadow_released[shadow_start_q].size() != 0) begin
          void'(shadow_released[shadow_start_q].pop_front());
        end
      end
      if (slot_free_valid_o) begin
        shadow_freed[shadow_free_q] <= shadow_freed[shadow_free_q] + 1;
      end
      if (queue_event_valid_i) begin
        shadow_known[queue_event_i.qid[QIdxW-1:0]]   <= queue_event_i.kind != QueueEventClose;
        shadow_slots[queue_event_i.qid[QIdxW-1:0]]   <= 32'(queue_event_i.cfg.slots);
        shadow_next[queue_event_i.qid[QIdxW-1:0]]    <= 0;
        shadow_started[queue_event_i.qid[QIdxW-1:0]] <= 0;
        shadow_freed[queue_event_i.qid[QIdxW-1:0]]   <= 0;
        shadow_released[queue_event_i.qid[QIdxW-1:0]].delete();
      end
    end
  end

  `PNA_ASSERT(aggregates_start_in_slot_order, commit_valid |-> start_order_ok)
  `PNA_ASSERT(aggregate_starts_released_slot, commit_valid |-> start_released_ok)
  `PNA_ASSERT(slot_freed_once_after_start, slot_free_valid_o |-> free_ok)
`endif

endmodule
