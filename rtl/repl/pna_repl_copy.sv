// Copy engine: reads each frame once per child and rewrites the destination address.
module pna_repl_copy
  import pna_pkg::*;
  import pna_repl_pkg::*;
#(
    parameter int unsigned RingLineW = ReplLineW,  // smaller only in the ring proof
    localparam int unsigned RingCntW = RingLineW + 1  // 0 to 2^RingLineW lines
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame records
    input  logic          rec_valid_i,
    output logic          rec_ready_o,
    input  pna_repl_rec_t rec_i,

    // Ring read, data from both banks the next cycle
    output logic                 rd_valid_o,
    output logic [RingLineW-1:0] rd_line_o,
    input  logic [    DataW-1:0] bank0_data_i,
    input  logic [    DataW-1:0] bank1_data_i,

    // Child SID, asked from flops, granted whenever asked, data the next cycle
    output logic              child_req_o,
    output logic [ChildW-1:0] child_idx_o,
    input  logic [  SidW-1:0] child_sid_i,

    // Replicas, the last beat of a frame's last copy tagged with the frame's version
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output pna_beat_t out_o,
    output logic      out_retire_o,
    output logic      out_ver_o,

    // Frame space returned, and frames without children retired at once
    output logic                freed_valid_o,
    output logic [RingCntW-1:0] freed_lines_o,
    output logic                retire_empty_o,
    output logic                retire_empty_ver_o
);

  `include "pna_assert.svh"

  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  // ---------------------------------------------------------------------------
  // FRAME IN PROGRESS
  // ---------------------------------------------------------------------------
  logic cur_valid_q;
  pna_repl_rec_t cur_q;
  logic [RingLineW-1:0] tail_q;  // first line of the current frame, the ring's free pointer
  logic [RingLineW-1:0] line_q;  // next line to read
  logic [RingLineW-1:0] beat_q;  // beat of the copy in progress
  logic [ChildCntW-1:0] copy_q;  // copies issued
  logic [ChildW-1:0] child_q;  // child entry of the copy in progress

  logic [OutCountW-1:0] out_count;
  logic p_valid_q;
  logic issue;
  logic last_beat;
  logic last_copy;
  logic done;
  logic load;

  // A read is issued only when the output FIFO can take it, so the stream never waits on a bank.
  assign issue = cur_valid_q && (cur_q.grp.count != '0) &&
      ((32'(out_count) + 32'(p_valid_q)) < OutDepth);
  assign last_beat = (beat_q == cur_q.beats_m1);
  assign last_copy = (copy_q == cur_q.grp.count - 1'b1);
  assign done = cur_valid_q && ((cur_q.grp.count == '0) || (issue && last_beat && last_copy));
  assign rec_ready_o = !cur_valid_q || done;
  assign load = rec_valid_i && rec_ready_o;

  assign rd_valid_o = issue;
  assign rd_line_o = line_q;

  // ---------------------------------------------------------------------------
  // SEQUENCING
  // ---------------------------------------------------------------------------
  logic [RingLineW-1:0] next_tail;

  assign next_tail = tail_q + cur_q.beats_m1 + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q        <= 1'b0;
      cur_q              <= '0;
      tail_q             <= '0;
      line_q             <= '0;
      beat_q             <= '0;
      copy_q             <= '0;
      child_q            <= '0;
      freed_valid_o      <= 1'b0;
      freed_lines_o      <= '0;
      retire_empty_o     <= 1'b0;
      retire_empty_ver_o <= 1'b0;
    end else begin
      if (issue) begin
        if (last_beat) begin
          beat_q  <= '0;
          line_q  <= tail_q;
          copy_q  <= copy_q + 1'b1;
          child_q <= child_q + 1'b1;
        end else begin
          beat_q <= beat_q + 1'b1;
          line_q <= line_q + 1'b1;
        end
      end

      if (done) begin
        cur_valid_q <= 1'b0;
        tail_q      <= next_tail;
      end

      if (load) begin
        cur_valid_q <= 1'b1;
        cur_q       <= rec_i;
        line_q      <= done ? next_tail : tail_q;
        beat_q      <= '0;
        copy_q      <= '0;
        child_q     <= rec_i.grp.base;
      end

      freed_valid_o <= done;
      freed_lines_o <= RingCntW'(cur_q.beats_m1) + 1'b1;
      retire_empty_o <= done && (cur_q.grp.count == '0);
      retire_empty_ver_o <= cur_q.ver;
    end
  end

  // ---------------------------------------------------------------------------
  // CHILD SID
  // ---------------------------------------------------------------------------
  // The SID of a copy is asked one cycle ahead of its beat 0 at the earliest: at the load for the
  // first child, and at beat 1 of a copy for the next child, because every frame has two beats at
  // least. The request thus comes from flops. A SID that arrives before its beat 0 is read waits in
  // sid_q; the SID is used once, in the cycle after beat 0 is read.
  logic sid_req_q;
  logic [ChildW-1:0] sid_idx_q;
  logic sid_arrive_q;
  logic sid_asked_q;  // SID of the next beat 0 asked and not yet used
  logic [SidW-1:0] sid_q;
  logic [SidW-1:0] sid;
  logic ask_next;

  assign ask_next = issue && (beat_q == RingLineW'(1)) && !last_copy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sid_req_q    <= 1'b0;
      sid_idx_q    <= '0;
      sid_arrive_q <= 1'b0;
      sid_asked_q  <= 1'b0;
    end else begin
      sid_req_q    <= (load && (rec_i.grp.count != '0)) || ask_next;
      sid_arrive_q <= sid_req_q;
      if (load) begin
        sid_idx_q <= rec_i.grp.base;
      end else if (ask_next) begin
        sid_idx_q <= child_q + 1'b1;
      end
      sid_asked_q <= (sid_asked_q || sid_req_q) && !(issue && (beat_q == '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (sid_arrive_q) begin
      sid_q <= child_sid_i;
    end
  end

  assign child_req_o = sid_req_q;
  assign child_idx_o = sid_idx_q;
  assign sid = sid_arrive_q ? child_sid_i : sid_q;

  // ---------------------------------------------------------------------------
  // READ DATA AND ADDRESS REWRITE
  // ---------------------------------------------------------------------------
  logic p_bank_q;
  logic p_first_q;
  logic p_last_q;
  logic p_retire_q;
  logic p_ver_q;
  logic [BeatBytesW-1:0] p_len_m1_q;
  pna_repl_out_t beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      p_bank_q   <= line_q[0];
      p_first_q  <= (beat_q == '0);
      p_last_q   <= last_beat;
      p_len_m1_q <= last_beat ? cur_q.last_len_m1 : BeatBytesW'(BeatBytes - 1);
      p_retire_q <= last_beat && last_copy;
      p_ver_q    <= cur_q.ver;
    end
  end

  // DA is bytes 38 to 53 of beat 0, most significant byte first.
  always_comb begin
    beat.beat.data = p_bank_q ? bank1_data_i : bank0_data_i;
    if (p_first_q) begin
      for (int unsigned b = 0; b < SidBytes; b++) begin
        beat.beat.data[(DaOffset+b)*8+:8] = sid[SidW-1-8*b-:8];
      end
    end
    beat.beat.len_m1 = p_len_m1_q;
    beat.beat.last = p_last_q;
    beat.retire = p_retire_q;
    beat.ver = p_ver_q;
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  logic out_in_ready;
  pna_repl_out_t out_head;

  pna_fifo #(
      .Depth(OutDepth),
      .Width($bits(pna_repl_out_t))
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (p_valid_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign out_o = out_head.beat;
  assign out_retire_o = out_head.retire;
  assign out_ver_o = out_head.ver;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(out_room, p_valid_q |-> out_in_ready)
  `PNA_ASSERT(out_no_gap, (out_valid_o && out_ready_i && !out_o.last) |=> out_valid_o)
  `PNA_ASSERT(out_hold, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_o)))
  `PNA_ASSERT(out_retire_on_last, (out_valid_o && out_retire_o) |-> out_o.last)
  `PNA_ASSERT(frame_two_beats, load |-> (rec_i.beats_m1 != '0))
  `PNA_ASSERT(sid_asked_first, (issue && (beat_q == '0)) |-> (sid_req_q || sid_asked_q))
  `PNA_ASSERT(sid_one_ahead, sid_req_q |-> !sid_asked_q)
  `PNA_ASSERT(count_in_range, cur_valid_q |-> (32'(cur_q.grp.count) <= MaxChildren))
  `PNA_ASSERT_KNOWN(out_ready_known, out_ready_i)

  // ---------------------------------------------------------------------------
  // FREE CHECKS
  // ---------------------------------------------------------------------------
  // A frame's lines return only after every copy has read every line (the repl_ring proof)
`ifndef SYNTHESIS
  logic [RingLineW+ChildCntW-1:0] chk_reads_q;
  logic [RingLineW+ChildCntW-1:0] chk_reads;

  assign chk_reads = chk_reads_q + (RingLineW + ChildCntW)'(issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_reads_q <= '0;
    end else if (load) begin
      chk_reads_q <= '0;
    end else begin
      chk_reads_q <= chk_reads;
    end
  end

  `PNA_ASSERT(free_after_last_copy,
              done |-> (32'(chk_reads) == (32'(cur_q.beats_m1) + 1) * 32'(cur_q.grp.count)))
`endif

endmodule
