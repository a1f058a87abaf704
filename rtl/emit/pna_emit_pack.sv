// Packer: header line 0, the remaining header bytes and the payload lines into raw output beats.
module pna_emit_pack
  import pna_pkg::*;
  import pna_emit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Aggregate control
    input logic              start_i,  // a new aggregate owns the buffer
    input logic              run_i,    // the aggregate is live (not dropped)
    input logic              go_i,     // beat 0 may be sent
    input logic [LinesW-1:0] lines_i,

    // Emit buffer
    input  logic [AggMaxLines-1:0] present_i,
    input  logic                   wr_valid_i,
    input  logic [    BufIdxW-1:0] wr_idx_i,
    input  logic                   head_valid_i,
    input  logic [            1:0] head_full_i,
    input  logic [    HdrRotW-1:0] head_rot_i,
    input  logic [      DataW-1:0] head_rewrite_i,
    output logic                   rd_en_o,
    output logic [    BufIdxW-1:0] rd_idx_o,
    output logic                   rd_fetch_o,      // the read fetches a new line
    input  logic [      DataW-1:0] rd_data_i,       // valid in the cycle after a read only

    // Beats
    output logic      beat_valid_o,
    input  logic      beat_ready_i,
    input  logic      later_ready_i,  // ready for a beat after beat 0
    output pna_beat_t beat_o,
    output logic      first_o,        // the beat offered is beat 0
    output logic      later_valid_o   // a beat after beat 0 is offered, from flops only
);

  `include "pna_assert.svh"

  typedef enum logic [1:0] {
    StepCarry = 2'd0,  // partial header line into the carry
    StepHead  = 2'd1,  // header line 1 when the header has two full beats
    StepData  = 2'd2,
    StepDone  = 2'd3
  } step_e;

  typedef enum logic [1:0] {
    KindCarry = 2'd0,
    KindFull  = 2'd1,
    KindMerge = 2'd2
  } kind_e;

  // Every header is 6 bytes past a multiple of 8 (54 plus whole SRH words), so the header always
  // ends inside a line: the packer always carries and always ends with a short beat.

  // ---------------------------------------------------------------------------
  // READ SEQUENCE
  // ---------------------------------------------------------------------------
  // Lines are read in the order partial header line, header line 1 (two full header beats only),
  // then data lines, so the carry is loaded before beat 0 and no beat waits for it later.
  step_e step_q;
  logic [LinesW-1:0] data_idx_q;
  logic line_valid_q;  // a line from the buffer is at the RAM output
  kind_e line_kind_q;
  logic line_last_q;
  logic [BufIdxW-1:0] line_idx_q;
  logic first_pend_q;
  logic final_pend_q;
  logic done_q;
  logic carry_valid_q;
  logic [DataW-1:0] carry_q;
  logic swap_q;  // the RAM output holds the line before the merge line offered

  logic [BufIdxW-1:0] rd_idx;
  kind_e rd_kind;
  logic rd_last;
  logic rd_ok;
  logic fetch;
  logic line_free_pre;
  logic line_taken;
  logic reread;
  logic hold_merge;
  logic prev_head;
  logic [BufIdxW-1:0] prev_idx;
  logic take;

  always_comb begin
    unique case (step_q)
      StepCarry: begin
        rd_idx  = BufIdxW'(head_full_i);
        rd_kind = KindCarry;
      end
      StepHead: begin
        rd_idx  = BufIdxW'(1);
        rd_kind = KindFull;
      end
      default: begin
        rd_idx  = BufIdxW'(HdrLines) + BufIdxW'(data_idx_q);
        rd_kind = KindMerge;
      end
    endcase
  end

  // A line being written in this cycle can be read through the buffer's bypass. The write enable
  // comes late (it follows the forwarded line's match), so it enters after the presence select. A new
  // aggregate is never live in its start cycle, so the start does not gate the read.
  assign rd_last = (data_idx_q == lines_i - 1'b1);
  assign rd_ok = run_i && head_valid_i && (step_q != StepDone) &&
      (present_i[rd_idx] || (wr_valid_i && (wr_idx_i == rd_idx)));

  // The free test used for beat 0 leaves out the consumption by the sink, which breaks the loop
  // sink ready, beat valid, read enable; beat 0 never consumes the line register anyway.
  assign line_free_pre = !line_valid_q || (line_kind_q == KindCarry);
  // The line register is consumed only by beats after beat 0, whose valid and ready come from flops
  // on m_axis, so neither the start rule nor another source's valid reaches the line register.
  assign line_taken = later_ready_i && later_valid_o && line_valid_q && (line_kind_q != KindCarry);
  assign fetch = rd_ok && (line_free_pre || line_taken);

  // The buffer's read data is valid only in the cycle after a read. A line that waits for the sink is
  // therefore read again in every cycle that it is not taken, which costs no flops. The buffer is read
  // in every cycle of a running aggregate, so the read enable comes from flops, and the index selects
  // the line that is wanted in the next cycle.
  assign reread = run_i && line_valid_q && (line_kind_q != KindCarry) && !line_taken;
  assign rd_en_o = run_i && head_valid_i &&
      ((step_q != StepDone) || (line_valid_q && (line_kind_q != KindCarry)));

  // A merge beat that waits reads the previous line instead of its own, because the carry register
  // has already taken the rotated line (see BEAT). The line before data line 0 is the partial header
  // line, which is merged as it stands.
  assign hold_merge = reread && (line_kind_q == KindMerge);
  assign prev_head = (line_idx_q == BufIdxW'(HdrLines));
  assign prev_idx = prev_head ? BufIdxW'(head_full_i) : line_idx_q - 1'b1;

  always_comb begin
    if (hold_merge) begin
      rd_idx_o = prev_idx;
    end else if (reread || (step_q == StepDone)) begin
      rd_idx_o = line_idx_q;
    end else begin
      rd_idx_o = rd_idx;
    end
  end
  assign rd_fetch_o = fetch;

  // ---------------------------------------------------------------------------
  // BEAT
  // ---------------------------------------------------------------------------
  logic [DataW-1:0] rotated;
  logic [DataW-1:0] low_mask;
  logic [BeatBytesW-1:0] tail_len_m1;
  logic [DataW-1:0] carry_sel;
  logic [DataW-1:0] rotated_sel;
  logic [DataW-1:0] raw_sel;
  logic carry_ready;
  logic next_ready;
  logic data0_ready;
  logic first_valid;

  // Rotate the line up by the header remainder r = 8 * rot + 6 bytes
  always_comb begin
    rotated  = '0;
    low_mask = '0;
    for (int unsigned k = 0; k < 8; k++) begin
      if (head_rot_i == HdrRotW'(k)) begin
        rotated  = DataW'({rd_data_i, rd_data_i} >> (8 * (BeatBytes - (8 * k + 6))));
        low_mask = {DataW{1'b1}} >> (DataW - 8 * (8 * k + 6));
      end
    end
  end

  assign tail_len_m1 = {head_rot_i, 3'd5};

  // A merge beat takes its high bytes from line k and its low bytes from line k - 1. The carry
  // register takes rotated line k in the first cycle that the line is at the RAM output, whether or
  // not the beat is taken, so that no ready reaches its load enable. While the beat waits, the carry
  // holds line k and the RAM returns line k - 1, so the two swap sides.
  assign carry_sel = swap_q ? ~low_mask : low_mask;
  assign rotated_sel = !swap_q ? ~low_mask : (prev_head ? '0 : low_mask);
  assign raw_sel = (swap_q && prev_head) ? low_mask : '0;

  // Beat 0 goes only when beat 1 can follow in the next cycle and, with two full header beats,
  // data line 0 is in too; after that the lines arrive one per cycle, so the frame has no gap.
  assign carry_ready = carry_valid_q || (line_valid_q && (line_kind_q == KindCarry));
  assign next_ready = (line_valid_q && (line_kind_q != KindCarry)) ||
      (rd_ok && line_free_pre && (rd_kind != KindCarry));
  assign data0_ready = (head_full_i == 2'd1) || present_i[HdrLines] ||
      (wr_valid_i && (wr_idx_i == BufIdxW'(HdrLines)));
  assign first_valid = go_i && head_valid_i && carry_ready && next_ready && data0_ready;

  always_comb begin
    beat_valid_o = 1'b0;
    beat_o = '{data: head_rewrite_i, len_m1: '1, last: 1'b0};
    if (run_i && !done_q) begin
      if (first_pend_q) begin
        beat_valid_o = first_valid;
      end else if (line_valid_q && (line_kind_q == KindFull)) begin
        beat_valid_o = 1'b1;
        beat_o.data  = rd_data_i;
      end else if (line_valid_q && (line_kind_q == KindMerge)) begin
        beat_valid_o = 1'b1;
        beat_o.data  = (carry_q & carry_sel) | (rotated & rotated_sel) | (rd_data_i & raw_sel);
      end else if (final_pend_q) begin
        beat_valid_o  = 1'b1;
        beat_o.data   = carry_q & low_mask;
        beat_o.len_m1 = tail_len_m1;
        beat_o.last   = 1'b1;
      end
    end
  end

  assign first_o = first_pend_q;
  assign later_valid_o = run_i && !done_q && !first_pend_q && (line_valid_q &&
      ((line_kind_q == KindFull) || (line_kind_q == KindMerge)) || final_pend_q);
  assign take = beat_valid_o && beat_ready_i;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StepCarry;
      data_idx_q <= '0;
      line_valid_q <= 1'b0;
      line_kind_q <= KindCarry;
      line_last_q <= 1'b0;
      line_idx_q <= '0;
      first_pend_q <= 1'b0;
      final_pend_q <= 1'b0;
      done_q <= 1'b0;
      carry_valid_q <= 1'b0;
      swap_q <= 1'b0;
    end else if (start_i) begin
      step_q <= StepCarry;
      data_idx_q <= '0;
      line_valid_q <= 1'b0;
      line_last_q <= 1'b0;
      first_pend_q <= 1'b1;
      final_pend_q <= 1'b0;
      done_q <= 1'b0;
      carry_valid_q <= 1'b0;
      swap_q <= 1'b0;
    end else begin
      swap_q <= hold_merge;
      if (fetch) begin
        line_valid_q <= 1'b1;
        line_kind_q  <= rd_kind;
        line_last_q  <= (step_q == StepData) && rd_last;
        line_idx_q   <= rd_idx;
        unique case (step_q)
          StepCarry: step_q <= (head_full_i == 2'd2) ? StepHead : StepData;
          StepHead:  step_q <= StepData;
          default: begin
            data_idx_q <= data_idx_q + 1'b1;
            if (rd_last) begin
              step_q <= StepDone;
            end
          end
        endcase
      end else if (line_valid_q && ((line_kind_q == KindCarry) || line_taken)) begin
        line_valid_q <= 1'b0;
      end

      if (line_valid_q && (line_kind_q == KindCarry)) begin
        carry_valid_q <= 1'b1;
      end
      if (line_taken && (line_kind_q == KindMerge) && line_last_q) begin
        final_pend_q <= 1'b1;
      end
      if (take && first_pend_q) begin
        first_pend_q <= 1'b0;
      end
      if (take && beat_o.last) begin
        final_pend_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_valid_q && (line_kind_q == KindCarry)) begin
      carry_q <= rd_data_i;
    end else if (line_valid_q && (line_kind_q == KindMerge) && !swap_q) begin
      carry_q <= rotated;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic in_frame;

  assign in_frame = run_i && !first_pend_q && !done_q;

  // A started aggregate must never run dry: on m_axis that would be a gap inside the frame.
  `PNA_ASSERT(no_underrun, in_frame |-> beat_valid_o)
  `PNA_ASSERT(start_not_live, start_i |-> !run_i)
  `PNA_ASSERT(later_valid_matches, !first_pend_q |-> (later_valid_o == beat_valid_o))
  `PNA_ASSERT(line_taken_is_take, line_taken |-> take && !first_pend_q)
  `PNA_ASSERT(later_ready_matches, later_valid_o |-> (later_ready_i == beat_ready_i))
  `PNA_ASSERT(fetch_reads, fetch |-> rd_en_o && (rd_idx_o == rd_idx))
  `PNA_ASSERT(line_read_again, (reread && !hold_merge) |-> rd_en_o && (rd_idx_o == line_idx_q))
  `PNA_ASSERT(previous_line_read, hold_merge |-> rd_en_o)
  `PNA_ASSERT(swap_previous_present, hold_merge |-> present_i[prev_idx])
  `PNA_ASSERT(carry_once, (line_valid_q && (line_kind_q == KindCarry)) |-> !carry_valid_q)
  `PNA_ASSERT(carry_before_merge, (line_valid_q && (line_kind_q == KindMerge)) |-> carry_valid_q)
  `PNA_ASSERT(lines_legal, run_i |-> (lines_i != '0) && (32'(lines_i) <= AggMaxLines - HdrLines))
  `PNA_ASSERT(head_full_legal, head_valid_i |-> (head_full_i == 2'd1) || (head_full_i == 2'd2))
  `PNA_ASSERT(beat_stable,
              (beat_valid_o && !beat_ready_i && !first_pend_q) |=> (beat_valid_o && $stable(beat_o)
              ))
  `PNA_ASSERT_KNOWN(ready_known, beat_ready_i)
  `PNA_COVER(cover_two_full_header_beats, take && first_pend_q && (head_full_i == 2'd2))
  `PNA_COVER(cover_stall_in_frame, in_frame && beat_valid_o && !beat_ready_i)
  `PNA_COVER(cover_swapped_merge_taken, swap_q && line_taken)
  `PNA_COVER(cover_swapped_data_line_0, swap_q && prev_head && line_taken)

endmodule
