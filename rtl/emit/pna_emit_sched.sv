// Per-queue aggregate bookkeeping, cut-through staging and the round robin over delayed aggregates.
module pna_emit_sched
  import pna_pkg::*;
  import pna_emit_pkg::*;
#(
    parameter  int unsigned NumQueues = 256,
    localparam int unsigned QIdxW     = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Completing contributions
    input logic cmpl_rel_valid_i,
    input pna_cmpl_rel_t cmpl_rel_i,
    input logic cmpl_len_valid_i,
    input logic cmpl_len_ok_i,
    input logic cmpl_valid_i,
    input logic [QidW-1:0] cmpl_qid_i,
    input logic cmpl_ok_i,
    input logic cmpl_staged_i,  // this completion belongs to the staged aggregate

    // Queue state
    input logic                             queue_event_valid_i,
    input pna_queue_event_t                 queue_event_i,
    input logic             [NumQueues-1:0] q_active_i,
    input logic             [NumQueues-1:0] parent_credit_avail_i,
    input logic             [  ReplLineW:0] local_aggregate_space_i,

    // Emit buffer
    input  logic                          buf_idle_i,
    output logic                          claim_valid_o,
    output pna_emit_claim_t               claim_o,
    input  logic                          commit_valid_i,
    input  logic                          commit_readback_i,
    input  logic            [   QidW-1:0] commit_qid_i,
    input  logic            [  SlotW-1:0] commit_next_i,
    output logic                          verdict_valid_o,
    output logic            [RelSeqW-1:0] verdict_seq_o,
    output logic                          verdict_ok_o,

    // Credit and replica space taken at staging
    output logic                  parent_credit_take_valid_o,
    output logic [      QidW-1:0] parent_credit_take_qid_o,
    output logic                  local_aggregate_resv_valid_o,
    output logic [ResvLinesW-1:0] local_aggregate_resv_lines_o
);

  `include "pna_assert.svh"

  // Configuration kept in the descriptor RAM
  typedef struct packed {
    logic [LineW-1:0]  line_base;
    logic [LinesW-1:0] lines;
    logic [SlotsW-1:0] slots;
    logic [GidW-1:0]   gid;
  } qdesc_t;

  localparam int unsigned QdescW = $bits(qdesc_t);

  // Queue state read by the scheduler and updated by completions and starts
  typedef struct packed {
    logic [ReadyW-1:0] ready;  // complete in the pool, length ok, not yet sent
    logic [SlotW-1:0]  next;   // next slot to send
  } qstate_t;

  // ---------------------------------------------------------------------------
  // PER-QUEUE FLAGS
  // ---------------------------------------------------------------------------
  // Only the bits the round robin looks at side by side are flops; the counts are in u_state.
  logic [NumQueues-1:0] waiting_q;  // ready count above zero
  logic [NumQueues-1:0] failed_q;  // a completion came back with a length error
  logic [NumQueues-1:0] known_q;  // state word written since the last queue event
  pna_dest_e dest_q[NumQueues];

  logic [QIdxW-1:0] ev_q;
  logic [QIdxW-1:0] cmpl_q;
  logic [QIdxW-1:0] commit_q;
  logic ready_inc;

  assign ev_q = queue_event_i.qid[QIdxW-1:0];
  assign cmpl_q = cmpl_qid_i[QIdxW-1:0];
  assign commit_q = commit_qid_i[QIdxW-1:0];
  assign ready_inc = cmpl_valid_i && cmpl_ok_i && !cmpl_staged_i;

  function automatic logic ev_hits(logic [QIdxW-1:0] qid);
    return queue_event_valid_i && (ev_q == qid);
  endfunction

  // ---------------------------------------------------------------------------
  // STATE UPDATES
  // ---------------------------------------------------------------------------
  // Completions and starts update u_state by read-modify-write. A release takes the read port in
  // its own cycle, so an update may wait in a one-entry hold. Releases, starts and good completions
  // are each at least three cycles apart, and starts go before completions, so a hold is always free
  // again in time. A completion with a length error never updates u_state, and such completions may
  // come two cycles apart. A start always passes through its hold, which keeps the output handshake
  // off the RAM address.
  logic             inc_hold_valid_q;
  logic [QIdxW-1:0] inc_hold_qid_q;
  logic             commit_hold_valid_q;
  logic [QIdxW-1:0] commit_hold_qid_q;
  logic [SlotW-1:0] commit_hold_next_q;
  logic             commit_hold_dec_q;

  logic             inc_valid;
  logic [QIdxW-1:0] inc_qid;
  logic             commit_valid;
  logic [QIdxW-1:0] commit_qid;
  logic [SlotW-1:0] commit_next;
  logic             commit_dec;
  logic             issue_commit;
  logic             issue_inc;
  logic             upd_issue;
  logic [QIdxW-1:0] upd_qid;

  assign inc_valid = inc_hold_valid_q ? !ev_hits(inc_hold_qid_q) : (ready_inc && !ev_hits(cmpl_q));
  assign inc_qid = inc_hold_valid_q ? inc_hold_qid_q : cmpl_q;
  assign commit_valid = commit_hold_valid_q && !ev_hits(commit_hold_qid_q);
  assign commit_qid = commit_hold_qid_q;
  assign commit_next = commit_hold_next_q;
  assign commit_dec = commit_hold_dec_q;

  assign issue_commit = commit_valid && !cmpl_rel_valid_i;
  assign issue_inc = inc_valid && !cmpl_rel_valid_i && !commit_valid;
  assign upd_issue = issue_commit || issue_inc;
  assign upd_qid = issue_commit ? commit_qid : inc_qid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_hold_valid_q <= 1'b0;
      inc_hold_qid_q <= '0;
      commit_hold_valid_q <= 1'b0;
      commit_hold_qid_q <= '0;
      commit_hold_next_q <= '0;
      commit_hold_dec_q <= 1'b0;
    end else begin
      inc_hold_valid_q <= inc_valid && !issue_inc;
      inc_hold_qid_q   <= inc_qid;
      if (commit_valid_i) begin
        commit_hold_valid_q <= !ev_hits(commit_q);
        commit_hold_qid_q   <= commit_q;
        commit_hold_next_q  <= commit_next_i;
        commit_hold_dec_q   <= commit_readback_i;
      end else begin
        commit_hold_valid_q <= commit_valid && !issue_commit;
      end
    end
  end

  // Write stage, one cycle after the read
  logic             upd_valid_q;
  logic             upd_inc_q;
  logic [QIdxW-1:0] upd_qid_q;
  logic [SlotW-1:0] upd_next_q;
  logic             upd_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
      upd_inc_q   <= 1'b0;
      upd_qid_q   <= '0;
      upd_next_q  <= '0;
      upd_dec_q   <= 1'b0;
    end else begin
      upd_valid_q <= upd_issue;
      if (upd_issue) begin
        upd_inc_q  <= issue_inc;
        upd_qid_q  <= upd_qid;
        upd_next_q <= commit_next;
        upd_dec_q  <= commit_dec;
      end
    end
  end

  // The RAM returns the old word when the address was written in the read cycle, so the previous
  // write is forwarded to both the write stage and the claim.
  logic                wr_prev_valid_q;
  logic    [QIdxW-1:0] wr_prev_qid_q;
  qstate_t             wr_prev_q;
  qstate_t             state_rd;
  qstate_t             upd_old;
  qstate_t             upd_new;
  logic                state_we;

  assign upd_old = (wr_prev_valid_q && (wr_prev_qid_q == upd_qid_q)) ? wr_prev_q :
      (known_q[upd_qid_q] ? state_rd : '0);

  always_comb begin
    upd_new = upd_old;
    if (upd_inc_q) begin
      upd_new.ready = upd_old.ready + 1'b1;
    end else begin
      upd_new.ready = upd_old.ready - ReadyW'(upd_dec_q);
      upd_new.next  = upd_next_q;
    end
  end

  // The state RAM is written in every update cycle, even under a queue event of the same queue, so its
  // write enable is a flop. That word is never used, because the event clears the queue's known flag,
  // and the forwarding and the flags take the write only when no event meets it.
  assign state_we = upd_valid_q && !ev_hits(upd_qid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_prev_valid_q <= 1'b0;
      wr_prev_qid_q <= '0;
      wr_prev_q <= '0;
    end else begin
      wr_prev_valid_q <= state_we;
      wr_prev_qid_q <= upd_qid_q;
      wr_prev_q <= upd_new;
    end
  end

  // A write that leaves no ready slot clears the flag, unless a completion of the queue still
  // waits to be counted. A completion in this cycle sets the flag over the clear, so only the hold is
  // compared here, and the completion stays off the 256 flags' clear.
  logic ready_cleared;

  assign ready_cleared = state_we && (upd_new.ready == '0) &&
      !(inc_hold_valid_q && (inc_hold_qid_q == upd_qid_q));

  // Next value of one queue's flags. The flops load it, and so does the claim's copy of the queue it
  // reads, so the two always agree.
  function automatic logic waiting_next(logic [QIdxW-1:0] qid);
    if (ev_hits(qid)) begin
      return 1'b0;
    end else if (ready_inc && (cmpl_q == qid)) begin
      return 1'b1;
    end else if (ready_cleared && (upd_qid_q == qid)) begin
      return 1'b0;
    end
    return waiting_q[qid];
  endfunction

  function automatic logic failed_next(logic [QIdxW-1:0] qid);
    if (ev_hits(qid)) begin
      return 1'b0;
    end
    return failed_q[qid] || (cmpl_valid_i && !cmpl_ok_i && (cmpl_q == qid));
  endfunction

  function automatic logic known_next(logic [QIdxW-1:0] qid);
    if (ev_hits(qid)) begin
      return 1'b0;
    end
    return known_q[qid] || (state_we && (upd_qid_q == qid));
  endfunction

  function automatic pna_dest_e dest_next(logic [QIdxW-1:0] qid);
    if (ev_hits(qid) && (queue_event_i.kind == QueueEventOpen)) begin
      return queue_event_i.cfg.dest;
    end
    return dest_q[qid];
  endfunction

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q[q] <= 1'b0;
        failed_q[q] <= 1'b0;
        known_q[q] <= 1'b0;
        dest_q[q] <= DestSink;
      end else begin
        waiting_q[q] <= waiting_next(QIdxW'(q));
        failed_q[q] <= failed_next(QIdxW'(q));
        known_q[q] <= known_next(QIdxW'(q));
        dest_q[q] <= dest_next(QIdxW'(q));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTOR AND STATE RAMS
  // ---------------------------------------------------------------------------
  // Both RAMs are read in every cycle, so that a release, which owns the read port in its own cycle,
  // reaches only their read addresses. The descriptor of an open is written a cycle late from
  // registers, so no input reaches a write enable. No release of a queue comes in the cycle after its
  // open (asserted), because its first decision follows the open by many cycles. A pick read in that
  // cycle finds the queue not waiting, because the event cleared the flag, so it claims nothing.
  logic rd_en;
  logic [QIdxW-1:0] rd_addr;
  logic desc_we_q;
  logic [QIdxW-1:0] desc_waddr_q;
  qdesc_t desc_wr_q;
  qdesc_t desc_rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_we_q <= 1'b0;
    end else begin
      desc_we_q <= queue_event_valid_i && (queue_event_i.kind == QueueEventOpen);
    end
  end

  // The write flag qualifies the word, so address and data load in every cycle and no port reaches
  // their enable.
  always_ff @(posedge clk_i) begin
    desc_waddr_q <= ev_q;
    desc_wr_q <= '{
        line_base: queue_event_i.cfg.line_base,
        lines: queue_event_i.cfg.lines,
        slots: queue_event_i.cfg.slots,
        gid: queue_event_i.cfg.local_gid
    };
  end

  pna_ram_1r1w #(
      .Depth(NumQueues),
      .Width(QdescW)
  ) u_desc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (desc_we_q),
      .waddr_i(desc_waddr_q),
      .wdata_i(desc_wr_q),
      .re_i   (1'b1),
      .raddr_i(rd_addr),
      .rdata_o(desc_rd)
  );

  pna_ram_1r1w #(
      .Depth(NumQueues),
      .Width($bits(qstate_t))
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (upd_valid_q),
      .waddr_i(upd_qid_q),
      .wdata_i(upd_new),
      .re_i   (1'b1),
      .raddr_i(upd_issue ? upd_qid : rd_addr),
      .rdata_o(state_rd)
  );

  // ---------------------------------------------------------------------------
  // RELEASES AND LENGTH VERDICTS
  // ---------------------------------------------------------------------------
  // Verdicts arrive in release order, so a release number ties each verdict to its release.
  logic [RelSeqW-1:0] rel_cnt_q;
  logic [RelSeqW-1:0] len_cnt_q;
  logic rel_len_known_q;
  logic rel_len_ok_q;

  assign verdict_valid_o = cmpl_len_valid_i;
  assign verdict_seq_o   = len_cnt_q;
  assign verdict_ok_o    = cmpl_len_ok_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_cnt_q <= '0;
      len_cnt_q <= '0;
      rel_len_known_q <= 1'b0;
      rel_len_ok_q <= 1'b0;
    end else begin
      if (cmpl_rel_valid_i) begin
        rel_cnt_q <= rel_cnt_q + 1'b1;
        rel_len_known_q <= cmpl_len_valid_i && (len_cnt_q == rel_cnt_q);
        rel_len_ok_q <= cmpl_len_ok_i;
      end
      if (cmpl_len_valid_i) begin
        len_cnt_q <= len_cnt_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ROUND ROBIN OVER DELAYED AGGREGATES
  // ---------------------------------------------------------------------------
  logic [NumQueues-1:0] eligible;
  logic [NumQueues-1:0] eligible_q;
  logic local_aggregate_room_max;
  logic pick_valid;
  logic [QIdxW-1:0] pick_idx;
  logic pick_take;
  logic pick_pend_q;
  logic [QIdxW-1:0] pick_qid_q;
  logic rd_valid_q;
  logic rd_cut_q;

  assign local_aggregate_room_max = (local_aggregate_space_i >= (ReplLineW + 1)'(AggMaxLines));

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic has_credit;
      unique case (dest_q[q])
        DestUp:    has_credit = parent_credit_avail_i[q];
        DestLocal: has_credit = local_aggregate_room_max;
        default:   has_credit = 1'b1;
      endcase
      eligible[q] = waiting_q[q] && q_active_i[q] && !failed_q[q] && has_credit &&
          !(queue_event_valid_i && (ev_q == QIdxW'(q)));
    end
  end

  // The requests are registered, so the 256-way search starts from flops. A pick is then up to two
  // cycles old when it is taken, and the claim checks the queue again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
    end else begin
      eligible_q <= eligible;
    end
  end

  pna_emit_rr #(
      .Width(NumQueues)
  ) u_rr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (eligible_q),
      .take_i (pick_take),
      .valid_o(pick_valid),
      .idx_o  (pick_idx)
  );

  assign pick_take = buf_idle_i && !pick_pend_q && !(rd_valid_q && !rd_cut_q) && pick_valid;

  // ---------------------------------------------------------------------------
  // DESCRIPTOR READ
  // ---------------------------------------------------------------------------
  // A release owns the read ports in its own cycle; a waiting pick reads in the next cycle that
  // neither a release nor a state update uses.
  logic [QIdxW-1:0] rd_qid_q;
  logic [SlotW-1:0] rd_slot_q;
  logic [RelSeqW-1:0] rd_seq_q;
  logic pick_read;

  assign pick_read = pick_pend_q && !cmpl_rel_valid_i && !upd_issue;
  assign rd_en = cmpl_rel_valid_i || pick_read;
  assign rd_addr = cmpl_rel_valid_i ? cmpl_rel_i.qid[QIdxW-1:0] : pick_qid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_pend_q <= 1'b0;
      pick_qid_q <= '0;
      rd_valid_q <= 1'b0;
      rd_cut_q <= 1'b0;
      rd_qid_q <= '0;
      rd_slot_q <= '0;
      rd_seq_q <= '0;
    end else begin
      if (pick_take) begin
        pick_pend_q <= 1'b1;
        pick_qid_q  <= pick_idx;
      end else if (pick_read) begin
        pick_pend_q <= 1'b0;
      end
      rd_valid_q <= rd_en;
      if (rd_en) begin
        rd_cut_q  <= cmpl_rel_valid_i;
        rd_qid_q  <= rd_addr;
        rd_slot_q <= cmpl_rel_i.slot;
        rd_seq_q  <= rel_cnt_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUE UNDER READ
  // ---------------------------------------------------------------------------
  // The claim takes the flags of the queue it reads from registers loaded in the read cycle, so no
  // 256-way select runs in the claim cycle. The scheduler's own flags are loaded at their next value
  // and equal the flops in the claim cycle. Activity and parent credit are inputs and are a cycle
  // older than the claim. A queue that falls inactive in the claim cycle can still be claimed, and
  // pna_emit_ctl drops the aggregate two cycles after the claim, long before the queue event that
  // follows the drain. Only a take lowers a parent credit, and a take reaches parent_credit_avail_i by the read cycle of
  // the next claim.
  logic sel_active_q;
  logic sel_credit_q;
  logic sel_waiting_q;
  logic sel_failed_q;
  logic sel_known_q;
  pna_dest_e sel_dest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_active_q  <= 1'b0;
      sel_credit_q  <= 1'b0;
      sel_waiting_q <= 1'b0;
      sel_failed_q  <= 1'b0;
      sel_known_q   <= 1'b0;
      sel_dest_q    <= DestSink;
    end else if (rd_en) begin
      sel_active_q  <= q_active_i[rd_addr] && !ev_hits(rd_addr);
      sel_credit_q  <= parent_credit_avail_i[rd_addr];
      sel_waiting_q <= waiting_next(rd_addr);
      sel_failed_q  <= failed_next(rd_addr);
      sel_known_q   <= known_next(rd_addr);
      sel_dest_q    <= dest_next(rd_addr);
    end
  end

  // ---------------------------------------------------------------------------
  // CLAIM
  // ---------------------------------------------------------------------------
  logic [SlotW-1:0] next_slot;
  logic [ResvLinesW-1:0] resv_lines;
  logic room_ok;
  logic credit_ok;
  logic queue_ok;
  logic claim_queue_event;
  logic len_known;
  logic len_ok;
  logic cut_ok;
  logic back_ok;
  logic cut_ready;
  logic back_ready;
  logic rr_turn_q;

  // The claim needs only the next slot; the ready flag is newer than the ready count it reads.
  assign next_slot = (wr_prev_valid_q && (wr_prev_qid_q == rd_qid_q)) ? wr_prev_q.next :
      (sel_known_q ? state_rd.next : '0);

  // A reservation is below 64 lines, so only the low six bits of the space are compared.
  assign resv_lines = ResvLinesW'(desc_rd.lines) + ResvLinesW'(HdrLines);
  assign room_ok = (local_aggregate_space_i[ReplLineW:ResvLinesW] != '0) ||
      (local_aggregate_space_i[ResvLinesW-1:0] >= resv_lines);

  always_comb begin
    unique case (sel_dest_q)
      DestUp:    credit_ok = sel_credit_q;
      DestLocal: credit_ok = room_ok;
      default:   credit_ok = 1'b1;
    endcase
  end

  assign queue_ok = rd_valid_q && buf_idle_i && sel_active_q && !sel_failed_q;
  assign claim_queue_event = queue_event_valid_i && (ev_q == rd_qid_q);

  assign len_known = rel_len_known_q || (cmpl_len_valid_i && (len_cnt_q == rd_seq_q));
  assign len_ok = rel_len_known_q ? rel_len_ok_q : cmpl_len_ok_i;

  // Cut-through only for the oldest unsent slot of its queue, so slots leave in order. A release
  // whose verdict was bad by its own cycle is not staged. A bad verdict in the claim cycle or later
  // drops the staged aggregate in pna_emit_ctl, which keeps the verdict input off the claim.
  assign cut_ready = queue_ok && rd_cut_q && !rr_turn_q && (rd_slot_q == next_slot) &&
      !(rel_len_known_q && !rel_len_ok_q);
  assign back_ready = queue_ok && !rd_cut_q && sel_waiting_q;
  assign cut_ok = cut_ready && credit_ok && !claim_queue_event;
  assign back_ok = back_ready && credit_ok && !claim_queue_event;

  assign claim_valid_o = cut_ok || back_ok;
  assign claim_o = '{
          cut: rd_cut_q,
          qid: QidW'(rd_qid_q),
          slot: rd_cut_q ? rd_slot_q : next_slot,
          dest: sel_dest_q,
          gid: desc_rd.gid,
          lines: desc_rd.lines,
          slots: desc_rd.slots,
          line_base: desc_rd.line_base,
          seq: rd_seq_q,
          len_known: len_known,
          len_old: rel_len_known_q,
          len_ok: len_ok
      };

  // The parent credit is taken one cycle after the claim, from a register, so the queue's flags do
  // not reach the credit unit's counters in one cycle. Another claim comes three cycles later at the
  // earliest, and parent_credit_avail_i shows the take from its read cycle on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parent_credit_take_valid_o <= 1'b0;
      parent_credit_take_qid_o   <= '0;
    end else begin
      parent_credit_take_valid_o <= claim_valid_o && (sel_dest_q == DestUp);
      parent_credit_take_qid_o   <= QidW'(rd_qid_q);
    end
  end

  assign local_aggregate_resv_valid_o = (cut_ready || back_ready) && (sel_dest_q == DestLocal) && !claim_queue_event &&
      room_ok;
  assign local_aggregate_resv_lines_o = resv_lines;

  // A pick that loses the buffer to a cut-through gets the next contest.
  logic rr_waiting;

  assign rr_waiting = pick_pend_q || (rd_valid_q && !rd_cut_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_turn_q <= 1'b0;
    end else if (back_ok || (!rr_waiting && !pick_valid)) begin
      rr_turn_q <= 1'b0;
    end else if (cut_ok && rr_waiting) begin
      rr_turn_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic [RelSeqW-1:0] pending_verdicts;

  assign pending_verdicts = rel_cnt_q - len_cnt_q;

  `PNA_ASSERT(verdict_has_release,
              cmpl_len_valid_i |-> (pending_verdicts != '0) || cmpl_rel_valid_i)
  `PNA_ASSERT(verdicts_bounded, 32'(pending_verdicts) < SeqMaxPending)
  `PNA_ASSERT(ready_no_overflow, (upd_valid_q && upd_inc_q) |-> (upd_old.ready != '1))
  `PNA_ASSERT(ready_no_underflow,
              (upd_valid_q && !upd_inc_q && upd_dec_q) |-> (upd_old.ready != '0))
  `PNA_ASSERT(inc_hold_free, inc_hold_valid_q |-> !ready_inc)
  `PNA_ASSERT(commit_hold_free, commit_valid_i |-> !commit_hold_valid_q || issue_commit)
  `PNA_ASSERT(releases_spaced, cmpl_rel_valid_i |=> !cmpl_rel_valid_i)
  `PNA_ASSERT(releases_spaced_two, cmpl_rel_valid_i |-> ##2 !cmpl_rel_valid_i)
  `PNA_ASSERT(completions_spaced, cmpl_valid_i |=> !cmpl_valid_i)
  `PNA_ASSERT(completions_spaced_two,
              (cmpl_valid_i && cmpl_ok_i) |-> ##2 !(cmpl_valid_i && cmpl_ok_i))
  `PNA_ASSERT(starts_spaced, commit_valid_i |=> !commit_valid_i)
  `PNA_ASSERT(starts_spaced_two, commit_valid_i |-> ##2 !commit_valid_i)
  `PNA_ASSERT(claim_sees_start, claim_valid_o |-> !(commit_valid && (commit_qid == rd_qid_q)))
  `PNA_ASSERT(waiting_has_ready, (state_we && (upd_new.ready != '0)) |=> waiting_q[$past(upd_qid_q)
                                 ])
  `PNA_ASSERT(release_in_range, cmpl_rel_valid_i |-> (32'(cmpl_rel_i.qid) < NumQueues))
  `PNA_ASSERT(cmpl_in_range, cmpl_valid_i |-> (32'(cmpl_qid_i) < NumQueues))
  `PNA_ASSERT(commit_in_range, commit_valid_i |-> (32'(commit_qid_i) < NumQueues))
  `PNA_ASSERT(queue_event_in_range, queue_event_valid_i |-> (32'(queue_event_i.qid) < NumQueues))
  `PNA_ASSERT(
      take_has_credit,
      parent_credit_take_valid_o |-> parent_credit_avail_i[parent_credit_take_qid_o[QIdxW-1:0]])
  `PNA_ASSERT(
      take_before_queue_event,
      parent_credit_take_valid_o |-> !(queue_event_valid_i && (queue_event_i.qid == parent_credit_take_qid_o)))
  `PNA_ASSERT(no_release_after_open,
              (cmpl_rel_valid_i && desc_we_q) |-> (cmpl_rel_i.qid[QIdxW-1:0] != desc_waddr_q))
  `PNA_ASSERT(claims_three_apart, claim_valid_o |-> ##1 !claim_valid_o ##1 !claim_valid_o)
  `PNA_ASSERT(one_claim_per_idle, claim_valid_o |=> !claim_valid_o)
  `PNA_ASSERT(local_claim_split,
              local_aggregate_resv_valid_o == (claim_valid_o && (sel_dest_q == DestLocal)))
  `PNA_ASSERT_KNOWN(release_known, cmpl_rel_valid_i)
  `PNA_ASSERT_KNOWN(verdict_known, cmpl_len_valid_i)
  `PNA_ASSERT_KNOWN(cmpl_known, cmpl_valid_i)
  `PNA_ASSERT_KNOWN(queue_event_known, queue_event_valid_i)
  `PNA_COVER(cover_cut_claim, cut_ok)
  `PNA_COVER(cover_back_claim, back_ok)
  `PNA_COVER(cover_rr_turn, cut_ok && rr_waiting)
  `PNA_COVER(cover_update_forward, upd_valid_q && wr_prev_valid_q && (wr_prev_qid_q == upd_qid_q))
  `PNA_COVER(cover_claim_forward, rd_valid_q && wr_prev_valid_q && (wr_prev_qid_q == rd_qid_q))
  `PNA_COVER(cover_commit_held, commit_hold_valid_q)
  `PNA_COVER(cover_inc_held, inc_hold_valid_q)

endmodule
