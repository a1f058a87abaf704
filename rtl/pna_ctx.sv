// Queue descriptors, producer contexts and the decision stage.
module pna_ctx
  import pna_pkg::*;
#(
    parameter int unsigned NumQueues = 256,
    parameter int unsigned PoolLines = 4096,
    parameter int unsigned MaxFanin  = 64
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

    // Lookup issue and header checks (pna_parse)
    input logic          lkup_valid_i,
    input pna_lkup_req_t lkup_i,
    input logic          hdr_valid_i,
    input pna_hdr_info_t hdr_i,

    // SID result (pna_sid_lpm) and ACL result (pna_acl), in the same cycle
    input logic         lpm_valid_i,
    input pna_lpm_res_t lpm_i,
    input logic         acl_valid_i,
    input pna_acl_res_t acl_i,

    // Decisions in lookup order (pna_parse)
    output logic          dec_valid_o,
    output pna_decision_t dec_o,

    // Granted count read, one-cycle latency (pna_credit)
    output logic [   QidW-1:0] g_rd_qid_o,
    input  logic [CreditW-1:0] g_rd_i,

    // Group entry read, answered from the next cycle and held until the next read (pna_repl)
    output logic                grp_rd_valid_o,
    output logic     [GidW-1:0] grp_rd_gid_o,
    output logic                grp_rd_ver_o,
    input  pna_grp_t            grp_rd_i,

    // Late length errors of accepted contributions (pna_parse)
    input logic            late_latch_valid_i,
    input logic [QidW-1:0] late_latch_qid_i,

    // Contributions leaving the accumulator
    input logic          acc_done_valid_i,
    input pna_acc_done_t acc_done_i,

    // Aggregate on the output (pna_emit)
    input logic            agg_tx_busy_i,
    input logic [QidW-1:0] agg_tx_qid_i,

    // Queue commands (pna_tblmgr)
    input  logic        qcmd_valid_i,
    output logic        qcmd_ready_o,
    input  pna_qcmd_t   qcmd_i,
    output logic        qcmd_done_valid_o,
    output pna_status_e qcmd_done_status_o,

    // Queue state to pna_credit and pna_emit
    output logic                             queue_event_valid_o,
    output pna_queue_event_t                 queue_event_o,
    output logic             [NumQueues-1:0] q_active_o,

    // Events
    output logic         latch_ev_o,
    output logic         stat_valid_o,
    output pna_stat_ev_t stat_o
);

  `include "pna_assert.svh"

  import pna_ctx_pkg::*;

  localparam int unsigned QAddrW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned CntAddrW = $clog2(PoolLines / 4);

  // ---------------------------------------------------------------------------
  // SPECULATIVE READS
  // ---------------------------------------------------------------------------
  logic                       lk_cfg_re;
  logic          [QAddrW-1:0] lk_cfg_raddr;
  logic                       lk_ctx_re;
  logic          [  CtxW-1:0] lk_ctx_raddr;
  pna_qcfg_t                  cfg_rdata;
  pna_ctx_word_t              ctx_rdata;
  logic                       rec_valid;
  pna_ctx_rec_t               rec;

  pna_ctx_lookup #(
      .NumQueues(NumQueues)
  ) u_lookup (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lkup_valid_i(lkup_valid_i),
      .lkup_i      (lkup_i),
      .cfg_re_o    (lk_cfg_re),
      .cfg_raddr_o (lk_cfg_raddr),
      .cfg_rdata_i (cfg_rdata),
      .ctx_re_o    (lk_ctx_re),
      .ctx_raddr_o (lk_ctx_raddr),
      .ctx_rdata_i (ctx_rdata),
      .rec_valid_o (rec_valid),
      .rec_o       (rec)
  );

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  logic          [    QidW-1:0] flag_qid;
  pna_qflags_t                  flags;
  logic                         inval_valid;
  logic          [    QidW-1:0] inval_qid;
  logic                         dc_ctx_we;
  logic          [    CtxW-1:0] dc_ctx_waddr;
  pna_ctx_word_t                dc_ctx_wdata;
  logic                         cnt_clr_valid;
  logic          [CntAddrW-1:0] cnt_clr_addr;
  logic                         cnt_clr_ready;
  logic                         fire;
  logic                         latch_valid;
  logic          [    QidW-1:0] latch_qid;
  logic                         accum;

  pna_ctx_decide #(
      .PoolLines(PoolLines),
      .MaxFanin (MaxFanin)
  ) u_decide (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_valid_i    (rec_valid),
      .rec_i          (rec),
      .hdr_valid_i    (hdr_valid_i),
      .hdr_i          (hdr_i),
      .lpm_valid_i    (lpm_valid_i),
      .lpm_i          (lpm_i),
      .acl_valid_i    (acl_valid_i),
      .acl_i          (acl_i),
      .g_rd_qid_o     (g_rd_qid_o),
      .g_rd_i         (g_rd_i),
      .grp_rd_valid_o (grp_rd_valid_o),
      .grp_rd_gid_o   (grp_rd_gid_o),
      .grp_rd_ver_o   (grp_rd_ver_o),
      .grp_rd_i       (grp_rd_i),
      .flag_qid_o     (flag_qid),
      .flags_i        (flags),
      .inval_valid_i  (inval_valid),
      .inval_qid_i    (inval_qid),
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
      .dec_valid_o    (dec_valid_o),
      .dec_o          (dec_o),
      .stat_valid_o   (stat_valid_o),
      .stat_o         (stat_o)
  );

  // ---------------------------------------------------------------------------
  // QUEUE COMMANDS
  // ---------------------------------------------------------------------------
  logic                   q_cfg_req;
  logic                   q_cfg_we;
  logic      [QAddrW-1:0] q_cfg_addr;
  pna_qcfg_t              q_cfg_wdata;
  logic                   ctx_clr_valid;
  logic      [  CtxW-1:0] ctx_clr_addr;
  logic                   ctx_clr_ready;

  pna_ctx_queue #(
      .NumQueues(NumQueues),
      .PoolLines(PoolLines)
  ) u_queue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_busy_o        (init_busy_o),
      .cfg_free_i         (!lk_cfg_re),
      .cfg_req_o          (q_cfg_req),
      .cfg_we_o           (q_cfg_we),
      .cfg_addr_o         (q_cfg_addr),
      .cfg_wdata_o        (q_cfg_wdata),
      .cfg_rdata_i        (cfg_rdata),
      .ctx_clr_valid_o    (ctx_clr_valid),
      .ctx_clr_addr_o     (ctx_clr_addr),
      .ctx_clr_ready_i    (ctx_clr_ready),
      .cnt_clr_valid_o    (cnt_clr_valid),
      .cnt_clr_addr_o     (cnt_clr_addr),
      .cnt_clr_ready_i    (cnt_clr_ready),
      .inval_valid_o      (inval_valid),
      .inval_qid_o        (inval_qid),
      .flag_qid_i         (flag_qid),
      .flags_o            (flags),
      .lkup_valid_i       (lkup_valid_i),
      .fire_i             (fire),
      .accum_i            (accum),
      .latch_valid_i      (latch_valid),
      .latch_qid_i        (latch_qid),
      .late_latch_valid_i (late_latch_valid_i),
      .late_latch_qid_i   (late_latch_qid_i),
      .acc_done_valid_i   (acc_done_valid_i),
      .acc_done_i         (acc_done_i),
      .agg_tx_busy_i      (agg_tx_busy_i),
      .agg_tx_qid_i       (agg_tx_qid_i),
      .qcmd_valid_i       (qcmd_valid_i),
      .qcmd_ready_o       (qcmd_ready_o),
      .qcmd_i             (qcmd_i),
      .qcmd_done_valid_o  (qcmd_done_valid_o),
      .qcmd_done_status_o (qcmd_done_status_o),
      .queue_event_valid_o(queue_event_valid_o),
      .queue_event_o      (queue_event_o),
      .q_active_o         (q_active_o),
      .latch_ev_o         (latch_ev_o)
  );

  // ---------------------------------------------------------------------------
  // QUEUE DESCRIPTORS
  // ---------------------------------------------------------------------------
  // Lookup reads first; the command sequence only uses cycles without one.
  pna_ram_sp #(
      .Depth(NumQueues),
      .Width($bits(pna_qcfg_t))
  ) u_cfg_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (lk_cfg_re || q_cfg_req),
      .we_i   (!lk_cfg_re && q_cfg_we),
      .addr_i (lk_cfg_re ? lk_cfg_raddr : q_cfg_addr),
      .wdata_i(q_cfg_wdata),
      .rdata_o(cfg_rdata)
  );

  // ---------------------------------------------------------------------------
  // PRODUCER CONTEXTS
  // ---------------------------------------------------------------------------
  // Speculative reads first, then write-backs, then clearing.
  logic                     ctx_req;
  logic                     ctx_we;
  logic          [CtxW-1:0] ctx_addr;
  pna_ctx_word_t            ctx_wdata;

  assign ctx_clr_ready = !lk_ctx_re && !dc_ctx_we;

  always_comb begin
    ctx_req   = 1'b1;
    ctx_we    = 1'b1;
    ctx_addr  = ctx_clr_addr;
    ctx_wdata = '0;
    if (lk_ctx_re) begin
      ctx_we   = 1'b0;
      ctx_addr = lk_ctx_raddr;
    end else if (dc_ctx_we) begin
      ctx_addr  = dc_ctx_waddr;
      ctx_wdata = dc_ctx_wdata;
    end else if (!ctx_clr_valid) begin
      ctx_req = 1'b0;
    end
  end

  pna_ram_sp #(
      .Depth(NumCtx),
      .Width($bits(pna_ctx_word_t))
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ctx_req),
      .we_i   (ctx_we),
      .addr_i (ctx_addr),
      .wdata_i(ctx_wdata),
      .rdata_o(ctx_rdata)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Header checks and SID results each come once per lookup, never ahead of it.
  logic [LookupCntW-1:0] lkup_seen_q;
  logic [LookupCntW-1:0] hdr_seen_q;
  logic [LookupCntW-1:0] lpm_seen_q;
  logic [LookupCntW-1:0] dec_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lkup_seen_q <= '0;
      hdr_seen_q  <= '0;
      lpm_seen_q  <= '0;
      dec_seen_q  <= '0;
    end else begin
      lkup_seen_q <= lkup_seen_q + LookupCntW'(lkup_valid_i);
      hdr_seen_q  <= hdr_seen_q + LookupCntW'(hdr_valid_i);
      lpm_seen_q  <= lpm_seen_q + LookupCntW'(lpm_valid_i);
      dec_seen_q  <= dec_seen_q + LookupCntW'(dec_valid_o);
    end
  end

  `PNA_ASSERT(hdr_has_lookup, hdr_valid_i |-> lkup_valid_i || hdr_seen_q != lkup_seen_q)
  `PNA_ASSERT(lpm_has_lookup, lpm_valid_i |-> lkup_valid_i || lpm_seen_q != lkup_seen_q)
  `PNA_ASSERT(hdr_lag, 32'(LookupCntW'(lkup_seen_q - hdr_seen_q)) <= MaxLookups)
  `PNA_ASSERT(lpm_lag, 32'(LookupCntW'(lkup_seen_q - lpm_seen_q)) <= MaxLookups)
  `PNA_ASSERT(dec_lag, 32'(LookupCntW'(lkup_seen_q - dec_seen_q)) <= MaxLookups + 2)
  `PNA_ASSERT(dec_spacing, dec_valid_o |=> !dec_valid_o)
  // A write-back held for a speculative read must get the port in the next cycle
  `PNA_ASSERT(ctx_read_spacing, lk_ctx_re |=> !lk_ctx_re)
  `PNA_ASSERT(queue_event_one_cycle, queue_event_valid_o |=> !queue_event_valid_o)
  `PNA_ASSERT_KNOWN(queue_event_valid_known, queue_event_valid_o)

  // The drain counts contributions with one in-flight count for every queue, which is exact only
  // while the accumulator finishes them in decision order. Check that order here.
`ifndef SYNTHESIS
  logic [QidW-1:0] decided_q[$];
  logic done_in_order;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q.delete();
    end else begin
      if (acc_done_valid_i && decided_q.size() != 0) begin
        void'(decided_q.pop_front());
      end
      if (accum) begin
        decided_q.push_back(dec_o.qid);
      end
    end
  end

  always_comb begin
    done_in_order = decided_q.size() != 0 && decided_q[0] == acc_done_i.qid;
  end

  `PNA_ASSERT(done_in_decision_order, acc_done_valid_i |-> done_in_order)
`endif
  `PNA_ASSERT_KNOWN(qcmd_done_known, qcmd_done_valid_o)
  `PNA_ASSERT_KNOWN(q_active_known, q_active_o)

  // ---------------------------------------------------------------------------
  // SLOT AND CREDIT INVARIANTS
  // ---------------------------------------------------------------------------
  // A shadow of every producer context and of the present round of every slot, kept from the
  // clearing walks and the accepted contributions. Each accepted contribution must use its
  // producer's own pointer and expected sequence, reach a slot round that the producer has not
  // contributed to, see the slot's arrival count as first and complete exactly, and complete the
  // queue's slots in slot order. The producer's credits (granted minus used) never exceed the
  // slots ahead of it that are not still waiting to complete.
`ifndef SYNTHESIS
  localparam int unsigned CntDepth = PoolLines / 4;

  bit                         shadow_ctx_known[   NumCtx];
  int unsigned                shadow_seq      [   NumCtx];
  int unsigned                shadow_slot     [   NumCtx];
  bit                         shadow_cnt_known[ CntDepth];
  int unsigned                shadow_members  [ CntDepth] [$];
  bit                         shadow_q_known  [NumQueues];
  int unsigned                shadow_next     [NumQueues];
  int unsigned                shadow_done     [NumQueues];

  logic                       shadow_acc;
  logic        [    CtxW-1:0] shadow_ctx;
  logic        [CntAddrW-1:0] shadow_entry;
  logic        [  QAddrW-1:0] shadow_queue;
  logic                       shadow_complete;
  logic                       pointer_ok;
  logic                       once_ok;
  logic                       count_ok;
  logic                       order_ok;
  logic                       credit_ok;
  logic        [ CreditW-1:0] fire_g_q;

  assign shadow_acc   = u_decide.d_accept_q;
  assign shadow_ctx   = u_decide.d_ctx_addr_q;
  assign shadow_entry = CntAddrW'(u_decide.d_ptr_q.line >> 2);
  assign shadow_queue = QAddrW'(u_decide.d_qid_q);

  // Granted count as the decision read it
  always_ff @(posedge clk_i) begin
    if (fire) begin
      fire_g_q <= g_rd_i;
    end
  end

  always_comb begin
    int unsigned members;
    int unsigned lead;
    int unsigned credits;
    members = shadow_members[shadow_entry].size();
    shadow_complete = members + 1 >= 32'(u_decide.d_fanin_q);
    pointer_ok = !shadow_ctx_known[shadow_ctx] ||
        ((32'(u_decide.d_ptr_q.seq) == shadow_seq[shadow_ctx]) &&
         (32'(u_decide.d_ptr_q.slot) == shadow_slot[shadow_ctx]));
    once_ok = 1'b1;
    for (int unsigned i = 0; i < members; i++) begin
      if (shadow_members[shadow_entry][i] == 32'(shadow_ctx)) begin
        once_ok = 1'b0;
      end
    end
    count_ok = !shadow_cnt_known[shadow_entry] ||
        ((u_decide.first == (members == 0)) && (u_decide.complete == shadow_complete));
    order_ok = !shadow_q_known[shadow_queue] || !u_decide.complete ||
        (32'(u_decide.d_ptr_q.slot) == shadow_next[shadow_queue]);
    lead = 32'(SeqW'(u_decide.d_ptr_q.seq - SeqW'(shadow_done[shadow_queue])));
    credits = 32'(CreditW'(fire_g_q - CreditW'(u_decide.d_ptr_q.seq)));
    credit_ok = !shadow_q_known[shadow_queue] || !shadow_ctx_known[shadow_ctx] ||
        ((credits > 0) && (lead < 32'(u_decide.d_slots_q)) &&
         (credits <= 32'(u_decide.d_slots_q) - lead));
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (shadow_ctx_known[i]) shadow_ctx_known[i] <= 1'b0;
      foreach (shadow_cnt_known[i]) begin
        shadow_cnt_known[i] <= 1'b0;
        shadow_members[i].delete();
      end
      foreach (shadow_q_known[i]) shadow_q_known[i] <= 1'b0;
    end else begin
      if (shadow_acc) begin
        shadow_seq[shadow_ctx] <= 32'(SeqW'(shadow_seq[shadow_ctx] + 1));
        shadow_slot[shadow_ctx] <= (shadow_slot[shadow_ctx] + 1 >= 32'(u_decide.d_slots_q)) ? 0 :
            shadow_slot[shadow_ctx] + 1;
        if (shadow_complete) begin
          shadow_members[shadow_entry].delete();
          shadow_next[shadow_queue] <= (32'(u_decide.d_ptr_q.slot) + 1 >= 32'(u_decide.d_slots_q)) ?
              0 : 32'(u_decide.d_ptr_q.slot) + 1;
          shadow_done[shadow_queue] <= shadow_done[shadow_queue] + 1;
        end else begin
          shadow_members[shadow_entry].push_back(32'(shadow_ctx));
        end
      end
      if (ctx_clr_valid && ctx_clr_ready) begin
        shadow_ctx_known[ctx_clr_addr] <= 1'b1;
        shadow_seq[ctx_clr_addr]       <= 0;
        shadow_slot[ctx_clr_addr]      <= 0;
      end
      if (cnt_clr_valid && cnt_clr_ready) begin
        shadow_cnt_known[cnt_clr_addr] <= 1'b1;
        shadow_members[cnt_clr_addr].delete();
      end
      if (queue_event_valid_o) begin
        shadow_q_known[QAddrW'(queue_event_o.qid)] <= 1'b1;
        shadow_next[QAddrW'(queue_event_o.qid)]    <= 0;
        shadow_done[QAddrW'(queue_event_o.qid)]    <= 0;
      end
    end
  end

  `PNA_ASSERT(producer_pointer_exact, shadow_acc |-> pointer_ok)
  `PNA_ASSERT(producer_once_per_round, shadow_acc |-> !shadow_cnt_known[shadow_entry] || once_ok)
  `PNA_ASSERT(slot_count_exact, shadow_acc |-> count_ok)
  `PNA_ASSERT(slots_complete_in_order, shadow_acc |-> order_ok)
  `PNA_ASSERT(credits_within_free_slots, shadow_acc |-> credit_ok)
`endif

endmodule
