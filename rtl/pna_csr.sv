// AXI4-Lite registers, command and result FIFOs, counters and interrupts.
module pna_csr
  import pna_pkg::*;
#(
    parameter int unsigned NumQueues = 256,
    parameter int unsigned PoolLines = 4096,
    parameter int unsigned MaxFanin  = 64,
    parameter int unsigned NumInit   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,
    output logic                 irq_o,

    // Initialization
    input  logic [NumInit-1:0] init_busy_i,
    output logic               init_done_o,

    // Command words and results (pna_tblmgr)
    output logic               cmdw_valid_o,
    input  logic               cmdw_ready_i,
    output logic        [31:0] cmdw_o,
    input  logic               res_valid_i,
    output logic               res_ready_o,
    input  pna_result_t        res_i,
    input  logic        [31:0] version_i,
    input  logic               commit_busy_i,

    // Engine registers
    output pna_regs_t regs_o,

    // Events
    input logic                          latch_ev_i,
    input logic         [NumStatSrc-1:0] stat_valid_i,
    input pna_stat_ev_t [NumStatSrc-1:0] stat_i,

    // Counter reads
    input  logic                    stat_rd_valid_i,
    output logic                    stat_rd_ready_o,
    input  pna_stat_rd_t            stat_rd_i,
    output logic                    stat_rsp_valid_o,
    output logic         [CntW-1:0] stat_rsp_o
);

  `include "pna_assert.svh"

  localparam int unsigned ResCountW = $clog2(ResFifoEntries + 1);
  localparam int unsigned CmdCountW = $clog2(CmdFifoWords + 1);
  localparam int unsigned ResultW = $bits(pna_result_t);
  localparam logic [7:0] HopLimitReset = 8'd64;
  localparam logic [31:0] ParamValue = {12'd0, 7'(MaxFanin), 4'($clog2(PoolLines)), 9'(NumQueues)};

  // ---------------------------------------------------------------------------
  // AXI4-LITE
  // ---------------------------------------------------------------------------
  logic wr_en;
  logic [AxilAddrW-1:0] wr_addr;
  logic [AxilDataW-1:0] wr_data;
  logic wr_err;
  logic rd_en;
  logic [AxilAddrW-1:0] rd_addr;
  logic [AxilDataW-1:0] rd_data;

  pna_csr_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .wr_en_o         (wr_en),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_err_i        (wr_err),
      .rd_en_o         (rd_en),
      .rd_addr_o       (rd_addr),
      .rd_data_i       (rd_data)
  );

  logic wr_cmd;
  logic wr_irq_status;
  logic wr_irq_enable;

  assign wr_cmd = wr_en && (wr_addr == RegCmdFifo);
  assign wr_irq_status = wr_en && (wr_addr == RegIrqStatus);
  assign wr_irq_enable = wr_en && (wr_addr == RegIrqEnable);

  // ---------------------------------------------------------------------------
  // COMMAND FIFO
  // ---------------------------------------------------------------------------
  logic cmd_full;
  logic [CmdCountW-1:0] cmd_count;
  logic [CmdCountW-1:0] cmd_space;

  pna_csr_cmdq u_cmdq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (wr_cmd),
      .push_data_i(wr_data),
      .full_o     (cmd_full),
      .count_o    (cmd_count),
      .out_valid_o(cmdw_valid_o),
      .out_ready_i(cmdw_ready_i),
      .out_data_o (cmdw_o)
  );

  assign cmd_space = CmdCountW'(CmdFifoWords) - cmd_count;
  assign wr_err = wr_cmd && cmd_full;

  // ---------------------------------------------------------------------------
  // RESULT FIFO
  // ---------------------------------------------------------------------------
  logic res_out_valid;
  logic res_pop;
  logic [ResultW-1:0] res_out_raw;
  pna_result_t res_head;
  logic [ResCountW-1:0] res_count;
  logic res_push;

  pna_fifo #(
      .Depth(ResFifoEntries),
      .Width(ResultW)
  ) u_resq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (res_valid_i),
      .in_ready_o (res_ready_o),
      .in_data_i  (res_i),
      .out_valid_o(res_out_valid),
      .out_ready_i(res_pop),
      .out_data_o (res_out_raw),
      .count_o    (res_count)
  );

  assign res_head = pna_result_t'(res_out_raw);
  assign res_push = res_valid_i && res_ready_o;
  assign res_pop  = rd_en && (rd_addr == RegResHdr) && res_out_valid;

  // ---------------------------------------------------------------------------
  // COUNTERS AND INITIALIZATION
  // ---------------------------------------------------------------------------
  logic walk_done;
  logic init_done_q;

  pna_csr_cnt #(
      .NumQueues(NumQueues)
  ) u_cnt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .walk_done_o     (walk_done),
      .stat_valid_i    (stat_valid_i),
      .stat_i          (stat_i),
      .stat_rd_valid_i (stat_rd_valid_i),
      .stat_rd_ready_o (stat_rd_ready_o),
      .stat_rd_i       (stat_rd_i),
      .stat_rsp_valid_o(stat_rsp_valid_o),
      .stat_rsp_o      (stat_rsp_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (walk_done && (init_busy_i == '0)) begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  logic [3:0][31:0] src_addr_q;
  logic [31:0] eth_dst_hi_q;
  logic [15:0] eth_dst_lo_q;
  logic [31:0] eth_src_hi_q;
  logic [15:0] eth_src_lo_q;
  logic [7:0] hop_limit_q;
  logic [31:0] scratch_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [63:0] res_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_addr_q   <= '0;
      eth_dst_hi_q <= '0;
      eth_dst_lo_q <= '0;
      eth_src_hi_q <= '0;
      eth_src_lo_q <= '0;
      hop_limit_q  <= HopLimitReset;
      scratch_q    <= '0;
      irq_enable_q <= '0;
      res_data_q   <= '0;
    end else begin
      if (wr_en) begin
        unique case (wr_addr)
          RegSrcAddr0: src_addr_q[3] <= wr_data;
          RegSrcAddr1: src_addr_q[2] <= wr_data;
          RegSrcAddr2: src_addr_q[1] <= wr_data;
          RegSrcAddr3: src_addr_q[0] <= wr_data;
          RegEthDstHi: eth_dst_hi_q <= wr_data;
          RegEthDstLo: eth_dst_lo_q <= wr_data[15:0];
          RegEthSrcHi: eth_src_hi_q <= wr_data;
          RegEthSrcLo: eth_src_lo_q <= wr_data[15:0];
          RegHopLimit: hop_limit_q <= wr_data[7:0];
          RegScratch: scratch_q <= wr_data;
          RegIrqEnable: irq_enable_q <= wr_data[IrqBits-1:0];
          default: ;
        endcase
      end
      if (res_pop) begin
        res_data_q <= res_head.data;
      end
    end
  end

  assign regs_o = '{
          src_addr: src_addr_q,
          eth_dst: {eth_dst_hi_q, eth_dst_lo_q},
          eth_src: {eth_src_hi_q, eth_src_lo_q},
          hop_limit: hop_limit_q
      };

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_set;
  logic init_done_seen_q;

  always_comb begin
    irq_set = '0;
    irq_set[IrqResult] = res_push;
    irq_set[IrqReject] = res_push && (res_i.status != StatusOk);
    irq_set[IrqCmdOverflow] = wr_err;
    irq_set[IrqLatch] = latch_ev_i;
    irq_set[IrqInitDone] = init_done_q && !init_done_seen_q;
  end

  // An event in the cycle of a clearing write stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q     <= '0;
      init_done_seen_q <= 1'b0;
    end else begin
      init_done_seen_q <= init_done_q;
      if (wr_irq_status) begin
        irq_status_q <= (irq_status_q & ~wr_data[IrqBits-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  always_comb begin
    rd_data = '0;
    unique case (rd_addr)
      RegId: rd_data = IdValue;
      RegParam: rd_data = ParamValue;
      RegStatus: rd_data = {28'd0, cmd_full, res_out_valid, commit_busy_i, !init_done_q};
      RegCmdSpace: rd_data = 32'(cmd_space);
      RegResHdr: begin
        if (res_out_valid) begin
          rd_data = {1'b1, 3'd0, res_head.opcode, res_head.status, res_head.tag};
        end
      end
      RegResData0: rd_data = res_data_q[31:0];
      RegResData1: rd_data = res_data_q[63:32];
      RegResCount: rd_data = 32'(res_count);
      RegIrqStatus: rd_data = 32'(irq_status_q);
      RegIrqEnable: rd_data = 32'(irq_enable_q);
      RegVersion: rd_data = version_i;
      RegSrcAddr0: rd_data = src_addr_q[3];
      RegSrcAddr1: rd_data = src_addr_q[2];
      RegSrcAddr2: rd_data = src_addr_q[1];
      RegSrcAddr3: rd_data = src_addr_q[0];
      RegEthDstHi: rd_data = eth_dst_hi_q;
      RegEthDstLo: rd_data = {16'd0, eth_dst_lo_q};
      RegEthSrcHi: rd_data = eth_src_hi_q;
      RegEthSrcLo: rd_data = {16'd0, eth_src_lo_q};
      RegHopLimit: rd_data = {24'd0, hop_limit_q};
      RegScratch: rd_data = scratch_q;
      default: rd_data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(init_done_sticky, init_done_o |=> init_done_o)
  `PNA_ASSERT(res_hold, (res_valid_i && !res_ready_o) |=> res_valid_i)
  `PNA_ASSERT(cmdw_hold, (cmdw_valid_o && !cmdw_ready_i) |=> (cmdw_valid_o && $stable(cmdw_o)))
  `PNA_ASSERT(irq_on_enabled_event, (|(irq_set & irq_enable_q) && !wr_irq_enable) |=> irq_o)
  `PNA_ASSERT(irq_rise_has_cause, $rose(irq_o) |-> $past(|irq_set || wr_irq_enable))
  `PNA_ASSERT(irq_fall_on_write, $fell(irq_o) |-> $past(wr_irq_status || wr_irq_enable))
  `PNA_ASSERT_KNOWN(latch_known, latch_ev_i)
  `PNA_ASSERT_KNOWN(res_valid_known, res_valid_i)
  `PNA_ASSERT_KNOWN(init_busy_known, init_busy_i)

endmodule
