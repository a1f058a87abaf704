// Emit buffer ownership: fill by cut-through or read-back, start, drop and slot release.
module pna_emit_ctl
  import pna_pkg::*;
  import pna_emit_pkg::*;
#(
    parameter  int unsigned NumQueues = 256,
    localparam int unsigned QIdxW     = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Scheduler
    input  logic                          claim_valid_i,
    input  pna_emit_claim_t               claim_i,
    output logic                          buf_idle_o,
    input  logic                          verdict_valid_i,
    input  logic            [RelSeqW-1:0] verdict_seq_i,
    input  logic                          verdict_ok_i,
    output logic                          commit_valid_o,
    output logic                          commit_readback_o,
    output logic            [   QidW-1:0] commit_qid_o,
    output logic            [  SlotW-1:0] commit_next_o,

    // Accumulator
    input  logic                      fwd_valid_i,
    input  pna_acc_fwd_t              fwd_i,
    input  logic                      cmpl_valid_i,
    input  pna_acc_cmpl_t             cmpl_i,
    output logic                      cmpl_staged_o,
    output logic                      readback_req_valid_o,
    input  logic                      readback_req_ready_i,
    output logic          [LineW-1:0] readback_req_line_o,
    input  logic                      readback_rsp_valid_i,
    input  logic          [DataW-1:0] readback_rsp_i,

    // Queue state
    input logic                 queue_event_valid_i,
    input logic [     QidW-1:0] queue_event_qid_i,
    input logic [NumQueues-1:0] q_active_i,

    // Emit buffer and packer
    output logic                   store_clear_o,
    output logic                   store_wr_valid_o,
    output logic                   store_wr_live_o,   // forwarded line of the live aggregate
    output logic                   store_wr_open_o,   // the buffer is filled, from flops
    output logic [    BufIdxW-1:0] store_wr_idx_o,
    output logic [      DataW-1:0] store_wr_data_o,
    input  logic [AggMaxLines-1:0] present_i,
    input  logic [            1:0] head_full_i,
    output logic                   run_o,
    output logic                   go_o,
    output logic [     LinesW-1:0] lines_o,
    input  logic                   beat_valid_i,
    input  logic                   beat_take_i,
    input  logic                   beat_first_i,
    input  logic                   beat_last_i,
    input  logic                   agg_sent_i,        // last aggregate beat taken on m_axis

    // Aggregate in the buffer
    output logic            local_o,
    output logic            offer_o,  // beat 0 of a local aggregate is offered, from flops
    output logic [QidW-1:0] qid_o,
    output logic [GidW-1:0] gid_o,

    // Slot release, transmit state, replica space, drops
    output logic                  slot_free_valid_o,
    output logic [      QidW-1:0] slot_free_qid_o,
    output logic                  agg_tx_busy_o,
    output logic [      QidW-1:0] agg_tx_qid_o,
    output logic                  local_aggregate_cancel_valid_o,
    output logic [ResvLinesW-1:0] local_aggregate_cancel_lines_o,
    output logic                  drop_valid_o,
    output logic [      QidW-1:0] drop_qid_o
);

  `include "pna_assert.svh"

  typedef enum logic [1:0] {
    ReadbackIdle  = 2'd0,
    ReadbackMul   = 2'd1,  // slot times lines per slot
    ReadbackAdd   = 2'd2,  // plus the queue's line base
    ReadbackIssue = 2'd3
  } readback_state_e;

  // ---------------------------------------------------------------------------
  // AGGREGATE STATE
  // ---------------------------------------------------------------------------
  logic alloc_q;
  logic cut_q;
  logic [QidW-1:0] qid_q;
  logic [SlotW-1:0] slot_q;
  pna_dest_e dest_q;
  logic [GidW-1:0] gid_q;
  logic [LinesW-1:0] lines_q;
  logic [SlotsW-1:0] slots_q;
  logic [LineW-1:0] line_base_q;
  logic [RelSeqW-1:0] seq_q;
  logic len_known_q;
  logic len_ok_q;
  logic [VerdictAgeW-1:0] verdict_age_q;  // cycles since the length verdict, saturating
  logic cmpl_seen_q;
  logic cmpl_bad_q;  // the completion came back with a length error
  logic stream_q;  // line 0 has been forwarded and the last line not yet
  logic dropped_q;
  logic started_q;
  logic held_q;  // beat 0 of a local aggregate offered to the replica buffer and not yet taken
  logic ready_q;  // beat 0 of a local aggregate was ready in the previous cycle, not yet offered
  logic offer;
  logic hold;
  logic done_q;
  logic freed_q;
  logic tail_q;  // last beat of an m_axis aggregate in the output stage, not yet taken

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  logic live;
  logic queue_event_hit;
  logic active;
  logic active_q;
  logic verdict_hit;
  logic len_good;
  logic len_bad;
  logic cmpl_hit;
  logic whole;
  logic drop;
  logic commit;
  logic finish;
  logic release_buf;
  logic slot_free_now;
  logic settled;
  logic [BufIdxW-1:0] last_idx;
  logic [BufIdxW-1:0] readback_rsp_cnt_q;

  assign live = alloc_q && !dropped_q;
  assign queue_event_hit = queue_event_valid_i && alloc_q && (queue_event_qid_i == qid_q);
  assign active = active_q;
  assign last_idx = BufIdxW'(HdrLines) + BufIdxW'(lines_q) - 1'b1;

  assign verdict_hit = verdict_valid_i && alloc_q && cut_q && !len_known_q &&
      (verdict_seq_i == seq_q);
  assign cmpl_hit = cmpl_valid_i && alloc_q && cut_q && !cmpl_seen_q && (cmpl_i.qid == qid_q) &&
      (cmpl_i.slot == slot_q);
  assign cmpl_staged_o = cmpl_hit;

  // The completion repeats the length verdict, which comes before it, so its flag is registered
  // before it reaches the start and the drop. This keeps the completion's match off the output
  // handshake.
  assign len_good = (len_known_q && len_ok_q) || (verdict_hit && verdict_ok_i);
  assign len_bad = (len_known_q && !len_ok_q) || (verdict_hit && !verdict_ok_i) || cmpl_bad_q;

  // A read-back aggregate starts once every requested line is back
  assign whole = (readback_rsp_cnt_q == last_idx + 1'b1);

  // Before the verdict the contribution's beats may reach the accumulator with gaps; from the
  // verdict on they come back to back. A cut-through start therefore waits until every line issued
  // before the verdict has been forwarded (one forwarding latency), unless every line is in already.
  assign settled = (!verdict_hit && (32'(verdict_age_q) >= AccFwdMaxLat - 1)) || present_i[last_idx] ||
      (store_wr_live_o && fwd_i.last);

  // A staged aggregate that has not started is dropped when its queue stops or fails its length check.
  // Beat 0 of a local aggregate is offered one cycle after the packer has it ready, so the offer comes
  // from flops. The replica buffer may grant it from the offer on, so the offer commits the aggregate,
  // and it runs to its end like one that has started. A queue seen inactive in the offer cycle drops
  // it instead.
  assign offer = live && !started_q && (dest_q == DestLocal) &&
      (held_q || (ready_q && active && !tail_q));
  assign hold = offer && !beat_take_i;
  assign drop = live && !started_q && !offer && (!active || queue_event_hit || (cut_q && len_bad));

  // A queue event comes only after its queue has been inactive for the whole drain, so the start does
  // not need to compare it. The transmit state names one queue, so no aggregate starts or is offered
  // while the last beat of the one before is still in the output stage.
  assign go_o = live && !started_q && (held_q || (active && !tail_q &&
      (cut_q ? (len_good && !len_bad && settled) : whole)));

  assign commit = beat_take_i && beat_first_i;
  assign finish = beat_take_i && beat_last_i;

  assign run_o = live;
  assign lines_o = lines_q;
  assign local_o = (dest_q == DestLocal);
  assign offer_o = offer;
  assign qid_o = qid_q;
  assign gid_o = gid_q;
  assign buf_idle_o = !alloc_q;

  // The queue's activity is registered, so a start never waits on a 256-way select of an input. The
  // claim checked it as it stood in the read cycle before the claim, and the claim sets the register.
  // A fall in the claim cycle is therefore seen two cycles after the claim, and a later fall one cycle
  // late, still long before the queue event, because a drain outlasts it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (claim_valid_i) begin
      active_q <= 1'b1;
    end else begin
      active_q <= q_active_i[qid_q[QIdxW-1:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // READ-BACK
  // ---------------------------------------------------------------------------
  readback_state_e readback_state_q;
  logic [LineW-1:0] readback_line_q;
  logic [BufIdxW-1:0] readback_req_cnt_q;
  logic readback_accept;
  logic readback_last_req;
  logic readback_quiet;

  assign readback_req_valid_o = (readback_state_q == ReadbackIssue);
  assign readback_req_line_o = readback_line_q;
  assign readback_accept = readback_req_valid_o && readback_req_ready_i;
  assign readback_last_req = (readback_req_cnt_q == last_idx);
  assign readback_quiet = (readback_state_q == ReadbackIdle) && (readback_req_cnt_q == readback_rsp_cnt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_state_q <= ReadbackIdle;
      readback_line_q <= '0;
      readback_req_cnt_q <= '0;
      readback_rsp_cnt_q <= '0;
    end else begin
      if (claim_valid_i) begin
        readback_state_q   <= claim_i.cut ? ReadbackIdle : ReadbackMul;
        readback_req_cnt_q <= '0;
        readback_rsp_cnt_q <= '0;
      end else begin
        unique case (readback_state_q)
          // Nothing is dropped in the cycle after the claim (asserted), so the add cycle checks first.
          ReadbackMul: begin
            readback_line_q  <= LineW'(slot_q) * (LineW'(lines_q) + LineW'(HdrLines));
            readback_state_q <= ReadbackAdd;
          end
          ReadbackAdd: begin
            readback_line_q  <= readback_line_q + line_base_q;
            readback_state_q <= (dropped_q || drop) ? ReadbackIdle : ReadbackIssue;
          end
          ReadbackIssue: begin
            // A request once offered stays until it is taken; a drop stops the ones after it.
            if (readback_accept) begin
              readback_line_q <= readback_line_q + 1'b1;
              readback_req_cnt_q <= readback_req_cnt_q + 1'b1;
              if (readback_last_req || dropped_q || drop) begin
                readback_state_q <= ReadbackIdle;
              end
            end
          end
          default: ;
        endcase
        if (readback_rsp_valid_i) begin
          readback_rsp_cnt_q <= readback_rsp_cnt_q + 1'b1;
        end
      end
    end
  end

  // Response timing: exactly two cycles after acceptance
  logic [1:0] readback_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_pipe_q <= '0;
    end else begin
      readback_pipe_q <= {readback_pipe_q[0], readback_accept};
    end
  end

  // ---------------------------------------------------------------------------
  // BUFFER WRITES
  // ---------------------------------------------------------------------------
  logic fwd_head;
  logic fwd_stream;
  logic fwd_hit;
  logic fwd_hit_claim;

  // The accumulator forwards the lines of a contribution in order, and no other contribution's lines
  // come between them. Only line 0 is matched by queue and slot; the lines after it, up to the one
  // marked last, are this aggregate's. This keeps the match off the start of beat 0.
  // Once the last line is in, the slot may already be free and refilled: lines of the next round
  // of the same slot are not this aggregate's.
  assign fwd_head = fwd_valid_i && live && cut_q && !stream_q && !present_i[last_idx] &&
      (fwd_i.idx == '0) && (fwd_i.qid == qid_q) && (fwd_i.slot == slot_q);
  assign fwd_stream = fwd_valid_i && live && stream_q;
  assign fwd_hit = fwd_head || fwd_stream;
  assign fwd_hit_claim = fwd_valid_i && claim_valid_i && claim_i.cut && (fwd_i.qid == claim_i.qid) &&
      (fwd_i.slot == claim_i.slot);

  // A read-back response and a forwarded line of this aggregate never meet, because a read-back
  // aggregate takes no forwarded line. The write index and data are therefore selected by the kind of
  // aggregate, a flop. The packer and the start rule see only the forwarded lines of the live aggregate,
  // because a read-back starts once every line is in. This keeps the response off the output handshake.
  logic readback_wr;

  assign readback_wr = readback_rsp_valid_i && live && !cut_q;
  assign store_wr_live_o = fwd_stream;
  assign store_wr_open_o = live;
  assign store_clear_o = claim_valid_i;
  // A forwarded line of the released slot cannot arrive in the claim cycle, one cycle after the
  // release, because forwarding takes four cycles (asserted), so the claim stays off the writes.
  assign store_wr_valid_o = fwd_hit || readback_wr;
  assign store_wr_idx_o = cut_q ? BufIdxW'(fwd_i.idx) : readback_rsp_cnt_q;
  assign store_wr_data_o = cut_q ? fwd_i.data : readback_rsp_i;

  // ---------------------------------------------------------------------------
  // OWNERSHIP
  // ---------------------------------------------------------------------------
  // A cut-through aggregate keeps the buffer until its completion is seen, so that completion is
  // never counted as a delayed slot; a read-back keeps it until every response is in.
  assign release_buf = alloc_q && (done_q || dropped_q) &&
      (cut_q ? (cmpl_seen_q || cmpl_hit || queue_event_hit) : readback_quiet);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      cut_q <= 1'b0;
      qid_q <= '0;
      slot_q <= '0;
      dest_q <= DestSink;
      gid_q <= '0;
      lines_q <= '0;
      slots_q <= '0;
      line_base_q <= '0;
      seq_q <= '0;
      len_known_q <= 1'b0;
      len_ok_q <= 1'b0;
      verdict_age_q <= '0;
      cmpl_seen_q <= 1'b0;
      cmpl_bad_q <= 1'b0;
      stream_q <= 1'b0;
      dropped_q <= 1'b0;
      started_q <= 1'b0;
      held_q <= 1'b0;
      ready_q <= 1'b0;
      done_q <= 1'b0;
      freed_q <= 1'b0;
    end else if (claim_valid_i) begin
      alloc_q <= 1'b1;
      cut_q <= claim_i.cut;
      qid_q <= claim_i.qid;
      slot_q <= claim_i.slot;
      dest_q <= claim_i.dest;
      gid_q <= claim_i.gid;
      lines_q <= claim_i.lines;
      slots_q <= claim_i.slots;
      line_base_q <= claim_i.line_base;
      seq_q <= claim_i.seq;
      len_known_q <= claim_i.len_known;
      len_ok_q <= claim_i.len_ok;
      verdict_age_q <= claim_i.len_old ? VerdictAgeW'(2) : VerdictAgeW'(claim_i.len_known);
      cmpl_seen_q <= 1'b0;
      cmpl_bad_q <= 1'b0;
      stream_q <= 1'b0;
      dropped_q <= 1'b0;
      started_q <= 1'b0;
      held_q <= 1'b0;
      ready_q <= 1'b0;
      done_q <= 1'b0;
      freed_q <= 1'b0;
    end else begin
      if (release_buf) begin
        alloc_q <= 1'b0;
      end
      if (verdict_hit) begin
        len_known_q <= 1'b1;
        len_ok_q <= verdict_ok_i;
      end
      if ((len_known_q || verdict_hit) && (verdict_age_q != '1)) begin
        verdict_age_q <= verdict_age_q + 1'b1;
      end
      if (cmpl_hit) begin
        cmpl_seen_q <= 1'b1;
        cmpl_bad_q  <= !cmpl_i.ok;
      end
      if (fwd_hit) begin
        stream_q <= !fwd_i.last;
      end
      if (drop) begin
        dropped_q <= 1'b1;
      end
      if (commit) begin
        started_q <= 1'b1;
      end
      held_q  <= hold;
      ready_q <= (dest_q == DestLocal) && beat_valid_i && beat_first_i && !offer && !drop;
      if (finish) begin
        done_q <= 1'b1;
      end
      if (slot_free_now) begin
        freed_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // START, SLOT RELEASE AND REPLICA SPACE
  // ---------------------------------------------------------------------------
  // The slot is released once the aggregate has started and its last line is in the buffer, so a
  // dropped aggregate never returns credits to the producers of a queue that is going to restart.
  logic [SlotW-1:0] next_slot;

  assign slot_free_now = live && !freed_q && (started_q || commit) && present_i[last_idx];
  assign next_slot = (SlotsW'(slot_q) + 1'b1 == slots_q) ? '0 : slot_q + 1'b1;

  assign commit_valid_o = commit;
  assign commit_readback_o = !cut_q;
  assign commit_qid_o = qid_q;
  assign commit_next_o = next_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_valid_o <= 1'b0;
      slot_free_qid_o <= '0;
      agg_tx_busy_o <= 1'b0;
      agg_tx_qid_o <= '0;
      tail_q <= 1'b0;
      local_aggregate_cancel_valid_o <= 1'b0;
      local_aggregate_cancel_lines_o <= '0;
      drop_valid_o <= 1'b0;
      drop_qid_o <= '0;
    end else begin
      slot_free_valid_o <= slot_free_now;
      slot_free_qid_o <= qid_q;
      // An aggregate on m_axis stays busy until its last beat is taken there, and a local one until
      // the replica buffer takes its last beat.
      agg_tx_busy_o <= (agg_tx_busy_o || commit || hold) && !(finish && local_o) && !agg_sent_i;
      if (commit || hold) begin
        agg_tx_qid_o <= qid_q;
      end
      tail_q <= (tail_q || (finish && !local_o)) && !agg_sent_i;
      // The reservation assumed three header lines; a header of two returns one line at the start.
      local_aggregate_cancel_valid_o <= (dest_q == DestLocal) && (drop || (commit && (head_full_i == 2'd1)));
      local_aggregate_cancel_lines_o <= drop ? ResvLinesW'(lines_q) + ResvLinesW'(HdrLines) : ResvLinesW'(1);
      drop_valid_o <= drop;
      drop_qid_o <= qid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(claim_when_idle, claim_valid_i |-> !alloc_q)
  `PNA_ASSERT(live_write_in_store, store_wr_live_o |-> store_wr_valid_o)
  `PNA_ASSERT(forward_or_response, !(fwd_hit && readback_wr))
  `PNA_ASSERT(no_forward_at_claim, !fwd_hit_claim)
  `PNA_ASSERT(go_drop_exclusive, !(go_o && drop))
  `PNA_ASSERT(queue_event_after_inactive, (queue_event_hit && !started_q && !held_q) |-> !active)
  `PNA_ASSERT(commit_needs_go, commit |-> go_o)
  `PNA_ASSERT(
      no_queue_event_on_started,
      (queue_event_valid_i && alloc_q && started_q && !done_q) |-> (queue_event_qid_i != qid_q))
  `PNA_ASSERT(fwd_in_range, fwd_hit |-> (fwd_i.idx <= 6'(last_idx)))
  `PNA_ASSERT(fwd_last_matches, fwd_hit |-> (fwd_i.last == (fwd_i.idx == 6'(last_idx))))
  `PNA_ASSERT(fwd_line_once, fwd_hit |-> !present_i[fwd_i.idx])
  `PNA_ASSERT(stream_is_own,
              fwd_stream |-> (fwd_i.idx != '0) && (fwd_i.qid == qid_q) && (fwd_i.slot == slot_q))
  `PNA_ASSERT(cut_cmpl_ok_after_start, (cmpl_hit && started_q) |-> cmpl_i.ok)
  `PNA_ASSERT(readback_rsp_expected, readback_rsp_valid_i |-> readback_pipe_q[1])
  `PNA_ASSERT(readback_rsp_on_time, readback_pipe_q[1] |-> readback_rsp_valid_i)
  `PNA_ASSERT(readback_req_stable,
              (readback_req_valid_o && !readback_req_ready_i) |=> (readback_req_valid_o && $stable
              (readback_req_line_o)))
  `PNA_ASSERT(readback_rsp_bounded,
              readback_rsp_valid_i |-> (readback_rsp_cnt_q < readback_req_cnt_q))
  `PNA_ASSERT(busy_matches,
              agg_tx_busy_o == ((alloc_q && (started_q || held_q) && !done_q) || tail_q))
  `PNA_ASSERT(sent_has_tail, agg_sent_i |-> tail_q)
  `PNA_ASSERT(one_tail, finish |-> !tail_q)
  `PNA_ASSERT(no_queue_event_on_busy,
              (queue_event_valid_i && agg_tx_busy_o) |-> (queue_event_qid_i != agg_tx_qid_o))
  `PNA_ASSERT(offer_is_first_beat, offer |-> beat_valid_i && beat_first_i)
  `PNA_ASSERT(offer_after_ready, (offer && !held_q) |-> $past(beat_valid_i && beat_first_i))
  `PNA_ASSERT_KNOWN(claim_known, claim_valid_i)
  `PNA_ASSERT_KNOWN(fwd_known, fwd_valid_i)
  `PNA_ASSERT_KNOWN(readback_ready_known, readback_req_ready_i)
  `PNA_ASSERT_KNOWN(readback_rsp_known, readback_rsp_valid_i)
  `PNA_COVER(cover_drop_cut, drop && cut_q)
  `PNA_COVER(cover_drop_readback, drop && !cut_q)
  // A cut-through aggregate never ends before its completion is seen, so there is no cover point for
  // that case: the completion follows the last forwarded line by one cycle, and the last beat leaves
  // two cycles after that line at the earliest. The emit_ctl proof shows it.
  `PNA_ASSERT(cmpl_before_cut_done, (alloc_q && cut_q && done_q) |-> cmpl_seen_q)
  // The claim has just set the queue active, and a queue event comes only after the drain.
  `PNA_ASSERT(no_drop_in_multiply, (readback_state_q == ReadbackMul) |-> !drop)
  `PNA_COVER(cover_cut_start_before_last_line, commit && cut_q && !present_i[last_idx])

endmodule
