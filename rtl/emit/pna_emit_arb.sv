// Output arbitration at frame boundaries and the registered m_axis stage.
module pna_emit_arb
  import pna_pkg::*;
  import pna_emit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic hold_i,       // start no new frame in this cycle

    // Sources, highest priority first
    input  logic      cred_valid_i,
    output logic      cred_ready_o,
    input  pna_beat_t cred_i,
    input  logic      agg_valid_i,
    input  logic      agg_later_i,        // a beat after beat 0 is offered, from flops only
    output logic      agg_ready_o,
    output logic      agg_later_ready_o,  // ready for a beat after beat 0, from flops only
    input  pna_beat_t agg_i,
    input  logic      rpl_valid_i,
    output logic      rpl_ready_o,
    input  pna_beat_t rpl_i,
    input  logic      rpl_retire_i,
    input  logic      rpl_ver_i,
    input  logic      pass_valid_i,
    output logic      pass_ready_o,
    input  pna_beat_t pass_i,
    input  logic      pass_retire_i,
    input  logic      pass_ver_i,

    // Switch egress
    output logic [    DataW-1:0] m_axis_tdata_o,
    output logic [BeatBytes-1:0] m_axis_tkeep_o,
    output logic                 m_axis_tlast_o,
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,

    // Frame handed to the output stage
    output logic          end_valid_o,
    output pna_emit_src_e end_src_o,

    // Looked-up pass-through frame, or replicated frame, whose last beat has left
    output logic retire_valid_o,
    output logic retire_ver_o,

    // Last beat of an aggregate taken on m_axis
    output logic agg_sent_o
);

  `include "pna_assert.svh"

  logic lock_q;
  pna_emit_src_e src_q;
  logic allow;
  logic out_room;
  logic out_load;
  pna_beat_t mux_beat;
  pna_emit_out_t out_in;
  logic out_valid;
  logic out_take;
  pna_emit_out_t out;
  pna_beat_t out_beat;
  logic [3:0] grant;
  pna_emit_src_e grant_src;
  logic take;

  // ---------------------------------------------------------------------------
  // GRANT
  // ---------------------------------------------------------------------------
  // Readies do not depend on the source's own valid, only on the higher-priority ones. The aggregate's
  // valid is late (it follows the forwarded lines), so replicas and pass-through frames yield only to
  // an aggregate that has waited a cycle. An aggregate first offered in the cycle one of them starts
  // goes after that frame. This keeps the ready ports off the packer.
  logic agg_wait_q;
  logic lower_take;

  assign allow = init_done_i && !hold_i && !lock_q;

  assign cred_ready_o = out_room && (lock_q ? (src_q == SrcCredit) : allow);
  assign rpl_ready_o = out_room &&
      (lock_q ? (src_q == SrcRepl) : (allow && !cred_valid_i && !agg_wait_q));
  assign pass_ready_o = out_room &&
      (lock_q ? (src_q == SrcPass) : (allow && !cred_valid_i && !agg_wait_q && !rpl_valid_i));
  assign lower_take = (rpl_valid_i && rpl_ready_o) || (pass_valid_i && pass_ready_o);
  assign agg_ready_o = out_room &&
      (lock_q ? (src_q == SrcAgg) : (allow && !cred_valid_i && !lower_take));
  assign agg_later_ready_o = out_room && lock_q && (src_q == SrcAgg);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agg_wait_q <= 1'b0;
    end else begin
      agg_wait_q <= agg_valid_i && !agg_ready_o;
    end
  end

  assign grant = {
    pass_valid_i && pass_ready_o,
    rpl_valid_i && rpl_ready_o,
    agg_valid_i && agg_ready_o,
    cred_valid_i && cred_ready_o
  };

  // The aggregate is the default input of the mux, so its late valid only reaches the output flags.
  always_comb begin
    mux_beat  = agg_i;
    grant_src = SrcAgg;
    if (grant[SrcCredit]) begin
      mux_beat  = cred_i;
      grant_src = SrcCredit;
    end else if (grant[SrcRepl]) begin
      mux_beat  = rpl_i;
      grant_src = SrcRepl;
    end else if (grant[SrcPass]) begin
      mux_beat  = pass_i;
      grant_src = SrcPass;
    end
  end

  assign out_load = (grant != '0);
  assign take = out_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      src_q  <= SrcCredit;
    end else if (take) begin
      lock_q <= !mux_beat.last;
      src_q  <= grant_src;
    end
  end

  // Beat 0 of an aggregate, whose valid is late, is never its last beat, so the end of an aggregate
  // is taken with the valid of its later beats. This keeps the statistics off the forwarded lines.
  assign end_valid_o = (grant[SrcCredit] && cred_i.last) || (grant[SrcRepl] && rpl_i.last) ||
      (grant[SrcPass] && pass_i.last) || (agg_later_i && agg_ready_o && agg_i.last);
  assign end_src_o = grant_src;

  // ---------------------------------------------------------------------------
  // OUTPUT REGISTER
  // ---------------------------------------------------------------------------
  // The retire and aggregate tags ride with the beat, so a looked-up pass-through frame or the last
  // replica of a frame counts as in flight, and an aggregate as on the output, until its last beat has
  // been taken on m_axis. The aggregate is the mux default, so its tag needs no late valid.
  assign out_in = '{
          beat: mux_beat,
          retire: (grant[SrcPass] && pass_retire_i) || (grant[SrcRepl] && rpl_retire_i),
          ver: grant[SrcRepl] ? rpl_ver_i : pass_ver_i,
          agg_last: (grant_src == SrcAgg) && mux_beat.last
      };

  // Two entries, written in turn and read in turn, with the handshakes of a skid buffer. An empty entry
  // loads the mux output in every cycle, so the load enable of the 500-odd data flops is a flop. The
  // late aggregate valid and m_axis_tready_i reach only the flags and the pointers.
  pna_skid #(
      .Width($bits(pna_emit_out_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_load),
      .in_ready_o (out_room),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(m_axis_tready_i),
      .out_data_o (out)
  );

  assign out_take   = out_valid && m_axis_tready_i;
  assign agg_sent_o = out_take && out.agg_last;

  assign out_beat   = out.beat;

  always_comb begin
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      m_axis_tkeep_o[i] = (BeatBytesW'(i) <= out_beat.len_m1);
    end
  end

  assign m_axis_tdata_o  = out_beat.data;
  assign m_axis_tlast_o  = out_beat.last;
  assign m_axis_tvalid_o = out_valid;

  // ---------------------------------------------------------------------------
  // RETIREMENT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_o <= 1'b0;
      retire_ver_o   <= 1'b0;
    end else begin
      retire_valid_o <= out_take && out.retire;
      retire_ver_o   <= out.ver;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Retire tags in the output register, so that each one taken from a source is reported once
  logic [1:0] tags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_q <= '0;
    end else begin
      tags_q <= tags_q + 2'(out_load && out_in.retire) - 2'(out_take && out.retire);
    end
  end

  `PNA_ASSERT(retire_on_pass_last, (pass_valid_i && pass_retire_i) |-> pass_i.last)
  `PNA_ASSERT(retire_on_replica_last, (rpl_valid_i && rpl_retire_i) |-> rpl_i.last)
  `PNA_ASSERT(retire_tag_held, (out_take && out.retire) |-> (tags_q != '0))
  `PNA_ASSERT(retire_tag_kept, !out_valid |-> (tags_q == '0))
  `PNA_ASSERT(retire_tags_in_register, tags_q <= 2'd2)
  `PNA_ASSERT(agg_tag_is_end,
              (out_load && out_in.agg_last) == (end_valid_o && (end_src_o == SrcAgg)))

  // Generated frames have no gaps; pass-through frames follow their input.
  `PNA_ASSERT(one_grant, $onehot0(grant))
  `PNA_ASSERT(end_is_last_taken, end_valid_o == (take && mux_beat.last))
  `PNA_ASSERT(agg_later_is_valid, agg_later_i |-> agg_valid_i)
  `PNA_ASSERT(agg_later_ready_matches, agg_later_i |-> (agg_later_ready_o == agg_ready_o))
  `PNA_ASSERT(output_no_overrun, out_load |-> out_room)
  `PNA_ASSERT(credit_no_gap, (lock_q && (src_q == SrcCredit) && out_room) |-> cred_valid_i)
  `PNA_ASSERT(agg_no_gap, (lock_q && (src_q == SrcAgg) && out_room) |-> agg_valid_i)
  `PNA_ASSERT(replica_no_gap, (lock_q && (src_q == SrcRepl) && out_room) |-> rpl_valid_i)
  `PNA_ASSERT(quiet_before_init, !init_done_i |-> !m_axis_tvalid_o)
  `PNA_ASSERT(full_beats_inside, (out_load && !mux_beat.last) |-> (mux_beat.len_m1 == '1))
  `PNA_ASSERT(m_axis_hold, (m_axis_tvalid_o && !m_axis_tready_i) |=> (m_axis_tvalid_o && $stable
                           (m_axis_tdata_o) && $stable(m_axis_tlast_o)))
  `PNA_ASSERT_KNOWN(m_axis_ready_known, m_axis_tready_i)
  `PNA_ASSERT_KNOWN(pass_valid_known, pass_valid_i)
  `PNA_ASSERT_KNOWN(pass_retire_known, pass_valid_i && pass_retire_i)
  `PNA_ASSERT_KNOWN(rpl_valid_known, rpl_valid_i)
  `PNA_ASSERT_KNOWN(rpl_retire_known, rpl_valid_i && rpl_retire_i)
  `PNA_COVER(cover_credit_over_pass, grant[SrcCredit] && pass_valid_i)
  `PNA_COVER(cover_agg_over_replica, grant[SrcAgg] && rpl_valid_i)
  `PNA_COVER(cover_replica_before_new_agg, grant[SrcRepl] && agg_valid_i)

endmodule
