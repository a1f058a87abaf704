// Gate-level stand-in for pna_top: the synthesized small build behind the RTL top's ports.
module pna_top
  import pna_pkg::*;
#(
    parameter int unsigned NumQueues = 16,
    parameter int unsigned PoolLines = 256,
    parameter int unsigned MaxFanin  = 2
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [    DataW-1:0] s_axis_tdata_i,
    input  logic [BeatBytes-1:0] s_axis_tkeep_i,
    input  logic                 s_axis_tlast_i,
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    output logic [    DataW-1:0] m_axis_tdata_o,
    output logic [BeatBytes-1:0] m_axis_tkeep_o,
    output logic                 m_axis_tlast_o,
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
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
    output logic                 irq_o
);

  // NETLIST SIZE
  // The netlist is synthesized at the small build only, so any other size is refused.
  localparam int unsigned NetlistQueues = 16;
  localparam int unsigned NetlistLines = 256;
  localparam int unsigned NetlistFanin = 2;

  initial begin
    if (NumQueues != NetlistQueues || PoolLines != NetlistLines || MaxFanin != NetlistFanin) begin
      $fatal(1, "gate-level pna_top is the small build, not %0d queues, %0d lines, fan-in %0d",
             NumQueues, PoolLines, MaxFanin);
    end
  end

  pna_gls_netlist u_netlist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axis_tdata_i  (s_axis_tdata_i),
      .s_axis_tkeep_i  (s_axis_tkeep_i),
      .s_axis_tlast_i  (s_axis_tlast_i),
      .s_axis_tvalid_i (s_axis_tvalid_i),
      .s_axis_tready_o (s_axis_tready_o),
      .m_axis_tdata_o  (m_axis_tdata_o),
      .m_axis_tkeep_o  (m_axis_tkeep_o),
      .m_axis_tlast_o  (m_axis_tlast_o),
      .m_axis_tvalid_o (m_axis_tvalid_o),
      .m_axis_tready_i (m_axis_tready_i),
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
      .irq_o           (irq_o)
  );

endmodule
