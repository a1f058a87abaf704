// Speculative descriptor and producer-context reads started at each lookup.
module pna_ctx_lookup
  import pna_pkg::*;
  import pna_ctx_pkg::*;
#(
    parameter  int unsigned NumQueues = 256,
    localparam int unsigned QAddrW    = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          lkup_valid_i,
    input pna_lkup_req_t lkup_i,

    // Descriptor read, wins over command accesses
    output logic                   cfg_re_o,
    output logic      [QAddrW-1:0] cfg_raddr_o,
    input  pna_qcfg_t              cfg_rdata_i,

    // Producer-context read, wins over every write
    output logic                     ctx_re_o,
    output logic          [CtxW-1:0] ctx_raddr_o,
    input  pna_ctx_word_t            ctx_rdata_i,

    output logic         rec_valid_o,
    output pna_ctx_rec_t rec_o
);

  `include "pna_assert.svh"

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  logic [QidW-1:0] lkup_qid;
  logic            lkup_qid_ok;

  assign lkup_qid    = lkup_i.da[63-:QidW];
  assign lkup_qid_ok = 32'(lkup_qid) < NumQueues;
  assign cfg_re_o    = lkup_valid_i && lkup_qid_ok;
  assign cfg_raddr_o = QAddrW'(lkup_qid);

  logic                s1_valid_q;
  logic [    QidW-1:0] s1_qid_q;
  logic                s1_qid_ok_q;
  logic [    PidW-1:0] s1_pid_q;
  logic [    SeqW-1:0] s1_seq_q;
  logic [  EpochW-1:0] s1_tag_q;
  logic                s1_ver_q;
  logic [LocFuncW-1:0] s1_sa_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= lkup_valid_i;
    end
  end

  // Loaded in every cycle, so that the valid reaches no enable
  always_ff @(posedge clk_i) begin
    s1_qid_q    <= lkup_qid;
    s1_qid_ok_q <= lkup_qid_ok;
    s1_pid_q    <= lkup_i.da[63-QidW-:PidW];
    s1_seq_q    <= lkup_i.da[63-QidW-PidW-:SeqW];
    s1_tag_q    <= lkup_i.tag;
    s1_ver_q    <= lkup_i.ver;
    s1_sa_q     <= lkup_i.sa_pfx;
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTOR CHECKS
  // ---------------------------------------------------------------------------
  // The descriptor is zero when the qid is out of range, so no stale word reaches the record. The
  // credit and emission fields are not used by the decision.
  /* verilator lint_off UNUSEDSIGNAL */
  pna_qcfg_t                cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [LocFuncW-1:0] up_mask;

  assign cfg     = s1_qid_ok_q ? cfg_rdata_i : '0;
  assign up_mask = ~({LocFuncW{1'b1}} >> cfg.up_plen);

  logic         s2_valid_q;
  pna_ctx_rec_t s2_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_rec_q.qid        <= s1_qid_q;
      s2_rec_q.qid_ok     <= s1_qid_ok_q;
      s2_rec_q.pid_ok     <= FaninW'(s1_pid_q) < cfg.fanin;
      s2_rec_q.epoch_ok   <= s1_tag_q == cfg.epoch;
      s2_rec_q.dest_up    <= cfg.dest == DestUp;
      s2_rec_q.sa_ok      <= ((s1_sa_q ^ cfg.up_prefix) & up_mask) == '0;
      s2_rec_q.seq        <= s1_seq_q;
      s2_rec_q.ver        <= s1_ver_q;
      s2_rec_q.fanin      <= cfg.fanin;
      s2_rec_q.slots      <= cfg.slots;
      s2_rec_q.lines      <= cfg.lines;
      s2_rec_q.op         <= cfg.op;
      s2_rec_q.typ        <= cfg.typ;
      s2_rec_q.sat        <= cfg.sat;
      s2_rec_q.line_base  <= cfg.line_base;
      s2_rec_q.guard_base <= cfg.guard_base;
      s2_rec_q.ctx_addr   <= cfg.ctx_base + CtxW'(s1_pid_q);
      s2_rec_q.ptr        <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // PRODUCER CONTEXT READ
  // ---------------------------------------------------------------------------
  assign ctx_re_o    = s2_valid_q;
  assign ctx_raddr_o = s2_rec_q.ctx_addr;

  // The stage-2 record is still held while the read returns, because the next lookup reaches
  // stage 2 two cycles later at the earliest.
  logic         s3_valid_q;
  logic         s4_valid_q;
  pna_ctx_rec_t s4_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_rec_q          <= s2_rec_q;
      s4_rec_q.ptr.seq  <= ctx_rdata_i.seq;
      s4_rec_q.ptr.slot <= ctx_rdata_i.slot;
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT LINE AND GUARD ENTRY
  // ---------------------------------------------------------------------------
  logic [LinesW:0] slot_stride;

  assign slot_stride = (LinesW + 1)'(HdrLines) + (LinesW + 1)'(s4_rec_q.lines);

  always_comb begin
    rec_o           = s4_rec_q;
    rec_o.ptr.line  = s4_rec_q.line_base + LineW'(s4_rec_q.ptr.slot) * LineW'(slot_stride);
    rec_o.ptr.guard = s4_rec_q.guard_base + GuardW'(s4_rec_q.ptr.slot) * GuardW'(s4_rec_q.lines);
  end

  assign rec_valid_o = s4_valid_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(lookup_spacing, lkup_valid_i |=> !lkup_valid_i)
  `PNA_ASSERT_KNOWN(lkup_valid_known, lkup_valid_i)

endmodule
