// Statistics counters in SRAM: global and per-queue, with the clearing walk and counter reads.
module pna_csr_cnt
  import pna_pkg::*;
#(
    parameter int unsigned NumQueues = 256,
    parameter int unsigned PendW = 8,  // global increments held between flushes
    parameter int unsigned EventFifoDepth = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output logic                          walk_done_o,
    input  logic         [NumStatSrc-1:0] stat_valid_i,
    input  pna_stat_ev_t [NumStatSrc-1:0] stat_i,
    input  logic                          stat_rd_valid_i,
    output logic                          stat_rd_ready_o,
    input  pna_stat_rd_t                  stat_rd_i,
    output logic                          stat_rsp_valid_o,
    output logic         [      CntW-1:0] stat_rsp_o
);

  `include "pna_assert.svh"

  // Global counters take every event: a small flop count per id collects the increments of all
  // ports, and a round-robin flush folds one id per cycle into the memory. Per-queue counters
  // are split by direction into an ingress memory (eight ids per queue) and an egress memory
  // (four ids per queue), each fed through small per-port event FIFOs.

  localparam int unsigned QidAddrW = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned InSlots = 8;
  localparam int unsigned EgSlots = 4;
  localparam int unsigned InDepth = NumQueues * InSlots;
  localparam int unsigned EgDepth = NumQueues * EgSlots;
  localparam int unsigned InAddrW = $clog2(InDepth);
  localparam int unsigned EgAddrW = $clog2(EgDepth);
  localparam int unsigned CntIdW = $clog2(NumCnt);
  localparam int unsigned SrcIdxW = $clog2(NumStatSrc);
  localparam int unsigned WalkW = $clog2(InDepth + 1);
  localparam int unsigned EventW = $bits(pna_cnt_e) + QidW;
  localparam int unsigned FifoCountW = $clog2(EventFifoDepth + 1);

  localparam logic [31:0] EgressCntMask = (32'(1) << CntLocalAgg)
      | (32'(1) << CntAggSent) | (32'(1) << CntCreditSent)
      | (32'(1) << CntAggDropped);

  function automatic logic is_queue_id(pna_cnt_e id);
    return (32'(id) < NumCnt) && CntQueueMask[CntIdW'(id)];
  endfunction

  function automatic logic is_egress_id(pna_cnt_e id);
    return (32'(id) < NumCnt) && EgressCntMask[CntIdW'(id)];
  endfunction

  function automatic logic [2:0] ingress_slot(pna_cnt_e id);
    unique case (id)
      CntContribOk: return 3'd0;
      CntCreditIn: return 3'd1;
      CntErrAclDeny: return 3'd2;
      CntErrInactive: return 3'd3;
      CntErrStale: return 3'd4;
      CntErrLength: return 3'd5;
      CntErrSeq: return 3'd6;
      default: return 3'd7;  // CntErrNoCredit
    endcase
  endfunction

  function automatic logic [1:0] egress_slot(pna_cnt_e id);
    unique case (id)
      CntLocalAgg: return 2'd0;
      CntAggSent: return 2'd1;
      CntCreditSent: return 2'd2;
      default: return 2'd3;  // CntAggDropped
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // INITIALIZATION WALK
  // ---------------------------------------------------------------------------
  logic [WalkW-1:0] walk_q;
  logic walk_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q      <= '0;
      walk_done_q <= 1'b0;
    end else if (!walk_done_q) begin
      walk_q <= walk_q + 1'b1;
      if (32'(walk_q) == InDepth - 1) walk_done_q <= 1'b1;
    end
  end

  assign walk_done_o = walk_done_q;

  // ---------------------------------------------------------------------------
  // EVENT INPUT
  // ---------------------------------------------------------------------------
  logic [NumStatSrc-1:0] ev_valid_q;
  pna_stat_ev_t [NumStatSrc-1:0] ev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= '0;
    end else begin
      ev_valid_q <= stat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ev_q <= stat_i;
  end

  // ---------------------------------------------------------------------------
  // COUNTER READS
  // ---------------------------------------------------------------------------
  logic rd_busy_q;
  logic rd_accept;
  logic rd_global;
  logic rd_ingress;
  logic rd_egress;
  logic rd_egress_id;
  logic rd_queue_wait;
  logic in_arb_valid;
  logic eg_arb_valid;

  // A per-queue read is taken only in a cycle in which its memory has no event queued. At the
  // highest event rate the ingress memory has no spare cycle, so a read that took one from an
  // event would leave that event behind in its FIFO for good.
  assign rd_egress_id = is_egress_id(stat_rd_i.id);
  assign rd_queue_wait = !stat_rd_i.global_cnt && (rd_egress_id ? eg_arb_valid : in_arb_valid);
  assign stat_rd_ready_o = walk_done_q && !rd_busy_q && !rd_queue_wait;
  assign rd_accept = stat_rd_valid_i && stat_rd_ready_o;
  assign rd_global = rd_accept && stat_rd_i.global_cnt;
  assign rd_ingress = rd_accept && !stat_rd_i.global_cnt && !is_egress_id(stat_rd_i.id);
  assign rd_egress = rd_accept && !stat_rd_i.global_cnt && is_egress_id(stat_rd_i.id);

  // ---------------------------------------------------------------------------
  // GLOBAL PENDING COUNTS
  // ---------------------------------------------------------------------------
  logic [NumCnt-1:0][PendW-1:0] pend_q;
  logic [NumCnt-1:0][PendW-1:0] pend_d;
  logic [NumCnt-1:0][SrcIdxW:0] inc;
  logic [NumCnt-1:0] pend_nonzero;

  always_comb begin
    for (int c = 0; c < NumCnt; c++) begin
      inc[c] = '0;
      for (int p = 0; p < NumStatSrc; p++) begin
        inc[c] = inc[c] + (SrcIdxW + 1)'(ev_valid_q[p] && (32'(ev_q[p].id) == c));
      end
      pend_nonzero[c] = (pend_q[c] != '0);
    end
  end

  logic flush_arb_valid;
  logic [CntIdW-1:0] flush_arb_idx;
  logic flush_valid;
  logic [CntIdW-1:0] flush_idx;

  pna_csr_arb #(
      .Width(NumCnt)
  ) u_flush_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pend_nonzero),
      .take_i (walk_done_q && !rd_global),
      .valid_o(flush_arb_valid),
      .idx_o  (flush_arb_idx)
  );

  // A global read is a forced flush of its id, so it returns memory plus pending exactly.
  assign flush_valid = rd_global || (walk_done_q && flush_arb_valid);
  assign flush_idx   = rd_global ? CntIdW'(stat_rd_i.id) : flush_arb_idx;

  always_comb begin
    for (int c = 0; c < NumCnt; c++) begin
      if (flush_valid && (32'(flush_idx) == c)) begin
        pend_d[c] = PendW'(inc[c]);
      end else begin
        pend_d[c] = pend_q[c] + PendW'(inc[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_d;
    end
  end

  logic global_rsp_valid;
  logic [CntW-1:0] global_rsp;

  pna_csr_rmw #(
      .Depth (NumCnt),
      .DeltaW(PendW)
  ) u_global (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (!walk_done_q && (32'(walk_q) < NumCnt)),
      .clear_addr_i(CntIdW'(walk_q)),
      .req_valid_i (flush_valid),
      .req_addr_i  (flush_idx),
      .req_delta_i (pend_q[flush_idx]),
      .req_read_i  (rd_global),
      .rsp_valid_o (global_rsp_valid),
      .rsp_value_o (global_rsp)
  );

  // ---------------------------------------------------------------------------
  // PER-QUEUE EVENT FIFOS
  // ---------------------------------------------------------------------------
  logic [NumStatSrc-1:0] queue_event_push;
  logic [NumStatSrc-1:0] queue_event_push_ready;
  logic [NumStatSrc-1:0] queue_event_valid;
  logic [NumStatSrc-1:0] queue_event_pop;
  logic [NumStatSrc-1:0][EventW-1:0] queue_event_head_raw;
  pna_cnt_e [NumStatSrc-1:0] queue_event_head_id;
  logic [NumStatSrc-1:0][QidW-1:0] queue_event_head_qid;
  logic [NumStatSrc-1:0] in_req;
  logic [NumStatSrc-1:0] eg_req;

  for (genvar p = 0; p < NumStatSrc; p++) begin : g_src
    logic [FifoCountW-1:0] count;

    assign queue_event_push[p] = ev_valid_q[p] && ev_q[p].qid_valid && is_queue_id(
        ev_q[p].id
    ) && (32'(ev_q[p].qid) < NumQueues);

    pna_fifo #(
        .Depth(EventFifoDepth),
        .Width(EventW)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (queue_event_push[p]),
        .in_ready_o (queue_event_push_ready[p]),
        .in_data_i  ({ev_q[p].id, ev_q[p].qid}),
        .out_valid_o(queue_event_valid[p]),
        .out_ready_i(queue_event_pop[p]),
        .out_data_o (queue_event_head_raw[p]),
        .count_o    (count)
    );

    assign queue_event_head_id[p] = pna_cnt_e'(queue_event_head_raw[p][EventW-1-:$bits(pna_cnt_e)]);
    assign queue_event_head_qid[p] = queue_event_head_raw[p][QidW-1:0];
    assign in_req[p] = queue_event_valid[p] && !is_egress_id(queue_event_head_id[p]);
    assign eg_req[p] = queue_event_valid[p] && is_egress_id(queue_event_head_id[p]);

    // Events carry no backpressure: a full FIFO here loses a count.
    `PNA_ASSERT(event_fifo_no_overflow, queue_event_push[p] |-> queue_event_push_ready[p])
    `PNA_ASSERT(event_fifo_count, 32'(count) <= EventFifoDepth)
  end

  // ---------------------------------------------------------------------------
  // INGRESS QUEUE COUNTERS
  // ---------------------------------------------------------------------------
  logic [SrcIdxW-1:0] in_arb_idx;
  logic in_take;
  logic in_valid;
  logic [InAddrW-1:0] in_addr;

  pna_csr_arb #(
      .Width(NumStatSrc)
  ) u_in_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (in_req),
      .take_i (in_take),
      .valid_o(in_arb_valid),
      .idx_o  (in_arb_idx)
  );

  assign in_take  = walk_done_q && in_arb_valid;
  assign in_valid = rd_ingress || in_take;

  always_comb begin
    if (rd_ingress) begin
      in_addr = {QidAddrW'(stat_rd_i.qid), ingress_slot(stat_rd_i.id)};
    end else begin
      in_addr = {
        QidAddrW'(queue_event_head_qid[in_arb_idx]), ingress_slot(queue_event_head_id[in_arb_idx])
      };
    end
  end

  logic in_rsp_valid;
  logic [CntW-1:0] in_rsp;

  pna_csr_rmw #(
      .Depth (InDepth),
      .DeltaW(1)
  ) u_ingress (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (!walk_done_q),
      .clear_addr_i(InAddrW'(walk_q)),
      .req_valid_i (in_valid),
      .req_addr_i  (in_addr),
      .req_delta_i (!rd_ingress),
      .req_read_i  (rd_ingress),
      .rsp_valid_o (in_rsp_valid),
      .rsp_value_o (in_rsp)
  );

  // ---------------------------------------------------------------------------
  // EGRESS QUEUE COUNTERS
  // ---------------------------------------------------------------------------
  logic [SrcIdxW-1:0] eg_arb_idx;
  logic eg_take;
  logic eg_valid;
  logic [EgAddrW-1:0] eg_addr;

  pna_csr_arb #(
      .Width(NumStatSrc)
  ) u_eg_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (eg_req),
      .take_i (eg_take),
      .valid_o(eg_arb_valid),
      .idx_o  (eg_arb_idx)
  );

  assign eg_take  = walk_done_q && eg_arb_valid;
  assign eg_valid = rd_egress || eg_take;

  always_comb begin
    if (rd_egress) begin
      eg_addr = {QidAddrW'(stat_rd_i.qid), egress_slot(stat_rd_i.id)};
    end else begin
      eg_addr = {
        QidAddrW'(queue_event_head_qid[eg_arb_idx]), egress_slot(queue_event_head_id[eg_arb_idx])
      };
    end
  end

  logic eg_rsp_valid;
  logic [CntW-1:0] eg_rsp;

  pna_csr_rmw #(
      .Depth (EgDepth),
      .DeltaW(1)
  ) u_egress (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (!walk_done_q && (32'(walk_q) < EgDepth)),
      .clear_addr_i(EgAddrW'(walk_q)),
      .req_valid_i (eg_valid),
      .req_addr_i  (eg_addr),
      .req_delta_i (!rd_egress),
      .req_read_i  (rd_egress),
      .rsp_valid_o (eg_rsp_valid),
      .rsp_value_o (eg_rsp)
  );

  always_comb begin
    for (int p = 0; p < NumStatSrc; p++) begin
      queue_event_pop[p] = (in_take && (32'(in_arb_idx) == p)) || (eg_take && (32'(eg_arb_idx) == p));
    end
  end

  // ---------------------------------------------------------------------------
  // READ RESPONSE
  // ---------------------------------------------------------------------------
  logic rsp_valid_q;
  logic [CntW-1:0] rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q   <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= global_rsp_valid || in_rsp_valid || eg_rsp_valid;
      if (rd_accept) begin
        rd_busy_q <= 1'b1;
      end else if (rsp_valid_q) begin
        rd_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (global_rsp_valid) begin
      rsp_q <= global_rsp;
    end else if (in_rsp_valid) begin
      rsp_q <= in_rsp;
    end else begin
      rsp_q <= eg_rsp;
    end
  end

  assign stat_rsp_valid_o = rsp_valid_q;
  assign stat_rsp_o = rsp_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NumCnt; c++) begin : g_pend_checks
    `PNA_ASSERT(pend_no_overflow, ({1'b0, pend_q[c]} + (PendW + 1)'(inc[c])) < (1 << PendW))
  end

  for (genvar p = 0; p < NumStatSrc; p++) begin : g_event_checks
    `PNA_ASSERT(event_id_valid, ev_valid_q[p] |-> (32'(ev_q[p].id) < NumCnt))
  end

  `PNA_ASSERT(read_queue_id, (rd_accept && !stat_rd_i.global_cnt) |-> (is_queue_id(stat_rd_i.id
                             ) && (32'(stat_rd_i.qid) < NumQueues)))
  `PNA_ASSERT(read_id_valid, rd_accept |-> (32'(stat_rd_i.id) < NumCnt))
  `PNA_ASSERT(one_response, $onehot0({global_rsp_valid, in_rsp_valid, eg_rsp_valid}))
  `PNA_ASSERT(ingress_read_idle_cycle, !(rd_ingress && in_take))
  `PNA_ASSERT(egress_read_idle_cycle, !(rd_egress && eg_take))

  // Once events stop, the FIFOs drain at least one entry per cycle, so a waiting per-queue read is
  // taken within one cycle per FIFO entry. The count starts after the walk, which pops nothing.
`ifndef SYNTHESIS
  localparam int unsigned DrainCycles = NumStatSrc * EventFifoDepth;

  int unsigned quiet_q;  // cycles without a per-queue event

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= 0;
    end else if (|queue_event_push || !walk_done_q) begin
      quiet_q <= 0;
    end else if (quiet_q < DrainCycles) begin
      quiet_q <= quiet_q + 1;
    end
  end

  `PNA_ASSERT(
      queue_read_wait_bound,
      (stat_rd_valid_i && walk_done_q && !rd_busy_q && (quiet_q == DrainCycles)) |-> stat_rd_ready_o)
`endif
  `PNA_ASSERT(response_expected, (global_rsp_valid || in_rsp_valid || eg_rsp_valid) |-> rd_busy_q)
  `PNA_ASSERT_KNOWN(stat_rd_valid_known, stat_rd_valid_i)
  `PNA_ASSERT_KNOWN(stat_valid_known, stat_valid_i)

endmodule
