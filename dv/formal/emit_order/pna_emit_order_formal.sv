// Formal harness of pna_emit_sched with pna_emit_ctl: a queue's aggregates start in slot order,
// each from a completed slot, against a per-queue model of completions, starts and frees.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_emit_order_formal
  import pna_pkg::*;
  import pna_emit_pkg::*;
#(
    parameter int unsigned NumQueues = 2,
    parameter int unsigned Slots = 3,
    localparam int unsigned Lines = 1,  // data lines per slot
    localparam int unsigned LastIdx = HdrLines + Lines - 1,  // last line of an aggregate
    localparam int unsigned InFlight = 2,  // completions being forwarded
    localparam int unsigned DrainCycles = 6,  // inactive cycles before a queue event
    localparam int unsigned IdleW = $clog2(DrainCycles + 1),
    localparam int unsigned QAddrW = (NumQueues > 1) ? $clog2(NumQueues) : 1,
    localparam int unsigned PtrW = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned CntW = 4  // wrapping model counts
) (
    input logic clk_i,
    input logic rst_ni,

    // A completing contribution is released from the ingress FIFO, with the outcome of its
    // length checks, which arrives later in release order
    input logic              rel_valid_i,
    input logic [QAddrW-1:0] rel_qid_i,
    input logic              rel_ok_i,
    input logic              verdict_valid_i,

    // The accumulator forwards the next line of the oldest released completion
    input logic fwd_valid_i,

    // Read-back port of the pool
    input logic readback_ready_i,

    // Packer and output: beat 0 offered once the aggregate may start, later beats, readiness
    input logic first_valid_i,
    input logic beat_valid_i,
    input logic beat_last_i,
    input logic beat_ready_i,

    // Parent credits, and a queue stopped by an error
    input logic [NumQueues-1:0] parent_credit_i,
    input logic                 latch_valid_i,
    input logic [   QAddrW-1:0] latch_qid_i,

    // Queue commands: open (with a parent or as a sink), replay and close
    input logic                        cmd_valid_i,
    input pna_qcmd_kind_e              cmd_kind_i,
    input logic           [QAddrW-1:0] cmd_qid_i,
    input logic                        cmd_up_i
);

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  logic                              cmpl_rel_valid;
  pna_cmpl_rel_t                     cmpl_rel;
  logic                              cmpl_len_valid;
  logic                              cmpl_len_ok;
  logic                              cmpl_valid;
  pna_acc_cmpl_t                     cmpl;
  logic                              cmpl_staged;
  logic                              queue_event_valid;
  pna_queue_event_t                  queue_event;
  logic             [ NumQueues-1:0] q_active;
  logic             [ NumQueues-1:0] parent_credit_avail;
  logic                              buf_idle;
  logic                              claim_valid;
  pna_emit_claim_t                   claim;
  logic                              commit_valid;
  logic                              commit_readback;
  logic             [      QidW-1:0] commit_qid;
  logic             [     SlotW-1:0] commit_next;
  logic                              verdict_valid;
  logic             [   RelSeqW-1:0] verdict_seq;
  logic                              verdict_ok;
  logic                              parent_credit_take_valid;
  logic             [      QidW-1:0] parent_credit_take_qid;
  logic                              local_aggregate_resv_valid;
  logic             [ResvLinesW-1:0] local_aggregate_resv_lines;

  pna_emit_sched #(
      .NumQueues(NumQueues)
  ) u_sched (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .cmpl_rel_valid_i            (cmpl_rel_valid),
      .cmpl_rel_i                  (cmpl_rel),
      .cmpl_len_valid_i            (cmpl_len_valid),
      .cmpl_len_ok_i               (cmpl_len_ok),
      .cmpl_valid_i                (cmpl_valid),
      .cmpl_qid_i                  (cmpl.qid),
      .cmpl_ok_i                   (cmpl.ok),
      .cmpl_staged_i               (cmpl_staged),
      .queue_event_valid_i         (queue_event_valid),
      .queue_event_i               (queue_event),
      .q_active_i                  (q_active),
      .parent_credit_avail_i       (parent_credit_avail),
      .local_aggregate_space_i     ('1),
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
      .parent_credit_take_valid_o  (parent_credit_take_valid),
      .parent_credit_take_qid_o    (parent_credit_take_qid),
      .local_aggregate_resv_valid_o(local_aggregate_resv_valid),
      .local_aggregate_resv_lines_o(local_aggregate_resv_lines)
  );

  logic                           fwd_valid;
  pna_acc_fwd_t                   fwd;
  logic                           readback_req_valid;
  logic         [      LineW-1:0] readback_req_line;
  logic                           readback_rsp_valid;
  logic                           store_clear;
  logic                           store_wr_valid;
  logic                           store_wr_live;
  logic                           store_wr_open;
  logic         [    BufIdxW-1:0] store_wr_idx;
  logic         [      DataW-1:0] store_wr_data;
  logic         [AggMaxLines-1:0] present_q;
  logic                           run;
  logic                           go;
  logic         [     LinesW-1:0] lines;
  logic                           beat_valid;
  logic                           beat_take;
  logic                           beat_first;
  logic                           beat_last;
  logic                           agg_local;
  logic                           local_aggregate_offer;
  logic         [       QidW-1:0] agg_qid;
  logic         [       GidW-1:0] agg_gid;
  logic                           slot_free_valid;
  logic         [       QidW-1:0] slot_free_qid;
  logic                           agg_tx_busy;
  logic         [       QidW-1:0] agg_tx_qid;
  logic                           tail_q;
  logic                           agg_sent;
  logic                           local_aggregate_cancel_valid;
  logic         [ ResvLinesW-1:0] local_aggregate_cancel_lines;
  logic                           drop_valid;
  logic         [       QidW-1:0] drop_qid;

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
      .fwd_valid_i                   (fwd_valid),
      .fwd_i                         (fwd),
      .cmpl_valid_i                  (cmpl_valid),
      .cmpl_i                        (cmpl),
      .cmpl_staged_o                 (cmpl_staged),
      .readback_req_valid_o          (readback_req_valid),
      .readback_req_ready_i          (readback_ready_i),
      .readback_req_line_o           (readback_req_line),
      .readback_rsp_valid_i          (readback_rsp_valid),
      .readback_rsp_i                ('0),
      .queue_event_valid_i           (queue_event_valid),
      .queue_event_qid_i             (queue_event.qid),
      .q_active_i                    (q_active),
      .store_clear_o                 (store_clear),
      .store_wr_valid_o              (store_wr_valid),
      .store_wr_live_o               (store_wr_live),
      .store_wr_open_o               (store_wr_open),
      .store_wr_idx_o                (store_wr_idx),
      .store_wr_data_o               (store_wr_data),
      .present_i                     (present_q),
      .head_full_i                   (2'd2),
      .run_o                         (run),
      .go_o                          (go),
      .lines_o                       (lines),
      .beat_valid_i                  (beat_valid),
      .beat_take_i                   (beat_take),
      .beat_first_i                  (beat_first),
      .beat_last_i                   (beat_last),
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

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  // As pna_ctx runs them: a queue is active from the cycle after its open or replay until an
  // error latches it or a replay or close starts. The event waits until the queue has been
  // inactive for the DrainCycles cycles before it (pna_ctx_queue takes at least seven),
  // no completion of it is still being forwarded, no aggregate of it is on the output and no
  // parent credit of it is being taken.
  logic           [NumQueues-1:0]            open_q;
  logic           [NumQueues-1:0]            active_q;
  logic           [NumQueues-1:0][IdleW-1:0] idle_q;  // cycles in a row inactive before this one
  logic           [NumQueues-1:0]            inactive_q;  // inactive in the previous cycle as well
  logic           [NumQueues-1:0]            up_q;
  logic                                      cmd_busy_q;
  pna_qcmd_kind_e                            cmd_kind_q;
  logic           [   QAddrW-1:0]            cmd_qid_q;
  logic                                      cmd_up_q;
  logic           [NumQueues-1:0]            in_flight;  // released and not yet completed
  logic                                      cmd;
  logic                                      cmd_go;

  assign cmd = cmd_valid_i && !cmd_busy_q && (32'(cmd_qid_i) < NumQueues) &&
      ((cmd_kind_i == QcmdOpen) ? !open_q[cmd_qid_i] :
                                  (open_q[cmd_qid_i] && (cmd_kind_i inside {QcmdReplay, QcmdClose})));
  assign cmd_go = cmd_busy_q && (32'(idle_q[cmd_qid_q]) == DrainCycles) && !active_q[cmd_qid_q] &&
      !in_flight[cmd_qid_q] && !(agg_tx_busy && (QAddrW'(agg_tx_qid) == cmd_qid_q)) &&
      !(parent_credit_take_valid && (QAddrW'(parent_credit_take_qid) == cmd_qid_q));

  always_comb begin
    queue_event = '0;
    queue_event.kind     = (cmd_kind_q == QcmdOpen) ? QueueEventOpen :
                   ((cmd_kind_q == QcmdReplay) ? QueueEventReplay : QueueEventClose);
    queue_event.qid = QidW'(cmd_qid_q);
    queue_event.cfg.dest = cmd_up_q ? DestUp : DestSink;
    queue_event.cfg.slots = SlotsW'(Slots);
    queue_event.cfg.lines = LinesW'(Lines);
    queue_event.cfg.line_base = LineW'(32'(cmd_qid_q) * Slots * (HdrLines + Lines));
  end

  assign queue_event_valid = cmd_go;
  assign q_active = active_q;

  for (genvar q = 0; q < NumQueues; q++) begin : g_inactive
    assign inactive_q[q] = (idle_q[q] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= '0;
      active_q   <= '0;
      idle_q     <= {NumQueues{IdleW'(DrainCycles)}};
      up_q       <= '0;
      cmd_busy_q <= 1'b0;
      cmd_kind_q <= QcmdOpen;
      cmd_qid_q  <= '0;
      cmd_up_q   <= 1'b0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (active_q[q]) begin
          idle_q[q] <= '0;
        end else if (32'(idle_q[q]) != DrainCycles) begin
          idle_q[q] <= idle_q[q] + 1'b1;
        end
      end
      if (latch_valid_i && (32'(latch_qid_i) < NumQueues)) begin
        active_q[latch_qid_i] <= 1'b0;
      end
      if (cmd) begin
        cmd_busy_q <= 1'b1;
        cmd_kind_q <= cmd_kind_i;
        cmd_qid_q <= cmd_qid_i;
        cmd_up_q <= cmd_up_i;
        active_q[cmd_qid_i] <= 1'b0;
      end
      if (cmd_go) begin
        cmd_busy_q <= 1'b0;
        open_q[cmd_qid_q] <= (cmd_kind_q != QcmdClose);
        active_q[cmd_qid_q] <= (cmd_kind_q != QcmdClose);
        if (cmd_kind_q == QcmdOpen) begin
          up_q[cmd_qid_q] <= cmd_up_q;
        end
      end
    end
  end

  // A parent credit taken after a claim is still there in the cycle of the take
  always_comb begin
    parent_credit_avail = parent_credit_i;
    if (parent_credit_take_valid) begin
      parent_credit_avail[QAddrW'(parent_credit_take_qid)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // COMPLETIONS
  // ---------------------------------------------------------------------------
  // Each queue completes its slots in slot order (pna_ctx), and the accumulator finishes them in
  // release order. A completion is released at least three cycles after the one before, and only
  // while the queue holds fewer than Slots completed slots that are not yet freed. Its verdict
  // follows in release order, from its own release cycle on. Its lines 0 to LastIdx are forwarded
  // in order, from four cycles after the release, the last one after the verdict, and the
  // completion itself comes one cycle after the last line.
  typedef struct packed {
    logic               valid;
    logic [QAddrW-1:0]  qid;
    logic [PtrW-1:0]    slot;
    logic [CntW-1:0]    idx;      // releases of the queue before this one
    logic               ok;
    logic               verdict;
    logic [1:0]         age;      // cycles since the release, saturating at 3
    logic [BufIdxW-1:0] sent;     // lines forwarded
  } entry_t;

  entry_t [InFlight-1:0] ent_q;  // entry 0 is the oldest
  logic [1:0] rel_prev_q;
  logic [NumQueues-1:0][PtrW-1:0] comp_next_q;
  logic [NumQueues-1:0] failed_q;  // a completion failed its length checks
  logic [NumQueues-1:0][CntW-1:0] m_rel_q;
  logic [NumQueues-1:0][CntW-1:0] m_good_q;  // released before the first failed one
  logic [NumQueues-1:0][CntW-1:0] m_start_q;
  logic [NumQueues-1:0][CntW-1:0] m_freed_q;
  logic [NumQueues-1:0][PtrW-1:0] m_next_q;  // next slot to start
  logic [NumQueues-1:0][CntW-1:0] m_ready_q;  // completed in the pool, not staged, not sent
  logic [NumQueues-1:0][CntW-1:0] m_held_q;  // completed while staged, not sent
  logic [NumQueues-1:0] m_bad_q;  // a completion failed its length checks
  logic cut_ok_q;  // the staged aggregate passes its length checks
  logic cmpl_pend_q;
  pna_acc_cmpl_t cmpl_pend;
  logic [CntW-1:0] cmpl_idx_q;
  logic [NumQueues-1:0][CntW-1:0] m_cmpl_q;  // completions finished

  logic rel;
  logic [InFlight:0] ent_cnt;
  logic verdict;
  int unsigned verdict_idx;
  logic fwd_go;
  logic fwd_last;

  always_comb begin
    ent_cnt = '0;
    for (int unsigned i = 0; i < InFlight; i++) begin
      ent_cnt = ent_cnt + (InFlight + 1)'(ent_q[i].valid);
    end
    in_flight = '0;
    for (int unsigned i = 0; i < InFlight; i++) begin
      if (ent_q[i].valid) in_flight[ent_q[i].qid] = 1'b1;
    end
    if (cmpl_pend_q) in_flight[QAddrW'(cmpl_pend.qid)] = 1'b1;
    verdict_idx = InFlight;
    for (int i = InFlight - 1; i >= 0; i--) begin
      if (ent_q[i].valid && !ent_q[i].verdict) verdict_idx = i;
    end
  end

  // A release comes two cycles after its queue's open at the earliest, as in the engine, where the
  // first decision of a new queue follows its open by many cycles.
  logic              opened_q;
  logic [QAddrW-1:0] opened_qid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q     <= 1'b0;
      opened_qid_q <= '0;
    end else begin
      opened_q     <= cmd_go && (cmd_kind_q == QcmdOpen);
      opened_qid_q <= QAddrW'(cmd_qid_q);
    end
  end

  assign rel = rel_valid_i && (rel_prev_q == '0) && (32'(ent_cnt) < InFlight) &&
      (32'(rel_qid_i) < NumQueues) && open_q[rel_qid_i] && !failed_q[rel_qid_i] &&
      !(cmd_busy_q && (cmd_qid_q == rel_qid_i)) && !(opened_q && (opened_qid_q == QAddrW'(rel_qid_i))) &&
      (32'(CntW'(m_rel_q[rel_qid_i] - m_freed_q[rel_qid_i])) < Slots);
  assign verdict = verdict_valid_i && ((verdict_idx < InFlight) || rel);
  assign fwd_last = (32'(ent_q[0].sent) == LastIdx);
  assign fwd_go = fwd_valid_i && ent_q[0].valid && (ent_q[0].age == 2'd3) &&
      !(fwd_last && !ent_q[0].verdict);

  assign cmpl_rel_valid = rel;
  assign cmpl_rel.qid = QidW'(rel_qid_i);
  assign cmpl_rel.slot = SlotW'(comp_next_q[rel_qid_i]);
  assign cmpl_len_valid = verdict;
  assign cmpl_len_ok = (verdict_idx < InFlight) ? ent_q[verdict_idx].ok : rel_ok_i;

  assign fwd_valid = fwd_go;
  assign fwd.data = '0;
  assign fwd.idx = 6'(ent_q[0].sent);
  assign fwd.last = fwd_last;
  assign fwd.qid = QidW'(ent_q[0].qid);
  assign fwd.slot = SlotW'(ent_q[0].slot);

  assign cmpl_valid = cmpl_pend_q;
  assign cmpl = cmpl_pend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_q       <= '0;
      rel_prev_q  <= '0;
      comp_next_q <= '0;
      failed_q    <= '0;
      cmpl_pend_q <= 1'b0;
      cmpl_pend   <= '0;
      cmpl_idx_q  <= '0;
    end else begin
      entry_t [InFlight-1:0] ent_d;
      logic inserted;
      ent_d = ent_q;
      inserted = 1'b0;
      rel_prev_q <= {rel_prev_q[0], rel};
      for (int unsigned i = 0; i < InFlight; i++) begin
        if (ent_d[i].age != 2'd3) ent_d[i].age = ent_d[i].age + 2'd1;
      end
      if (verdict && (verdict_idx < InFlight)) ent_d[verdict_idx].verdict = 1'b1;
      cmpl_pend_q <= fwd_go && fwd_last;
      cmpl_pend   <= '{qid: QidW'(ent_q[0].qid), slot: SlotW'(ent_q[0].slot), ok: ent_q[0].ok};
      cmpl_idx_q  <= ent_q[0].idx;
      if (fwd_go) begin
        ent_d[0].sent = ent_d[0].sent + 1'b1;
        if (fwd_last) begin
          for (int unsigned i = 0; i + 1 < InFlight; i++) ent_d[i] = ent_d[i+1];
          ent_d[InFlight-1] = '0;
        end
      end
      if (rel) begin
        for (int unsigned i = 0; i < InFlight; i++) begin
          if (!ent_d[i].valid && ((i == 0) || ent_d[i-1].valid) && !inserted) begin
            inserted = 1'b1;
            ent_d[i] = '{
                valid: 1'b1,
                qid: rel_qid_i,
                slot: comp_next_q[rel_qid_i],
                idx: m_rel_q[rel_qid_i],
                ok: rel_ok_i,
                verdict: verdict && (verdict_idx == InFlight),
                age: 2'd0,
                sent: '0
            };
          end
        end
        comp_next_q[rel_qid_i] <= (32'(comp_next_q[rel_qid_i]) == Slots - 1) ? '0 :
            comp_next_q[rel_qid_i] + 1'b1;
        if (!rel_ok_i) failed_q[rel_qid_i] <= 1'b1;
      end
      ent_q <= ent_d;
      if (queue_event_valid) begin
        comp_next_q[cmd_qid_q] <= '0;
        failed_q[cmd_qid_q]    <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // POOL READ-BACK, EMIT BUFFER AND PACKER
  // ---------------------------------------------------------------------------
  // A read-back answers exactly two cycles after it is taken. The buffer marks the lines written
  // since the claim. The packer offers beat 0 only while the aggregate may start, and its later
  // beats until the last one is taken, which needs the last line in the buffer.
  logic [1:0] readback_pipe_q;
  logic       pk_started_q;
  logic       pk_done_q;

  assign readback_rsp_valid = readback_pipe_q[1];
  assign beat_first = !pk_started_q;
  assign beat_valid = run && !pk_done_q && (pk_started_q ? beat_valid_i : (first_valid_i && go));
  assign beat_last = pk_started_q && beat_last_i && present_q[LastIdx];
  assign beat_take = beat_valid && beat_ready_i;

  // The last beat of an aggregate waits in the output stage until the output is ready again
  assign agg_sent = tail_q && beat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
    end else begin
      tail_q <= (tail_q && !beat_ready_i) || (beat_take && beat_last && !agg_local);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_pipe_q    <= '0;
      present_q    <= '0;
      pk_started_q <= 1'b0;
      pk_done_q    <= 1'b0;
    end else begin
      logic [AggMaxLines-1:0] onehot;
      onehot = '0;
      if (store_wr_valid) onehot[store_wr_idx] = 1'b1;
      readback_pipe_q <= {readback_pipe_q[0], readback_req_valid && readback_ready_i};
      present_q <= store_clear ? onehot : (present_q | onehot);
      if (store_clear) begin
        pk_started_q <= 1'b0;
        pk_done_q    <= 1'b0;
      end else if (beat_take) begin
        pk_started_q <= 1'b1;
        if (beat_last) pk_done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  // Per queue since its last queue event: completions released, those released before the first
  // one that failed its length checks, aggregates started and slots freed, and the next slot to
  // start.
  logic [QAddrW-1:0] start_q;
  logic [QAddrW-1:0] free_q;

  assign start_q = QAddrW'(commit_qid);
  assign free_q  = QAddrW'(slot_free_qid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_rel_q   <= '0;
      m_good_q  <= '0;
      m_start_q <= '0;
      m_freed_q <= '0;
      m_next_q  <= '0;
      m_ready_q <= '0;
      m_held_q  <= '0;
      m_cmpl_q  <= '0;
      m_bad_q   <= '0;
      cut_ok_q  <= 1'b0;
    end else begin
      if (claim_valid && claim.cut) begin
        cut_ok_q <= ent_q[1].valid ? ent_q[1].ok : ent_q[0].ok;
      end
      if (cmpl_valid) begin
        m_cmpl_q[QAddrW'(cmpl.qid)] <= m_cmpl_q[QAddrW'(cmpl.qid)] + 1'b1;
      end
      if (cmpl_valid && cmpl.ok && cmpl_staged && !u_ctl.started_q && !commit_valid) begin
        m_held_q[QAddrW'(cmpl.qid)] <= m_held_q[QAddrW'(cmpl.qid)] + 1'b1;
      end
      if (commit_valid && !commit_readback && u_ctl.cmpl_seen_q) begin
        m_held_q[start_q] <= m_held_q[start_q] - 1'b1;
      end
      if (cmpl_valid && !cmpl.ok) begin
        m_bad_q[QAddrW'(cmpl.qid)] <= 1'b1;
      end
      m_ready_q[QAddrW'(cmpl.qid)] <= m_ready_q[QAddrW'(cmpl.qid)] +
          CntW'(cmpl_valid && cmpl.ok && !cmpl_staged) -
          CntW'(commit_valid && commit_readback && (QAddrW'(commit_qid) == QAddrW'(cmpl.qid)));
      if (commit_valid && commit_readback && (QAddrW'(commit_qid) != QAddrW'(cmpl.qid))) begin
        m_ready_q[start_q] <= m_ready_q[start_q] - 1'b1;
      end
      if (rel) begin
        m_rel_q[rel_qid_i] <= m_rel_q[rel_qid_i] + 1'b1;
        if (rel_ok_i && !failed_q[rel_qid_i]) begin
          m_good_q[rel_qid_i] <= m_good_q[rel_qid_i] + 1'b1;
        end
      end
      if (commit_valid) begin
        m_start_q[start_q] <= m_start_q[start_q] + 1'b1;
        m_next_q[start_q]  <= (32'(m_next_q[start_q]) == Slots - 1) ? '0 : m_next_q[start_q] + 1'b1;
      end
      if (slot_free_valid) begin
        m_freed_q[free_q] <= m_freed_q[free_q] + 1'b1;
      end
      if (queue_event_valid) begin
        m_rel_q[cmd_qid_q]   <= '0;
        m_good_q[cmd_qid_q]  <= '0;
        m_start_q[cmd_qid_q] <= '0;
        m_freed_q[cmd_qid_q] <= '0;
        m_next_q[cmd_qid_q]  <= '0;
        m_ready_q[cmd_qid_q] <= '0;
        m_held_q[cmd_qid_q]  <= '0;
        m_cmpl_q[cmd_qid_q]  <= '0;
        m_bad_q[cmd_qid_q]   <= 1'b0;
      end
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
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // A queue's aggregates start in slot order, and the next slot after each start is the one
  // after it.
  `PNA_ASSERT(emit_start_in_order, commit_valid -> (32'(u_ctl.slot_q) == 32'(m_next_q[start_q])))
  `PNA_ASSERT(
      emit_start_next,
      commit_valid -> (32'(commit_next) == ((32'(m_next_q[start_q]) == Slots - 1) ? 0 : 32'(m_next_q[start_q]) + 1)))

  // Each start sends a completed slot that passed its length checks and has not been sent, so no
  // slot is sent twice or before it completes.
  `PNA_ASSERT(emit_start_completed, commit_valid -> (m_start_q[start_q] != m_good_q[start_q]))

  // A slot is freed once, after its aggregate has started
  `PNA_ASSERT(emit_free_after_start, slot_free_valid -> (m_freed_q[free_q] != m_start_q[free_q]))

  // An aggregate starts only while its queue was active in the cycle before, so one claimed in the
  // cycle its queue stops is dropped and never sent
  `PNA_ASSERT(emit_start_active, commit_valid -> !inactive_q[start_q])

  // The emit buffer is used as its own assertions require: a queue event finds a staged aggregate
  // already seen inactive, no read-back is dropped in its multiply cycle, and no cut-through
  // aggregate ends before its completion.
  `PNA_ASSERT(ctl_queue_event_after_inactive,
              (u_ctl.queue_event_hit && !u_ctl.started_q && !u_ctl.held_q) -> !u_ctl.active)
  `PNA_ASSERT(ctl_no_drop_in_multiply, (u_ctl.readback_state_q == 2'd1) -> !u_ctl.drop)
  `PNA_ASSERT(ctl_cmpl_before_cut_done,
              (u_ctl.alloc_q && u_ctl.cut_q && u_ctl.done_q) -> u_ctl.cmpl_seen_q)

  // ---------------------------------------------------------------------------
  // INVARIANTS FOR THE INDUCTION
  // ---------------------------------------------------------------------------
  function automatic logic [PtrW-1:0] wrap(int unsigned value);
    return PtrW'(value % Slots);
  endfunction

  typedef struct packed {
    logic [ReadyW-1:0] ready;
    logic [SlotW-1:0]  next;
  } qstate_t;

  typedef struct packed {
    logic [LineW-1:0]  line_base;
    logic [LinesW-1:0] lines;
    logic [SlotsW-1:0] slots;
    logic [GidW-1:0]   gid;
  } qdesc_t;

  qstate_t [NumQueues-1:0] state_mem;
  qdesc_t  [NumQueues-1:0] desc_mem;

  // The descriptor of an open is written one cycle after the queue event, from registers
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      state_mem[q] = u_sched.u_state.mem_q[q];
      desc_mem[q]  = (u_sched.desc_we_q && (QAddrW'(u_sched.desc_waddr_q) == QAddrW'(q))) ?
          u_sched.desc_wr_q : u_sched.u_desc.mem_q[q];
    end
  end

  logic [QAddrW-1:0] uq;  // queue of the state update
  logic [QAddrW-1:0] rq;  // queue under read

  assign uq = QAddrW'(u_sched.upd_qid_q);
  assign rq = QAddrW'(u_sched.rd_qid_q);

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    localparam logic [QAddrW-1:0] Q = QAddrW'(q);
    logic [CntW-1:0] unsent;
    logic [CntW-1:0] good_unsent;
    logic [CntW-1:0] unfreed;
    logic [CntW-1:0] sending;
    logic upd_commit;
    logic hold_commit;
    logic [SlotW-1:0] eff_next;
    int eff_ready;
    int flying;

    always_comb begin
      flying = int'(cmpl_pend_q && (QAddrW'(cmpl_pend.qid) == Q));
      for (int i = 0; i < InFlight; i++) begin
        if (ent_q[i].valid && (ent_q[i].qid == Q)) flying++;
      end
    end

    assign unsent = m_rel_q[q] - m_start_q[q];
    assign good_unsent = m_good_q[q] - m_start_q[q];
    assign unfreed = m_start_q[q] - m_freed_q[q];
    assign sending = CntW'(u_ctl.alloc_q && (QAddrW'(u_ctl.qid_q) == Q) && u_ctl.started_q &&
                           !u_ctl.freed_q) + CntW'(slot_free_valid && (free_q == Q));
    assign upd_commit = u_sched.upd_valid_q && !u_sched.upd_inc_q && (u_sched.upd_qid_q == Q);
    assign hold_commit = u_sched.commit_hold_valid_q && (u_sched.commit_hold_qid_q == Q);
    assign eff_next = upd_commit ? u_sched.upd_next_q :
        (hold_commit ? u_sched.commit_hold_next_q : (u_sched.known_q[q] ? state_mem[q].next : '0));
    assign eff_ready = int'(u_sched.known_q[q] ? state_mem[q].ready : '0) +
        int'(u_sched.inc_hold_valid_q && (u_sched.inc_hold_qid_q == Q)) +
        int'(u_sched.upd_valid_q && u_sched.upd_inc_q && (u_sched.upd_qid_q == Q)) -
        int'(hold_commit && u_sched.commit_hold_dec_q) - int'(upd_commit && u_sched.upd_dec_q);

    `PNA_ASSERT(inv_idle, 32'(idle_q[q]) <= DrainCycles)

    // Model
    `PNA_ASSERT(inv_counts,
                (32'(unsent) <= Slots) && (32'(CntW'(m_rel_q[q] - m_freed_q[q])) <= Slots) &&
                            (32'(good_unsent) <= 32'(unsent)) && (32'(unfreed) <= 1))
    `PNA_ASSERT(inv_good, failed_q[q] ? (m_good_q[q] != m_rel_q[q]) : (m_good_q[q] == m_rel_q[q]))
    `PNA_ASSERT(
        inv_slots,
        (32'(m_next_q[q]) < Slots) && (32'(comp_next_q[q]) < Slots) && (comp_next_q[q] == wrap(
        32'(m_next_q[q]) + 32'(unsent))))
    `PNA_ASSERT(inv_closed,
                !open_q[q] -> ((m_rel_q[q] == '0) && (m_start_q[q] == '0) &&
                                           (m_freed_q[q] == '0) && (m_good_q[q] == '0) &&
                                           (m_next_q[q] == '0) && !failed_q[q] && !active_q[q] &&
                                           (m_ready_q[q] == '0)))
    logic [CntW-1:0] done_unsent;  // finished completions not yet sent
    assign done_unsent = m_cmpl_q[q] - m_start_q[q] + CntW'(u_ctl.alloc_q && u_ctl.cut_q &&
                                                          u_ctl.started_q && !u_ctl.cmpl_seen_q &&
                                                          (QAddrW'(u_ctl.qid_q) == Q));
    int flying_good;
    always_comb begin
      flying_good = int'(cmpl_pend_q && (QAddrW'(cmpl_pend.qid) == Q) && cmpl_pend.ok);
      for (int i = 0; i < InFlight; i++) begin
        if (ent_q[i].valid && (ent_q[i].qid == Q) && ent_q[i].ok) flying_good++;
      end
    end
    logic [CntW-1:0] held_live;  // staged, completed, not started and not dropped
    assign held_live = CntW'(u_ctl.alloc_q && u_ctl.cut_q && u_ctl.cmpl_seen_q && !u_ctl.started_q &&
                             !u_ctl.dropped_q && (QAddrW'(u_ctl.qid_q) == Q));
    `PNA_ASSERT(inv_reopened,
                (active_q[q] && inactive_q[q]) ->
                              ((flying == 0) && !(u_ctl.alloc_q && (QAddrW'(u_ctl.qid_q) == Q) &&
                                                  !u_ctl.dropped_q && !u_ctl.done_q)))
    `PNA_ASSERT(inv_held_pending,
                (u_ctl.alloc_q && u_ctl.cut_q && !u_ctl.cmpl_seen_q &&
                                   (QAddrW'(u_ctl.qid_q) == Q)) -> (m_held_q[q] == '0))
    `PNA_ASSERT(inv_held,
                (m_held_q[q] == held_live) || ((m_held_q[q] == held_live + 1'b1) && !active_q[q]))
    `PNA_ASSERT(inv_ready,
                32'(good_unsent) == 32'(flying_good) - 32'(CntW'(done_unsent - (m_cmpl_q[q] - m_start_q[q]))) +
                           32'(m_ready_q[q]) + 32'(m_held_q[q]))
    `PNA_ASSERT(inv_in_flight, 32'(CntW'(m_rel_q[q] - m_cmpl_q[q])) == 32'(flying))
    `PNA_ASSERT(inv_bad, m_bad_q[q] -> failed_q[q])

    // Scheduler
    `PNA_ASSERT(inv_sched_next, open_q[q] -> (eff_next == SlotW'(m_next_q[q])))
    `PNA_ASSERT(inv_sched_ready, open_q[q] -> (eff_ready == int'(m_ready_q[q])))
    `PNA_ASSERT(inv_sched_dec,
                (((hold_commit && u_sched.commit_hold_dec_q) || (upd_commit && u_sched.upd_dec_q)) ||
                                (commit_valid && commit_readback && (start_q == Q))) ->
                               (u_sched.known_q[q] && (state_mem[q].ready != '0)))
    `PNA_ASSERT(inv_sched_failed, u_sched.failed_q[q] == m_bad_q[q])
    `PNA_ASSERT(inv_sched_dest, open_q[q] -> (u_sched.dest_q[q] == (up_q[q] ? DestUp : DestSink)))
    `PNA_ASSERT(inv_sched_desc,
                open_q[q] -> ((desc_mem[q].line_base ==
                                               LineW'(q * Slots * (HdrLines + Lines))) &&
                                              (desc_mem[q].lines == LinesW'(Lines)) &&
                                              (desc_mem[q].slots == SlotsW'(Slots))))
    `PNA_ASSERT(inv_sched_waiting,
                u_sched.waiting_q[q] ->
                                   ((m_ready_q[q] != '0) || (hold_commit && u_sched.commit_hold_dec_q) ||
                                    (upd_commit && u_sched.upd_dec_q)))

    // Emit buffer: the started aggregate not yet freed
    `PNA_ASSERT(inv_sending, unfreed == sending)

    // Flags of the queue under read, loaded at their next value in the read cycle
    `PNA_ASSERT(inv_sel_flags,
                (u_sched.rd_valid_q && (rq == Q)) -> ((u_sched.sel_waiting_q == u_sched.waiting_q[q]) &&
                                                       (u_sched.sel_failed_q == u_sched.failed_q[q]) &&
                                                       (u_sched.sel_known_q == u_sched.known_q[q]) &&
                                                       (u_sched.sel_dest_q == u_sched.dest_q[q]) &&
                                                       (u_sched.sel_active_q == !inactive_q[q])))
  end

  logic        [QAddrW-1:0] aq;  // queue of the claimed aggregate
  logic                     staged_flying;  // the staged aggregate's completion is being forwarded
  int unsigned              staged_sent;  // its lines forwarded
  logic                     staged_ok;
  logic                     staged_verdict;
  int unsigned              staged_before;  // verdicts owed ahead of it
  int unsigned              verdicts_owed;

  always_comb begin
    staged_flying = cmpl_pend_q && (QAddrW'(cmpl_pend.qid) == QAddrW'(u_ctl.qid_q)) &&
        (cmpl_pend.slot == u_ctl.slot_q);
    staged_sent = LastIdx + 1;
    staged_ok = cmpl_pend.ok;
    staged_verdict = 1'b1;
    staged_before = 0;
    verdicts_owed = 0;
    for (int i = 0; i < InFlight; i++) begin
      if (ent_q[i].valid && (ent_q[i].qid == QAddrW'(u_ctl.qid_q)) &&
          (SlotW'(ent_q[i].slot) == u_ctl.slot_q)) begin
        staged_flying = 1'b1;
        staged_sent = 32'(ent_q[i].sent);
        staged_ok = ent_q[i].ok;
        staged_verdict = ent_q[i].verdict;
        staged_before = verdicts_owed;
      end
      if (ent_q[i].valid && !ent_q[i].verdict) verdicts_owed++;
    end
  end

  assign aq = QAddrW'(u_ctl.qid_q);

  // Completions being forwarded: in release order, each with its queue's slot and index. None
  // has started, except the staged aggregate that holds the emit buffer until its completion.
  for (genvar i = 0; i < InFlight + 1; i++) begin : g_entry
    logic              valid;
    logic [QAddrW-1:0] q;
    logic [  PtrW-1:0] slot;
    logic [  CntW-1:0] idx;
    logic              ok;
    logic [  CntW-1:0] age;  // releases of the queue after this one

    if (i < InFlight) begin : g_ent
      assign valid = ent_q[i].valid;
      assign q     = ent_q[i].qid;
      assign slot  = ent_q[i].slot;
      assign idx   = ent_q[i].idx;
      assign ok    = ent_q[i].ok;
    end else begin : g_pend
      assign valid = cmpl_pend_q;
      assign q     = QAddrW'(cmpl_pend.qid);
      assign slot  = PtrW'(cmpl_pend.slot);
      assign idx   = cmpl_idx_q;
      assign ok    = cmpl_pend.ok;
    end
    assign age = m_rel_q[q] - idx - 1'b1;

    // Completions of the queue ahead of this one, which are the ones finished or older in flight
    logic [CntW-1:0] ahead;

    always_comb begin
      ahead = m_cmpl_q[q];
      if ((i < InFlight) && cmpl_pend_q && (QAddrW'(cmpl_pend.qid) == q)) ahead = ahead + 1'b1;
      for (int k = 0; k < InFlight; k++) begin
        if ((k < i) && (i < InFlight) && ent_q[k].valid && (ent_q[k].qid == q))
          ahead = ahead + 1'b1;
      end
    end

    `PNA_ASSERT(inv_entry_index, valid -> (idx == ahead))

    logic held;  // the staged aggregate of this completion has started
    assign held = u_ctl.alloc_q && u_ctl.cut_q && u_ctl.started_q && !u_ctl.cmpl_seen_q &&
        (aq == q) && (u_ctl.slot_q == SlotW'(slot));
    `PNA_ASSERT(
        inv_entry_unsent,
        valid -> ((32'(CntW'(idx - m_start_q[q])) < 8) || (held && (idx == m_start_q[q] - 1'b1))))
    `PNA_ASSERT(inv_entry, valid -> (open_q[q] && (32'(age) < InFlight + 1) && (slot == wrap(
                32'(comp_next_q[q]) + Slots - 1 - 32'(age)
                )) && (ok ? ((32'(CntW'(m_good_q[q] - idx)) >= 1) &&
                             (32'(CntW'(m_good_q[q] - idx)) <= InFlight + 1)) :
                       ((m_good_q[q] == idx) && (age == '0)))))
  end
  `PNA_ASSERT(inv_entry_first, ent_q[1].valid -> ent_q[0].valid)
  `PNA_ASSERT(
      inv_entry_lines,
      (32'(ent_q[0].sent) <= LastIdx) && (ent_q[1].sent == '0) && (cmpl_pend_q -> (ent_q[0].sent == '0)) && ((ent_q[0].sent != '0) -> (ent_q[0].age == 2'd3)))
  `PNA_ASSERT(
      inv_entry_order,
      (cmpl_pend_q && ent_q[0].valid && (ent_q[0].qid == QAddrW'(cmpl_pend.qid))) -> (ent_q[0].idx == cmpl_idx_q + 1'b1))
  `PNA_ASSERT(
      inv_entry_order2,
      (ent_q[1].valid && (ent_q[0].qid == ent_q[1].qid)) -> (ent_q[1].idx == ent_q[0].idx + 1'b1))

  // Command in progress
  `PNA_ASSERT(
      inv_cmd,
      cmd_busy_q -> ((cmd_kind_q inside {QcmdOpen, QcmdReplay, QcmdClose}) && ((cmd_kind_q == QcmdOpen) ? !open_q[cmd_qid_q] : open_q[cmd_qid_q]) && !active_q[cmd_qid_q] && (32'(cmd_qid_q) < NumQueues)))

  // Scheduler update port: at most one start and one completion wait, the holds are free again
  // before the next of their kind, and the memory word read for an update or a claim is current
  // unless the previous write is forwarded.
  logic [1:0] inc_age_q;  // cycles the completion update has waited
  logic [1:0] commit_age_q;  // cycles the start update has waited

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_age_q <= '0;
      commit_age_q <= '0;
    end else begin
      inc_age_q <= (u_sched.inc_valid && !u_sched.issue_inc) ? inc_age_q + 2'd1 : '0;
      commit_age_q <= (u_sched.commit_valid && !u_sched.issue_commit) ? commit_age_q + 2'd1 : '0;
    end
  end

  `PNA_ASSERT(
      inv_hold_age,
      (u_sched.inc_hold_valid_q == (inc_age_q != '0)) && (inc_age_q <= 2'd2) && ((commit_age_q != '0) -> u_sched.commit_hold_valid_q) && (commit_age_q <= 2'd1) && ((inc_age_q == 2'd2) -> (rel_prev_q[0] || u_sched.upd_valid_q)) && ((commit_age_q == 2'd1) -> rel_prev_q[0]))
  `PNA_ASSERT(inv_commit_hold, u_sched.commit_hold_valid_q -> (u_ctl.alloc_q && u_ctl.started_q))
  `PNA_ASSERT(
      inv_upd_holds,
      ((u_sched.upd_valid_q && !u_sched.upd_inc_q) -> !u_sched.commit_hold_valid_q) && ((u_sched.upd_valid_q && u_sched.upd_inc_q) -> !u_sched.inc_hold_valid_q))
  `PNA_ASSERT(
      inv_hold_free,
      (u_sched.inc_hold_valid_q -> !u_sched.ready_inc) && (commit_valid -> (!u_sched.commit_hold_valid_q || u_sched.issue_commit)))
  `PNA_ASSERT(inv_claim_sees_start,
              claim_valid -> !(u_sched.commit_valid && (u_sched.commit_qid == rq)))
  `PNA_ASSERT(
      inv_wr_prev,
      u_sched.wr_prev_valid_q -> (state_mem[QAddrW'(u_sched.wr_prev_qid_q)] == u_sched.wr_prev_q))
  `PNA_ASSERT(
      inv_upd_read,
      (u_sched.upd_valid_q && u_sched.known_q[uq]) -> ((u_sched.wr_prev_valid_q && (QAddrW'(u_sched.wr_prev_qid_q) == uq)) || (u_sched.state_rd == state_mem[uq])))
  `PNA_ASSERT(
      inv_rd_read,
      (u_sched.rd_valid_q && u_sched.known_q[rq]) -> ((u_sched.wr_prev_valid_q && (QAddrW'(u_sched.wr_prev_qid_q) == rq)) || (u_sched.state_rd == state_mem[rq])))
  `PNA_ASSERT(
      inv_updates_open,
      (u_sched.commit_hold_valid_q -> open_q[QAddrW'(u_sched.commit_hold_qid_q)]) && (u_sched.inc_hold_valid_q -> open_q[QAddrW'(u_sched.inc_hold_qid_q)]) && (u_sched.upd_valid_q -> open_q[uq]))
  for (genvar q = 0; q < NumQueues; q++) begin : g_state
    `PNA_ASSERT(inv_state_closed, !open_q[q] -> !u_sched.known_q[q])
    `PNA_ASSERT(inv_state_word,
                u_sched.known_q[q] -> ((32'(state_mem[q].next) < Slots) &&
                                                       (32'(state_mem[q].ready) <= Slots)))
  end

  // Emit buffer: the claimed aggregate's shape, and the slot it will send

  `PNA_ASSERT(
      inv_alloc_shape,
      u_ctl.alloc_q -> ((32'(u_ctl.qid_q) < NumQueues) && (u_ctl.slots_q == SlotsW'(Slots)) && (u_ctl.lines_q == LinesW'(Lines)) && (32'(u_ctl.slot_q) < Slots) && (u_ctl.line_base_q == LineW'(32'(aq) * Slots * (HdrLines + Lines))) && (u_ctl.dest_q inside {DestUp, DestSink}) && ((!u_ctl.dropped_q && !u_ctl.done_q) -> (open_q[aq] && (u_ctl.dest_q == (up_q[aq] ? DestUp : DestSink))))))
  `PNA_ASSERT(
      inv_packer,
      (u_ctl.alloc_q -> ((pk_started_q == u_ctl.started_q) && (pk_done_q == u_ctl.done_q))) && !u_ctl.held_q && !u_ctl.ready_q)
  `PNA_ASSERT(
      inv_alloc_freed,
      u_ctl.alloc_q -> (((u_ctl.started_q && !u_ctl.cut_q) || u_ctl.done_q) -> u_ctl.freed_q))
  `PNA_ASSERT(
      inv_alloc_flags,
      (u_ctl.freed_q -> u_ctl.started_q) && (u_ctl.done_q -> u_ctl.started_q) && !(u_ctl.started_q && u_ctl.dropped_q))
  `PNA_ASSERT(
      inv_readback_pipe,
      (u_ctl.readback_pipe_q == readback_pipe_q) && (32'(u_ctl.readback_req_cnt_q - u_ctl.readback_rsp_cnt_q) == 32'(readback_pipe_q[0]) + 32'(readback_pipe_q[1])))
  `PNA_ASSERT(
      inv_readback_idle,
      (!u_ctl.alloc_q || u_ctl.cut_q) -> ((u_ctl.readback_state_q == '0) && (u_ctl.readback_req_cnt_q == u_ctl.readback_rsp_cnt_q) && (readback_pipe_q == '0)))
  `PNA_ASSERT(
      inv_alloc_cmpl,
      (u_ctl.alloc_q && u_ctl.cut_q) -> (u_ctl.cmpl_seen_q ? (u_ctl.freed_q || !staged_flying) : staged_flying))
  `PNA_ASSERT(
      inv_readback_counts,
      (32'(u_ctl.readback_req_cnt_q) <= LastIdx + 1) && ((u_ctl.readback_state_q == 2'd3) -> (32'(u_ctl.readback_req_cnt_q) <= LastIdx)) && ((u_ctl.readback_state_q inside {2'd1, 2'd2}) -> (u_ctl.readback_req_cnt_q == '0)))
  `PNA_ASSERT(
      inv_present_back,
      (u_ctl.alloc_q && !u_ctl.cut_q && !u_ctl.dropped_q) -> ((32'(u_ctl.readback_rsp_cnt_q) <= LastIdx + 1) && (present_q == AggMaxLines'((64'(1) << u_ctl.readback_rsp_cnt_q) - 1))))
  `PNA_ASSERT(
      inv_present_cut,
      (u_ctl.alloc_q && u_ctl.cut_q && !u_ctl.dropped_q) -> (present_q == AggMaxLines'((64'(1) << (u_ctl.cmpl_seen_q ? LastIdx + 1 : staged_sent)) - 1)))
  `PNA_ASSERT(
      inv_alloc_next,
      (u_ctl.alloc_q && !u_ctl.dropped_q && !u_ctl.started_q) -> (open_q[aq] && (32'(u_ctl.slot_q) == 32'(m_next_q[aq]))))
  `PNA_ASSERT(
      inv_alloc_ready,
      (u_ctl.alloc_q && !u_ctl.dropped_q && !u_ctl.started_q && !u_ctl.cut_q) -> (m_ready_q[aq] != '0))
  `PNA_ASSERT(
      inv_alloc_cut,
      (u_ctl.alloc_q && !u_ctl.dropped_q && !u_ctl.started_q && u_ctl.cut_q && cut_ok_q) -> (m_good_q[aq] != m_start_q[aq]))
  `PNA_ASSERT(
      inv_tx_busy,
      (agg_tx_busy == ((u_ctl.alloc_q && u_ctl.started_q && !u_ctl.done_q) || tail_q)) && ((agg_tx_busy && !tail_q) -> (agg_tx_qid == u_ctl.qid_q)) && (u_ctl.tail_q == tail_q) && (tail_q -> !(u_ctl.alloc_q && u_ctl.started_q && !u_ctl.done_q)))

  // Buffer state in the cycle after a claim
  logic claim_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_prev_q <= 1'b0;
    end else begin
      claim_prev_q <= claim_valid;
    end
  end

  `PNA_ASSERT(
      inv_claim_prev,
      claim_prev_q -> (u_ctl.alloc_q && !u_ctl.started_q && !u_ctl.dropped_q && !u_ctl.done_q && !u_ctl.freed_q && !u_ctl.cmpl_seen_q && !u_ctl.stream_q && (u_ctl.readback_req_cnt_q == '0) && (u_ctl.readback_rsp_cnt_q == '0) && (present_q == '0) && (u_ctl.readback_state_q == (u_ctl.cut_q ? 2'd0 : 2'd1))))
  `PNA_ASSERT(inv_readback_multiply, (u_ctl.readback_state_q == 2'd1) -> claim_prev_q)

  // The claim sets the buffer's activity flag, which otherwise follows the queue a cycle late
  `PNA_ASSERT(inv_ctl_active, u_ctl.active_q == (claim_prev_q || !inactive_q[aq]))

  // Lines after line 0 are taken only while the staged aggregate's own lines are being forwarded,
  // and the completion's length error is kept from its cycle on
  `PNA_ASSERT(
      inv_stream,
      u_ctl.alloc_q -> (u_ctl.cut_q ? (u_ctl.dropped_q || (u_ctl.stream_q == (!u_ctl.cmpl_seen_q && (staged_sent != 0) && (staged_sent <= LastIdx)))) : !u_ctl.stream_q))
  `PNA_ASSERT(
      inv_cmpl_bad,
      u_ctl.alloc_q -> (u_ctl.cmpl_bad_q == (u_ctl.cut_q && u_ctl.cmpl_seen_q && !cut_ok_q)))
  `PNA_ASSERT(
      inv_dropped,
      (u_ctl.alloc_q && u_ctl.dropped_q && u_ctl.cut_q && !u_ctl.cmpl_seen_q) -> (!active_q[aq] || !cut_ok_q))
  `PNA_ASSERT(inv_cut_started_ok, (u_ctl.alloc_q && u_ctl.cut_q && u_ctl.started_q) -> cut_ok_q)
  `PNA_ASSERT(inv_verdicts, 32'(RelSeqW'(u_sched.rel_cnt_q - u_sched.len_cnt_q)) == verdicts_owed)
  `PNA_ASSERT(
      inv_cut_verdict,
      (u_ctl.alloc_q && u_ctl.cut_q) -> ((u_ctl.len_known_q ? (u_ctl.len_ok_q == cut_ok_q) : (staged_flying && !staged_verdict && (32'(RelSeqW'(u_ctl.seq_q - u_sched.len_cnt_q)) == staged_before))) && (u_ctl.cmpl_seen_q -> u_ctl.len_known_q) && ((staged_flying && !u_ctl.cmpl_seen_q) -> (staged_ok == cut_ok_q))))

endmodule
