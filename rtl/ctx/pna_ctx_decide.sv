// Decision stage: joins each lookup with its header checks and SID result, in lookup order.
module pna_ctx_decide
  import pna_pkg::*;
  import pna_ctx_pkg::*;
#(
    parameter  int unsigned PoolLines = 4096,
    parameter  int unsigned MaxFanin  = 64,
    localparam int unsigned CntDepth  = PoolLines / 4,
    localparam int unsigned CntAddrW  = $clog2(CntDepth),
    localparam int unsigned CountW    = (MaxFanin > 2) ? $clog2(MaxFanin) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Speculative reads
    input logic         rec_valid_i,
    input pna_ctx_rec_t rec_i,

    // Header checks and SID result
    input logic          hdr_valid_i,
    input pna_hdr_info_t hdr_i,
    input logic          lpm_valid_i,
    input pna_lpm_res_t  lpm_i,
    input logic          acl_valid_i,
    // The decision needs only the verdict, not the rule index
    /* verilator lint_off UNUSEDSIGNAL */
    input pna_acl_res_t  acl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Granted count and group entry of the record at the head
    output logic     [   QidW-1:0] g_rd_qid_o,
    input  logic     [CreditW-1:0] g_rd_i,
    output logic                   grp_rd_valid_o,
    output logic     [   GidW-1:0] grp_rd_gid_o,
    output logic                   grp_rd_ver_o,
    input  pna_grp_t               grp_rd_i,

    // Queue flags of the record at the head
    output logic        [QidW-1:0] flag_qid_o,
    input  pna_qflags_t            flags_i,

    // Forwarding entries of a queue being cleared
    input logic            inval_valid_i,
    input logic [QidW-1:0] inval_qid_i,

    // Producer-context write-back, taken when the port is free
    output logic                     ctx_we_o,
    output logic          [CtxW-1:0] ctx_waddr_o,
    output pna_ctx_word_t            ctx_wdata_o,
    input  logic                     ctx_wfree_i,

    // Slot-count clearing
    input  logic                cnt_clr_valid_i,
    input  logic [CntAddrW-1:0] cnt_clr_addr_i,
    output logic                cnt_clr_ready_o,

    // Events
    output logic            fire_o,
    output logic            latch_valid_o,
    output logic [QidW-1:0] latch_qid_o,
    output logic            accum_o,

    output logic          dec_valid_o,
    output pna_decision_t dec_o,
    output logic          stat_valid_o,
    output pna_stat_ev_t  stat_o
);

  `include "pna_assert.svh"

  localparam int unsigned FifoCountW = $clog2(MaxLookups + 1);

  logic                          fire;

  // ---------------------------------------------------------------------------
  // JOIN QUEUES
  // ---------------------------------------------------------------------------
  logic                          rec_ready;
  logic                          head_valid;
  pna_ctx_rec_t                  head;
  logic         [FifoCountW-1:0] rec_count;

  pna_fifo #(
      .Depth(MaxLookups),
      .Width($bits(pna_ctx_rec_t))
  ) u_rec_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rec_valid_i),
      .in_ready_o (rec_ready),
      .in_data_i  (rec_i),
      .out_valid_o(head_valid),
      .out_ready_i(fire),
      .out_data_o (head),
      .count_o    (rec_count)
  );

  pna_ctx_hdr_t                  hdr_in;
  logic                          hdr_ready;
  logic                          hdr_head_valid;
  pna_ctx_hdr_t                  hdr_head;
  logic         [FifoCountW-1:0] hdr_count;

  assign hdr_in.malformed = hdr_i.malformed;
  assign hdr_in.da_match = hdr_i.da_match;
  assign hdr_in.sl_zero = hdr_i.sl_zero;
  assign hdr_in.repl_long = (LenW + 1)'(hdr_i.hdr_bytes) + (LenW + 1)'(hdr_i.pay_bytes)
                            > (LenW + 1)'(ReplMaxBytes);
  assign hdr_in.pay_bytes = hdr_i.pay_bytes;

  pna_fifo #(
      .Depth(MaxLookups),
      .Width($bits(pna_ctx_hdr_t))
  ) u_hdr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hdr_valid_i),
      .in_ready_o (hdr_ready),
      .in_data_i  (hdr_in),
      .out_valid_o(hdr_head_valid),
      .out_ready_i(fire),
      .out_data_o (hdr_head),
      .count_o    (hdr_count)
  );

  // The SID and ACL results arrive together and are used in the cycle they arrive, to meet the
  // decision budget when they come at their latest.
  pna_ctx_res_t                  res_in;
  logic                          lpm_push;
  logic                          lpm_ready;
  logic                          lpm_fifo_valid;
  pna_ctx_res_t                  lpm_fifo_data;
  logic         [FifoCountW-1:0] lpm_count;
  logic                          lpm_avail;
  pna_ctx_res_t                  res_head;
  pna_lpm_res_t                  lpm_head;
  logic                          acl_pass;

  assign res_in.lpm = lpm_i;
  assign res_in.acl_pass = acl_i.match && acl_i.permit;
  assign lpm_avail = lpm_fifo_valid || lpm_valid_i;
  assign res_head = lpm_fifo_valid ? lpm_fifo_data : res_in;
  assign lpm_head = res_head.lpm;
  assign acl_pass = res_head.acl_pass;
  assign lpm_push = lpm_valid_i && !(fire && !lpm_fifo_valid);

  pna_fifo #(
      .Depth(MaxLookups),
      .Width($bits(pna_ctx_res_t))
  ) u_lpm_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (lpm_push),
      .in_ready_o (lpm_ready),
      .in_data_i  (res_in),
      .out_valid_o(lpm_fifo_valid),
      .out_ready_i(fire && lpm_fifo_valid),
      .out_data_o (lpm_fifo_data),
      .count_o    (lpm_count)
  );

  // ---------------------------------------------------------------------------
  // FIRE
  // ---------------------------------------------------------------------------
  // The granted count and group entry are read for the head one cycle ahead, so a record fires
  // only once it has been at the head for a cycle. This also spaces decisions two cycles apart.
  logic head_stable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_stable_q <= 1'b0;
    end else begin
      head_stable_q <= head_valid && !fire;
    end
  end

  assign fire = head_valid && head_stable_q && hdr_head_valid && lpm_avail;
  assign fire_o = fire;

  assign g_rd_qid_o = (head_valid && head.qid_ok) ? head.qid : '0;
  assign grp_rd_valid_o = head_valid && !head_stable_q;
  assign grp_rd_gid_o = head_valid ? head.qid : '0;
  assign grp_rd_ver_o = head_valid && head.ver;
  assign flag_qid_o = (head_valid && head.qid_ok) ? head.qid : '0;

  // ---------------------------------------------------------------------------
  // CONTEXT FORWARDING
  // ---------------------------------------------------------------------------
  // Entry 0 is the youngest write-back. The youngest entry for the record's context wins over
  // older entries and over the SRAM word, which may predate any of them.
  logic                         hist_valid_q[HistDepth];
  logic         [     QidW-1:0] hist_qid_q  [HistDepth];
  logic         [     CtxW-1:0] hist_addr_q [HistDepth];
  pna_ctx_ptr_t                 hist_ptr_q  [HistDepth];

  logic         [HistDepth-1:0] hist_hit;
  logic         [HistDepth-1:0] hist_sel;
  pna_ctx_ptr_t                 cur;

  always_comb begin
    for (int i = 0; i < HistDepth; i++) begin
      hist_hit[i] = hist_valid_q[i] && (hist_addr_q[i] == head.ctx_addr);
    end
    for (int i = 0; i < HistDepth; i++) begin
      hist_sel[i] = hist_hit[i] && ((hist_hit & HistDepth'((1 << i) - 1)) == '0);
    end
  end

  always_comb begin
    cur = (hist_hit != '0) ? '0 : head.ptr;
    for (int i = 0; i < HistDepth; i++) begin
      cur = cur | (hist_sel[i] ? hist_ptr_q[i] : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  pna_steer_e steer;
  pna_err_e   err;
  logic       qid_known;
  logic       accept;
  logic       latch;
  logic       seq_ok;
  logic       credit_ok;
  logic       len_ok;
  logic       inactive;

  assign seq_ok    = cur.seq == head.seq;
  assign credit_ok = g_rd_i != head.seq;
  assign len_ok    = hdr_head.pay_bytes == LenW'({head.lines, 6'b0});
  assign inactive  = !flags_i.open || flags_i.latched || flags_i.draining;

  always_comb begin
    steer     = SteerDrop;
    err       = ErrNone;
    qid_known = head.qid_ok;
    accept    = 1'b0;
    latch     = 1'b0;
    if (!lpm_head.hit) begin
      steer     = SteerPass;
      qid_known = 1'b0;
    end else begin
      unique case (lpm_head.behav)
        BehavReduce: begin
          if (hdr_head.malformed || !hdr_head.da_match || hdr_head.sl_zero) begin
            err       = ErrMalformed;
            qid_known = 1'b0;
          end else if (!head.qid_ok) begin
            err = ErrAclDeny;
          end else if (!acl_pass) begin
            err = ErrAclDeny;
          end else if (!flags_i.open) begin
            err = ErrInactive;
          end else if (!head.pid_ok) begin
            err = ErrAclDeny;
          end else if (flags_i.latched || flags_i.draining) begin
            err = ErrInactive;
          end else if (!head.epoch_ok) begin
            err = ErrStale;
          end else if (!len_ok) begin
            err   = ErrLength;
            latch = 1'b1;
          end else if (!seq_ok) begin
            err   = ErrSeq;
            latch = 1'b1;
          end else if (!credit_ok) begin
            err   = ErrNoCredit;
            latch = 1'b1;
          end else begin
            steer  = SteerAccum;
            accept = 1'b1;
          end
        end
        BehavCredit: begin
          if (hdr_head.malformed || !hdr_head.da_match) begin
            err       = ErrMalformed;
            qid_known = 1'b0;
          end else if (!head.qid_ok) begin
            err = ErrAclDeny;
          end else if (inactive) begin
            err = ErrInactive;
          end else if (!head.dest_up) begin
            err = ErrAclDeny;
          end else if (!head.epoch_ok) begin
            err = ErrStale;
          end else if (!head.sa_ok) begin
            err = ErrAclDeny;
          end else if (hdr_head.pay_bytes != LenW'(16)) begin
            err = ErrLength;
          end else begin
            steer = SteerCredit;
          end
        end
        BehavReplicate: begin
          qid_known = 1'b0;
          if (hdr_head.malformed) begin
            err = ErrMalformed;
          end else if (grp_rd_i.count == '0) begin
            err = ErrUnmatched;
          end else if (hdr_head.repl_long) begin
            err = ErrLength;
          end else begin
            steer = SteerRepl;
          end
        end
        default: begin
          err       = ErrUnmatched;
          qid_known = 1'b0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT COUNT STAGE
  // ---------------------------------------------------------------------------
  logic                      d_valid_q;
  pna_steer_e                d_steer_q;
  pna_err_e                  d_err_q;
  logic                      d_accept_q;
  logic                      d_latch_q;
  logic         [  QidW-1:0] d_qid_q;
  logic                      d_qid_known_q;
  pna_ctx_ptr_t              d_ptr_q;
  logic         [  CtxW-1:0] d_ctx_addr_q;
  logic         [FaninW-1:0] d_fanin_q;
  logic         [SlotsW-1:0] d_slots_q;
  logic         [LinesW-1:0] d_lines_q;
  pna_op_e                   d_op_q;
  pna_type_e                 d_typ_q;
  logic                      d_sat_q;
  logic         [ LineW-1:0] d_line_base_q;
  logic         [GuardW-1:0] d_guard_base_q;
  pna_grp_t                  d_grp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q  <= 1'b0;
      d_accept_q <= 1'b0;
      d_latch_q  <= 1'b0;
    end else begin
      d_valid_q  <= fire;
      d_accept_q <= fire && accept;
      d_latch_q  <= fire && latch;
    end
  end

  // Loaded in every cycle that the head needs nothing but its SID result, up to and including the
  // cycle the decision fires, so that the result reaches no enable. The load of the firing cycle is
  // the one read, in the cycle after.
  logic head_ready;

  assign head_ready = head_valid && head_stable_q && hdr_head_valid;

  always_ff @(posedge clk_i) begin
    if (head_ready) begin
      d_steer_q      <= steer;
      d_err_q        <= err;
      d_qid_q        <= head.qid;
      d_qid_known_q  <= qid_known;
      d_ptr_q        <= cur;
      d_ctx_addr_q   <= head.ctx_addr;
      d_fanin_q      <= head.fanin;
      d_slots_q      <= head.slots;
      d_lines_q      <= head.lines;
      d_op_q         <= head.op;
      d_typ_q        <= head.typ;
      d_sat_q        <= head.sat;
      d_line_base_q  <= head.line_base;
      d_guard_base_q <= head.guard_base;
      d_grp_q        <= grp_rd_i;
    end
  end

  // Slot count, read at the decision and written back the next cycle. Decisions are two cycles
  // apart, so the next read always finds the previous write in the SRAM.
  logic                cnt_req;
  logic                cnt_we;
  logic [CntAddrW-1:0] cnt_addr;
  logic [  CountW-1:0] cnt_wdata;
  logic [  CountW-1:0] cnt_rdata;
  logic [    CountW:0] cnt_inc;
  logic                first;
  logic                complete;

  assign first    = cnt_rdata == '0;
  assign cnt_inc  = (CountW + 1)'(cnt_rdata) + 1'b1;
  assign complete = FaninW'(cnt_inc) == d_fanin_q;

  assign cnt_clr_ready_o = !fire && !d_accept_q;

  always_comb begin
    cnt_req   = 1'b0;
    cnt_we    = 1'b0;
    cnt_addr  = cnt_clr_addr_i;
    cnt_wdata = '0;
    if (fire) begin
      cnt_req  = 1'b1;
      cnt_addr = CntAddrW'(cur.line >> 2);
    end else if (d_accept_q) begin
      cnt_req   = 1'b1;
      cnt_we    = 1'b1;
      cnt_addr  = CntAddrW'(d_ptr_q.line >> 2);
      cnt_wdata = complete ? '0 : cnt_inc[CountW-1:0];
    end else if (cnt_clr_valid_i) begin
      cnt_req = 1'b1;
      cnt_we  = 1'b1;
    end
  end

  pna_ram_sp #(
      .Depth(CntDepth),
      .Width(CountW)
  ) u_cnt_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cnt_req),
      .we_i   (cnt_we),
      .addr_i (cnt_addr),
      .wdata_i(cnt_wdata),
      .rdata_o(cnt_rdata)
  );

  // ---------------------------------------------------------------------------
  // CONTEXT WRITE-BACK
  // ---------------------------------------------------------------------------
  logic         [SlotsW-1:0] slot_inc;
  logic                      slot_wrap;
  pna_ctx_ptr_t              next_ptr;

  assign slot_inc  = SlotsW'(d_ptr_q.slot) + 1'b1;
  assign slot_wrap = slot_inc >= d_slots_q;

  always_comb begin
    next_ptr.seq = d_ptr_q.seq + 1'b1;
    if (slot_wrap) begin
      next_ptr.slot  = '0;
      next_ptr.line  = d_line_base_q;
      next_ptr.guard = d_guard_base_q;
    end else begin
      next_ptr.slot  = slot_inc[SlotW-1:0];
      next_ptr.line  = d_ptr_q.line + LineW'(HdrLines) + LineW'(d_lines_q);
      next_ptr.guard = d_ptr_q.guard + GuardW'(d_lines_q);
    end
  end

  // A write-back that meets a speculative read is held for one cycle. Reads come at most every
  // other cycle, so the held write always goes next.
  logic                     pend_valid_q;
  logic          [CtxW-1:0] pend_addr_q;
  pna_ctx_word_t            pend_data_q;
  logic                     wr_valid;
  logic          [CtxW-1:0] wr_addr;
  pna_ctx_word_t            wr_data;

  assign wr_valid = pend_valid_q || d_accept_q;
  assign wr_addr  = pend_valid_q ? pend_addr_q : d_ctx_addr_q;
  assign wr_data  = pend_valid_q ? pend_data_q : '{seq: next_ptr.seq, slot: next_ptr.slot};

  assign ctx_we_o    = wr_valid && ctx_wfree_i;
  assign ctx_waddr_o = wr_addr;
  assign ctx_wdata_o = wr_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= wr_valid && !ctx_wfree_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid && !ctx_wfree_i) begin
      pend_addr_q <= wr_addr;
      pend_data_q <= wr_data;
    end
  end

  // Forwarding entries
  logic hist_valid_d[HistDepth];

  always_comb begin
    for (int i = 0; i < HistDepth; i++) begin
      if (!d_accept_q) begin
        hist_valid_d[i] = hist_valid_q[i] && !(inval_valid_i && hist_qid_q[i] == inval_qid_i);
      end else if (i == 0) begin
        hist_valid_d[i] = !(inval_valid_i && d_qid_q == inval_qid_i);
      end else begin
        hist_valid_d[i] = hist_valid_q[i-1] && !(inval_valid_i && hist_qid_q[i-1] == inval_qid_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < HistDepth; i++) begin
        hist_valid_q[i] <= 1'b0;
      end
    end else begin
      for (int i = 0; i < HistDepth; i++) begin
        hist_valid_q[i] <= hist_valid_d[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_accept_q) begin
      hist_qid_q[0]  <= d_qid_q;
      hist_addr_q[0] <= d_ctx_addr_q;
      hist_ptr_q[0]  <= next_ptr;
      for (int i = 1; i < HistDepth; i++) begin
        hist_qid_q[i]  <= hist_qid_q[i-1];
        hist_addr_q[i] <= hist_addr_q[i-1];
        hist_ptr_q[i]  <= hist_ptr_q[i-1];
      end
    end
  end

  assign latch_valid_o = d_latch_q;
  assign latch_qid_o   = d_qid_q;

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  pna_decision_t dec;
  pna_stat_ev_t  stat;
  logic          stat_valid;

  always_comb begin
    dec       = '0;
    dec.steer = d_steer_q;
    dec.err   = d_err_q;
    unique case (d_steer_q)
      SteerAccum: begin
        dec.qid        = d_qid_q;
        dec.qid_valid  = 1'b1;
        dec.slot       = d_ptr_q.slot;
        dec.slot_line  = d_ptr_q.line;
        dec.guard_line = d_ptr_q.guard;
        dec.lines      = d_lines_q;
        dec.first      = first;
        dec.complete   = complete;
        dec.op         = d_op_q;
        dec.typ        = d_typ_q;
        dec.sat        = d_sat_q;
      end
      SteerCredit: begin
        dec.qid       = d_qid_q;
        dec.qid_valid = 1'b1;
      end
      SteerRepl: begin
        dec.gid = d_qid_q;
        dec.grp = d_grp_q;
      end
      SteerDrop: begin
        dec.qid       = d_qid_known_q ? d_qid_q : '0;
        dec.qid_valid = d_qid_known_q;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    stat.qid       = dec.qid;
    stat.qid_valid = dec.qid_valid;
    stat_valid     = d_valid_q && (d_steer_q == SteerAccum || d_steer_q == SteerDrop);
    unique case (d_err_q)
      ErrMalformed: stat.id = CntErrMalformed;
      ErrUnmatched: stat.id = CntErrUnmatched;
      ErrAclDeny:   stat.id = CntErrAclDeny;
      ErrInactive:  stat.id = CntErrInactive;
      ErrStale:     stat.id = CntErrStale;
      ErrLength:    stat.id = CntErrLength;
      ErrSeq:       stat.id = CntErrSeq;
      ErrNoCredit:  stat.id = CntErrNoCredit;
      default:      stat.id = CntContribOk;
    endcase
  end

  logic dec_valid_q;
  logic accum_q;
  logic stat_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q  <= 1'b0;
      accum_q      <= 1'b0;
      stat_valid_q <= 1'b0;
    end else begin
      dec_valid_q  <= d_valid_q;
      accum_q      <= d_accept_q;
      stat_valid_q <= stat_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      dec_o  <= dec;
      stat_o <= stat;
    end
  end

  assign dec_valid_o  = dec_valid_q;
  assign accum_o      = accum_q;
  assign stat_valid_o = stat_valid_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(rec_no_overflow, rec_valid_i |-> rec_ready)
  `PNA_ASSERT(hdr_no_overflow, hdr_valid_i |-> hdr_ready)
  `PNA_ASSERT(lpm_no_overflow, lpm_push |-> lpm_ready)
  `PNA_ASSERT(acl_with_lpm, acl_valid_i == lpm_valid_i)
  // The group entry and count read for the head are used only if the head has not moved since
  `PNA_ASSERT(head_held_until_fire, (head_valid && !fire) |=> (head_valid && $stable(head)))
  // Up to two lookups sit in the read pipeline and one more may be arriving
  `PNA_ASSERT(hdr_after_lookup, 32'(hdr_count) <= 32'(rec_count) + 3)
  `PNA_ASSERT(lpm_after_lookup, 32'(lpm_count) <= 32'(rec_count) + 3)
  // The join adds at most one cycle once the record, its header checks and its SID result are in
  `PNA_ASSERT(no_join_stall, head_valid && hdr_head_valid && lpm_avail && !fire |=> fire)
  `PNA_ASSERT(held_write_goes, pend_valid_q |-> ctx_wfree_i)
  `PNA_ASSERT(one_held_write, pend_valid_q |-> !d_accept_q)
  `PNA_ASSERT(accept_in_range, fire && accept |-> head.qid_ok && flags_i.open)
  `PNA_ASSERT(count_below_fanin, d_accept_q |-> FaninW'(cnt_rdata) < d_fanin_q)
  `PNA_ASSERT(slot_in_range, d_accept_q |-> SlotsW'(d_ptr_q.slot) < d_slots_q)
  `PNA_ASSERT_KNOWN(fire_known, fire)
  `PNA_ASSERT_KNOWN(dec_valid_known, dec_valid_o)

  `PNA_COVER(forward_from_history, fire && accept && hist_hit != '0)
  `PNA_COVER(forward_from_previous, fire && accept && hist_sel[0])
  `PNA_COVER(write_back_held, pend_valid_q)
  `PNA_COVER(slot_completes, d_accept_q && complete)

endmodule
