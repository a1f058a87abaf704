// Replica buffer, group and child tables.
module pna_repl
  import pna_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

    // Replicate frames (pna_parse)
    input  logic          rpl_valid_i,
    output logic          rpl_ready_o,
    input  pna_rpl_beat_t rpl_i,

    // Local aggregates (pna_emit)
    output logic                      [ReplLineW:0] local_aggregate_space_o,
    input  logic                                    local_aggregate_resv_valid_i,
    input  logic                      [        5:0] local_aggregate_resv_lines_i,
    input  logic                                    local_aggregate_cancel_valid_i,
    input  logic                      [        5:0] local_aggregate_cancel_lines_i,
    input  logic                                    local_aggregate_valid_i,
    output logic                                    local_aggregate_ready_o,
    input  pna_local_aggregate_beat_t               local_aggregate_i,
    output logic                                    local_aggregate_take_valid_o,
    output logic                                    local_aggregate_take_ver_o,

    // Replicas, with the version of the frame on the last beat of its last replica (pna_emit)
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output pna_beat_t out_o,
    output logic      out_retire_o,
    output logic      out_ver_o,

    // Table writes (pna_tblmgr)
    input  logic          child_wr_valid_i,
    output logic          child_wr_ready_o,
    input  pna_child_wr_t child_wr_i,
    input  logic          grp_wr_valid_i,
    input  pna_grp_wr_t   grp_wr_i,
    input  logic          live_ver_i,
    input  logic          commit_i,

    // Group entry read, answer from the next cycle until the next read (pna_ctx)
    input  logic                grp_rd_valid_i,
    input  logic     [GidW-1:0] grp_rd_gid_i,
    input  logic                grp_rd_ver_i,
    output pna_grp_t            grp_rd_o,

    // Return SID reads (pna_credit)
    input  logic              child_rd_valid_i,
    output logic              child_rd_ready_o,
    input  logic [ChildW-1:0] child_rd_idx_i,
    output logic              child_rd_rsp_valid_o,
    output logic [  SidW-1:0] child_rd_rsp_o,

    // Version retirement and statistics
    output logic         retire_valid_o,
    output logic         retire_ver_o,
    output logic         stat_valid_o,
    output pna_stat_ev_t stat_o
);

  `include "pna_assert.svh"

  import pna_repl_pkg::*;

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------
  // Readies stay low while the unit is in reset.
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // GROUP TABLE
  // ---------------------------------------------------------------------------
  logic local_aggregate_grp_valid;
  logic local_aggregate_grp_ready;
  logic [GidW-1:0] local_aggregate_grp_gid;
  logic local_aggregate_grp_ver;
  pna_grp_t local_aggregate_grp;

  pna_repl_grp u_grp (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .init_busy_o               (init_busy_o),
      .wr_valid_i                (grp_wr_valid_i),
      .wr_i                      (grp_wr_i),
      .live_ver_i                (live_ver_i),
      .commit_i                  (commit_i),
      .rd_valid_i                (grp_rd_valid_i),
      .rd_gid_i                  (grp_rd_gid_i),
      .rd_ver_i                  (grp_rd_ver_i),
      .rd_o                      (grp_rd_o),
      .local_aggregate_rd_valid_i(local_aggregate_grp_valid),
      .local_aggregate_rd_ready_o(local_aggregate_grp_ready),
      .local_aggregate_rd_gid_i  (local_aggregate_grp_gid),
      .local_aggregate_rd_ver_i  (local_aggregate_grp_ver),
      .local_aggregate_rd_o      (local_aggregate_grp)
  );

  // ---------------------------------------------------------------------------
  // CHILD TABLE
  // ---------------------------------------------------------------------------
  logic child_req;
  logic [ChildW-1:0] child_idx;
  logic [SidW-1:0] child_sid;

  pna_repl_child u_child (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (run_q),
      .commit_i      (commit_i),
      .copy_req_i    (child_req),
      .copy_idx_i    (child_idx),
      .copy_sid_o    (child_sid),
      .wr_valid_i    (child_wr_valid_i),
      .wr_ready_o    (child_wr_ready_o),
      .wr_i          (child_wr_i),
      .rd_valid_i    (child_rd_valid_i),
      .rd_ready_o    (child_rd_ready_o),
      .rd_idx_i      (child_rd_idx_i),
      .rd_rsp_valid_o(child_rd_rsp_valid_o),
      .rd_rsp_o      (child_rd_rsp_o)
  );

  // ---------------------------------------------------------------------------
  // RING WRITER
  // ---------------------------------------------------------------------------
  logic rd_valid;
  logic [ReplLineW-1:0] rd_line;
  logic wr_valid;
  logic [ReplLineW-1:0] wr_line;
  logic [DataW-1:0] wr_data;
  logic rec_in_valid;
  logic rec_in_ready;
  pna_repl_rec_t rec_in;
  logic freed_valid;
  logic [SpaceW-1:0] freed_lines;
  logic accept;
  logic discard;
  logic discard_ver;

  pna_repl_wr u_wr (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .run_i                         (run_q),
      .rpl_valid_i                   (rpl_valid_i),
      .rpl_ready_o                   (rpl_ready_o),
      .rpl_i                         (rpl_i),
      .local_aggregate_space_o       (local_aggregate_space_o),
      .local_aggregate_resv_valid_i  (local_aggregate_resv_valid_i),
      .local_aggregate_resv_lines_i  (local_aggregate_resv_lines_i),
      .local_aggregate_cancel_valid_i(local_aggregate_cancel_valid_i),
      .local_aggregate_cancel_lines_i(local_aggregate_cancel_lines_i),
      .local_aggregate_valid_i       (local_aggregate_valid_i),
      .local_aggregate_ready_o       (local_aggregate_ready_o),
      .local_aggregate_i             (local_aggregate_i),
      .live_ver_i                    (live_ver_i),
      .take_valid_o                  (local_aggregate_take_valid_o),
      .take_ver_o                    (local_aggregate_take_ver_o),
      .grp_rd_valid_o                (local_aggregate_grp_valid),
      .grp_rd_ready_i                (local_aggregate_grp_ready),
      .grp_rd_gid_o                  (local_aggregate_grp_gid),
      .grp_rd_ver_o                  (local_aggregate_grp_ver),
      .grp_rd_i                      (local_aggregate_grp),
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

  // ---------------------------------------------------------------------------
  // FRAME RECORDS
  // ---------------------------------------------------------------------------
  logic rec_out_valid;
  logic rec_out_ready;
  pna_repl_rec_t rec_out;
  logic [$clog2(RecDepth+1)-1:0] unused_rec_count;

  pna_fifo #(
      .Depth(RecDepth),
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
      .count_o    (unused_rec_count)
  );

  // ---------------------------------------------------------------------------
  // RING BANKS
  // ---------------------------------------------------------------------------
  logic [DataW-1:0] bank_data[2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic rd_here;
    logic wr_here;

    assign rd_here = rd_valid && (rd_line[0] == 1'(b));
    assign wr_here = wr_valid && (wr_line[0] == 1'(b));

    pna_ram_sp #(
        .Depth(BankLines),
        .Width(DataW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (rd_here || wr_here),
        .we_i   (wr_here),
        .addr_i (wr_here ? wr_line[ReplLineW-1:1] : rd_line[ReplLineW-1:1]),
        .wdata_i(wr_data),
        .rdata_o(bank_data[b])
    );

    `PNA_ASSERT(bank_one_access, !(rd_here && wr_here))
  end

  // ---------------------------------------------------------------------------
  // COPY ENGINE
  // ---------------------------------------------------------------------------
  logic empty_retire_valid;
  logic empty_retire_ver;

  pna_repl_copy u_copy (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rec_valid_i       (rec_out_valid),
      .rec_ready_o       (rec_out_ready),
      .rec_i             (rec_out),
      .rd_valid_o        (rd_valid),
      .rd_line_o         (rd_line),
      .bank0_data_i      (bank_data[0]),
      .bank1_data_i      (bank_data[1]),
      .child_req_o       (child_req),
      .child_idx_o       (child_idx),
      .child_sid_i       (child_sid),
      .out_valid_o       (out_valid_o),
      .out_ready_i       (out_ready_i),
      .out_o             (out_o),
      .out_retire_o      (out_retire_o),
      .out_ver_o         (out_ver_o),
      .freed_valid_o     (freed_valid),
      .freed_lines_o     (freed_lines),
      .retire_empty_o    (empty_retire_valid),
      .retire_empty_ver_o(empty_retire_ver)
  );

  // ---------------------------------------------------------------------------
  // RETIREMENT
  // ---------------------------------------------------------------------------
  // A frame that has replicas retires in pna_emit once its last replica beat is taken on m_axis. A
  // discard and a frame without children can meet in one cycle, so they are counted per version and
  // sent one per cycle.
  logic [RetireCntW-1:0] retire_cnt_q[2];
  logic [RetireCntW-1:0] retire_cnt_d[2];
  logic retire_pick_valid;
  logic retire_pick_ver;

  assign retire_pick_valid = (retire_cnt_q[0] != '0) || (retire_cnt_q[1] != '0);
  assign retire_pick_ver   = (retire_cnt_q[0] == '0);

  always_comb begin
    for (int unsigned v = 0; v < 2; v++) begin
      retire_cnt_d[v] = retire_cnt_q[v] +
          RetireCntW'(empty_retire_valid && (empty_retire_ver == 1'(v))) +
          RetireCntW'(discard && (discard_ver == 1'(v))) -
          RetireCntW'(retire_pick_valid && (retire_pick_ver == 1'(v)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_cnt_q[0] <= '0;
      retire_cnt_q[1] <= '0;
      retire_valid_o  <= 1'b0;
      retire_ver_o    <= 1'b0;
    end else begin
      retire_cnt_q[0] <= retire_cnt_d[0];
      retire_cnt_q[1] <= retire_cnt_d[1];
      retire_valid_o  <= retire_pick_valid;
      retire_ver_o    <= retire_pick_ver;
    end
  end

  // ---------------------------------------------------------------------------
  // STATISTICS
  // ---------------------------------------------------------------------------
  // A length discard is counted by the ingress FIFO, which sees the failed check first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_o <= 1'b0;
    end else begin
      stat_valid_o <= accept;
    end
  end

  assign stat_o = '{id: CntReplFrames, qid_valid: 1'b0, qid: '0};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(retire_no_overflow, (retire_cnt_q[0] != '1) && (retire_cnt_q[1] != '1))
  `PNA_ASSERT(retire_within_records, 32'(retire_cnt_q[0]) + 32'(retire_cnt_q[1]) <= RecDepth + 2)
  `PNA_ASSERT_KNOWN(commit_known, commit_i)

  // ---------------------------------------------------------------------------
  // RING CHECKS
  // ---------------------------------------------------------------------------
  // The properties of the repl_ring proof. Every line is free, reserved for a local aggregate,
  // between the copy engine's tail and the writer's head, or being freed. Frames recorded and not
  // yet freed lie from a model tail, which moves when a frame's lines return; a write never lands
  // in them and a copy never reads outside them.
`ifndef SYNTHESIS
  logic [SpaceW-1:0] chk_freeing;
  logic [ReplLineW-1:0] chk_span;
  logic [SpaceW+1:0] chk_unheld;
  logic [SpaceW+1:0] chk_wait_q;
  logic [ReplLineW-1:0] chk_tail_q;
  logic chk_push;
  logic [ReplLineW-1:0] chk_wr_offset;
  logic [ReplLineW-1:0] chk_rd_offset;

  assign chk_freeing = freed_valid ? freed_lines : '0;
  assign chk_span = u_wr.head_q - u_copy.tail_q;
  assign chk_unheld = (SpaceW + 2)'(u_wr.free_q) + (SpaceW + 2)'(u_wr.resv_q) +
      (SpaceW + 2)'(chk_freeing);
  assign chk_push = rec_in_valid && rec_in_ready;
  assign chk_wr_offset = wr_line - chk_tail_q;
  assign chk_rd_offset = rd_line - chk_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_wait_q <= '0;
      chk_tail_q <= '0;
    end else begin
      chk_wait_q <= chk_wait_q + (chk_push ? (SpaceW + 2)'(rec_in.beats_m1) + 1'b1 : '0) -
          (SpaceW + 2)'(chk_freeing);
      chk_tail_q <= chk_tail_q + ReplLineW'(chk_freeing);
    end
  end

  // The span is zero both when the ring is empty and when it is full
  logic chk_space_ok;

  assign chk_space_ok = (chk_unheld + (SpaceW + 2)'(chk_span) == (SpaceW + 2)'(ReplLines)) ||
      ((chk_unheld == '0) && (chk_span == '0));

  `PNA_ASSERT(ring_space_conserved, chk_space_ok)
  `PNA_ASSERT(ring_recorded_in_range, 32'(chk_wait_q) <= ReplLines)
  `PNA_ASSERT(ring_write_outside_recorded,
              wr_valid |-> ((SpaceW + 2)'(chk_wr_offset) >= chk_wait_q))
  `PNA_ASSERT(ring_read_inside_recorded, rd_valid |-> ((SpaceW + 2)'(chk_rd_offset) < chk_wait_q))
`endif

endmodule
