// Ring writer: space accounting, Replicate frames and local aggregates into the replica buffer.
module pna_repl_wr
  import pna_pkg::*;
  import pna_repl_pkg::*;
#(
    parameter int unsigned RingLineW = ReplLineW,  // smaller only in the ring proof
    localparam int unsigned RingLines = 2 ** RingLineW,
    localparam int unsigned RingCntW = RingLineW + 1  // 0 to RingLines lines
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,

    // Replicate frames
    input  logic          rpl_valid_i,
    output logic          rpl_ready_o,
    input  pna_rpl_beat_t rpl_i,

    // Local aggregates
    output logic                      [RingCntW-1:0] local_aggregate_space_o,
    input  logic                                     local_aggregate_resv_valid_i,
    input  logic                      [         5:0] local_aggregate_resv_lines_i,
    input  logic                                     local_aggregate_cancel_valid_i,
    input  logic                      [         5:0] local_aggregate_cancel_lines_i,
    input  logic                                     local_aggregate_valid_i,
    output logic                                     local_aggregate_ready_o,
    input  pna_local_aggregate_beat_t                local_aggregate_i,
    input  logic                                     live_ver_i,
    output logic                                     take_valid_o,
    output logic                                     take_ver_o,

    // Group entry of a local aggregate in its version
    output logic                grp_rd_valid_o,
    input  logic                grp_rd_ready_i,
    output logic     [GidW-1:0] grp_rd_gid_o,
    output logic                grp_rd_ver_o,
    input  pna_grp_t            grp_rd_i,

    // Bank use of the copy engine in this cycle
    input logic rd_busy_i,
    input logic rd_bank_i,

    // Ring write
    output logic                 wr_valid_o,
    output logic [RingLineW-1:0] wr_line_o,
    output logic [    DataW-1:0] wr_data_o,

    // Frame records and freed space
    input  logic                         rec_ready_i,
    output logic                         rec_valid_o,
    output pna_repl_rec_t                rec_o,
    input  logic                         freed_valid_i,
    input  logic          [RingCntW-1:0] freed_lines_i,

    // Replicate frame taken in, or discarded at its last beat
    output logic accept_o,
    output logic discard_o,
    output logic discard_ver_o
);

  `include "pna_assert.svh"

  localparam int unsigned SumW = RingCntW + 2;  // signed space arithmetic

  // ---------------------------------------------------------------------------
  // FRAME STATE
  // ---------------------------------------------------------------------------
  logic busy_q;
  logic local_aggregate_owner_q;  // frame in progress is a local aggregate
  logic [RingLineW-1:0] head_q;  // next line to allocate
  logic [RingLineW-1:0] line_q;  // next line of the Replicate frame in progress
  logic [RingLineW-1:0] start_q;  // first line of that frame
  logic [RingCntW-1:0] lines_q;  // lines allocated to that frame
  logic [RingCntW:0] beats_q;  // beats taken of the frame in progress, saturating
  logic [GidW-1:0] gid_q;
  logic ver_q;  // table version taken by the local aggregate in progress
  pna_repl_grp_st_e grp_st_q;
  pna_grp_t grp_q;

  logic rpl_first;
  logic local_aggregate_first;
  logic rpl_over;

  assign rpl_first = !(busy_q && !local_aggregate_owner_q);
  assign local_aggregate_first = !(busy_q && local_aggregate_owner_q);
  // Beats past the stated length are taken but never written; the frame fails its length check.
  assign rpl_over = (beats_q >= (RingCntW + 1)'(lines_q));

  // ---------------------------------------------------------------------------
  // SPACE HOLD
  // ---------------------------------------------------------------------------
  // The first beat of a Replicate frame takes its lines out of local_aggregate_space_o one cycle before the
  // frame may start, so a reservation in the same cycle can never take the same lines.
  logic hold_q;
  logic [RingCntW-1:0] hold_lines_q;
  logic hold_set;
  logic [RingCntW-1:0] new_lines;

  assign new_lines = RingCntW'(rpl_i.frame_bytes[LenW-1:BeatBytesW]) +
      RingCntW'(|rpl_i.frame_bytes[BeatBytesW-1:0]);
  assign hold_set = run_i && rpl_valid_i && rpl_first && !hold_q;

  // ---------------------------------------------------------------------------
  // SPACE
  // ---------------------------------------------------------------------------
  // Lines neither allocated nor reserved, and the same less the held frame, which may go negative
  // while that frame waits. Reservations and returned lines are registered at the port and counted
  // a cycle late, so the emitter's claim never runs on into these sums. Until then the Replicate
  // start sees free_q less the pending reservation, and space_q (local_aggregate_space_o) is spare_q less it.
  logic [RingCntW-1:0] free_q;
  logic signed [SumW-1:0] spare_q;
  logic [RingCntW-1:0] resv_q;
  logic [RingCntW-1:0] resv_pend_q;  // reserved in the previous cycle
  logic [RingCntW-1:0] cancel_pend_q;  // returned in the previous cycle
  logic signed [SumW-1:0] free_now;
  logic [RingCntW-1:0] space_q;
  logic fits;

  // Every term is below 2^RingCntW, so a zero-extended SumW-bit sum never wraps.
  function automatic logic signed [SumW-1:0] ext(input logic [RingCntW-1:0] value);
    return $signed({2'b00, value});
  endfunction

  assign free_now = ext(free_q) - ext(resv_pend_q);
  assign fits = (free_now >= ext(hold_lines_q));

  // ---------------------------------------------------------------------------
  // START GRANT
  // ---------------------------------------------------------------------------
  // Frames are written one at a time. The source that may start next is registered, so that no
  // ready depends on the other source's valid; both valids are sticky, so a grant stays usable.
  pna_repl_grant_e grant_q;
  logic local_aggregate_turn_q;
  logic bank_free_head;
  logic bank_free_line;

  assign bank_free_head = !(rd_busy_i && (rd_bank_i == head_q[0]));
  assign bank_free_line = !(rd_busy_i && (rd_bank_i == line_q[0]));

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic rpl_fire;
  logic local_aggregate_fire;
  logic rpl_start;
  logic local_aggregate_start;
  logic rpl_last;
  logic local_aggregate_last;
  logic discard;

  always_comb begin
    if (rpl_first) begin
      rpl_ready_o = run_i && !busy_q && (grant_q == GrantRpl) && hold_q && fits && rec_ready_i &&
          bank_free_head;
    end else begin
      rpl_ready_o = rpl_over || bank_free_line;
    end
  end

  always_comb begin
    if (local_aggregate_first) begin
      local_aggregate_ready_o = run_i && !busy_q && (grant_q == GrantLocalAggregate) && rec_ready_i && bank_free_head;
    end else begin
      local_aggregate_ready_o = bank_free_head && (grp_st_q != GrpWait);
    end
  end

  assign rpl_fire = rpl_valid_i && rpl_ready_o;
  assign local_aggregate_fire = local_aggregate_valid_i && local_aggregate_ready_o;
  assign rpl_start = rpl_fire && rpl_first;
  assign local_aggregate_start = local_aggregate_fire && local_aggregate_first;
  assign rpl_last = rpl_fire && rpl_i.beat.last;
  assign local_aggregate_last = local_aggregate_fire && local_aggregate_i.beat.last;
  assign discard = rpl_last && rpl_i.len_err;

  // ---------------------------------------------------------------------------
  // RING WRITE
  // ---------------------------------------------------------------------------
  logic src_local_aggregate;

  assign src_local_aggregate = busy_q ? local_aggregate_owner_q : (grant_q == GrantLocalAggregate);
  assign wr_valid_o = local_aggregate_fire || (rpl_fire && (rpl_first || !rpl_over) && !discard);
  assign wr_line_o = (src_local_aggregate || rpl_first) ? head_q : line_q;
  assign wr_data_o = src_local_aggregate ? local_aggregate_i.beat.data : rpl_i.beat.data;

  // ---------------------------------------------------------------------------
  // GROUP OF A LOCAL AGGREGATE
  // ---------------------------------------------------------------------------
  // The aggregate takes the live version with its first beat and is counted in flight in it until
  // its last copy. Its entry is read in that version, so a read delayed past a commit still finds it.
  // The read is asked from the next cycle, from flops, so the group table address never depends on
  // the emitter's valid; later beats wait until the read has been granted.
  logic grp_grant;

  assign take_valid_o = local_aggregate_start;
  assign take_ver_o = live_ver_i;

  assign grp_rd_valid_o = busy_q && local_aggregate_owner_q && (grp_st_q == GrpWait);
  assign grp_rd_gid_o = gid_q;
  assign grp_rd_ver_o = ver_q;
  assign grp_grant = grp_rd_valid_o && grp_rd_ready_i;

  // ---------------------------------------------------------------------------
  // RECORDS
  // ---------------------------------------------------------------------------
  logic [RingCntW-1:0] replicate_lines;
  logic [  RingCntW:0] local_aggregate_beats;

  assign replicate_lines = rpl_first ? hold_lines_q : lines_q;
  assign local_aggregate_beats = local_aggregate_first ? (RingCntW + 1)'(1) : beats_q + 1'b1;

  assign rec_valid_o = (rpl_last && !discard) || local_aggregate_last;

  always_comb begin
    rec_o = '0;
    if (src_local_aggregate) begin
      rec_o.beats_m1 = RingLineW'(local_aggregate_beats - 1'b1);
      rec_o.last_len_m1 = local_aggregate_i.beat.len_m1;
      rec_o.grp = (grp_st_q == GrpArrive) ? grp_rd_i : grp_q;
      rec_o.ver = ver_q;
    end else begin
      rec_o.beats_m1 = RingLineW'(replicate_lines - 1'b1);
      rec_o.last_len_m1 = rpl_i.beat.len_m1;
      rec_o.grp = rpl_i.grp;
      rec_o.ver = rpl_i.ver;
    end
  end

  assign accept_o = rpl_start;
  assign discard_o = discard;
  assign discard_ver_o = rpl_i.ver;

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  logic signed [SumW-1:0] gain;
  logic signed [SumW-1:0] free_sum;
  logic signed [SumW-1:0] spare_sum;
  logic signed [SumW-1:0] resv_sum;
  pna_repl_grant_e grant_d;
  logic busy_d;
  logic rpl_want;
  logic local_aggregate_want;
  logic hold_d;
  logic [RingCntW-1:0] hold_lines_d;

  assign busy_d = (busy_q || rpl_start || local_aggregate_start) && !(rpl_last || local_aggregate_last);
  assign hold_d = hold_set || (hold_q && !rpl_start);
  assign hold_lines_d = hold_set ? new_lines : hold_lines_q;

  logic [RingCntW-1:0] cancel_lines;
  logic [RingCntW-1:0] resv_lines;
  logic signed [SumW-1:0] free_base;
  logic signed [SumW-1:0] spare_base;
  logic signed [SumW-1:0] space_base;
  logic signed [SumW-1:0] space_sum;
  logic [RingCntW-1:0] space_d;

  assign cancel_lines = local_aggregate_cancel_valid_i ? RingCntW'(local_aggregate_cancel_lines_i) : '0;
  assign resv_lines = local_aggregate_resv_valid_i ? RingCntW'(local_aggregate_resv_lines_i) : '0;

  // The Replicate terms come last, because they follow the input handshake. A discard ends a frame
  // and a start or a hold begins one, so at most one of them is present.
  assign gain = ext(cancel_pend_q) + ext(freed_valid_i ? freed_lines_i : '0) - ext(resv_pend_q);
  assign free_base = ext(free_q) + gain;
  assign spare_base = spare_q + gain;
  assign space_base = spare_base - ext(RingCntW'(local_aggregate_resv_lines_i));

  always_comb begin
    if (discard) begin
      free_sum  = free_base + ext(replicate_lines);
      spare_sum = spare_base + ext(replicate_lines);
      space_sum = space_base + ext(replicate_lines);
    end else begin
      free_sum  = rpl_start ? free_base - ext(hold_lines_q) : free_base;
      spare_sum = hold_set ? spare_base - ext(new_lines) : spare_base;
      space_sum = hold_set ? space_base - ext(new_lines) : space_base;
    end
  end

  // The reservation's valid comes late from the emitter's claim, so it only picks the result.
  always_comb begin
    if (local_aggregate_resv_valid_i) begin
      space_d = space_sum[SumW-1] ? '0 : RingCntW'(space_sum);
    end else begin
      space_d = spare_sum[SumW-1] ? '0 : RingCntW'(spare_sum);
    end
  end

  assign resv_sum = ext(
      resv_q
  ) + ext(
      resv_pend_q
  ) - ext(
      cancel_pend_q
  ) - ext(
      RingCntW'(local_aggregate_fire)
  );

  assign rpl_want = hold_d && (free_now >= ext(hold_lines_d)) && rec_ready_i;
  assign local_aggregate_want = local_aggregate_valid_i && !local_aggregate_fire && rec_ready_i;

  always_comb begin
    grant_d = GrantNone;
    if (!busy_d) begin
      if (rpl_want && local_aggregate_want) begin
        grant_d = local_aggregate_turn_q ? GrantLocalAggregate : GrantRpl;
      end else if (rpl_want) begin
        grant_d = GrantRpl;
      end else if (local_aggregate_want) begin
        grant_d = GrantLocalAggregate;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q                  <= 1'b0;
      local_aggregate_owner_q <= 1'b0;
      head_q                  <= '0;
      line_q                  <= '0;
      start_q                 <= '0;
      lines_q                 <= '0;
      beats_q                 <= '0;
      gid_q                   <= '0;
      ver_q                   <= 1'b0;
      grp_st_q                <= GrpWait;
      hold_q                  <= 1'b0;
      hold_lines_q            <= '0;
      free_q                  <= RingCntW'(RingLines);
      spare_q                 <= ext(RingCntW'(RingLines));
      resv_q                  <= '0;
      resv_pend_q             <= '0;
      cancel_pend_q           <= '0;
      space_q                 <= RingCntW'(RingLines);
      grant_q                 <= GrantNone;
      local_aggregate_turn_q  <= 1'b0;
    end else begin
      busy_q        <= busy_d;
      hold_q        <= hold_d;
      hold_lines_q  <= hold_lines_d;
      free_q        <= RingCntW'(free_sum);
      spare_q       <= spare_sum;
      resv_q        <= RingCntW'(resv_sum);
      resv_pend_q   <= resv_lines;
      cancel_pend_q <= cancel_lines;
      space_q       <= space_d;
      grant_q       <= grant_d;

      // Replicate frame
      if (rpl_start) begin
        local_aggregate_owner_q <= 1'b0;
        start_q                 <= head_q;
        lines_q                 <= hold_lines_q;
        head_q                  <= head_q + RingLineW'(hold_lines_q);
        line_q                  <= head_q + 1'b1;
        beats_q                 <= (RingCntW + 1)'(1);
        local_aggregate_turn_q  <= 1'b1;
      end else if (rpl_fire) begin
        line_q  <= line_q + 1'b1;
        beats_q <= (&beats_q) ? beats_q : beats_q + 1'b1;
      end
      if (discard) begin
        head_q <= rpl_first ? head_q : start_q;
      end

      // Local aggregate
      if (local_aggregate_fire) begin
        head_q  <= head_q + 1'b1;
        beats_q <= local_aggregate_beats;
      end
      if (local_aggregate_start) begin
        local_aggregate_owner_q <= 1'b1;
        gid_q                   <= local_aggregate_i.gid;
        ver_q                   <= live_ver_i;
        local_aggregate_turn_q  <= 1'b0;
      end
      if (grp_grant) begin
        grp_st_q <= GrpArrive;
      end else if (local_aggregate_start) begin
        grp_st_q <= GrpWait;
      end else if (grp_st_q == GrpArrive) begin
        grp_st_q <= GrpHeld;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grp_st_q == GrpArrive) begin
      grp_q <= grp_rd_i;
    end
  end

  assign local_aggregate_space_o = space_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic signed [SumW-1:0] spare_pend;

  assign spare_pend = spare_q - ext(resv_pend_q);

  `PNA_ASSERT(free_in_range, (free_sum >= 0) && (free_sum <= ext(RingCntW'(RingLines))))
  `PNA_ASSERT(free_now_in_range, free_now >= 0)
  `PNA_ASSERT(space_matches, space_q == (spare_pend[SumW-1] ? '0 : RingCntW'(spare_pend)))
  `PNA_ASSERT(spare_in_range, spare_sum <= ext(RingCntW'(RingLines)))
  `PNA_ASSERT(resv_no_underflow, resv_sum >= 0)
  `PNA_ASSERT(
      resv_within_space,
      local_aggregate_resv_valid_i |-> (RingCntW'(local_aggregate_resv_lines_i) <= local_aggregate_space_o))
  `PNA_ASSERT(local_aggregate_beat_reserved,
              local_aggregate_fire |-> ((resv_q != '0) || (resv_pend_q != '0)))
  `PNA_ASSERT(one_space_event, !(discard && (rpl_start || hold_set)))
  `PNA_ASSERT(one_source, !(rpl_fire && local_aggregate_fire))
  // The held reservation is released only by its own frame start
  `PNA_ASSERT(held_frame_waits,
              hold_q |-> (rpl_valid_i && rpl_first && (hold_lines_q == new_lines)))
  `PNA_ASSERT(rec_room, rec_valid_o |-> rec_ready_i)
  `PNA_ASSERT(frame_fits_buffer,
              (rpl_valid_i && rpl_first) |-> (32'(rpl_i.frame_bytes) <= RingLines * BeatBytes))
  `PNA_ASSERT(rpl_two_beats, rpl_start |-> !rpl_i.beat.last)
  `PNA_ASSERT(local_aggregate_two_beats, local_aggregate_start |-> !local_aggregate_i.beat.last)
  // The group entry of a local aggregate is asked until granted, with its own gid and version
  `PNA_ASSERT(grp_rd_held, (grp_rd_valid_o && !grp_rd_ready_i) |=> grp_rd_valid_o)
  `PNA_ASSERT(grp_rd_gid_held, (grp_rd_valid_o && !grp_rd_ready_i) |=> $stable(grp_rd_gid_o))
  `PNA_ASSERT(grp_rd_ver_held, (grp_rd_valid_o && !grp_rd_ready_i) |=> $stable(grp_rd_ver_o))
  `PNA_ASSERT(
      local_aggregate_fits_buffer,
      local_aggregate_fire |-> (local_aggregate_first || (beats_q < (RingCntW + 1)'(RingLines))))
  `PNA_ASSERT(
      rpl_length_checked,
      (rpl_last && !rpl_first && !rpl_i.len_err) |-> ((beats_q + 1'b1) == (RingCntW + 1)'(lines_q)))
  `PNA_ASSERT(rpl_hold, (rpl_valid_i && !rpl_ready_o) |=> (rpl_valid_i && $stable(rpl_i)))
  `PNA_ASSERT(
      local_aggregate_hold,
      (local_aggregate_valid_i && !local_aggregate_ready_o) |=> (local_aggregate_valid_i && $stable
      (local_aggregate_i)))
  `PNA_ASSERT(grant_source_waits,
              (!busy_q && (grant_q == GrantLocalAggregate)) |-> local_aggregate_valid_i)
  `PNA_ASSERT(write_bank_free, wr_valid_o |-> !(rd_busy_i && (rd_bank_i == wr_line_o[0])))
  `PNA_ASSERT_KNOWN(rpl_valid_known, rpl_valid_i)
  `PNA_ASSERT_KNOWN(local_aggregate_valid_known, local_aggregate_valid_i)
  `PNA_ASSERT_KNOWN(resv_valid_known, local_aggregate_resv_valid_i)
  `PNA_ASSERT_KNOWN(cancel_valid_known, local_aggregate_cancel_valid_i)

endmodule
