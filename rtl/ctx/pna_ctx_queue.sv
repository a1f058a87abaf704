// Queue flags and the open, close and replay sequences.
module pna_ctx_queue
  import pna_pkg::*;
  import pna_ctx_pkg::*;
#(
    parameter  int unsigned NumQueues = 256,
    parameter  int unsigned PoolLines = 4096,
    localparam int unsigned QAddrW    = (NumQueues > 1) ? $clog2(NumQueues) : 1,
    localparam int unsigned CntAddrW  = $clog2(PoolLines / 4)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

    // Descriptor port, used in cycles without a lookup read
    input  logic                   cfg_free_i,
    output logic                   cfg_req_o,
    output logic                   cfg_we_o,
    output logic      [QAddrW-1:0] cfg_addr_o,
    output pna_qcfg_t              cfg_wdata_o,
    input  pna_qcfg_t              cfg_rdata_i,

    // Clearing of producer contexts, slot counts and forwarding entries
    output logic                ctx_clr_valid_o,
    output logic [    CtxW-1:0] ctx_clr_addr_o,
    input  logic                ctx_clr_ready_i,
    output logic                cnt_clr_valid_o,
    output logic [CntAddrW-1:0] cnt_clr_addr_o,
    input  logic                cnt_clr_ready_i,
    output logic                inval_valid_o,
    output logic [    QidW-1:0] inval_qid_o,

    // Flags of the record at the decision
    input  logic        [QidW-1:0] flag_qid_i,
    output pna_qflags_t            flags_o,

    // Decision path events
    input logic            lkup_valid_i,
    input logic            fire_i,
    input logic            accum_i,
    input logic            latch_valid_i,
    input logic [QidW-1:0] latch_qid_i,

    input logic                     late_latch_valid_i,
    input logic          [QidW-1:0] late_latch_qid_i,
    input logic                     acc_done_valid_i,
    input pna_acc_done_t            acc_done_i,
    input logic                     agg_tx_busy_i,
    input logic          [QidW-1:0] agg_tx_qid_i,

    input  logic        qcmd_valid_i,
    output logic        qcmd_ready_o,
    input  pna_qcmd_t   qcmd_i,
    output logic        qcmd_done_valid_o,
    output pna_status_e qcmd_done_status_o,

    output logic                             queue_event_valid_o,
    output pna_queue_event_t                 queue_event_o,
    output logic             [NumQueues-1:0] q_active_o,
    output logic                             latch_ev_o
);

  `include "pna_assert.svh"

  typedef enum logic [3:0] {
    StInit,
    StIdle,
    StSettle,
    StDrain,
    StCfgRead,
    StCfgTake,
    StEvent,
    StCfgWrite,
    StClear,
    StActivate,
    StDone
  } state_e;

  localparam int unsigned SettleCycles = 3;

  state_e state_q, state_d;

  logic [NumQueues-1:0] open_q, open_d;
  logic [NumQueues-1:0] latched_q, latched_d;
  logic [NumQueues-1:0] draining_q, draining_d;
  logic latch_new;

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  // Lookups issued and decided; a reopened queue waits until every lookup issued before its last
  // state write has been decided.
  logic [LookupCntW-1:0] lkup_cnt_q, lkup_cnt_d;
  logic [LookupCntW-1:0] fire_cnt_q;

  assign lkup_cnt_d = lkup_cnt_q + LookupCntW'(lkup_valid_i);

  // Decided contributions not yet out of the accumulator. They leave in decision order, so the
  // drain counts the ones decided before the queue went inactive down to zero.
  logic [InFlightW-1:0] in_flight_q, in_flight_d;
  logic [InFlightW-1:0] remaining_q, remaining_d;

  assign in_flight_d = in_flight_q + InFlightW'(accum_i) - InFlightW'(acc_done_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lkup_cnt_q  <= '0;
      fire_cnt_q  <= '0;
      in_flight_q <= '0;
    end else begin
      lkup_cnt_q  <= lkup_cnt_d;
      fire_cnt_q  <= fire_cnt_q + LookupCntW'(fire_i);
      in_flight_q <= in_flight_d;
    end
  end

  // ---------------------------------------------------------------------------
  // COMMAND REGISTERS
  // ---------------------------------------------------------------------------
  pna_qcmd_kind_e              kind_q;
  logic           [  QidW-1:0] qid_q;
  logic           [EpochW-1:0] epoch_q;
  pna_qcfg_t                   cfg_q;
  pna_status_e status_q, status_d;
  logic [1:0] settle_q, settle_d;
  logic [LookupCntW-1:0] thresh_q, thresh_d;
  logic [QAddrW-1:0] init_idx_q, init_idx_d;

  logic accept;
  logic cmd_busy;
  logic cmd_closed;
  logic cmd_same_epoch;

  // A replay reads its queue's descriptor before it is accepted, because one to the current epoch
  // is refused without touching the queue. Old contributions still in flight would otherwise be
  // taken as the new epoch's.
  logic epoch_rd_q, epoch_rd_d;
  logic epoch_wait;

  assign epoch_wait     = qcmd_i.kind == QcmdReplay && !epoch_rd_q;
  assign epoch_rd_d     = state_q == StIdle && qcmd_valid_i && epoch_wait && cfg_free_i;
  assign qcmd_ready_o   = state_q == StIdle && !epoch_wait;
  assign accept         = qcmd_valid_i && qcmd_ready_o;
  assign cmd_busy       = open_q[QAddrW'(qcmd_i.qid)];
  assign cmd_closed     = !open_q[QAddrW'(qcmd_i.qid)];
  assign cmd_same_epoch = cfg_rdata_i.epoch == qcmd_i.epoch;

  // Loaded in every idle cycle, so that the command's valid reaches no enable. Only an accepted
  // command leaves the idle state, and the sequence reads these registers only outside it.
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      kind_q  <= qcmd_i.kind;
      qid_q   <= qcmd_i.qid;
      epoch_q <= qcmd_i.epoch;
      cfg_q   <= qcmd_i.cfg;
    end else if (state_q == StCfgTake) begin
      cfg_q <= cfg_rdata_i;
      if (kind_q == QcmdReplay) begin
        cfg_q.epoch <= epoch_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CLEARING WALKS
  // ---------------------------------------------------------------------------
  // Producer contexts ctx_base to ctx_base + fanin - 1, and the slot count of every slot, found by
  // stepping the slot line instead of multiplying.
  logic [FaninW-1:0] ctx_left_q, ctx_left_d;
  logic [CtxW-1:0] ctx_addr_q, ctx_addr_d;
  logic [SlotsW-1:0] cnt_left_q, cnt_left_d;
  logic [LineW-1:0] cnt_line_q, cnt_line_d;
  logic inval_q, inval_d;
  logic walk_done;

  assign ctx_clr_valid_o = state_q == StClear && ctx_left_q != '0;
  assign ctx_clr_addr_o = ctx_addr_q;
  assign cnt_clr_valid_o = state_q == StClear && cnt_left_q != '0;
  assign cnt_clr_addr_o = CntAddrW'(cnt_line_q >> 2);
  assign inval_valid_o = inval_q;
  assign inval_qid_o = qid_q;

  assign walk_done = (ctx_left_q == '0 || (ctx_left_q == FaninW'(1) && ctx_clr_ready_i))
                  && (cnt_left_q == '0 || (cnt_left_q == SlotsW'(1) && cnt_clr_ready_i));

  always_comb begin
    ctx_left_d = ctx_left_q;
    ctx_addr_d = ctx_addr_q;
    cnt_left_d = cnt_left_q;
    cnt_line_d = cnt_line_q;
    if (state_q == StCfgWrite) begin
      ctx_left_d = cfg_q.fanin;
      ctx_addr_d = cfg_q.ctx_base;
      cnt_left_d = cfg_q.slots;
      cnt_line_d = cfg_q.line_base;
    end else if (state_q == StClear) begin
      if (ctx_clr_valid_o && ctx_clr_ready_i) begin
        ctx_left_d = ctx_left_q - 1'b1;
        ctx_addr_d = ctx_addr_q + 1'b1;
      end
      if (cnt_clr_valid_o && cnt_clr_ready_i) begin
        cnt_left_d = cnt_left_q - 1'b1;
        cnt_line_d = cnt_line_q + LineW'(HdrLines) + LineW'(cfg_q.lines);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTOR ACCESS
  // ---------------------------------------------------------------------------
  // A closed queue keeps an all-zero descriptor, so a late read of it finds no configuration.
  always_comb begin
    cfg_req_o   = 1'b0;
    cfg_we_o    = 1'b0;
    cfg_addr_o  = QAddrW'(qid_q);
    cfg_wdata_o = (kind_q == QcmdClose) ? '0 : cfg_q;
    unique case (state_q)
      StInit: begin
        cfg_req_o   = cfg_free_i;
        cfg_we_o    = 1'b1;
        cfg_addr_o  = init_idx_q;
        cfg_wdata_o = '0;
      end
      StIdle: begin
        cfg_req_o  = epoch_rd_d;
        cfg_addr_o = QAddrW'(qcmd_i.qid);
      end
      StCfgRead: begin
        cfg_req_o = cfg_free_i;
      end
      StCfgWrite: begin
        cfg_req_o = cfg_free_i;
        cfg_we_o  = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d     = state_q;
    status_d    = status_q;
    settle_d    = settle_q;
    thresh_d    = thresh_q;
    init_idx_d  = init_idx_q;
    remaining_d = remaining_q;
    inval_d     = 1'b0;
    unique case (state_q)
      StInit: begin
        if (cfg_free_i) begin
          init_idx_d = init_idx_q + 1'b1;
          if (32'(init_idx_q) == NumQueues - 1) begin
            state_d = StIdle;
          end
        end
      end
      StIdle: begin
        if (accept) begin
          status_d = StatusOk;
          settle_d = '0;
          if (qcmd_i.kind == QcmdOpen) begin
            if (cmd_busy) begin
              status_d = StatusQueueBusy;
              state_d  = StDone;
            end else begin
              state_d = StEvent;
            end
          end else if (cmd_closed) begin
            status_d = StatusQueueClosed;
            state_d  = StDone;
          end else if (qcmd_i.kind == QcmdReplay && cmd_same_epoch) begin
            status_d = StatusBadParam;
            state_d  = StDone;
          end else begin
            state_d = StSettle;
          end
        end
      end
      // Decisions that sampled the flags before the queue went inactive reach the in-flight count
      // within two cycles; the count is taken after them.
      StSettle: begin
        settle_d = settle_q + 1'b1;
        if (32'(settle_q) == SettleCycles - 1) begin
          remaining_d = in_flight_d;
          state_d     = StDrain;
        end
      end
      // Completions after the last counted one belong to other queues, so the count stops at zero
      StDrain: begin
        if (remaining_q != '0) begin
          remaining_d = remaining_q - InFlightW'(acc_done_valid_i);
        end
        if (remaining_q == '0 && !(agg_tx_busy_i && agg_tx_qid_i == qid_q)) begin
          state_d = StCfgRead;
        end
      end
      StCfgRead: begin
        if (cfg_free_i) begin
          state_d = StCfgTake;
        end
      end
      StCfgTake: begin
        state_d = StEvent;
      end
      StEvent: begin
        state_d = StCfgWrite;
      end
      StCfgWrite: begin
        if (cfg_free_i) begin
          inval_d = 1'b1;
          state_d = StClear;
        end
      end
      StClear: begin
        if (walk_done) begin
          thresh_d = lkup_cnt_d;
          state_d  = (kind_q == QcmdClose) ? StDone : StActivate;
        end
      end
      StActivate: begin
        if (fire_cnt_q == thresh_q) begin
          state_d = StDone;
        end
      end
      StDone: begin
        state_d = StIdle;
      end
      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StInit;
      status_q    <= StatusOk;
      settle_q    <= '0;
      thresh_q    <= '0;
      init_idx_q  <= '0;
      remaining_q <= '0;
      inval_q     <= 1'b0;
      ctx_left_q  <= '0;
      cnt_left_q  <= '0;
      epoch_rd_q  <= 1'b0;
    end else begin
      state_q     <= state_d;
      status_q    <= status_d;
      settle_q    <= settle_d;
      thresh_q    <= thresh_d;
      init_idx_q  <= init_idx_d;
      remaining_q <= remaining_d;
      inval_q     <= inval_d;
      ctx_left_q  <= ctx_left_d;
      cnt_left_q  <= cnt_left_d;
      epoch_rd_q  <= epoch_rd_d;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_addr_q <= ctx_addr_d;
    cnt_line_q <= cnt_line_d;
  end

  assign init_busy_o = state_q == StInit;

  // ---------------------------------------------------------------------------
  // QUEUE FLAGS
  // ---------------------------------------------------------------------------

  always_comb begin
    open_d     = open_q;
    latched_d  = latched_q;
    draining_d = draining_q;
    latch_new  = 1'b0;

    // Latching errors, at the decision, at the late length verdict and at the end of a contribution
    if (latch_valid_i && 32'(latch_qid_i) < NumQueues && open_q[QAddrW'(latch_qid_i)]) begin
      latched_d[QAddrW'(latch_qid_i)] = 1'b1;
      latch_new = latch_new || !latched_q[QAddrW'(latch_qid_i)];
    end
    if (late_latch_valid_i && 32'(late_latch_qid_i) < NumQueues
        && open_q[QAddrW'(late_latch_qid_i)]) begin
      latched_d[QAddrW'(late_latch_qid_i)] = 1'b1;
      latch_new = latch_new || !latched_q[QAddrW'(late_latch_qid_i)];
    end
    if (acc_done_valid_i && acc_done_i.len_err && 32'(acc_done_i.qid) < NumQueues
        && open_q[QAddrW'(acc_done_i.qid)]) begin
      latched_d[QAddrW'(acc_done_i.qid)] = 1'b1;
      latch_new = latch_new || !latched_q[QAddrW'(acc_done_i.qid)];
    end

    // Command steps
    if (state_q == StIdle && accept && qcmd_i.kind != QcmdOpen && !cmd_closed
        && !(qcmd_i.kind == QcmdReplay && cmd_same_epoch)) begin
      draining_d[QAddrW'(qcmd_i.qid)] = 1'b1;
    end
    if (state_q == StEvent && kind_q == QcmdOpen) begin
      latched_d[QAddrW'(qid_q)]  = 1'b0;
      draining_d[QAddrW'(qid_q)] = 1'b0;
    end
    if (state_q == StClear && walk_done) begin
      open_d[QAddrW'(qid_q)]     = 1'b0;
      latched_d[QAddrW'(qid_q)]  = 1'b0;
      draining_d[QAddrW'(qid_q)] = 1'b0;
    end
    if (state_q == StActivate && fire_cnt_q == thresh_q) begin
      open_d[QAddrW'(qid_q)] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= '0;
      latched_q  <= '0;
      draining_q <= '0;
      latch_ev_o <= 1'b0;
    end else begin
      open_q     <= open_d;
      latched_q  <= latched_d;
      draining_q <= draining_d;
      latch_ev_o <= latch_new;
    end
  end

  always_comb begin
    flags_o = '0;
    if (32'(flag_qid_i) < NumQueues) begin
      flags_o.open     = open_q[QAddrW'(flag_qid_i)];
      flags_o.latched  = latched_q[QAddrW'(flag_qid_i)];
      flags_o.draining = draining_q[QAddrW'(flag_qid_i)];
    end
  end

  assign q_active_o = open_q & ~latched_q & ~draining_q;

  // ---------------------------------------------------------------------------
  // EVENTS AND RESULTS
  // ---------------------------------------------------------------------------
  pna_queue_event_kind_e ev_kind;

  always_comb begin
    unique case (kind_q)
      QcmdOpen:   ev_kind = QueueEventOpen;
      QcmdReplay: ev_kind = QueueEventReplay;
      default:    ev_kind = QueueEventClose;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_event_valid_o <= 1'b0;
      qcmd_done_valid_o   <= 1'b0;
    end else begin
      queue_event_valid_o <= state_q == StEvent;
      qcmd_done_valid_o   <= state_q == StDone;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StEvent) begin
      queue_event_o.kind <= ev_kind;
      queue_event_o.qid  <= qid_q;
      queue_event_o.cfg  <= cfg_q;
    end
    if (state_q == StDone) begin
      qcmd_done_status_o <= status_q;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(qcmd_qid_in_range, qcmd_valid_i |-> 32'(qcmd_i.qid) < NumQueues)
  `PNA_ASSERT(qcmd_stable, qcmd_valid_i && !qcmd_ready_o |=> qcmd_valid_i && $stable(qcmd_i))
  `PNA_ASSERT(done_no_underflow, acc_done_valid_i |-> in_flight_q != '0)
  `PNA_ASSERT(lookups_in_flight, 32'(LookupCntW'(lkup_cnt_q - fire_cnt_q)) <= MaxLookups)
  `PNA_ASSERT(replay_after_read, accept && qcmd_i.kind == QcmdReplay |-> epoch_rd_q)
  `PNA_ASSERT(one_draining_queue, $countones(draining_q) <= 1)
  `PNA_ASSERT(no_lookup_during_init, init_busy_o |-> !lkup_valid_i)
  `PNA_ASSERT(latch_only_open, latch_valid_i |-> open_q[QAddrW'(latch_qid_i)])
  `PNA_ASSERT_KNOWN(qcmd_valid_known, qcmd_valid_i)
  `PNA_ASSERT_KNOWN(acc_done_valid_known, acc_done_valid_i)

  `PNA_COVER(drain_waits_for_contribution, state_q == StDrain && remaining_q != '0)
  `PNA_COVER(drain_waits_for_aggregate,
             state_q == StDrain && agg_tx_busy_i && agg_tx_qid_i == qid_q)
  `PNA_COVER(replay_same_epoch,
             accept && qcmd_i.kind == QcmdReplay && !cmd_closed && cmd_same_epoch)
  `PNA_COVER(activation_waits, state_q == StActivate && fire_cnt_q != thresh_q)

endmodule
