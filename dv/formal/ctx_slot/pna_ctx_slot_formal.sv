// Formal harness of pna_ctx_lookup and pna_ctx_decide against a per-producer, per-slot model.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_ctx_slot_formal
  import pna_pkg::*;
  import pna_ctx_pkg::*;
#(
    parameter int unsigned NumQueues = 2,
    parameter int unsigned Slots = 4,
    parameter int unsigned Producers = 2,  // the fan-in of every queue
    parameter int unsigned MaxInFlight = 4,  // lookups between issue and decision
    localparam int unsigned Lines = 1,  // data lines per slot
    localparam int unsigned Stride = HdrLines + Lines,
    localparam int unsigned PoolLines = 64,
    localparam int unsigned CtxEntries = NumQueues * Producers,
    localparam int unsigned QAddrW = (NumQueues > 1) ? $clog2(NumQueues) : 1,
    localparam int unsigned PAddrW = (Producers > 1) ? $clog2(Producers) : 1,
    localparam int unsigned CountW = (Producers > 2) ? $clog2(Producers) : 1,
    localparam int unsigned CtxAddrW = $clog2(CtxEntries),
    localparam int unsigned PtrW = $clog2(Slots),
    localparam int unsigned CntAddrW = $clog2(PoolLines / 4),
    localparam int unsigned SlotCntW = $clog2(Slots + 1),
    localparam int unsigned FifoPtrW = $clog2(MaxLookups)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups: queue, producer, sequence and whether the SRH Tag matches the epoch
    input logic              lkup_valid_i,
    input logic [QAddrW-1:0] lkup_qid_i,
    input logic [PAddrW-1:0] lkup_pid_i,
    input logic [  SeqW-1:0] lkup_seq_i,
    input logic              lkup_tag_ok_i,

    // Header checks and SID and ACL results, each in lookup order
    input logic          hdr_valid_i,
    input pna_hdr_info_t hdr_i,
    input logic          lpm_valid_i,
    input pna_lpm_res_t  lpm_i,
    input pna_acl_res_t  acl_i,
    input pna_grp_t      grp_i,

    // Queue commands: open, replay or close one queue at a time
    input logic                        cmd_valid_i,
    input pna_qcmd_kind_e              cmd_kind_i,
    input logic           [QAddrW-1:0] cmd_qid_i,

    // Completed slots of a queue are sent and freed, and their credits granted
    input logic                free_valid_i,
    input logic [  QAddrW-1:0] free_qid_i,
    input logic [SlotCntW-1:0] free_cnt_i
);

  // ---------------------------------------------------------------------------
  // QUEUE SHAPE
  // ---------------------------------------------------------------------------
  // Queue q owns producer contexts Producers * q onwards and pool lines Slots * Stride * q onwards.
  // A slot is 3 header lines and one data line, so each slot has a count entry of its own.
  function automatic logic [LineW-1:0] line_base(logic [QAddrW-1:0] q);
    return LineW'(32'(q) * Slots * Stride);
  endfunction

  function automatic pna_qcfg_t desc(logic [QAddrW-1:0] q);
    pna_qcfg_t cfg;
    cfg            = '0;
    cfg.fanin      = FaninW'(Producers);
    cfg.slots      = SlotsW'(Slots);
    cfg.lines      = LinesW'(Lines);
    cfg.epoch      = EpochW'(1);
    cfg.dest       = DestUp;
    cfg.line_base  = line_base(q);
    cfg.ctx_base   = CtxW'(32'(q) * Producers);
    cfg.guard_base = GuardW'(32'(q) * Slots * Lines);
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // LOOKUP TIMING
  // ---------------------------------------------------------------------------
  // Lookups come at most every other cycle and at most MaxInFlight wait for their decision. Header
  // checks and SID results follow their lookup in order, at the earliest in its own cycle. No
  // lookup of a queue is issued while a command runs on it.
  logic              init_q;
  logic              lkup_prev_q;
  logic [       3:0] lkup_cnt_q;
  logic [       3:0] hdr_cnt_q;
  logic [       3:0] lpm_cnt_q;
  logic [       3:0] fire_cnt_q;
  logic              lkup;
  logic              hdr;
  logic              lpm;
  logic              fire;
  logic              cmd_busy;
  logic [QAddrW-1:0] seq_qid_q;

  assign lkup = lkup_valid_i && !init_q && !lkup_prev_q &&
      (32'(4'(lkup_cnt_q - fire_cnt_q)) < MaxInFlight) && (32'(lkup_qid_i) < NumQueues) &&
      (32'(lkup_pid_i) < Producers) &&
      !(cmd_busy && (lkup_qid_i == seq_qid_q));
  assign hdr = hdr_valid_i && ((hdr_cnt_q != lkup_cnt_q) || lkup);
  assign lpm = lpm_valid_i && ((lpm_cnt_q != lkup_cnt_q) || lkup);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      lkup_prev_q <= 1'b0;
      lkup_cnt_q  <= '0;
      hdr_cnt_q   <= '0;
      lpm_cnt_q   <= '0;
      fire_cnt_q  <= '0;
    end else begin
      init_q      <= 1'b0;
      lkup_prev_q <= lkup;
      lkup_cnt_q  <= lkup_cnt_q + 4'(lkup);
      hdr_cnt_q   <= hdr_cnt_q + 4'(hdr);
      lpm_cnt_q   <= lpm_cnt_q + 4'(lpm);
      fire_cnt_q  <= fire_cnt_q + 4'(fire);
    end
  end

  pna_lkup_req_t lkup_req;

  always_comb begin
    lkup_req                        = '0;
    lkup_req.da[63-:QidW]           = QidW'(lkup_qid_i);
    lkup_req.da[63-QidW-:PidW]      = PidW'(lkup_pid_i);
    lkup_req.da[63-QidW-PidW-:SeqW] = lkup_seq_i;
    lkup_req.tag                    = lkup_tag_ok_i ? EpochW'(1) : EpochW'(2);
  end

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  logic                       lk_cfg_re;
  logic          [QAddrW-1:0] lk_cfg_raddr;
  pna_qcfg_t                  cfg_rdata;
  logic                       lk_ctx_re;
  logic          [  CtxW-1:0] lk_ctx_raddr;
  pna_ctx_word_t              ctx_rdata;
  logic                       rec_valid;
  pna_ctx_rec_t               rec;

  pna_ctx_lookup #(
      .NumQueues(NumQueues)
  ) u_lookup (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lkup_valid_i(lkup),
      .lkup_i      (lkup_req),
      .cfg_re_o    (lk_cfg_re),
      .cfg_raddr_o (lk_cfg_raddr),
      .cfg_rdata_i (cfg_rdata),
      .ctx_re_o    (lk_ctx_re),
      .ctx_raddr_o (lk_ctx_raddr),
      .ctx_rdata_i (ctx_rdata),
      .rec_valid_o (rec_valid),
      .rec_o       (rec)
  );

  logic          [    QidW-1:0] g_rd_qid;
  logic          [ CreditW-1:0] g_rd;
  logic                         grp_rd_valid;
  logic          [    GidW-1:0] grp_rd_gid;
  logic                         grp_rd_ver;
  logic          [    QidW-1:0] flag_qid;
  pna_qflags_t                  flags;
  logic                         inval_valid;
  logic                         dc_ctx_we;
  logic          [    CtxW-1:0] dc_ctx_waddr;
  pna_ctx_word_t                dc_ctx_wdata;
  logic                         cnt_clr_valid;
  logic          [CntAddrW-1:0] cnt_clr_addr;
  logic                         cnt_clr_ready;
  logic                         latch_valid;
  logic          [    QidW-1:0] latch_qid;
  logic                         accum;
  logic                         dec_valid;
  pna_decision_t                dec;
  logic                         stat_valid;
  pna_stat_ev_t                 stat;

  pna_ctx_decide #(
      .PoolLines(PoolLines),
      .MaxFanin (Producers)
  ) u_decide (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_valid_i    (rec_valid),
      .rec_i          (rec),
      .hdr_valid_i    (hdr),
      .hdr_i          (hdr_i),
      .lpm_valid_i    (lpm),
      .lpm_i          (lpm_i),
      .acl_valid_i    (lpm),
      .acl_i          (acl_i),
      .g_rd_qid_o     (g_rd_qid),
      .g_rd_i         (g_rd),
      .grp_rd_valid_o (grp_rd_valid),
      .grp_rd_gid_o   (grp_rd_gid),
      .grp_rd_ver_o   (grp_rd_ver),
      .grp_rd_i       (grp_i),
      .flag_qid_o     (flag_qid),
      .flags_i        (flags),
      .inval_valid_i  (inval_valid),
      .inval_qid_i    (QidW'(seq_qid_q)),
      .ctx_we_o       (dc_ctx_we),
      .ctx_waddr_o    (dc_ctx_waddr),
      .ctx_wdata_o    (dc_ctx_wdata),
      .ctx_wfree_i    (!lk_ctx_re),
      .cnt_clr_valid_i(cnt_clr_valid),
      .cnt_clr_addr_i (cnt_clr_addr),
      .cnt_clr_ready_o(cnt_clr_ready),
      .fire_o         (fire),
      .latch_valid_o  (latch_valid),
      .latch_qid_o    (latch_qid),
      .accum_o        (accum),
      .dec_valid_o    (dec_valid),
      .dec_o          (dec),
      .stat_valid_o   (stat_valid),
      .stat_o         (stat)
  );

  // ---------------------------------------------------------------------------
  // DESCRIPTOR AND CONTEXT MEMORIES
  // ---------------------------------------------------------------------------
  // As in pna_ctx: the lookup's read goes first, then the decision's write-back, then clearing.
  logic                           ctx_clr_valid;
  logic          [  CtxAddrW-1:0] ctx_clr_addr;
  pna_ctx_word_t [CtxEntries-1:0] ctx_mem_q;

  always_ff @(posedge clk_i) begin
    if (lk_cfg_re) begin
      cfg_rdata <= desc(lk_cfg_raddr);
    end
    if (lk_ctx_re) begin
      ctx_rdata <= ctx_mem_q[CtxAddrW'(lk_ctx_raddr)];
    end else if (dc_ctx_we) begin
      ctx_mem_q[CtxAddrW'(dc_ctx_waddr)] <= dc_ctx_wdata;
    end else if (ctx_clr_valid) begin
      ctx_mem_q[ctx_clr_addr] <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUE FLAGS AND COMMANDS
  // ---------------------------------------------------------------------------
  // As pna_ctx_queue runs them, but with the queue's lookups held back: replay and close mark the
  // queue draining. The command waits until no lookup, decision or write-back of the queue is left
  // in the pipeline, then invalidates the queue's forwarding entries, clears its slot counts and
  // producer contexts, and opens the queue again (open and replay) or leaves it closed (close).
  typedef enum logic [1:0] {
    SeqIdle,
    SeqSettle,
    SeqClear
  } seq_e;

  seq_e                           seq_q;
  pna_qcmd_kind_e                 seq_kind_q;
  logic           [          1:0] settle_q;
  logic                           inval_q;
  logic           [ SlotCntW-1:0] cnt_left_q;
  logic           [     PAddrW:0] ctx_left_q;
  logic           [NumQueues-1:0] known_q;  // cleared since reset
  logic           [NumQueues-1:0] open_q;
  logic           [NumQueues-1:0] latched_q;
  logic           [NumQueues-1:0] draining_q;
  logic                           cmd;
  logic                           queue_quiet;
  logic                           walk_done;

  assign cmd_busy = (seq_q != SeqIdle);
  assign cmd = cmd_valid_i && !init_q && !cmd_busy && (32'(cmd_qid_i) < NumQueues) &&
      ((cmd_kind_i == QcmdOpen) ? !open_q[cmd_qid_i] :
                                  (open_q[cmd_qid_i] && (cmd_kind_i inside {QcmdReplay, QcmdClose})));

  assign inval_valid = inval_q;
  assign cnt_clr_valid = (seq_q == SeqClear) && (cnt_left_q != '0);
  assign cnt_clr_addr = CntAddrW'(32'(seq_qid_q) * Slots + Slots - 32'(cnt_left_q));
  assign ctx_clr_valid = (seq_q == SeqClear) && (ctx_left_q != '0) && !lk_ctx_re && !dc_ctx_we;
  assign ctx_clr_addr = CtxAddrW'(32'(seq_qid_q) * Producers + Producers - 32'(ctx_left_q));
  assign walk_done = (seq_q == SeqClear) && !inval_q &&
      ((cnt_left_q == '0) || ((32'(cnt_left_q) == 1) && cnt_clr_ready)) &&
      ((ctx_left_q == '0) || ((32'(ctx_left_q) == 1) && ctx_clr_valid));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q      <= SeqIdle;
      seq_kind_q <= QcmdOpen;
      seq_qid_q  <= '0;
      settle_q   <= '0;
      inval_q    <= 1'b0;
      cnt_left_q <= '0;
      ctx_left_q <= '0;
      known_q    <= '0;
      open_q     <= '0;
      latched_q  <= '0;
      draining_q <= '0;
    end else begin
      inval_q <= 1'b0;
      if (latch_valid && (32'(latch_qid) < NumQueues) && open_q[QAddrW'(latch_qid)]) begin
        latched_q[QAddrW'(latch_qid)] <= 1'b1;
      end
      unique case (seq_q)
        SeqIdle: begin
          if (cmd) begin
            seq_kind_q <= cmd_kind_i;
            seq_qid_q  <= cmd_qid_i;
            settle_q   <= '0;
            cnt_left_q <= SlotCntW'(Slots);
            ctx_left_q <= (PAddrW + 1)'(Producers);
            seq_q      <= SeqSettle;
            if (cmd_kind_i != QcmdOpen) begin
              draining_q[cmd_qid_i] <= 1'b1;
            end
          end
        end
        SeqSettle: begin
          if (settle_q != 2'd3) begin
            settle_q <= settle_q + 2'd1;
          end
          if ((settle_q == 2'd3) && queue_quiet) begin
            inval_q <= 1'b1;
            seq_q   <= SeqClear;
          end
        end
        SeqClear: begin
          if (cnt_clr_valid && cnt_clr_ready) begin
            cnt_left_q <= cnt_left_q - 1'b1;
          end
          if (ctx_clr_valid) begin
            ctx_left_q <= ctx_left_q - 1'b1;
          end
          if (walk_done) begin
            known_q[seq_qid_q]    <= 1'b1;
            open_q[seq_qid_q]     <= (seq_kind_q != QcmdClose);
            latched_q[seq_qid_q]  <= 1'b0;
            draining_q[seq_qid_q] <= 1'b0;
            seq_q                 <= SeqIdle;
          end
        end
        default: seq_q <= SeqIdle;
      endcase
    end
  end

  always_comb begin
    flags = '0;
    if (32'(flag_qid) < NumQueues) begin
      flags.open     = open_q[QAddrW'(flag_qid)];
      flags.latched  = latched_q[QAddrW'(flag_qid)];
      flags.draining = draining_q[QAddrW'(flag_qid)];
    end
  end

  function automatic logic clearing(logic [QAddrW-1:0] q);
    return (seq_q == SeqClear) && (seq_qid_q == q);
  endfunction

  function automatic logic live(logic [QAddrW-1:0] q);
    return known_q[q] && !clearing(q);
  endfunction

  // ---------------------------------------------------------------------------
  // SLOT MODEL
  // ---------------------------------------------------------------------------
  // Per queue: slots completed (K), the next slot to complete, and completed slots not yet freed.
  // Per producer: its lead, the contributions it has made to slots that have not completed yet.
  // The producer's expected sequence (its credits used) is K plus its lead, its slot pointer is
  // the next slot plus its lead, and it has contributed to the present round of a slot exactly
  // when the slot is fewer than lead slots past the next one to complete.
  logic [NumQueues-1:0][  CreditW-1:0]               m_done_q;
  logic [NumQueues-1:0][     PtrW-1:0]               m_next_q;
  logic [NumQueues-1:0][ SlotCntW-1:0]               m_unfreed_q;
  logic [NumQueues-1:0][Producers-1:0][SlotCntW-1:0] m_lead_q;

  function automatic logic [QAddrW-1:0] q_of(logic [CtxAddrW-1:0] a);
    return QAddrW'(32'(a) / Producers);
  endfunction

  function automatic logic [PAddrW-1:0] p_of(logic [CtxAddrW-1:0] a);
    return PAddrW'(32'(a) % Producers);
  endfunction

  function automatic logic [SeqW-1:0] m_seq(logic [CtxAddrW-1:0] a);
    return m_done_q[q_of(a)] + SeqW'(m_lead_q[q_of(a)][p_of(a)]);
  endfunction

  function automatic logic [PtrW-1:0] wrap(int unsigned value);
    return PtrW'((value >= Slots) ? value - Slots : value);
  endfunction

  function automatic logic [PtrW-1:0] m_slot(logic [CtxAddrW-1:0] a);
    return wrap(32'(m_next_q[q_of(a)]) + 32'(m_lead_q[q_of(a)][p_of(a)]));
  endfunction

  // Producers that have contributed to the present round of slot s
  function automatic logic [Producers-1:0] m_mask(logic [QAddrW-1:0] q, int unsigned s);
    logic [Producers-1:0] mask;
    int unsigned distance;
    distance = (s >= 32'(m_next_q[q])) ? s - 32'(m_next_q[q]) : s + Slots - 32'(m_next_q[q]);
    for (int unsigned p = 0; p < Producers; p++) begin
      mask[p] = distance < 32'(m_lead_q[q][p]);
    end
    return mask;
  endfunction

  // Accepted contribution at the slot-count stage
  logic                 acc;
  logic [   QAddrW-1:0] acc_q;
  logic [   PAddrW-1:0] acc_p;
  logic [ CtxAddrW-1:0] acc_a;
  logic [     PtrW-1:0] acc_slot;
  logic [Producers-1:0] acc_mask;
  logic [Producers-1:0] acc_after;
  logic                 acc_complete;

  assign acc = u_decide.d_accept_q;
  assign acc_q = QAddrW'(u_decide.d_qid_q);
  assign acc_a = CtxAddrW'(u_decide.d_ctx_addr_q);
  assign acc_p = p_of(acc_a);
  assign acc_slot = m_slot(acc_a);
  assign acc_mask = m_mask(acc_q, 32'(acc_slot));
  assign acc_after = acc_mask | (Producers'(1) << acc_p);
  assign acc_complete = (acc_after == '1);

  logic free;

  assign free = free_valid_i && (32'(free_qid_i) < NumQueues) && live(
      free_qid_i
  ) && (free_cnt_i != '0) && (free_cnt_i <= m_unfreed_q[free_qid_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_done_q    <= '0;
      m_next_q    <= '0;
      m_unfreed_q <= '0;
      m_lead_q    <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        logic inc;
        inc = acc && acc_complete && (32'(acc_q) == q);
        m_unfreed_q[q] <= m_unfreed_q[q] + SlotCntW'(inc) -
            ((free && (32'(free_qid_i) == q)) ? free_cnt_i : '0);
        if (inc) begin
          m_done_q[q] <= m_done_q[q] + 1'b1;
          m_next_q[q] <= wrap(32'(m_next_q[q]) + 1);
          for (int unsigned p = 0; p < Producers; p++) begin
            if (32'(acc_p) != p) begin
              m_lead_q[q][p] <= m_lead_q[q][p] - 1'b1;
            end
          end
        end else if (acc && (32'(acc_q) == q)) begin
          m_lead_q[q][acc_p] <= m_lead_q[q][acc_p] + 1'b1;
        end
        if (walk_done && (32'(seq_qid_q) == q)) begin
          m_done_q[q]    <= '0;
          m_next_q[q]    <= '0;
          m_unfreed_q[q] <= '0;
          m_lead_q[q]    <= '0;
        end
      end
    end
  end

  // Granted count as pna_credit answers it: every freed slot already granted back. Batching and
  // the read latency only hold grants back, which a later free models.
  logic [QAddrW-1:0] g_rd_qid_q;
  logic              g_rd_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_rd_qid_q <= '0;
      g_rd_ok_q  <= 1'b0;
    end else begin
      g_rd_qid_q <= QAddrW'(g_rd_qid);
      g_rd_ok_q  <= 32'(g_rd_qid) < NumQueues;
    end
  end

  assign g_rd = g_rd_ok_q ?
      (CreditW'(Slots) + m_done_q[g_rd_qid_q] - CreditW'(m_unfreed_q[g_rd_qid_q])) : '0;

  // ---------------------------------------------------------------------------
  // PIPELINE CONTENTS
  // ---------------------------------------------------------------------------
  // Records between the context read and the decision, oldest first: the FIFO, the lookup's stage
  // 4, and the read returning in stage 3.
  localparam int unsigned Records = MaxLookups + 2;

  logic         [Records-1:0] r_valid;
  pna_ctx_rec_t               r_rec   [Records];
  int unsigned                r_ahead [Records];

  always_comb begin
    for (int unsigned j = 0; j < MaxLookups; j++) begin
      int unsigned idx;
      idx = 32'(u_decide.u_rec_fifo.rd_ptr_q) + j;
      if (idx >= MaxLookups) idx = idx - MaxLookups;
      r_valid[j] = j < 32'(u_decide.u_rec_fifo.count_q);
      r_rec[j]   = u_decide.u_rec_fifo.mem_q[idx];
      r_ahead[j] = j;
    end
    r_valid[MaxLookups]          = u_lookup.s4_valid_q;
    r_rec[MaxLookups]            = rec;
    r_ahead[MaxLookups]          = 32'(u_decide.u_rec_fifo.count_q);
    r_valid[MaxLookups+1]        = u_lookup.s3_valid_q;
    r_rec[MaxLookups+1]          = u_lookup.s2_rec_q;
    r_rec[MaxLookups+1].ptr.seq  = ctx_rdata.seq;
    r_rec[MaxLookups+1].ptr.slot = ctx_rdata.slot;
    r_ahead[MaxLookups+1]        = 32'(u_decide.u_rec_fifo.count_q) + 32'(u_lookup.s4_valid_q);
  end

  // A queue is quiet when none of its lookups, decisions or write-backs is in flight
  always_comb begin
    queue_quiet = 1'b1;
    for (int unsigned j = 0; j < Records; j++) begin
      if (r_valid[j] && (QAddrW'(r_rec[j].qid) == seq_qid_q)) queue_quiet = 1'b0;
    end
    if (u_lookup.s1_valid_q && (QAddrW'(u_lookup.s1_qid_q) == seq_qid_q)) queue_quiet = 1'b0;
    if (u_lookup.s2_valid_q && (QAddrW'(u_lookup.s2_rec_q.qid) == seq_qid_q)) queue_quiet = 1'b0;
    if (u_decide.d_valid_q && (QAddrW'(u_decide.d_qid_q) == seq_qid_q)) queue_quiet = 1'b0;
    if (u_decide.pend_valid_q && (QAddrW'(32'(u_decide.pend_addr_q) / Producers) == seq_qid_q)) begin
      queue_quiet = 1'b0;
    end
  end

  // Forwarding entries and slot counts as packed copies, which the properties can index
  logic         [  HistDepth-1:0]             h_valid;
  logic         [  HistDepth-1:0][  QidW-1:0] h_qid;
  logic         [  HistDepth-1:0][  CtxW-1:0] h_addr;
  pna_ctx_ptr_t [  HistDepth-1:0]             h_ptr;
  logic         [PoolLines/4-1:0][CountW-1:0] c_mem;

  always_comb begin
    for (int i = 0; i < HistDepth; i++) begin
      h_valid[i] = u_decide.hist_valid_q[i];
      h_qid[i]   = u_decide.hist_qid_q[i];
      h_addr[i]  = u_decide.hist_addr_q[i];
      h_ptr[i]   = u_decide.hist_ptr_q[i];
    end
    for (int e = 0; e < PoolLines / 4; e++) begin
      c_mem[e] = u_decide.u_cnt_ram.mem_q[e];
    end
  end

  // Forwarding entries: does a valid entry for context a sit at index limit or younger
  function automatic logic hist_within(logic [CtxAddrW-1:0] a, int limit);
    logic found;
    found = 1'b0;
    for (int i = 0; i < HistDepth; i++) begin
      if ((i <= limit) && h_valid[i] && (h_addr[i] == CtxW'(a))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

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
  // An accepted contribution uses the producer's own pointer and expected sequence, as forwarded
  // from every write-back before it, and the pointer names the slot's first line.
  `PNA_ASSERT(ctx_seq_exact, acc -> (u_decide.d_ptr_q.seq == m_seq(acc_a)))
  `PNA_ASSERT(ctx_slot_exact, acc -> (32'(u_decide.d_ptr_q.slot) == 32'(acc_slot)))
  `PNA_ASSERT(ctx_line_exact, acc -> (u_decide.d_ptr_q.line == (line_base(acc_q
              ) + LineW'(32'(acc_slot) * Stride))))

  // The producer has not contributed to the slot's present round, so it is counted exactly once,
  // and the slot's arrival count gives first and complete exactly.
  `PNA_ASSERT(ctx_once_per_round, acc -> !acc_mask[acc_p])
  `PNA_ASSERT(ctx_first_exact, acc -> (u_decide.first == (acc_mask == '0)))
  `PNA_ASSERT(ctx_complete_exact, acc -> (u_decide.complete == acc_complete))

  // Slots complete in slot order, once per round
  `PNA_ASSERT(ctx_complete_in_order, (acc && acc_complete) -> (acc_slot == m_next_q[acc_q]))

  // The decision carries the same slot and flags
  logic            exp_valid_q;
  logic [PtrW-1:0] exp_slot_q;
  logic            exp_first_q;
  logic            exp_complete_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_valid_q <= 1'b0;
    end else begin
      exp_valid_q <= acc;
    end
  end

  always_ff @(posedge clk_i) begin
    exp_slot_q     <= acc_slot;
    exp_first_q    <= (acc_mask == '0);
    exp_complete_q <= acc_complete;
  end

  `PNA_ASSERT(ctx_decision_accum, (dec_valid && (dec.steer == SteerAccum)) == exp_valid_q)
  `PNA_ASSERT(
      ctx_decision_slot,
      exp_valid_q -> ((32'(dec.slot) == 32'(exp_slot_q)) && (dec.first == exp_first_q) && (dec.complete == exp_complete_q)))

  // ---------------------------------------------------------------------------
  // INVARIANTS FOR THE INDUCTION
  // ---------------------------------------------------------------------------
  // Model: a producer leads by at most the slots it holds credits for, and one producer has not
  // yet contributed to the next slot to complete.
  for (genvar q = 0; q < NumQueues; q++) begin : g_model
    logic lagging;
    always_comb begin
      lagging = 1'b0;
      for (int unsigned p = 0; p < Producers; p++) begin
        if (m_lead_q[q][p] == '0) lagging = 1'b1;
      end
    end
    `PNA_ASSERT(inv_model_lagging, lagging)
    `PNA_ASSERT(inv_model_next, 32'(m_next_q[q]) < Slots)
    for (genvar p = 0; p < Producers; p++) begin : g_producer
      `PNA_ASSERT(inv_model_credit, 32'(m_lead_q[q][p]) + 32'(m_unfreed_q[q]) <= Slots)
    end
    `PNA_ASSERT(inv_open_known, open_q[q] -> known_q[q])
    `PNA_ASSERT(inv_latched_open, latched_q[q] -> open_q[q])
    `PNA_ASSERT(inv_draining,
                draining_q[q] == (cmd_busy && (32'(seq_qid_q) == q) && (seq_kind_q != QcmdOpen)))
    `PNA_ASSERT(inv_open_cmd,
                (cmd_busy && (32'(seq_qid_q) == q) && (seq_kind_q == QcmdOpen)) -> !open_q[q])
  end

  // Command sequence
  `PNA_ASSERT(
      inv_inval_first,
      inval_q -> ((seq_q == SeqClear) && (32'(cnt_left_q) == Slots) && (32'(ctx_left_q) == Producers)))
  `PNA_ASSERT(
      inv_settle_walk,
      (seq_q == SeqSettle) -> ((32'(cnt_left_q) == Slots) && (32'(ctx_left_q) == Producers)))
  `PNA_ASSERT(inv_seq_known, seq_q inside {SeqIdle, SeqSettle, SeqClear})
  `PNA_ASSERT(inv_walk_counts, (32'(cnt_left_q) <= Slots) && (32'(ctx_left_q) <= Producers))

  // Lookup pipeline and join counts
  int unsigned pipe_cnt;

  assign pipe_cnt = 32'(u_lookup.s1_valid_q) + 32'(u_lookup.s2_valid_q) +
      32'(u_lookup.s3_valid_q) + 32'(u_lookup.s4_valid_q) + 32'(u_decide.u_rec_fifo.count_q);

  `PNA_ASSERT(inv_lkup_prev, lkup_prev_q == u_lookup.s1_valid_q)
  `PNA_ASSERT(
      inv_pipe_spacing,
      !(u_lookup.s1_valid_q && u_lookup.s2_valid_q) && !(u_lookup.s2_valid_q && u_lookup.s3_valid_q) && !(u_lookup.s3_valid_q && u_lookup.s4_valid_q))
  `PNA_ASSERT(inv_in_flight, 32'(4'(lkup_cnt_q - fire_cnt_q)) <= MaxInFlight)
  `PNA_ASSERT(inv_rec_count, pipe_cnt == 32'(4'(lkup_cnt_q - fire_cnt_q)))
  `PNA_ASSERT(inv_hdr_count, 32'(u_decide.u_hdr_fifo.count_q) == 32'(4'(hdr_cnt_q - fire_cnt_q)))
  `PNA_ASSERT(inv_lpm_count, 32'(u_decide.u_lpm_fifo.count_q) == 32'(4'(lpm_cnt_q - fire_cnt_q)))
  `PNA_ASSERT(inv_hdr_behind, 32'(4'(lkup_cnt_q - hdr_cnt_q)) <= 32'(4'(lkup_cnt_q - fire_cnt_q)))
  `PNA_ASSERT(inv_lpm_behind, 32'(4'(lkup_cnt_q - lpm_cnt_q)) <= 32'(4'(lkup_cnt_q - fire_cnt_q)))
  `PNA_ASSERT(
      inv_rec_ptrs,
      32'(u_decide.u_rec_fifo.wr_ptr_q) == ((32'(u_decide.u_rec_fifo.rd_ptr_q) + 32'(u_decide.u_rec_fifo.count_q)) % MaxLookups))
  `PNA_ASSERT(
      inv_hdr_ptrs,
      32'(u_decide.u_hdr_fifo.wr_ptr_q) == ((32'(u_decide.u_hdr_fifo.rd_ptr_q) + 32'(u_decide.u_hdr_fifo.count_q)) % MaxLookups))
  `PNA_ASSERT(
      inv_lpm_ptrs,
      32'(u_decide.u_lpm_fifo.wr_ptr_q) == ((32'(u_decide.u_lpm_fifo.rd_ptr_q) + 32'(u_decide.u_lpm_fifo.count_q)) % MaxLookups))
  `PNA_ASSERT(
      inv_fifo_ptr_range,
      (32'(u_decide.u_rec_fifo.rd_ptr_q) < MaxLookups) && (32'(u_decide.u_hdr_fifo.rd_ptr_q) < MaxLookups) && (32'(u_decide.u_lpm_fifo.rd_ptr_q) < MaxLookups))
  `PNA_ASSERT(
      inv_head_stable,
      u_decide.head_stable_q -> ((u_decide.u_rec_fifo.count_q != '0) && g_rd_ok_q && (QidW'(g_rd_qid_q) == u_decide.head.qid)))
  `PNA_ASSERT(inv_decide_spacing, u_decide.d_valid_q -> !u_decide.head_stable_q)
  `PNA_ASSERT(inv_accept_valid, u_decide.d_accept_q -> u_decide.d_valid_q)
  `PNA_ASSERT(inv_accept_steer,
              u_decide.d_valid_q -> (u_decide.d_accept_q == (u_decide.d_steer_q == SteerAccum)))
  `PNA_ASSERT(
      inv_decision_stage,
      (u_decide.accum_q == exp_valid_q) && (u_decide.accum_q -> dec_valid) && (dec_valid -> ((dec.steer == SteerAccum) == u_decide.accum_q)))
  `PNA_ASSERT(
      inv_s1_shape,
      u_lookup.s1_valid_q -> (u_lookup.s1_qid_ok_q && (32'(u_lookup.s1_qid_q) < NumQueues) && (32'(u_lookup.s1_pid_q) < Producers) && (cfg_rdata == desc(
      QAddrW'(u_lookup.s1_qid_q)))))

  // Records: queue, context and descriptor fields as the lookup made them. A record of a live
  // queue holds a pointer read from the context memory that is either the producer's present one
  // or older than a forwarding entry that the decision will still find.
  function automatic logic rec_shape(pna_ctx_rec_t r);
    logic [QAddrW-1:0] q;
    q = QAddrW'(r.qid);
    return r.qid_ok && (32'(r.qid) < NumQueues) && (32'(r.ctx_addr) < CtxEntries) &&
        (32'(r.ctx_addr) / Producers == 32'(r.qid)) && (r.fanin == FaninW'(Producers)) &&
        (r.slots == SlotsW'(Slots)) && (r.lines == LinesW'(Lines)) &&
        (r.line_base == line_base(
        q
    )) && r.pid_ok;
  endfunction

  for (genvar j = 0; j < Records; j++) begin : g_record
    logic [  QAddrW-1:0] q;
    logic [CtxAddrW-1:0] a;
    logic                fresh;
    int                  limit;

    assign q = QAddrW'(r_rec[j].qid);
    assign a = CtxAddrW'(r_rec[j].ctx_addr);
    assign fresh = (r_rec[j].ptr.seq == m_seq(a)) && (r_rec[j].ptr.slot == SlotW'(m_slot(a)));
    assign limit = int'(MaxInFlight) - int'(r_ahead[j]) - int'(u_decide.d_accept_q);

    `PNA_ASSERT(inv_rec_shape, r_valid[j] -> rec_shape(r_rec[j]))
    `PNA_ASSERT(inv_rec_quiet, (r_valid[j] && rec_shape(r_rec[j])) -> !clearing(q))
    `PNA_ASSERT(inv_rec_ptr, (r_valid[j] && rec_shape(r_rec[j]) && live(q
                )) -> (fresh || hist_within(a, limit)))
    if (j <= MaxLookups) begin : g_line
      `PNA_ASSERT(inv_rec_line, (r_valid[j] && rec_shape(r_rec[j]
                  )) -> (r_rec[j].ptr.line == (line_base(q
                  ) + LineW'(32'(r_rec[j].ptr.slot) * Stride))))
    end
  end

  `PNA_ASSERT(inv_s2_shape, u_lookup.s2_valid_q -> (rec_shape(u_lookup.s2_rec_q) && !clearing(
              QAddrW'(u_lookup.s2_rec_q.qid))))
  `PNA_ASSERT(inv_s1_quiet, u_lookup.s1_valid_q -> !clearing(QAddrW'(u_lookup.s1_qid_q)))

  // Forwarding entries: of a live queue, in range, and the youngest entry of each context holds
  // the producer's present pointer. None is left for a queue being cleared.
  for (genvar i = 0; i < HistDepth; i++) begin : g_hist
    logic [  QAddrW-1:0] q;
    logic [CtxAddrW-1:0] a;
    logic                youngest;

    assign q = QAddrW'(h_qid[i]);
    assign a = CtxAddrW'(h_addr[i]);

    always_comb begin
      youngest = 1'b1;
      for (int k = 0; k < i; k++) begin
        if (h_valid[k] && (h_addr[k] == h_addr[i])) begin
          youngest = 1'b0;
        end
      end
    end

    `PNA_ASSERT(inv_hist_shape,
                h_valid[i] ->
                                ((32'(h_qid[i]) < NumQueues) &&
                                 (32'(h_addr[i]) < CtxEntries) &&
                                 (32'(h_addr[i]) / Producers == 32'(q)) &&
                                 known_q[q] && (32'(h_ptr[i].slot) < Slots) &&
                                 (h_ptr[i].line ==
                                  (line_base(
                q) + LineW'(32'(h_ptr[i].slot) * Stride)))))
    `PNA_ASSERT(inv_hist_cleared, (h_valid[i] && clearing(q)) -> inval_q)
    `PNA_ASSERT(inv_hist_youngest, (h_valid[i] && youngest && live(q)) -> ((h_ptr[i].seq == m_seq(a
                )) && (32'(h_ptr[i].slot) == 32'(m_slot(a)))))
  end

  // Context memory: the producer's present pointer, unless a held write-back of it is pending,
  // which is also the youngest forwarding entry.
  for (genvar a = 0; a < CtxEntries; a++) begin : g_ctx
    localparam logic [QAddrW-1:0] Q = QAddrW'(a / Producers);
    logic pending;

    assign pending = u_decide.pend_valid_q && (32'(u_decide.pend_addr_q) == a);

    `PNA_ASSERT(inv_ctx_mem, (live(Q) && !pending) -> ((ctx_mem_q[a].seq == m_seq(CtxAddrW'(a)
                )) && (32'(ctx_mem_q[a].slot) == 32'(m_slot(CtxAddrW'(a))))))
    `PNA_ASSERT(inv_ctx_cleared, (clearing(Q
                ) && (a % Producers < Producers - 32'(ctx_left_q))) -> (ctx_mem_q[a] == '0))
  end

  `PNA_ASSERT(
      inv_pend,
      u_decide.pend_valid_q -> (h_valid[0] && (h_addr[0] == u_decide.pend_addr_q) && (u_decide.pend_data_q.seq == h_ptr[0].seq) && (u_decide.pend_data_q.slot == h_ptr[0].slot) && !u_decide.d_valid_q && !u_lookup.s2_valid_q))

  // Slot counts: the contributions to the slot's present round
  for (genvar q = 0; q < NumQueues; q++) begin : g_count
    for (genvar s = 0; s < Slots; s++) begin : g_slot
      logic [Producers-1:0] mask;
      assign mask = m_mask(QAddrW'(q), s);
      `PNA_ASSERT(inv_count, live(QAddrW'(q)) -> (32'(c_mem[q*Slots+s]) == 32'($countones(mask))))
      `PNA_ASSERT(inv_count_cleared, (clearing(QAddrW'(q)
                  ) && (s < Slots - 32'(cnt_left_q))) -> (c_mem[q*Slots+s] == '0))
    end
  end

  // Slot-count stage
  `PNA_ASSERT(
      inv_accept_shape,
      acc -> ((32'(u_decide.d_qid_q) < NumQueues) && (32'(acc_a) / Producers == 32'(acc_q)) && (32'(u_decide.d_ctx_addr_q) < CtxEntries) && live(
      acc_q
      ) && open_q[acc_q] && (u_decide.d_slots_q == SlotsW'(Slots)) && (u_decide.d_fanin_q == FaninW'(Producers)) && (u_decide.d_lines_q == LinesW'(Lines)) && (u_decide.d_line_base_q == line_base(
      acc_q))))
  `PNA_ASSERT(inv_accept_credit,
              acc -> (32'(m_lead_q[acc_q][acc_p]) + 32'(m_unfreed_q[acc_q]) < Slots))
  `PNA_ASSERT(inv_accept_read, acc -> (32'(u_decide.cnt_rdata) == 32'($countones(acc_mask))))

endmodule
