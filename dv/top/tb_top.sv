// Top-level testbench: the engine between stream, register and reference models.
module tb_top;
  import pna_pkg::*;
  import pna_tb_pkg::*;

`ifdef PNA_BUILD_SMALL
  localparam int unsigned NumQueues = 16;
  localparam int unsigned PoolLines = 256;
  localparam int unsigned MaxFanin = 2;
  localparam string BuildName = "small";
`elsif PNA_BUILD_MEDIUM
  localparam int unsigned NumQueues = 64;
  localparam int unsigned PoolLines = 1024;
  localparam int unsigned MaxFanin = 16;
  localparam string BuildName = "medium";
`else
  localparam int unsigned NumQueues = 256;
  localparam int unsigned PoolLines = 4096;
  localparam int unsigned MaxFanin = 64;
  localparam string BuildName = "full";
`endif

  localparam int HalfPeriod = 833;  // 600 MHz

  logic clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  pna_tb_if tbif (.clk(clk));

  // DESIGN UNDER TEST
  pna_top #(
      .NumQueues(NumQueues),
      .PoolLines(PoolLines),
      .MaxFanin (MaxFanin)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (tbif.rst_n),
      .s_axis_tdata_i  (tbif.s_tdata),
      .s_axis_tkeep_i  (tbif.s_tkeep),
      .s_axis_tlast_i  (tbif.s_tlast),
      .s_axis_tvalid_i (tbif.s_tvalid),
      .s_axis_tready_o (tbif.s_tready),
      .m_axis_tdata_o  (tbif.m_tdata),
      .m_axis_tkeep_o  (tbif.m_tkeep),
      .m_axis_tlast_o  (tbif.m_tlast),
      .m_axis_tvalid_o (tbif.m_tvalid),
      .m_axis_tready_i (tbif.m_tready),
      .s_axil_awaddr_i (tbif.awaddr),
      .s_axil_awvalid_i(tbif.awvalid),
      .s_axil_awready_o(tbif.awready),
      .s_axil_wdata_i  (tbif.wdata),
      .s_axil_wstrb_i  (tbif.wstrb),
      .s_axil_wvalid_i (tbif.wvalid),
      .s_axil_wready_o (tbif.wready),
      .s_axil_bresp_o  (tbif.bresp),
      .s_axil_bvalid_o (tbif.bvalid),
      .s_axil_bready_i (tbif.bready),
      .s_axil_araddr_i (tbif.araddr),
      .s_axil_arvalid_i(tbif.arvalid),
      .s_axil_arready_o(tbif.arready),
      .s_axil_rdata_o  (tbif.rdata),
      .s_axil_rresp_o  (tbif.rresp),
      .s_axil_rvalid_o (tbif.rvalid),
      .s_axil_rready_i (tbif.rready),
      .irq_o           (tbif.irq)
  );

  tb_env env;
  longint unsigned max_cycles = 400000;

  // every driver, monitor and model advances once per clock edge
  always @(posedge clk) begin
    if (env != null) begin
      env.step();
      if (env.cycle > max_cycles) env.finish_fail($sformatf("watchdog: %0d cycles", max_cycles));
    end
  end

  initial begin
    string test_name = "smoke_pass";
    string pcap_out = "";
    longint unsigned seed = 1;
    int reset_cycles = 8;
    // reset is asserted by an edge, as an asynchronous reset must be
    tbif.rst_n = 1'b1;
    tbif.s_tvalid = 1'b0;
    tbif.s_tdata = '0;
    tbif.s_tkeep = '0;
    tbif.s_tlast = 1'b0;
    tbif.m_tready = 1'b1;
    tbif.awvalid = 1'b0;
    tbif.awaddr = '0;
    tbif.wvalid = 1'b0;
    tbif.wdata = '0;
    tbif.wstrb = '0;
    tbif.bready = 1'b1;
    tbif.arvalid = 1'b0;
    tbif.araddr = '0;
    tbif.rready = 1'b1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("pcap_out=%s", pcap_out));
    $display("TEST %s build=%s seed=%0d", test_name, BuildName, seed);
    env = new(tbif, NumQueues, PoolLines, MaxFanin, seed, test_name);
    if (pcap_out != "") env.pcap = new(pcap_out);
    #(HalfPeriod / 4) tbif.rst_n = 1'b0;
    repeat (reset_cycles) @(posedge clk);
    #(HalfPeriod / 2) tbif.rst_n = 1'b1;
    tb_tests::run(env, test_name);
    $finish;
  end
endmodule
