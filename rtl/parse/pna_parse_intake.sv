// Input register, frame classification, lookup issue, header checks and length verdict.
module pna_parse_intake
  import pna_pkg::*;
  import pna_parse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Switch ingress
    input logic [    DataW-1:0] s_axis_tdata_i,
    input logic [BeatBytes-1:0] s_axis_tkeep_i,
    input logic                 s_axis_tlast_i,
    input logic                 s_axis_tvalid_i,
    input logic                 ready_i,          // s_axis_tready as driven on the port

    // Lookup issue
    input  logic          live_ver_i,
    output logic          lkup_valid_o,
    output pna_lkup_req_t lkup_o,
    output logic          hdr_valid_o,
    output pna_hdr_info_t hdr_o,

    // Ingress FIFO write
    output logic            word_valid_o,
    output pna_parse_word_t word_o,

    // Frame queue write
    output logic             frame_valid_o,
    output pna_parse_frame_t frame_o,

    // Length verdict of every looked-up frame
    output logic verdict_valid_o,
    output logic verdict_err_o,

    // Statistics
    output logic         stat_in_valid_o,
    output pna_stat_ev_t stat_in_o
);

  `include "pna_assert.svh"

  // ---------------------------------------------------------------------------
  // INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic                 accept;
  logic                 in_valid_q;
  logic [    DataW-1:0] in_data_q;
  logic [BeatBytes-1:0] in_keep_q;
  logic                 in_last_q;

  assign accept = s_axis_tvalid_i && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= accept;
    end
  end

  // The beat register loads in every cycle and in_valid_q qualifies it, so the input valid reaches
  // one flop rather than the enable of 577
  always_ff @(posedge clk_i) begin
    in_data_q <= s_axis_tdata_i;
    in_keep_q <= s_axis_tkeep_i;
    in_last_q <= s_axis_tlast_i;
  end

  // ---------------------------------------------------------------------------
  // BEAT POSITION
  // ---------------------------------------------------------------------------
  logic [  BeatIdxW-1:0] beat_idx_q;
  logic                  first;
  logic [BeatBytesW-1:0] len_m1;
  logic [    RxLenW-1:0] rx_last_byte;  // index of the last byte of this beat in the frame

  // The first-beat flag is kept apart from the index because it selects every frame field.
  logic                  first_q;

  assign first = first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q    <= 1'b1;
      beat_idx_q <= '0;
    end else if (in_valid_q) begin
      first_q <= in_last_q;
      if (in_last_q) begin
        beat_idx_q <= '0;
      end else if (beat_idx_q != '1) begin
        beat_idx_q <= beat_idx_q + 1'b1;
      end
    end
  end

  // Keep is a contiguous low mask on the last beat and all ones before it
  always_comb begin
    len_m1 = '1;
    if (in_last_q) begin
      len_m1 = '0;
      for (int unsigned i = 1; i < BeatBytes; i++) begin
        if (in_keep_q[i]) begin
          len_m1 = BeatBytesW'(i);
        end
      end
    end
  end

  assign rx_last_byte = {beat_idx_q, len_m1};

  // ---------------------------------------------------------------------------
  // FIRST BEAT FIELDS
  // ---------------------------------------------------------------------------
  logic [        15:0] beat0_ethertype;
  logic [         3:0] beat0_version;
  logic [    LenW-1:0] beat0_plen;
  logic [         7:0] beat0_next_hdr;
  logic [LocFuncW-1:0] beat0_sa_pfx;
  logic [    SidW-1:0] beat0_da;
  logic [    SidW-1:0] beat0_da_raw;  // frame byte order, byte 38 in bits 7:0
  logic [         7:0] beat0_hel;
  logic [         7:0] beat0_routing_type;
  logic [         7:0] beat0_sl;
  logic [         7:0] beat0_last_entry;
  logic [  EpochW-1:0] beat0_tag;

  always_comb begin
    beat0_ethertype    = {in_data_q[8*EtherTypeOffset+:8], in_data_q[8*(EtherTypeOffset+1)+:8]};
    beat0_version      = in_data_q[8*Ip6VerOffset+4+:4];
    beat0_plen         = {in_data_q[8*PlenOffset+:8], in_data_q[8*(PlenOffset+1)+:8]};
    beat0_next_hdr     = in_data_q[8*NextHdrOffset+:8];
    beat0_hel          = in_data_q[8*HelOffset+:8];
    beat0_routing_type = in_data_q[8*RtypeOffset+:8];
    beat0_sl           = in_data_q[8*SlOffset+:8];
    beat0_last_entry   = in_data_q[8*LastEntryOffset+:8];
    beat0_tag          = {in_data_q[8*TagOffset+:8], in_data_q[8*(TagOffset+1)+:8]};
    beat0_da_raw       = in_data_q[8*DaOffset+:SidW];
    for (int unsigned i = 0; i < SidW / 8; i++) begin
      beat0_da[SidW-1-8*i-:8] = in_data_q[8*(DaOffset+i)+:8];
    end
    for (int unsigned i = 0; i < LocFuncW / 8; i++) begin
      beat0_sa_pfx[LocFuncW-1-8*i-:8] = in_data_q[8*(SaOffset+i)+:8];
    end
  end

  // Classification
  logic beat0_lkup;

  assign beat0_lkup = (beat0_ethertype == EtherTypeIpv6) && (beat0_version == 4'd6) &&
                   (beat0_next_hdr == NextHdrRouting) && (beat0_routing_type == RoutingTypeSrh) && !in_last_q;

  // SRH structure
  logic [SrhBytesW-1:0] beat0_srh_bytes;
  logic [SrhBytesW-1:0] beat0_hdr_last_byte;  // H - 1
  logic [HdrBytesW-1:0] beat0_hdr_bytes;
  logic [9:0] beat0_list_units;  // 2 * (last entry + 1): SRH size of the list in 8-byte units
  logic [LenW:0] beat0_payload_diff;  // IPv6 payload length minus SRH bytes, with borrow
  logic [StatedW-1:0] beat0_stated;
  logic [StatedW-1:0] beat0_stated_last_byte;
  logic [1:0] beat0_hdr_end;  // beat that holds byte H - 1
  logic beat0_bad;

  always_comb begin
    beat0_srh_bytes        = {1'b0, beat0_hel, 3'b000} + SrhBytesW'(8);
    beat0_hdr_last_byte    = {1'b0, beat0_hel, 3'b000} + SrhBytesW'(SrhOffset + 7);
    beat0_hdr_bytes        = HdrBytesW'({beat0_hel, 3'b000} + SrhBytesW'(SrhOffset + 8));
    beat0_list_units       = {1'b0, beat0_last_entry, 1'b0} + 10'd2;
    beat0_payload_diff     = {1'b0, beat0_plen} - (LenW + 1)'(beat0_srh_bytes);
    beat0_stated           = StatedW'(beat0_plen) + StatedW'(SrhOffset);
    beat0_stated_last_byte = StatedW'(beat0_plen) + StatedW'(SrhOffset - 1);

    // A header that fits beat 0 (H = 62) or runs past 192 bytes is reported at once
    if (beat0_hel == 8'd0 || beat0_hel > 8'(HelMax)) begin
      beat0_hdr_end = 2'd0;
    end else if (beat0_hel <= 8'd8) begin
      beat0_hdr_end = 2'd1;
    end else begin
      beat0_hdr_end = 2'd2;
    end

    beat0_bad = (beat0_last_entry > 8'(MaxSegs - 1)) || (beat0_sl > beat0_last_entry) ||
             ({2'b00, beat0_hel} < beat0_list_units) || (beat0_hel > 8'(HelMax)) || beat0_payload_diff[LenW];
  end

  // ---------------------------------------------------------------------------
  // FRAME STATE
  // ---------------------------------------------------------------------------
  logic                 frame_lkup_q;
  logic                 frame_ver_q;
  logic                 frame_hdr_done_q;
  logic [          1:0] frame_hdr_end_q;
  logic [  MaxSegs-1:0] frame_seg_match_q;
  logic                 frame_bad_q;
  logic [          7:0] frame_sl_q;
  logic [     SidW-1:0] frame_da_raw_q;
  logic [         15:0] frame_tail_q;  // bytes 62 and 63 of the previous beat
  logic [SrhBytesW-1:0] frame_hdr_last_byte_q;
  logic [HdrBytesW-1:0] frame_hdr_bytes_q;
  logic [     LenW-1:0] frame_payload_q;
  logic [  StatedW-1:0] frame_stated_q;
  logic [  StatedW-1:0] frame_stated_last_byte_q;

  logic                 start;
  logic                 cur_lkup;

  assign start    = in_valid_q && first;
  assign cur_lkup = first ? beat0_lkup : frame_lkup_q;

  // ---------------------------------------------------------------------------
  // SEGMENT LIST COMPARE
  // ---------------------------------------------------------------------------
  // Beats 1 and 2 place segments at the same offsets: segment j of the beat starts at
  // byte 16 * j - 2, so a window of the previous beat's last two bytes and this beat
  // holds four whole segments (0 to 3 in beat 1, 4 to 7 in beat 2).
  logic [8*(BeatBytes+2)-1:0] seg_window;
  logic [                3:0] seg_cmp;
  logic [        MaxSegs-1:0] seg_match_now;
  logic [        MaxSegs-1:0] seg_match_all;

  assign seg_window = {in_data_q, frame_tail_q};

  always_comb begin
    for (int unsigned j = 0; j < 4; j++) begin
      seg_cmp[j] = (seg_window[8*SegBytes*j+:SidW] == frame_da_raw_q);
    end
    seg_match_now = '0;
    if (beat_idx_q == BeatIdxW'(1)) begin
      seg_match_now[3:0] = seg_cmp;
    end else if (beat_idx_q == BeatIdxW'(2)) begin
      seg_match_now[7:4] = seg_cmp;
    end
  end

  assign seg_match_all = frame_seg_match_q | seg_match_now;

  // ---------------------------------------------------------------------------
  // HEADER CHECKS
  // ---------------------------------------------------------------------------
  logic                hdr_fire;
  logic          [1:0] cur_hdr_end;
  logic          [7:0] cur_sl;
  logic                cur_short;
  pna_hdr_info_t       hdr_d;

  assign cur_hdr_end = first ? beat0_hdr_end : frame_hdr_end_q;
  assign cur_sl = first ? beat0_sl : frame_sl_q;

  // The frame ends before byte H; a looked-up frame never ends in its first beat
  assign cur_short = in_last_q && !first && (rx_last_byte < RxLenW'(frame_hdr_last_byte_q));

  assign hdr_fire = in_valid_q && cur_lkup && (first || !frame_hdr_done_q) &&
                    ((beat_idx_q == BeatIdxW'(cur_hdr_end)) || in_last_q);

  always_comb begin
    hdr_d.malformed = (first ? beat0_bad : frame_bad_q) || cur_short;
    hdr_d.da_match  = !first && (cur_sl < 8'(MaxSegs)) && seg_match_all[cur_sl[2:0]];
    hdr_d.sl_zero   = (cur_sl == 8'd0);
    hdr_d.hdr_bytes = first ? beat0_hdr_bytes : frame_hdr_bytes_q;
    hdr_d.pay_bytes = first ? beat0_payload_diff[LenW-1:0] : frame_payload_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_o <= 1'b0;
    end else begin
      hdr_valid_o <= hdr_fire;
    end
  end

  // Loaded every cycle, because hdr_valid_o qualifies it and an enable would put the
  // classification on the path into 27 flops
  always_ff @(posedge clk_i) begin
    hdr_o <= hdr_d;
  end

  // Frame control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_lkup_q      <= 1'b0;
      frame_hdr_done_q  <= 1'b0;
      frame_hdr_end_q   <= '0;
      frame_seg_match_q <= '0;
      frame_bad_q       <= 1'b0;
      frame_sl_q        <= '0;
    end else if (in_valid_q) begin
      if (first) begin
        frame_lkup_q      <= beat0_lkup;
        frame_hdr_done_q  <= hdr_fire;
        frame_hdr_end_q   <= beat0_hdr_end;
        frame_seg_match_q <= '0;
        frame_bad_q       <= beat0_bad;
        frame_sl_q        <= beat0_sl;
      end else begin
        frame_hdr_done_q  <= frame_hdr_done_q || hdr_fire;
        frame_seg_match_q <= seg_match_all;
      end
    end
  end

  // Frame fields
  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      frame_tail_q <= in_data_q[8*(BeatBytes-2)+:16];
    end
    if (start) begin
      frame_ver_q              <= live_ver_i;
      frame_da_raw_q           <= beat0_da_raw;
      frame_hdr_last_byte_q    <= beat0_hdr_last_byte;
      frame_hdr_bytes_q        <= beat0_hdr_bytes;
      frame_payload_q          <= beat0_payload_diff[LenW-1:0];
      frame_stated_q           <= beat0_stated;
      frame_stated_last_byte_q <= beat0_stated_last_byte;
    end
  end

  // ---------------------------------------------------------------------------
  // LOOKUP ISSUE
  // ---------------------------------------------------------------------------
  assign lkup_valid_o  = start && beat0_lkup;
  assign lkup_o.da     = beat0_da;
  assign lkup_o.sa_pfx = beat0_sa_pfx;
  assign lkup_o.tag    = beat0_tag;
  assign lkup_o.ver    = live_ver_i;

  // ---------------------------------------------------------------------------
  // LENGTH VERDICT
  // ---------------------------------------------------------------------------
  // A looked-up frame has two beats at least, so its last beat sees the frame state.
  logic len_err;

  assign verdict_valid_o    = in_valid_q && in_last_q && !first && frame_lkup_q;
  assign len_err            = verdict_valid_o && (rx_last_byte != frame_stated_last_byte_q);
  assign verdict_err_o      = len_err;

  // ---------------------------------------------------------------------------
  // FIFO WORD
  // ---------------------------------------------------------------------------
  assign word_valid_o       = in_valid_q;
  assign word_o.beat.data   = in_data_q;
  assign word_o.beat.len_m1 = len_m1;
  assign word_o.beat.last   = in_last_q;
  assign word_o.len_err     = len_err;

  // ---------------------------------------------------------------------------
  // FRAME QUEUE ENTRY
  // ---------------------------------------------------------------------------
  // Written one cycle after the first beat, once the lengths are registered.
  logic                 entry_valid_q;
  logic [LenW-LinesW:0] stated_lines_full;  // ceil(payload / 64)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= start;
    end
  end

  assign stated_lines_full = (LenW - LinesW + 1)'(frame_payload_q[LenW-1:LinesW]) +
                             (LenW - LinesW + 1)'(frame_payload_q[LinesW-1:0] != '0);

  always_comb begin
    frame_o.lkup = frame_lkup_q;
    frame_o.ver = frame_ver_q;
    frame_o.hdr_bytes = frame_hdr_bytes_q;
    frame_o.frame_bytes = frame_stated_q[LenW] ? '1 : frame_stated_q[LenW-1:0];
    frame_o.stated_lines = (stated_lines_full > (LenW - LinesW + 1)'({LinesW{1'b1}})) ?
                           '1 : stated_lines_full[LinesW-1:0];
  end

  assign frame_valid_o = entry_valid_q;

  // ---------------------------------------------------------------------------
  // STATISTICS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_in_valid_o <= 1'b0;
    end else begin
      stat_in_valid_o <= start;
    end
  end

  assign stat_in_o.id        = CntFramesIn;
  assign stat_in_o.qid_valid = 1'b0;
  assign stat_in_o.qid       = '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT_KNOWN(tvalid_known, s_axis_tvalid_i)
  `PNA_ASSERT(keep_full_before_last, (s_axis_tvalid_i && !s_axis_tlast_i) |-> (&s_axis_tkeep_i))
  `PNA_ASSERT(
      keep_contiguous_last,
      (s_axis_tvalid_i && s_axis_tlast_i) |-> (s_axis_tkeep_i[0] && ((s_axis_tkeep_i & (s_axis_tkeep_i + 1'b1)) == '0)))
  `PNA_ASSERT(tvalid_held, (s_axis_tvalid_i && !ready_i) |=> s_axis_tvalid_i)
  `PNA_ASSERT(tkeep_held, (s_axis_tvalid_i && !ready_i) |=> $stable(s_axis_tkeep_i))
  `PNA_ASSERT(tlast_held, (s_axis_tvalid_i && !ready_i) |=> $stable(s_axis_tlast_i))
  `PNA_ASSERT(lookup_spacing, lkup_valid_o |=> !lkup_valid_o)
  `PNA_ASSERT(first_flag_matches_index, first_q == (beat_idx_q == '0))
  `PNA_ASSERT(header_by_last_beat, verdict_valid_o |-> (frame_hdr_done_q || hdr_fire))

  // A waiting beat holds its data bytes, and its null bytes (tkeep low) may change
`ifndef SYNTHESIS
  logic [DataW-1:0] kept_data;

  always_comb begin
    for (int j = 0; j < BeatBytes; j++) begin
      kept_data[8*j+:8] = s_axis_tkeep_i[j] ? s_axis_tdata_i[8*j+:8] : 8'h00;
    end
  end

  `PNA_ASSERT(tdata_held, (s_axis_tvalid_i && !ready_i) |=> $stable(kept_data))
`endif

endmodule
