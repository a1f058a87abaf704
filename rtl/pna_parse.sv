// Frame intake, header parser and ingress FIFO.
module pna_parse
  import pna_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Switch ingress
    input  logic [    DataW-1:0] s_axis_tdata_i,
    input  logic [BeatBytes-1:0] s_axis_tkeep_i,
    input  logic                 s_axis_tlast_i,
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,

    // Lookup issue (pna_sid_lpm, pna_ctx, pna_tblmgr)
    input  logic          live_ver_i,
    output logic          lkup_valid_o,
    output pna_lkup_req_t lkup_o,
    output logic          hdr_valid_o,
    output pna_hdr_info_t hdr_o,

    // Decisions in lookup order
    input logic          dec_valid_i,
    input pna_decision_t dec_i,

    // Release to the accumulator
    output logic          acc_valid_o,
    output pna_acc_beat_t acc_o,
    output logic          cmpl_rel_valid_o,
    output pna_cmpl_rel_t cmpl_rel_o,
    output logic          cmpl_len_valid_o,
    output logic          cmpl_len_ok_o,

    // Release to pass-through, with the version of a looked-up frame on its last beat
    output logic      pass_valid_o,
    input  logic      pass_ready_i,
    output pna_beat_t pass_o,
    output logic      pass_retire_o,
    output logic      pass_ver_o,

    // Release to the replica buffer
    output logic          rpl_valid_o,
    input  logic          rpl_ready_i,
    output pna_rpl_beat_t rpl_o,

    // Release to credit intake
    output logic               credit_intake_valid_o,
    output pna_credit_intake_t credit_intake_o,

    // Accepted contribution that failed its length check at tlast (pna_ctx)
    output logic            late_latch_valid_o,
    output logic [QidW-1:0] late_latch_qid_o,

    // Version retirement of frames dropped or consumed
    output logic retire_valid_o,
    output logic retire_ver_o,

    // Statistics
    output logic         stat_in_valid_o,
    output pna_stat_ev_t stat_in_o,
    output logic         stat_rel_valid_o,
    output pna_stat_ev_t stat_rel_o
);

  `include "pna_assert.svh"

  import pna_parse_pkg::*;

  // ---------------------------------------------------------------------------
  // INTAKE
  // ---------------------------------------------------------------------------
  logic             ready_q;
  logic             word_valid;
  pna_parse_word_t  word;
  logic             frame_push;
  pna_parse_frame_t frame_in;
  logic             verdict_push;
  logic             verdict_err_in;

  pna_parse_intake u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .ready_i        (ready_q),
      .live_ver_i     (live_ver_i),
      .lkup_valid_o   (lkup_valid_o),
      .lkup_o         (lkup_o),
      .hdr_valid_o    (hdr_valid_o),
      .hdr_o          (hdr_o),
      .word_valid_o   (word_valid),
      .word_o         (word),
      .frame_valid_o  (frame_push),
      .frame_o        (frame_in),
      .verdict_valid_o(verdict_push),
      .verdict_err_o  (verdict_err_in),
      .stat_in_valid_o(stat_in_valid_o),
      .stat_in_o      (stat_in_o)
  );

  // ---------------------------------------------------------------------------
  // INGRESS FIFO
  // ---------------------------------------------------------------------------
  // The head beat is shown on the RAM output. The RAM keeps no output between reads, so the head's
  // word is read again in every cycle it waits, and it keeps its entry until it is taken. The count
  // therefore includes the head. The RAM reads whenever the count is not zero, because the take
  // decision depends on the decision input and only picks the address. A read of a word just taken
  // has no effect.
  logic            [  FifoPtrW-1:0] wr_ptr_q;
  logic            [  FifoPtrW-1:0] rd_ptr_q;  // next word to fetch
  logic            [FifoCountW-1:0] count_q;  // words written and not taken, head included
  logic                             head_valid_q;
  logic                             head_take;
  logic                             fetch;
  logic                             read;
  logic                             ram_read;
  logic            [  FifoPtrW-1:0] raddr;
  pna_parse_word_t                  head;

  assign fetch = (count_q != FifoCountW'(head_valid_q)) && (!head_valid_q || head_take);
  assign read = fetch || (head_valid_q && !head_take);
  assign raddr = fetch ? rd_ptr_q : rd_ptr_q - 1'b1;

  assign ram_read = (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (word_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q      <= count_q + FifoCountW'(word_valid) - FifoCountW'(head_take);
      head_valid_q <= read;
    end
  end

  pna_ram_1r1w #(
      .Depth(FifoDepth),
      .Width($bits(pna_parse_word_t))
  ) u_fifo_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (word_valid),
      .waddr_i(wr_ptr_q),
      .wdata_i(word),
      .re_i   (ram_read),
      .raddr_i(raddr),
      .rdata_o(head)
  );

  // ---------------------------------------------------------------------------
  // FRAME, DECISION AND VERDICT QUEUES
  // ---------------------------------------------------------------------------
  logic                               frame_ready;
  logic                               frame_valid;
  pna_parse_frame_t                   frame_head;
  logic                               frame_pop;
  logic             [FrameCountW-1:0] frame_count;

  pna_fifo #(
      .Depth(FrameDepth),
      .Width($bits(pna_parse_frame_t))
  ) u_frame_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (frame_push),
      .in_ready_o (frame_ready),
      .in_data_i  (frame_in),
      .out_valid_o(frame_valid),
      .out_ready_i(frame_pop),
      .out_data_o (frame_head),
      .count_o    (frame_count)
  );

  pna_parse_dec_t                            dec_trim;
  logic                                      dec_queue_ready;
  logic                                      dec_queue_valid;
  pna_parse_dec_t                            dec_queue_head;
  logic                                      dec_queue_pop;
  logic                                      dec_bypass;
  logic           [$clog2(FrameDepth+1)-1:0] unused_dec_queue_count;

  always_comb begin
    dec_trim.steer      = dec_i.steer;
    dec_trim.qid        = dec_i.qid;
    dec_trim.slot       = dec_i.slot;
    dec_trim.slot_line  = dec_i.slot_line;
    dec_trim.guard_line = dec_i.guard_line;
    dec_trim.lines      = dec_i.lines;
    dec_trim.first      = dec_i.first;
    dec_trim.complete   = dec_i.complete;
    dec_trim.op         = dec_i.op;
    dec_trim.typ        = dec_i.typ;
    dec_trim.sat        = dec_i.sat;
    dec_trim.gid        = dec_i.gid;
    dec_trim.grp        = dec_i.grp;
  end

  // The error class and qid_valid are for ctx's own statistics
  logic unused_dec_fields;
  assign unused_dec_fields = ^{dec_i.err, dec_i.qid_valid};

  pna_fifo #(
      .Depth(FrameDepth),
      .Width($bits(pna_parse_dec_t))
  ) u_dec_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (dec_valid_i && !dec_bypass),
      .in_ready_o (dec_queue_ready),
      .in_data_i  (dec_trim),
      .out_valid_o(dec_queue_valid),
      .out_ready_i(dec_queue_pop),
      .out_data_o (dec_queue_head),
      .count_o    (unused_dec_queue_count)
  );

  logic verdict_ready;
  logic verdict_valid;
  logic verdict_err;
  logic verdict_pop;
  logic [$clog2(VerdictDepth+1)-1:0] unused_verdict_count;

  pna_fifo #(
      .Depth(VerdictDepth),
      .Width(1)
  ) u_verdict_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (verdict_push),
      .in_ready_o (verdict_ready),
      .in_data_i  (verdict_err_in),
      .out_valid_o(verdict_valid),
      .out_ready_i(verdict_pop),
      .out_data_o (verdict_err),
      .count_o    (unused_verdict_count)
  );

  // ---------------------------------------------------------------------------
  // LATE LENGTH LATCH
  // ---------------------------------------------------------------------------
  // The release can wait far behind the input when the output holds the ingress FIFO, so the
  // length verdict of an accepted contribution latches its queue here, when both the verdict and the
  // decision are known, and later decisions see the latch. Verdicts and decisions come in frame
  // order. A decision leads its verdict only while its own frame is still arriving.
  localparam int unsigned JoinDecDepth = 2;

  logic                              join_verdict_valid;
  logic                              join_verdict_err;
  logic                              join_verdict_ready;
  logic [$clog2(VerdictDepth+1)-1:0] unused_join_verdict_count;
  logic                              join_dec_valid;
  logic [                    QidW:0] join_dec_in;
  logic [                    QidW:0] join_dec;
  logic                              join_dec_ready;
  logic [$clog2(JoinDecDepth+1)-1:0] unused_join_dec_count;
  logic                              join_fire;

  assign join_dec_in = {dec_i.steer == SteerAccum, dec_i.qid};
  assign join_fire   = join_verdict_valid && join_dec_valid;

  pna_fifo #(
      .Depth(VerdictDepth),
      .Width(1)
  ) u_join_verdicts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (verdict_push),
      .in_ready_o (join_verdict_ready),
      .in_data_i  (verdict_err_in),
      .out_valid_o(join_verdict_valid),
      .out_ready_i(join_fire),
      .out_data_o (join_verdict_err),
      .count_o    (unused_join_verdict_count)
  );

  pna_fifo #(
      .Depth(JoinDecDepth),
      .Width(QidW + 1)
  ) u_join_decisions (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (dec_valid_i),
      .in_ready_o (join_dec_ready),
      .in_data_i  (join_dec_in),
      .out_valid_o(join_dec_valid),
      .out_ready_i(join_fire),
      .out_data_o (join_dec),
      .count_o    (unused_join_dec_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_latch_valid_o <= 1'b0;
    end else begin
      late_latch_valid_o <= join_fire && join_verdict_err && join_dec[QidW];
    end
  end

  always_ff @(posedge clk_i) begin
    late_latch_qid_o <= join_dec[QidW-1:0];
  end

  // ---------------------------------------------------------------------------
  // INPUT READY
  // ---------------------------------------------------------------------------
  // Registered. A beat accepted now and one accepted next cycle may still need room,
  // so two words and four frame entries (entry write, input register, this cycle and
  // the next) are kept in reserve. Takes are not credited, which costs one cycle of
  // ready when the FIFO runs full.
  logic ready_d;

  assign ready_d = init_done_i &&
                   (32'(count_q) + 32'(word_valid) + 32'(ready_q) < FifoDepth) &&
                   (32'(frame_count) + 4 <= FrameDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  assign s_axis_tready_o = ready_q;

  // ---------------------------------------------------------------------------
  // RELEASE
  // ---------------------------------------------------------------------------
  pna_parse_release u_release (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .head_valid_i         (head_valid_q),
      .head_i               (head),
      .head_take_o          (head_take),
      .frame_valid_i        (frame_valid),
      .frame_i              (frame_head),
      .frame_pop_o          (frame_pop),
      .dec_queue_valid_i    (dec_queue_valid),
      .dec_queue_i          (dec_queue_head),
      .dec_queue_pop_o      (dec_queue_pop),
      .dec_valid_i          (dec_valid_i),
      .dec_i                (dec_trim),
      .dec_bypass_o         (dec_bypass),
      .verdict_valid_i      (verdict_valid),
      .verdict_err_i        (verdict_err),
      .verdict_pop_o        (verdict_pop),
      .acc_valid_o          (acc_valid_o),
      .acc_o                (acc_o),
      .cmpl_rel_valid_o     (cmpl_rel_valid_o),
      .cmpl_rel_o           (cmpl_rel_o),
      .cmpl_len_valid_o     (cmpl_len_valid_o),
      .cmpl_len_ok_o        (cmpl_len_ok_o),
      .pass_valid_o         (pass_valid_o),
      .pass_ready_i         (pass_ready_i),
      .pass_o               (pass_o),
      .pass_retire_o        (pass_retire_o),
      .pass_ver_o           (pass_ver_o),
      .rpl_valid_o          (rpl_valid_o),
      .rpl_ready_i          (rpl_ready_i),
      .rpl_o                (rpl_o),
      .credit_intake_valid_o(credit_intake_valid_o),
      .credit_intake_o      (credit_intake_o),
      .retire_valid_o       (retire_valid_o),
      .retire_ver_o         (retire_ver_o),
      .stat_rel_valid_o     (stat_rel_valid_o),
      .stat_rel_o           (stat_rel_o)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Lookups and headers owed to the decision path
  logic [FrameCountW:0] lkup_open_q;  // lookups without a decision
  logic [FrameCountW:0] hdr_owed_q;  // lookups without a header report

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lkup_open_q <= '0;
      hdr_owed_q  <= '0;
    end else begin
      lkup_open_q <= lkup_open_q + (FrameCountW + 1)'(lkup_valid_o) - (FrameCountW + 1)'(dec_valid_i);
      hdr_owed_q <= hdr_owed_q + (FrameCountW + 1)'(lkup_valid_o) - (FrameCountW + 1)'(hdr_valid_o);
    end
  end

  `PNA_ASSERT(ready_after_init, s_axis_tready_o |-> init_done_i)
  `PNA_ASSERT(fifo_no_overflow, word_valid |-> (32'(count_q) < FifoDepth))
  `PNA_ASSERT(fifo_head_read, head_valid_q |-> $past(read))
  `PNA_ASSERT(fifo_read_when_used, read |-> ram_read)
  `PNA_ASSERT(fifo_head_in_count, head_valid_q |-> (count_q != '0))
  `PNA_ASSERT(fifo_head_kept, (head_valid_q && !head_take) |=> (head_valid_q && $stable(head)))
  `PNA_ASSERT(frame_queue_no_overflow, frame_push |-> frame_ready)
  `PNA_ASSERT(dec_queue_no_overflow, (dec_valid_i && !dec_bypass) |-> dec_queue_ready)
  `PNA_ASSERT(verdict_queue_no_overflow, verdict_push |-> verdict_ready)
  `PNA_ASSERT(join_verdicts_no_overflow, verdict_push |-> join_verdict_ready)
  `PNA_ASSERT(join_decisions_no_overflow, dec_valid_i |-> join_dec_ready)
  `PNA_COVER(join_decision_first, join_dec_valid && !join_verdict_valid)
  `PNA_ASSERT(decision_for_lookup, dec_valid_i |-> (lkup_open_q != '0))
  `PNA_ASSERT(header_for_lookup, hdr_valid_o |-> (hdr_owed_q != '0))
  `PNA_COVER(cover_fifo_full_stall, s_axis_tvalid_i && !s_axis_tready_o && init_done_i)

endmodule
