// Formal harness of the replica buffer's ring: pna_repl_wr, a frame record FIFO and pna_repl_copy.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_repl_ring_formal
  import pna_pkg::*;
  import pna_repl_pkg::*;
#(
    parameter int unsigned RingLineW = ReplLineW,  // ring of 2^RingLineW lines
    parameter int unsigned Records = 2,  // record FIFO depth, 32 in pna_repl
    parameter int unsigned Children = MaxChildren,  // copies per frame, at most
    localparam int unsigned RingCntW = RingLineW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rpl_valid_i,
    input pna_rpl_beat_t rpl_i,
    input logic local_aggregate_resv_valid_i,
    input logic [5:0] local_aggregate_resv_lines_i,
    input logic local_aggregate_cancel_valid_i,
    input logic [5:0] local_aggregate_cancel_lines_i,
    input logic local_aggregate_valid_i,
    input pna_local_aggregate_beat_t local_aggregate_i,
    input logic live_ver_i,
    input logic grp_rd_ready_i,
    input pna_grp_t grp_rd_i,
    input logic out_ready_i,
    input logic [SidW-1:0] child_sid_i,
    input logic [RingLineW-1:0] watch_i  // line offset watched in the oldest frame
);

  localparam int unsigned Lines = 2 ** RingLineW;
  localparam int unsigned CountW = RingCntW + 2;  // model counts, 0 to 2 x Lines
  localparam int unsigned Frames = Records + 2;  // frames recorded and not freed, at most

  // ---------------------------------------------------------------------------
  // RING
  // ---------------------------------------------------------------------------
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  logic                          rpl_ready;
  logic          [ RingCntW-1:0] local_aggregate_space;
  logic                          local_aggregate_ready;
  logic                          take_valid;
  logic                          take_ver;
  logic                          grp_rd_valid;
  logic          [     GidW-1:0] grp_rd_gid;
  logic                          grp_rd_ver;
  logic                          rd_valid;
  logic          [RingLineW-1:0] rd_line;
  logic                          wr_valid;
  logic          [RingLineW-1:0] wr_line;
  logic          [    DataW-1:0] wr_data;
  logic                          rec_in_valid;
  logic                          rec_in_ready;
  pna_repl_rec_t                 rec_in;
  logic                          rec_out_valid;
  logic                          rec_out_ready;
  pna_repl_rec_t                 rec_out;
  logic                          freed_valid;
  logic          [ RingCntW-1:0] freed_lines;
  logic                          accept;
  logic                          discard;
  logic                          discard_ver;
  logic                          child_req;
  logic          [   ChildW-1:0] child_idx;
  logic                          out_valid;
  pna_beat_t                     out_beat;
  logic                          out_retire;
  logic                          out_ver;
  logic                          retire_empty;
  logic                          retire_empty_ver;

  pna_repl_wr #(
      .RingLineW(RingLineW)
  ) u_wr (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .run_i                         (run_q),
      .rpl_valid_i                   (rpl_valid_i),
      .rpl_ready_o                   (rpl_ready),
      .rpl_i                         (rpl_i),
      .local_aggregate_space_o       (local_aggregate_space),
      .local_aggregate_resv_valid_i  (local_aggregate_resv_valid_i),
      .local_aggregate_resv_lines_i  (local_aggregate_resv_lines_i),
      .local_aggregate_cancel_valid_i(local_aggregate_cancel_valid_i),
      .local_aggregate_cancel_lines_i(local_aggregate_cancel_lines_i),
      .local_aggregate_valid_i       (local_aggregate_valid_i),
      .local_aggregate_ready_o       (local_aggregate_ready),
      .local_aggregate_i             (local_aggregate_i),
      .live_ver_i                    (live_ver_i),
      .take_valid_o                  (take_valid),
      .take_ver_o                    (take_ver),
      .grp_rd_valid_o                (grp_rd_valid),
      .grp_rd_ready_i                (grp_rd_ready_i),
      .grp_rd_gid_o                  (grp_rd_gid),
      .grp_rd_ver_o                  (grp_rd_ver),
      .grp_rd_i                      (grp_rd_i),
      .rd_busy_i                     (rd_valid),
      .rd_bank_i                     (rd_line[0]),
      .wr_valid_o                    (wr_valid),
      .wr_line_o                     (wr_line),
      .wr_data_o                     (wr_data),
      .rec_ready_i                   (rec_in_ready),
      .rec_valid_o                   (rec_in_valid),
      .rec_o                         (rec_in),
      .freed_valid_i                 (freed_valid),
      .freed_lines_i                 (freed_lines),
      .accept_o                      (accept),
      .discard_o                     (discard),
      .discard_ver_o                 (discard_ver)
  );

  pna_fifo #(
      .Depth(Records),
      .Width($bits(pna_repl_rec_t))
  ) u_rec_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rec_in_valid),
      .in_ready_o (rec_in_ready),
      .in_data_i  (rec_in),
      .out_valid_o(rec_out_valid),
      .out_ready_i(rec_out_ready),
      .out_data_o (rec_out),
      .count_o    ()
  );

  pna_repl_copy #(
      .RingLineW(RingLineW)
  ) u_copy (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rec_valid_i       (rec_out_valid),
      .rec_ready_o       (rec_out_ready),
      .rec_i             (rec_out),
      .rd_valid_o        (rd_valid),
      .rd_line_o         (rd_line),
      .bank0_data_i      ('0),
      .bank1_data_i      ('0),
      .child_req_o       (child_req),
      .child_idx_o       (child_idx),
      .child_sid_i       (child_sid_i),
      .out_valid_o       (out_valid),
      .out_ready_i       (out_ready_i),
      .out_o             (out_beat),
      .out_retire_o      (out_retire),
      .out_ver_o         (out_ver),
      .freed_valid_o     (freed_valid),
      .freed_lines_o     (freed_lines),
      .retire_empty_o    (retire_empty),
      .retire_empty_ver_o(retire_empty_ver)
  );

  // ---------------------------------------------------------------------------
  // RULES OF USE
  // ---------------------------------------------------------------------------
  // pna_parse and pna_emit hold a beat until it is taken. A Replicate frame fits the buffer, has
  // two beats or more, and ends with a length error unless its beats match its stated length.
  // The emitter reserves no more than local_aggregate_space_o, writes a local aggregate of two to AggMaxLines
  // beats into its reservations and returns only lines still reserved.
  logic                rpl_stall_q;
  logic                local_aggregate_stall_q;
  logic                rpl_busy_q;
  logic [RingCntW-1:0] rpl_lines_q;
  logic [  RingCntW:0] rpl_beats_q;  // saturating, as over-long frames may be endless
  logic                local_aggregate_busy_q;
  logic [RingCntW-1:0] local_aggregate_beats_q;
  logic [  CountW-1:0] resv_q;  // reserved and not yet written or returned
  logic [RingCntW-1:0] rpl_new_lines;
  logic                rpl_fire;
  logic                local_aggregate_fire;

  assign rpl_fire = rpl_valid_i && rpl_ready;
  assign local_aggregate_fire = local_aggregate_valid_i && local_aggregate_ready;
  assign rpl_new_lines = RingCntW'(rpl_i.frame_bytes[LenW-1:BeatBytesW]) +
      RingCntW'(|rpl_i.frame_bytes[BeatBytesW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpl_stall_q <= 1'b0;
      local_aggregate_stall_q <= 1'b0;
      rpl_busy_q <= 1'b0;
      rpl_lines_q <= '0;
      rpl_beats_q <= '0;
      local_aggregate_busy_q <= 1'b0;
      local_aggregate_beats_q <= '0;
    end else begin
      rpl_stall_q <= rpl_valid_i && !rpl_ready;
      local_aggregate_stall_q <= local_aggregate_valid_i && !local_aggregate_ready;
      if (rpl_fire) begin
        rpl_busy_q <= !rpl_i.beat.last;
        rpl_beats_q <= !rpl_busy_q ? (RingCntW + 1)'(1) :
            (&rpl_beats_q) ? rpl_beats_q : rpl_beats_q + 1'b1;
        if (!rpl_busy_q) begin
          rpl_lines_q <= rpl_new_lines;
        end
      end
      if (local_aggregate_fire) begin
        local_aggregate_busy_q <= !local_aggregate_i.beat.last;
        local_aggregate_beats_q <= local_aggregate_busy_q ? local_aggregate_beats_q + 1'b1 : RingCntW'(1);
      end
    end
  end

  // The beat data plays no part, so only the other fields are held
  typedef struct packed {
    logic            last;
    logic            ver;
    pna_grp_t        grp;
    logic [LenW-1:0] frame_bytes;
    logic            len_err;
  } rpl_fields_t;

  rpl_fields_t rpl_fields;
  rpl_fields_t rpl_held_q;
  logic        local_aggregate_held_q;

  assign rpl_fields = '{
          last: rpl_i.beat.last,
          ver: rpl_i.ver,
          grp: rpl_i.grp,
          frame_bytes: rpl_i.frame_bytes,
          len_err: rpl_i.len_err
      };

  always_ff @(posedge clk_i) begin
    rpl_held_q <= rpl_fields;
    local_aggregate_held_q <= local_aggregate_i.beat.last;
  end

  `PNA_ASSUME(rpl_held, rpl_stall_q -> (rpl_valid_i && (rpl_fields == rpl_held_q)))
  `PNA_ASSUME(
      local_aggregate_held,
      local_aggregate_stall_q -> (local_aggregate_valid_i && (local_aggregate_i.beat.last == local_aggregate_held_q)))
  `PNA_ASSUME(
      rpl_fits,
      (rpl_valid_i && !rpl_busy_q) -> ((32'(rpl_i.frame_bytes) <= Lines * BeatBytes) && (rpl_i.frame_bytes > LenW'(BeatBytes))))
  `PNA_ASSUME(
      rpl_length_checked,
      (rpl_valid_i && rpl_i.beat.last && !rpl_i.len_err) -> (rpl_busy_q && ((rpl_beats_q + 1'b1) == (RingCntW + 1)'(rpl_lines_q))))
  `PNA_ASSUME(rpl_two_beats, (rpl_valid_i && !rpl_busy_q) -> !rpl_i.beat.last)
  `PNA_ASSUME(local_aggregate_two_beats,
              (local_aggregate_valid_i && !local_aggregate_busy_q) -> !local_aggregate_i.beat.last)
  `PNA_ASSUME(
      local_aggregate_fits,
      (local_aggregate_valid_i && local_aggregate_busy_q && (32'(local_aggregate_beats_q) + 1 >= AggMaxLines)) -> local_aggregate_i.beat.last)
  `PNA_ASSUME(grp_in_range, 32'(grp_rd_i.count) <= Children)
  `PNA_ASSUME(rpl_grp_in_range, 32'(rpl_i.grp.count) <= Children)

  // Reservations: the emitter counts what it reserved, and a beat or a return only uses lines
  // reserved in an earlier cycle
  logic [CountW-1:0] resv_in;
  logic [CountW-1:0] cancel_in;

  assign resv_in   = local_aggregate_resv_valid_i ? CountW'(local_aggregate_resv_lines_i) : '0;
  assign cancel_in = local_aggregate_cancel_valid_i ? CountW'(local_aggregate_cancel_lines_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
    end else begin
      resv_q <= resv_q + resv_in - cancel_in - CountW'(local_aggregate_fire);
    end
  end

  `PNA_ASSUME(
      resv_within_space,
      local_aggregate_resv_valid_i -> (32'(local_aggregate_resv_lines_i) <= 32'(local_aggregate_space)))
  `PNA_ASSUME(use_reserved, (cancel_in + CountW'(local_aggregate_valid_i)) <= resv_q)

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
  // RING MODEL
  // ---------------------------------------------------------------------------
  // Frames recorded and not yet freed, oldest first: their lines and copies. The model's tail
  // is the first line of the oldest frame, and moves when pna_repl_copy returns its lines.
  logic [Frames-1:0][RingCntW-1:0] m_lines_q;
  logic [Frames-1:0][ChildCntW-1:0] m_count_q;
  logic [$clog2(Frames+1)-1:0] m_frames_q;
  logic [CountW-1:0] m_wait_q;  // lines of those frames
  logic [RingLineW-1:0] m_tail_q;
  logic [CountW-1:0] m_alloc_q;  // lines allocated to frames, also those in writing
  logic m_push;
  logic m_pop;
  logic [RingCntW-1:0] m_push_lines;

  assign m_push = rec_in_valid && rec_in_ready;
  assign m_pop = freed_valid;
  assign m_push_lines = RingCntW'(rec_in.beats_m1) + 1'b1;

  // Lines allocated: a Replicate frame takes its stated lines at its first beat and returns them
  // if it is discarded, a local aggregate takes one line per beat.
  logic [CountW-1:0] m_alloc_in;
  logic [CountW-1:0] m_alloc_out;

  assign m_alloc_in = ((rpl_fire && !rpl_busy_q) ? CountW'(rpl_new_lines) : '0) +
      CountW'(local_aggregate_fire);
  assign m_alloc_out = (discard ? (rpl_busy_q ? CountW'(rpl_lines_q) : CountW'(rpl_new_lines)) :
      '0) + (m_pop ? CountW'(freed_lines) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_lines_q  <= '0;
      m_count_q  <= '0;
      m_frames_q <= '0;
      m_wait_q   <= '0;
      m_tail_q   <= '0;
      m_alloc_q  <= '0;
    end else begin
      m_alloc_q <= m_alloc_q + m_alloc_in - m_alloc_out;
      m_wait_q  <= m_wait_q + (m_push ? CountW'(m_push_lines) : '0) -
          (m_pop ? CountW'(m_lines_q[0]) : '0);
      m_frames_q <= m_frames_q + m_push - m_pop;
      if (m_pop) begin
        m_tail_q <= m_tail_q + RingLineW'(m_lines_q[0]);
        for (int unsigned f = 0; f + 1 < Frames; f++) begin
          m_lines_q[f] <= m_lines_q[f+1];
          m_count_q[f] <= m_count_q[f+1];
        end
      end
      if (m_push) begin
        m_lines_q[32'(m_frames_q)-32'(m_pop)] <= m_push_lines;
        m_count_q[32'(m_frames_q)-32'(m_pop)] <= rec_in.grp.count;
      end
    end
  end

  // Offsets from the model's tail
  logic [RingLineW-1:0] wr_offset;
  logic [RingLineW-1:0] rd_offset;

  assign wr_offset = wr_line - m_tail_q;
  assign rd_offset = rd_line - m_tail_q;

  // Lines written of the frame in writing, and the line written last
  logic                 w_open_q;
  logic [ RingCntW-1:0] w_count_q;
  logic [RingLineW-1:0] w_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_open_q  <= 1'b0;
      w_count_q <= '0;
      w_last_q  <= '0;
    end else begin
      if (wr_valid) begin
        w_count_q <= w_open_q ? w_count_q + 1'b1 : RingCntW'(1);
        w_last_q  <= wr_line;
        w_open_q  <= 1'b1;
      end
      if (rec_in_valid || discard) begin
        w_open_q <= 1'b0;
      end
    end
  end

  // Reads of the watched line in the oldest frame since it was loaded. In the cycle that the
  // oldest frame is freed, the next frame may already be read.
  logic [ChildCntW:0] watch_reads_q;
  logic               watch_hit_old;
  logic               watch_hit_new;

  assign watch_hit_old = rd_valid && !m_pop && (rd_offset == watch_i);
  assign watch_hit_new = rd_valid && m_pop && (rd_offset == (watch_i + RingLineW'(m_lines_q[0])));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_reads_q <= '0;
    end else if (m_pop) begin
      watch_reads_q <= (ChildCntW + 1)'(watch_hit_new);
    end else begin
      watch_reads_q <= watch_reads_q + (ChildCntW + 1)'(watch_hit_old);
    end
  end

  // The watched offset is one constant, so the proof covers every line of every frame
`ifdef FORMAL
  logic [RingLineW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  always_comb begin
    if (started_q) begin
      assume (watch_i == watch_q);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Space: every line is free, reserved for a local aggregate or allocated to a frame, so all
  // of it returns once the frames are copied and the reservations used or returned. The
  // reservation and the return of the previous cycle are counted a cycle late.
  `PNA_ASSERT(
      ring_space_conserved,
      (32'(u_wr.free_q) - 32'(u_wr.resv_pend_q) + 32'(u_wr.cancel_pend_q) + 32'(resv_q) + 32'(m_alloc_q)) == Lines)

  // No write lands in a frame whose copies are not all sent, and each frame is written in
  // consecutive lines right after the frames already recorded
  `PNA_ASSERT(ring_write_outside_recorded, wr_valid -> (CountW'(wr_offset) >= m_wait_q))
  `PNA_ASSERT(ring_write_packed, (wr_valid && !w_open_q) -> (CountW'(wr_offset) == m_wait_q))
  `PNA_ASSERT(ring_write_consecutive, (wr_valid && w_open_q) -> (wr_line == w_last_q + 1'b1))
  `PNA_ASSERT(ring_record_lines,
              m_push -> (w_open_q && (m_push_lines == w_count_q + RingCntW'(wr_valid))))

  // Copies read only the oldest recorded frame, or the next one in the cycle the oldest is freed
  `PNA_ASSERT(ring_read_oldest,
              (rd_valid && !m_pop) -> ((m_frames_q != '0) && (RingCntW'(rd_offset) < m_lines_q[0])))
  `PNA_ASSERT(
      ring_read_next,
      (rd_valid && m_pop) -> ((32'(m_frames_q) >= 2) && (RingCntW'(rd_offset) >= m_lines_q[0]) && ((CountW'(rd_offset) - CountW'(m_lines_q[0])) < CountW'(m_lines_q[1]))))

  // A frame's lines return only after every copy has read every line, and exactly its lines
  `PNA_ASSERT(
      ring_free_after_last_copy,
      m_pop -> ((m_frames_q != '0) && (freed_lines == m_lines_q[0]) && ((RingCntW'(watch_i) >= m_lines_q[0]) || (watch_reads_q == (ChildCntW + 1)'(m_count_q[0])))))
  `PNA_ASSERT(ring_frames_bounded, 32'(m_frames_q) <= Frames)
  `PNA_ASSERT(ring_copies_bounded,
              (m_frames_q != '0) -> (watch_reads_q <= (ChildCntW + 1)'(m_count_q[0])))

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // These tie the writer, the record FIFO and the copy engine to the model in every cycle, so
  // that the properties above follow by induction. The frame freed in this cycle, the frame being
  // copied and the FIFO's records, in that order, are the model's frames.
  logic                 freeing;
  logic [ RingCntW-1:0] freeing_lines;
  logic [   CountW-1:0] occupied;  // lines from the copy engine's tail to the writer's head
  logic [   CountW-1:0] writing;  // lines of the frame in writing already allocated
  logic [RingLineW-1:0] frame_start;

  assign freeing = freed_valid;
  assign freeing_lines = freed_valid ? freed_lines : '0;
  assign occupied = m_alloc_q - CountW'(freeing_lines);
  assign writing = !u_wr.busy_q ? '0 : u_wr.local_aggregate_owner_q ? CountW'(u_wr.beats_q) :
      CountW'(u_wr.lines_q);
  assign frame_start = m_tail_q + RingLineW'(m_wait_q);

  // Frames of the copy engine and the FIFO, as the model lists them
  logic          [          Frames-1:0][ RingCntW-1:0] rtl_lines;
  logic          [          Frames-1:0][ChildCntW-1:0] rtl_count;
  logic          [$clog2(Frames+1)-1:0]                rtl_frames;
  pna_repl_rec_t [         Records-1:0]                fifo_rec;

  for (genvar k = 0; k < Records; k++) begin : g_fifo_entries
    assign fifo_rec[k] = u_rec_fifo.mem_q[(32'(u_rec_fifo.rd_ptr_q)+k)%Records];
  end

  always_comb begin
    int unsigned n;
    rtl_lines = '0;
    rtl_count = '0;
    n = 0;
    if (freeing) begin
      rtl_lines[n] = freed_lines;
      n++;
    end
    if (u_copy.cur_valid_q) begin
      rtl_lines[n] = RingCntW'(u_copy.cur_q.beats_m1) + 1'b1;
      rtl_count[n] = u_copy.cur_q.grp.count;
      n++;
    end
    for (int unsigned k = 0; k < Records; k++) begin
      if (k < 32'(u_rec_fifo.count_q)) begin
        rtl_lines[n] = RingCntW'(fifo_rec[k].beats_m1) + 1'b1;
        rtl_count[n] = fifo_rec[k].grp.count;
        n++;
      end
    end
    rtl_frames = ($clog2(Frames + 1))'(n);
  end

  logic [CountW-1:0] m_wait_sum;

  always_comb begin
    m_wait_sum = '0;
    for (int unsigned f = 0; f < Frames; f++) begin
      if (f < 32'(m_frames_q)) begin
        m_wait_sum += CountW'(m_lines_q[f]);
      end
    end
  end

  // Model frames and their lines
  `PNA_ASSERT(inv_frames, m_frames_q == rtl_frames)
  for (genvar f = 0; f < Frames; f++) begin : g_frame_checks
    `PNA_ASSERT(inv_frame_lines,
                (f < 32'(m_frames_q)) -> ((m_lines_q[f] == rtl_lines[f]) &&
                (m_lines_q[f] >= RingCntW'(2)) && (32'(m_lines_q[f]) <= Lines)))
    `PNA_ASSERT(inv_frame_count,
                ((f < 32'(m_frames_q)) && !(freeing && (f == 0))) ->
                ((m_count_q[f] == rtl_count[f]) && (32'(m_count_q[f]) <= Children)))
  end
  `PNA_ASSERT(inv_wait, (m_wait_q == m_wait_sum) && (32'(m_wait_q) <= Lines))

  // A record's length field is as wide as in pna_repl, and its bits above the ring's line index
  // are zero
  `PNA_ASSERT(inv_copy_record, u_copy.cur_valid_q -> (32'(u_copy.cur_q.beats_m1) < Lines))
  for (genvar k = 0; k < Records; k++) begin : g_record_checks
    `PNA_ASSERT(inv_fifo_record,
                (k < 32'(u_rec_fifo.count_q)) -> (32'(fifo_rec[k].beats_m1) < Lines))
  end
  `PNA_ASSERT(
      inv_fifo,
      (32'(u_rec_fifo.count_q) <= Records) && (32'(u_rec_fifo.wr_ptr_q) == (32'(u_rec_fifo.rd_ptr_q) + 32'(u_rec_fifo.count_q)) % Records))

  // Pointers: the copy engine's tail has passed the frame being freed, the head follows the
  // frames recorded and the one in writing
  `PNA_ASSERT(inv_tail, u_copy.tail_q == m_tail_q + RingLineW'(freeing_lines))
  `PNA_ASSERT(
      inv_alloc,
      (occupied == (m_wait_q - CountW'(freeing_lines) + writing)) && (32'(m_alloc_q) <= Lines) && (CountW'(freeing_lines) <= m_wait_q))
  `PNA_ASSERT(inv_head, u_wr.head_q == frame_start + RingLineW'(writing))

  // The frame in writing
  `PNA_ASSERT(inv_rpl_frame, rpl_busy_q == (u_wr.busy_q && !u_wr.local_aggregate_owner_q))
  `PNA_ASSERT(inv_local_aggregate_frame,
              local_aggregate_busy_q == (u_wr.busy_q && u_wr.local_aggregate_owner_q))
  `PNA_ASSERT(
      inv_rpl_lines,
      rpl_busy_q -> ((rpl_lines_q == u_wr.lines_q) && (rpl_beats_q == u_wr.beats_q) && (u_wr.start_q == frame_start) && ((rpl_beats_q >= (RingCntW + 1)'(u_wr.lines_q)) || (u_wr.line_q == u_wr.start_q + RingLineW'(rpl_beats_q))) && (u_wr.lines_q >= RingCntW'(2)) && (32'(u_wr.lines_q) <= Lines) && (32'(m_wait_q) + 32'(u_wr.lines_q) <= Lines)))
  `PNA_ASSERT(
      inv_local_aggregate_beats,
      local_aggregate_busy_q -> ((local_aggregate_beats_q == RingCntW'(u_wr.beats_q)) && (u_wr.beats_q != '0) && (32'(u_wr.beats_q) < AggMaxLines)))
  `PNA_ASSERT(inv_written, w_open_q == u_wr.busy_q)
  `PNA_ASSERT(inv_record_room, u_wr.busy_q -> (32'(u_rec_fifo.count_q) < Records))
  `PNA_ASSERT(
      inv_written_rpl,
      rpl_busy_q -> ((32'(w_count_q) == ((rpl_beats_q < (RingCntW + 1)'(rpl_lines_q)) ? 32'(rpl_beats_q) : 32'(rpl_lines_q))) && (w_last_q == u_wr.start_q + RingLineW'(w_count_q) - 1'b1)))
  `PNA_ASSERT(
      inv_written_local_aggregate,
      local_aggregate_busy_q -> ((w_count_q == local_aggregate_beats_q) && (w_last_q == u_wr.head_q - 1'b1)))

  // Space and reservations
  `PNA_ASSERT(
      inv_resv,
      (32'(resv_q) == 32'(u_wr.resv_q) + 32'(u_wr.resv_pend_q) - 32'(u_wr.cancel_pend_q)) && (32'(u_wr.cancel_pend_q) <= 32'(u_wr.resv_q) + 32'(u_wr.resv_pend_q)))
  `PNA_ASSERT(inv_free, (32'(u_wr.free_q) <= Lines) && (32'(u_wr.free_q) >= 32'(u_wr.resv_pend_q)))
  `PNA_ASSERT(inv_spare, u_wr.spare_q == ($signed({2'b00, u_wr.free_q}) - (u_wr.hold_q ? $signed
              ({2'b00, u_wr.hold_lines_q}) : '0)))
  `PNA_ASSERT(inv_space, u_wr.space_q == (((u_wr.spare_q - $signed({2'b00, u_wr.resv_pend_q})
              ) < 0) ? '0 : RingCntW'(u_wr.spare_q - $signed({2'b00, u_wr.resv_pend_q}))))
  `PNA_ASSERT(
      inv_hold,
      u_wr.hold_q -> (!rpl_busy_q && rpl_stall_q && (u_wr.hold_lines_q == (RingCntW'(rpl_held_q.frame_bytes[LenW-1:BeatBytesW]) + RingCntW'(|rpl_held_q.frame_bytes[BeatBytesW-1:0])))))

  `PNA_ASSERT(
      inv_states,
      (u_wr.grp_st_q inside {GrpWait, GrpArrive, GrpHeld}) && (u_wr.grant_q inside {GrantNone, GrantRpl, GrantLocalAggregate}))
  `PNA_ASSERT(inv_group_held, (u_wr.grp_st_q == GrpHeld) -> (32'(u_wr.grp_q.count) <= Children))

  // The copy engine reads its frame from its tail, and has made copy_q copies of it
  `PNA_ASSERT(
      inv_copy_line,
      u_copy.cur_valid_q -> ((u_copy.line_q == u_copy.tail_q + u_copy.beat_q) && (u_copy.beat_q <= u_copy.cur_q.beats_m1) && ((u_copy.copy_q < u_copy.cur_q.grp.count) || (u_copy.cur_q.grp.count == '0))))
  `PNA_ASSERT(
      inv_copy_reads,
      (u_copy.cur_valid_q && !freeing) -> (watch_reads_q == ((32'(watch_i) > 32'(u_copy.cur_q.beats_m1)) ? '0 : ((ChildCntW + 1)'(u_copy.copy_q) + (ChildCntW + 1)'(watch_i < u_copy.beat_q)))))
  `PNA_ASSERT(inv_copy_reads_done, (!u_copy.cur_valid_q && !freeing) -> (watch_reads_q == '0))
  `PNA_ASSERT(
      inv_copy_fresh,
      (u_copy.cur_valid_q && freeing) -> ((u_copy.copy_q == '0) && (u_copy.beat_q == '0) && (u_copy.line_q == u_copy.tail_q)))

endmodule
