// Formal harness of the emit buffer control with its store and packer, fed as pna_accum feeds them.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_emit_ctl_formal
  import pna_pkg::*;
  import pna_emit_pkg::*;
#(
    parameter  int unsigned NumQueues = 2,
    localparam int unsigned QIdxW     = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Scheduler: a claim of slot 0 or 1 of a queue with two slots and one or two data lines
    input logic                  claim_valid_i,
    input logic                  claim_cut_i,
    input logic      [QIdxW-1:0] claim_qid_i,
    input logic                  claim_slot_i,
    input logic                  claim_two_lines_i,
    input pna_dest_e             claim_dest_i,
    input logic                  claim_len_known_i,
    input logic                  claim_len_old_i,
    input logic                  claim_len_ok_i,
    input logic                  verdict_valid_i,
    input logic                  verdict_mine_i,     // for the claim's release
    input logic                  verdict_ok_i,

    // Accumulator: a forwarded line, and the shape of a contribution that starts with it
    input logic             fwd_valid_i,
    input logic [QIdxW-1:0] fwd_qid_i,
    input logic             fwd_slot_i,
    input logic             fwd_long_hdr_i,        // three header lines, else two
    input logic             fwd_two_lines_i,
    input logic             cmpl_ok_i,
    input logic             readback_req_ready_i,
    input logic             readback_long_hdr_i,

    // Queue state and the sinks
    input logic                 queue_event_valid_i,
    input logic [    QIdxW-1:0] queue_event_qid_i,
    input logic [NumQueues-1:0] q_active_i,
    input logic                 sink_ready_i
);

  // ---------------------------------------------------------------------------
  // ACCUMULATOR
  // ---------------------------------------------------------------------------
  // Completing contributions are forwarded one at a time, each as header lines 0 to 1 or 2, then
  // data lines from index 3, with gaps allowed and no other contribution's lines in between. Line 0
  // carries the header length that gives the header line count. The completion comes in the cycle
  // after the last line. A cut-through claim is for the next contribution to start after the claim
  // cycle. Contributions longer than their stated length are left out: their verdict is bad, so
  // their aggregate never starts.
  logic gen_busy_q;
  logic [QIdxW-1:0] gen_qid_q;
  logic gen_slot_q;
  logic [1:0] gen_hdr_q;
  logic [LinesW-1:0] gen_lines_q;
  logic [5:0] gen_pos_q;  // lines forwarded so far
  logic pend_q;
  logic [QIdxW-1:0] pend_qid_q;
  logic pend_slot_q;
  logic [LinesW-1:0] pend_lines_q;
  logic last_fwd_q;
  logic [QIdxW-1:0] last_qid_q;
  logic last_slot_q;

  logic [QIdxW-1:0] new_qid;
  logic new_slot;
  logic [LinesW-1:0] new_lines;
  logic [1:0] new_hdr;
  logic [QIdxW-1:0] line_qid;
  logic line_slot;
  logic [5:0] line_idx;
  logic line_last;
  logic [LinesW-1:0] claim_lines;

  assign claim_lines = claim_two_lines_i ? LinesW'(2) : LinesW'(1);
  assign new_qid = pend_q ? pend_qid_q : fwd_qid_i;
  assign new_slot = pend_q ? pend_slot_q : fwd_slot_i;
  assign new_lines = pend_q ? pend_lines_q : (fwd_two_lines_i ? LinesW'(2) : LinesW'(1));
  assign new_hdr = fwd_long_hdr_i ? 2'd3 : 2'd2;

  assign line_qid = gen_busy_q ? gen_qid_q : new_qid;
  assign line_slot = gen_busy_q ? gen_slot_q : new_slot;
  assign line_idx = !gen_busy_q ? 6'd0 : (gen_pos_q < 6'(gen_hdr_q)) ? gen_pos_q :
      gen_pos_q - 6'(gen_hdr_q) + 6'(HdrLines);
  assign line_last = gen_busy_q && (gen_pos_q == 6'(gen_hdr_q) + 6'(gen_lines_q) - 6'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_busy_q   <= 1'b0;
      gen_qid_q    <= '0;
      gen_slot_q   <= 1'b0;
      gen_hdr_q    <= 2'd2;
      gen_lines_q  <= LinesW'(1);
      gen_pos_q    <= '0;
      pend_q       <= 1'b0;
      pend_qid_q   <= '0;
      pend_slot_q  <= 1'b0;
      pend_lines_q <= LinesW'(1);
      last_fwd_q   <= 1'b0;
      last_qid_q   <= '0;
      last_slot_q  <= 1'b0;
    end else begin
      last_fwd_q  <= fwd_valid_i && line_last;
      last_qid_q  <= line_qid;
      last_slot_q <= line_slot;
      if (fwd_valid_i && !gen_busy_q) begin
        gen_busy_q  <= 1'b1;
        gen_qid_q   <= new_qid;
        gen_slot_q  <= new_slot;
        gen_hdr_q   <= new_hdr;
        gen_lines_q <= new_lines;
        gen_pos_q   <= 6'd1;
      end else if (fwd_valid_i) begin
        gen_busy_q <= !line_last;
        gen_pos_q  <= gen_pos_q + 6'd1;
      end
      if (claim_valid_i && claim_cut_i) begin
        pend_q       <= 1'b1;
        pend_qid_q   <= claim_qid_i;
        pend_slot_q  <= claim_slot_i;
        pend_lines_q <= claim_lines;
      end else if (fwd_valid_i && !gen_busy_q) begin
        pend_q <= 1'b0;
      end
    end
  end

  // Read-back responses come exactly two cycles after the request is taken
  logic [1:0] readback_pipe_q;
  logic readback_rsp_valid;
  logic readback_req_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_pipe_q <= '0;
    end else begin
      readback_pipe_q <= {readback_pipe_q[0], readback_req_valid && readback_req_ready_i};
    end
  end

  assign readback_rsp_valid = readback_pipe_q[1];

  // ---------------------------------------------------------------------------
  // UNITS UNDER PROOF
  // ---------------------------------------------------------------------------
  // Wired as in pna_emit. Line data is zero but for the header length byte, which steers the packer.
  pna_emit_claim_t claim;
  pna_acc_fwd_t fwd;
  pna_acc_cmpl_t cmpl;
  logic [DataW-1:0] readback_rsp;

  always_comb begin
    claim = '0;
    claim.cut = claim_cut_i;
    claim.qid = QidW'(claim_qid_i);
    claim.slot = SlotW'(claim_slot_i);
    claim.dest = claim_dest_i;
    claim.lines = claim_lines;
    claim.slots = SlotsW'(2);
    claim.len_known = claim_len_known_i;
    claim.len_old = claim_len_old_i;
    claim.len_ok = claim_len_ok_i;
    fwd = '0;
    fwd.idx = line_idx;
    fwd.last = line_last;
    fwd.qid = QidW'(line_qid);
    fwd.slot = SlotW'(line_slot);
    fwd.data[8*HdrExtLenOffset+:8] = fwd_long_hdr_i ? 8'd16 : 8'd2;
    cmpl.qid = QidW'(last_qid_q);
    cmpl.slot = SlotW'(last_slot_q);
    cmpl.ok = cmpl_ok_i;
    readback_rsp = '0;
    readback_rsp[8*HdrExtLenOffset+:8] = readback_long_hdr_i ? 8'd16 : 8'd2;
  end

  logic buf_idle;
  logic commit_valid;
  logic commit_readback;
  logic [QidW-1:0] commit_qid;
  logic [SlotW-1:0] commit_next;
  logic cmpl_staged;
  logic [LineW-1:0] readback_req_line;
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
  pna_beat_t beat;
  logic beat_first;
  logic beat_later_valid;
  logic beat_take;
  logic agg_local;
  logic local_aggregate_offer;
  logic [QidW-1:0] agg_qid;
  logic [GidW-1:0] agg_gid;
  logic slot_free_valid;
  logic [QidW-1:0] slot_free_qid;
  logic agg_tx_busy;
  logic [QidW-1:0] agg_tx_qid;
  logic local_aggregate_cancel_valid;
  logic [ResvLinesW-1:0] local_aggregate_cancel_lines;
  logic drop_valid;
  logic [QidW-1:0] drop_qid;
  logic rd_en;
  logic [BufIdxW-1:0] rd_idx;
  logic rd_fetch;
  logic [DataW-1:0] rd_data;
  logic tail_q;
  logic agg_sent;

  pna_emit_ctl #(
      .NumQueues(NumQueues)
  ) u_ctl (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .claim_valid_i                 (claim_valid_i),
      .claim_i                       (claim),
      .buf_idle_o                    (buf_idle),
      .verdict_valid_i               (verdict_valid_i),
      .verdict_seq_i                 (verdict_mine_i ? RelSeqW'(0) : RelSeqW'(1)),
      .verdict_ok_i                  (verdict_ok_i),
      .commit_valid_o                (commit_valid),
      .commit_readback_o             (commit_readback),
      .commit_qid_o                  (commit_qid),
      .commit_next_o                 (commit_next),
      .fwd_valid_i                   (fwd_valid_i),
      .fwd_i                         (fwd),
      .cmpl_valid_i                  (last_fwd_q),
      .cmpl_i                        (cmpl),
      .cmpl_staged_o                 (cmpl_staged),
      .readback_req_valid_o          (readback_req_valid),
      .readback_req_ready_i          (readback_req_ready_i),
      .readback_req_line_o           (readback_req_line),
      .readback_rsp_valid_i          (readback_rsp_valid),
      .readback_rsp_i                (readback_rsp),
      .queue_event_valid_i           (queue_event_valid_i),
      .queue_event_qid_i             (QidW'(queue_event_qid_i)),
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
      .slot_free_valid_o             (slot_free_valid),
      .slot_free_qid_o               (slot_free_qid),
      .agg_tx_busy_o                 (agg_tx_busy),
      .agg_tx_qid_o                  (agg_tx_qid),
      .local_aggregate_cancel_valid_o(local_aggregate_cancel_valid),
      .local_aggregate_cancel_lines_o(local_aggregate_cancel_lines),
      .drop_valid_o                  (drop_valid),
      .drop_qid_o                    (drop_qid)
  );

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
      .wr_idx_i      (BufIdxW'(fwd.idx)),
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
      .later_ready_i (sink_ready_i),
      .beat_o        (beat),
      .first_o       (beat_first),
      .later_valid_o (beat_later_valid)
  );

  // The output arbiter or the replica buffer takes beats at any rate. The last beat of an aggregate
  // on m_axis then waits in the output stage until it is taken, at any later cycle.
  assign beat_ready = agg_local ? (sink_ready_i && (!beat_first || local_aggregate_offer)) : sink_ready_i;
  assign beat_take = beat_valid && beat_ready;
  assign agg_sent = tail_q && sink_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
    end else begin
      tail_q <= (tail_q && !sink_ready_i) || (beat_take && beat.last && !agg_local);
    end
  end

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
  // SCHEDULER AND QUEUE STATE
  // ---------------------------------------------------------------------------
  // Claims take the idle buffer at least three cycles apart, for a queue that was active in the read
  // cycle before and has no queue event. A queue event comes only after its queue has been inactive
  // for two cycles, has no contribution left in the accumulator and no aggregate on the output, as
  // the drain of pna_ctx ensures.
  logic [1:0] claim_prev_q;
  logic [NumQueues-1:0] active_d1_q;
  logic [NumQueues-1:0] active_d2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_prev_q <= '0;
      active_d1_q  <= '0;
      active_d2_q  <= '0;
    end else begin
      claim_prev_q <= {claim_prev_q[0], claim_valid_i};
      active_d1_q  <= q_active_i;
      active_d2_q  <= active_d1_q;
    end
  end

  logic claim_ok;
  logic queue_event_ok;

  assign claim_ok = buf_idle && (claim_prev_q == '0) && (claim_dest_i != pna_dest_e'(2'd3)) &&
      (!claim_len_old_i || claim_len_known_i) && active_d1_q[claim_qid_i] &&
      !(queue_event_valid_i && (queue_event_qid_i == claim_qid_i));
  assign queue_event_ok = !q_active_i[queue_event_qid_i] && !active_d1_q[queue_event_qid_i] && !active_d2_q[queue_event_qid_i] &&
      !(gen_busy_q && (gen_qid_q == queue_event_qid_i)) && !(pend_q && (pend_qid_q == queue_event_qid_i)) &&
      !(agg_tx_busy && (agg_tx_qid == QidW'(queue_event_qid_i)));

  `PNA_ASSUME(claim_allowed, claim_valid_i -> claim_ok)
  `PNA_ASSUME(queue_event_after_drain, queue_event_valid_i -> queue_event_ok)

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // A cut-through aggregate that has sent its last beat before its completion was seen, the case
  // that pna_emit_ctl states in place of a cover point, negated. This proof passes only because that
  // case is unreachable: the completion follows the last forwarded line by one cycle, and the last
  // beat of a cut-through aggregate leaves two cycles after that line at the earliest.
  `PNA_ASSERT(ctl_cmpl_before_cut_done,
              !(u_ctl.alloc_q && u_ctl.cut_q && u_ctl.done_q && !u_ctl.cmpl_seen_q))

  // No read-back aggregate is dropped in its multiply cycle, the cycle after its claim: the claim
  // sets the queue active, and no queue event can come yet.
  `PNA_ASSERT(ctl_no_drop_in_multiply, (u_ctl.readback_state_q == 2'd1) -> !u_ctl.drop)

  // The transmit state follows the aggregate until its last beat has left the output stage
  `PNA_ASSERT(ctl_tail_tracked, u_ctl.tail_q == tail_q)

  // Every line taken by the stream rule is the aggregate's own
  `PNA_ASSERT(
      ctl_stream_is_own,
      u_ctl.fwd_stream -> (fwd.qid == u_ctl.qid_q) && (fwd.slot == u_ctl.slot_q) && (fwd.idx != '0))

`ifdef EMIT_CTL_REACH
  // The proof is not vacuous: cut-through and read-back aggregates are sent whole, and drops occur.
  `PNA_COVER(ctl_reach_cut_done, u_ctl.alloc_q && u_ctl.cut_q && u_ctl.done_q)
  `PNA_COVER(ctl_reach_cut_done_three_lines,
             u_ctl.alloc_q && u_ctl.cut_q && u_ctl.done_q && (head_full == 2'd2))
  `PNA_COVER(ctl_reach_back_done, u_ctl.alloc_q && !u_ctl.cut_q && u_ctl.done_q)
  `PNA_COVER(ctl_reach_multiply, u_ctl.alloc_q && (u_ctl.readback_state_q == 2'd1))
  `PNA_COVER(ctl_reach_drop_cut, u_ctl.drop && u_ctl.cut_q)
  `PNA_COVER(ctl_reach_drop_back, u_ctl.drop && !u_ctl.cut_q)
  `PNA_COVER(ctl_reach_last_beat_after_cmpl,
             u_ctl.alloc_q && u_ctl.cut_q && u_ctl.cmpl_seen_q && beat_take && beat.last)
`endif

endmodule
