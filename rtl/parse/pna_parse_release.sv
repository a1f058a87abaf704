// Release of the ingress FIFO head frame to drop, pass-through, accumulator, replica buffer or credit intake.
module pna_parse_release
  import pna_pkg::*;
  import pna_parse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Head beat of the ingress FIFO
    input  logic            head_valid_i,
    input  pna_parse_word_t head_i,
    output logic            head_take_o,

    // Frame queue head
    input  logic             frame_valid_i,
    input  pna_parse_frame_t frame_i,
    output logic             frame_pop_o,

    // Decision queue head, and the decision arriving now for a bypass
    input  logic           dec_queue_valid_i,
    input  pna_parse_dec_t dec_queue_i,
    output logic           dec_queue_pop_o,
    input  logic           dec_valid_i,
    input  pna_parse_dec_t dec_i,
    output logic           dec_bypass_o,

    // Length verdicts of looked-up frames
    input  logic verdict_valid_i,
    input  logic verdict_err_i,
    output logic verdict_pop_o,

    // Accumulator
    output logic          acc_valid_o,
    output pna_acc_beat_t acc_o,
    output logic          cmpl_rel_valid_o,
    output pna_cmpl_rel_t cmpl_rel_o,
    output logic          cmpl_len_valid_o,
    output logic          cmpl_len_ok_o,

    // Pass-through, with the version of a looked-up frame on its last beat
    output logic      pass_valid_o,
    input  logic      pass_ready_i,
    output pna_beat_t pass_o,
    output logic      pass_retire_o,
    output logic      pass_ver_o,

    // Replica buffer
    output logic          rpl_valid_o,
    input  logic          rpl_ready_i,
    output pna_rpl_beat_t rpl_o,

    // Credit intake
    output logic               credit_intake_valid_o,
    output pna_credit_intake_t credit_intake_o,

    // Version retirement and statistics
    output logic         retire_valid_o,
    output logic         retire_ver_o,
    output logic         stat_rel_valid_o,
    output pna_stat_ev_t stat_rel_o
);

  `include "pna_assert.svh"

  // ---------------------------------------------------------------------------
  // FRAME IN RELEASE
  // ---------------------------------------------------------------------------
  logic             in_frame_q;
  pna_parse_frame_t cur_frame_q;
  pna_parse_dec_t   cur_dec_q;
  pna_steer_e       cur_steer_q;
  logic             verdict_taken_q;

  logic             first;
  logic             head_dec_valid;
  pna_parse_dec_t   head_dec;
  pna_parse_frame_t frame;
  pna_parse_dec_t   dec;
  pna_steer_e       steer;
  logic             decided;
  logic             to_out;
  logic             out_in_ready;
  logic             fire;
  logic             cur_to_out;
  logic             fire_next;
  logic             last;

  assign first          = !in_frame_q;
  assign head_dec_valid = dec_queue_valid_i || dec_valid_i;
  assign head_dec       = dec_queue_valid_i ? dec_queue_i : dec_i;

  // A frame starts with the frame queue head and, when looked up, the oldest decision
  always_comb begin
    frame = cur_frame_q;
    dec   = cur_dec_q;
    steer = cur_steer_q;
    if (first) begin
      frame = frame_i;
      dec   = head_dec;
      steer = frame_i.lkup ? head_dec.steer : SteerPass;
    end
  end

  // Steer and line count are read from the queue heads at the first beat only
  logic unused_frame_fields;
  assign unused_frame_fields = ^{frame.stated_lines, frame.hdr_bytes, dec.steer, dec.lines, dec.slot_line};

  assign decided = !first || (frame_valid_i && (!frame_i.lkup || head_dec_valid));
  assign to_out = (steer == SteerPass) || (steer == SteerRepl);
  assign fire = head_valid_i && decided && (!to_out || out_in_ready);

  // Fire of a beat after the first, from flops alone, for the wide registers that must hold
  assign cur_to_out = (cur_steer_q == SteerPass) || (cur_steer_q == SteerRepl);
  assign fire_next = head_valid_i && in_frame_q && (!cur_to_out || out_in_ready);
  assign last = head_i.beat.last;

  assign head_take_o = fire;
  assign frame_pop_o = fire && first;
  assign dec_queue_pop_o = fire && first && frame_i.lkup && dec_queue_valid_i;
  assign dec_bypass_o = fire && first && frame_i.lkup && !dec_queue_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q  <= 1'b0;
      cur_steer_q <= SteerDrop;
    end else begin
      if (fire) begin
        in_frame_q <= !last;
      end
      if (first) begin
        cur_steer_q <= steer;
      end
    end
  end

  // The frame registers load in every cycle between frames, so that their enable is a flop
  always_ff @(posedge clk_i) begin
    if (first) begin
      cur_frame_q <= frame_i;
      cur_dec_q   <= head_dec;
    end
  end

  // ---------------------------------------------------------------------------
  // LENGTH VERDICT
  // ---------------------------------------------------------------------------
  // The verdict is taken as soon as the frame is in release and its tail was checked,
  // which may be ahead of its last beat when the frame is cut through.
  logic is_cmpl;

  assign verdict_pop_o = verdict_valid_i &&
                         ((fire && first && frame_i.lkup) ||
                          (in_frame_q && cur_frame_q.lkup && !verdict_taken_q));
  assign is_cmpl = (steer == SteerAccum) && dec.complete;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_taken_q <= 1'b0;
    end else if (fire && first) begin
      verdict_taken_q <= verdict_pop_o;
    end else if (verdict_pop_o) begin
      verdict_taken_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // BEAT POSITION
  // ---------------------------------------------------------------------------
  logic [ RelIdxW-1:0] rel_idx_q;
  logic [DataIdxW-1:0] data_idx_q;
  logic [   LineW-1:0] data_line_q;
  logic [  GuardW-1:0] data_guard_q;
  logic [  LinesW-1:0] wr_lines_q;

  logic [ RelIdxW-1:0] rel_idx;
  logic [         1:0] hdr_last_beat;  // beat holding byte H - 1
  logic [         2:0] shift_sel;  // H = 64 * hdr_last_beat + 8 * shift_sel + 6
  logic                is_hdr;
  logic                at_hdr_last;
  logic                at_data_first;
  logic [  LinesW-1:0] wr_lines;

  // The shifter controls come from the frame register alone, because through the frame queue's read mux
  // they set the 512-bit shifter's select too late. The first beat is always a header beat, and the header
  // of a frame that is accumulated or taken as a credit ends in beat 1 or later.
  assign rel_idx = first ? '0 : rel_idx_q;
  assign hdr_last_beat = cur_frame_q.hdr_bytes[7:6];
  assign shift_sel = cur_frame_q.hdr_bytes[5:3];
  assign is_hdr = first || (rel_idx_q <= RelIdxW'(hdr_last_beat));
  assign at_hdr_last = !first && (rel_idx_q == RelIdxW'(hdr_last_beat));
  assign at_data_first = !first && (rel_idx_q == RelIdxW'(hdr_last_beat) + 1'b1);
  assign wr_lines = (head_dec.lines < frame_i.stated_lines) ? head_dec.lines : frame_i.stated_lines;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_idx_q    <= '0;
      data_idx_q   <= '0;
      data_line_q  <= '0;
      data_guard_q <= '0;
      wr_lines_q   <= '0;
    end else if (fire) begin
      if (last) begin
        rel_idx_q <= '0;
      end else if (rel_idx != RelIdxW'(RelIdxMax)) begin
        rel_idx_q <= rel_idx + 1'b1;
      end
      if (first) begin
        data_idx_q   <= '0;
        data_line_q  <= head_dec.slot_line + LineW'(HdrLines);
        data_guard_q <= head_dec.guard_line;
        wr_lines_q   <= wr_lines;
      end else if (!is_hdr) begin
        if (data_idx_q != '1) begin
          data_idx_q <= data_idx_q + 1'b1;
        end
        data_line_q  <= data_line_q + 1'b1;
        data_guard_q <= data_guard_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PAYLOAD SHIFTER
  // ---------------------------------------------------------------------------
  // H is 54 plus a multiple of 8, so payload byte 0 sits at 8 * shift_sel + 6 in its beat.
  // Each output beat joins the tail of the previous beat with the head of this one. The
  // beat that holds byte H - 1 is also shifted against itself, which lets a credit record
  // that ends in that beat be read without waiting for the next one. Beat 0 is never the
  // previous beat of a shifted one, because a shifted header ends in beat 1 or later.
  localparam int unsigned WindowW = 2 * DataW - 8 * 8;  // bytes 6 to 125 of the two beats

  localparam int unsigned LowBit = 8 * 6;  // payload never starts below byte 6

  logic [DataW-1:LowBit] prev_q;
  logic [DataW-1:LowBit] shift_low;
  logic [WindowW-1:0] shift_window;
  logic [DataW-1:0] shifted;

  always_ff @(posedge clk_i) begin
    if (fire_next) begin
      prev_q <= head_i.beat.data[DataW-1:LowBit];
    end
  end

  assign shift_low    = at_hdr_last ? head_i.beat.data[DataW-1:LowBit] : prev_q;
  assign shift_window = {head_i.beat.data[8*(BeatBytes-2)-1:0], shift_low};

  always_comb begin
    unique case (shift_sel)
      3'd0:    shifted = shift_window[0+:DataW];
      3'd1:    shifted = shift_window[64+:DataW];
      3'd2:    shifted = shift_window[128+:DataW];
      3'd3:    shifted = shift_window[192+:DataW];
      3'd4:    shifted = shift_window[256+:DataW];
      3'd5:    shifted = shift_window[320+:DataW];
      3'd6:    shifted = shift_window[384+:DataW];
      default: shifted = shift_window[448+:DataW];
    endcase
  end

  // ---------------------------------------------------------------------------
  // ACCUMULATOR STREAM
  // ---------------------------------------------------------------------------
  logic                      acc_fire;
  pna_acc_beat_t             acc_d;
  logic          [LineW-1:0] acc_line;
  logic                      bad_at_first;

  assign acc_fire = fire && (steer == SteerAccum);

  // Header line of the first beat straight from the decision, later ones from the frame register
  always_comb begin
    if (first) begin
      acc_line = head_dec.slot_line;
    end else if (is_hdr) begin
      acc_line = cur_dec_q.slot_line + LineW'(rel_idx_q);
    end else begin
      acc_line = data_line_q;
    end
  end

  always_comb begin
    acc_d.data     = is_hdr ? head_i.beat.data : shifted;
    acc_d.line     = acc_line;
    acc_d.guard    = is_hdr ? dec.guard_line : data_guard_q;
    acc_d.hdr      = is_hdr;
    acc_d.idx_hdr  = rel_idx[1:0];
    acc_d.idx_data = is_hdr ? '0 : data_idx_q[LinesW-1:0];
    acc_d.wr       = is_hdr ? dec.complete : (data_idx_q < DataIdxW'(wr_lines_q));
    acc_d.first    = dec.first;
    acc_d.complete = dec.complete;
    acc_d.last     = last;
    acc_d.len_err  = last && head_i.len_err;
    acc_d.op       = dec.op;
    acc_d.typ      = dec.typ;
    acc_d.sat      = dec.sat;
    acc_d.qid      = dec.qid;
    acc_d.slot     = dec.slot;
  end

  // A completing contribution whose verdict is already bad at its first beat is not announced, because
  // its slot is never staged and its completion marks the queue failed. A two-beat contribution always
  // ends this way, so the releases announced to pna_emit are at least three cycles apart.
  assign bad_at_first = first && verdict_pop_o && verdict_err_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_o      <= 1'b0;
      cmpl_rel_valid_o <= 1'b0;
      cmpl_len_valid_o <= 1'b0;
    end else begin
      acc_valid_o      <= acc_fire;
      cmpl_rel_valid_o <= fire && first && is_cmpl && !bad_at_first;
      cmpl_len_valid_o <= verdict_pop_o && is_cmpl && !bad_at_first;
    end
  end

  // The beat register loads every cycle, because acc_valid_o qualifies it and an enable
  // would add the release decision to a 560-flop fanout
  always_ff @(posedge clk_i) begin
    acc_o <= acc_d;
  end

  always_ff @(posedge clk_i) begin
    if (fire && first) begin
      cmpl_rel_o.qid  <= dec.qid;
      cmpl_rel_o.slot <= dec.slot;
    end
    if (verdict_pop_o) begin
      cmpl_len_ok_o <= !verdict_err_i;
    end
  end

  // ---------------------------------------------------------------------------
  // CREDIT RECORD
  // ---------------------------------------------------------------------------
  logic [RecordW-1:0] record_q;
  logic [RecordW-1:0] record;
  logic               record_here;
  logic               credit_intake_fire;
  logic [ EpochW-1:0] tag_q;

  assign record_here        = at_hdr_last || at_data_first;
  // A credit header ends in beat 1 or later, so the record and the credit's last beat never come
  // with the first beat, and their enables use fire_next
  assign record             = record_here ? shifted[RecordW-1:0] : record_q;
  assign credit_intake_fire = fire_next && last && (cur_steer_q == SteerCredit);

  always_ff @(posedge clk_i) begin
    if (fire_next && record_here) begin
      record_q <= shifted[RecordW-1:0];
    end
  end

  // SRH Tag of the frame, loaded in every cycle between frames like the frame registers
  always_ff @(posedge clk_i) begin
    if (first) begin
      tag_q <= {head_i.beat.data[8*TagOffset+:8], head_i.beat.data[8*(TagOffset+1)+:8]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_intake_valid_o <= 1'b0;
    end else begin
      credit_intake_valid_o <= credit_intake_fire;
    end
  end

  // Record fields are big-endian: qid in bytes 0-1, epoch in 2-3, count in 4-7
  always_ff @(posedge clk_i) begin
    if (credit_intake_fire) begin
      credit_intake_o.qid       <= dec.qid;
      credit_intake_o.rec_qid   <= {record[7:0], record[15:8]};
      credit_intake_o.rec_epoch <= {record[23:16], record[31:24]};
      credit_intake_o.rec_count <= {record[39:32], record[47:40], record[55:48], record[63:56]};
      credit_intake_o.tag_ok    <= {record[23:16], record[31:24]} == tag_q;
      credit_intake_o.len_err   <= head_i.len_err;
    end
  end

  // ---------------------------------------------------------------------------
  // PASS-THROUGH AND REPLICA OUTPUT
  // ---------------------------------------------------------------------------
  // One output buffer serves both, in release order. It lets the frames behind a pass-through or
  // Replicate frame leave the ingress FIFO while that frame waits for its target.
  pna_parse_out_t out_in;
  pna_parse_out_t out_head;
  logic           out_valid;
  logic           out_ready;

  always_comb begin
    out_in.repl        = (steer == SteerRepl);
    out_in.beat        = head_i.beat;
    out_in.retire      = last && frame.lkup && (steer == SteerPass);
    out_in.ver         = frame.ver;
    out_in.gid         = dec.gid;
    out_in.grp         = dec.grp;
    out_in.frame_bytes = frame.frame_bytes;
    out_in.len_err     = last && head_i.len_err;
  end

  pna_parse_outbuf u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_offer_i (head_valid_i && (first || cur_to_out)),
      .in_valid_i (fire && to_out),
      .in_ready_o (out_in_ready),
      .in_i       (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_head)
  );

  assign out_ready     = out_head.repl ? rpl_ready_i : pass_ready_i;
  assign pass_valid_o  = out_valid && !out_head.repl;
  assign pass_o        = out_head.beat;
  assign pass_retire_o = out_head.retire;
  assign pass_ver_o    = out_head.ver;
  assign rpl_valid_o   = out_valid && out_head.repl;

  always_comb begin
    rpl_o.beat        = out_head.beat;
    rpl_o.ver         = out_head.ver;
    rpl_o.gid         = out_head.gid;
    rpl_o.grp         = out_head.grp;
    rpl_o.frame_bytes = out_head.frame_bytes;
    rpl_o.len_err     = out_head.len_err;
  end

  // ---------------------------------------------------------------------------
  // RETIREMENT AND STATISTICS
  // ---------------------------------------------------------------------------
  // A Replicate frame retires in the replica buffer after its last copy, and a pass-through frame in
  // pna_emit when its last beat leaves on m_axis, so neither retires here.
  logic retire_fire;
  logic late_len_err;

  assign retire_fire = fire && last && frame.lkup && !to_out;
  assign late_len_err = fire && last && head_i.len_err &&
                        ((steer == SteerAccum) || (steer == SteerCredit) || (steer == SteerRepl));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_o   <= 1'b0;
      stat_rel_valid_o <= 1'b0;
    end else begin
      retire_valid_o   <= retire_fire;
      stat_rel_valid_o <= late_len_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_fire) begin
      retire_ver_o <= frame.ver;
    end
    if (late_len_err) begin
      stat_rel_o.id        <= CntErrLength;
      stat_rel_o.qid_valid <= (steer != SteerRepl);
      stat_rel_o.qid       <= dec.qid;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT_KNOWN(dec_valid_known, dec_valid_i)
  `PNA_ASSERT_KNOWN(pass_ready_known, pass_ready_i)
  `PNA_ASSERT_KNOWN(rpl_ready_known, rpl_ready_i)
  `PNA_ASSERT(
      steer_legal,
      (fire && first && frame_i.lkup) |-> (head_dec.steer inside {SteerDrop, SteerPass, SteerAccum, SteerRepl, SteerCredit}))
  `PNA_ASSERT(retire_one_way, (fire && last && frame.lkup) |-> $onehot({retire_fire, out_in.retire,
                                                                        steer == SteerRepl}))
  `PNA_ASSERT(verdict_by_last,
              (fire && last && frame.lkup) |-> (verdict_pop_o || (!first && verdict_taken_q)))
  `PNA_ASSERT(accum_header_whole, (acc_fire && first) |-> (frame_i.hdr_bytes[7:6] != 2'd0))
  `PNA_ASSERT(credit_header_whole,
              (fire && first && (steer == SteerCredit)) |-> (frame_i.hdr_bytes[7:6] != 2'd0))
  `PNA_ASSERT(fire_next_matches, (fire && !first) == fire_next)
  `PNA_ASSERT(credit_not_single, (fire && first && (steer == SteerCredit)) |-> !last)
  `PNA_ASSERT(announced_release_spans_three, cmpl_rel_valid_o |-> !(fire && !first && last))
  `PNA_COVER(cover_dec_bypass, dec_bypass_o)
  `PNA_COVER(cover_cut_through_verdict, verdict_pop_o && in_frame_q && !fire)
  `PNA_COVER(cover_out_stall, fire == 1'b0 && head_valid_i && decided && to_out)

endmodule
