// Gate-level reset check from an unknown state: every control output is known once reset is applied.
module tb_reset_x;

  localparam int HalfPeriod = 5;
  localparam int ResetCycles = 16;
  localparam int WalkLimit = 8192;
  localparam int TailCycles = 1000;
  localparam int AxilTimeout = 64;

  // Register map and reset values of the specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegParam = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h024;
  localparam logic [11:0] RegIrqEnable = 12'h028;
  localparam logic [31:0] IdValue = 32'h504e_4110;  // "PNA", release 1.0
  localparam logic [31:0] ParamSmall = 32'd16 | (32'd8 << 9) | (32'd2 << 13);
  localparam logic [31:0] InitBusy = 32'h1;
  localparam logic [31:0] InitDone = 32'h10;

  reg          clk = 1'b0;
  reg          rst_n;
  reg  [511:0] s_tdata;
  reg  [ 63:0] s_tkeep;
  reg          s_tlast;
  reg          s_tvalid;
  wire         s_tready;
  wire [511:0] m_tdata;
  wire [ 63:0] m_tkeep;
  wire         m_tlast;
  wire         m_tvalid;
  reg          m_tready;
  reg  [ 11:0] awaddr;
  reg          awvalid;
  wire         awready;
  reg  [ 31:0] wdata;
  reg  [  3:0] wstrb;
  reg          wvalid;
  wire         wready;
  wire [  1:0] bresp;
  wire         bvalid;
  reg          bready;
  reg  [ 11:0] araddr;
  reg          arvalid;
  wire         arready;
  wire [ 31:0] rdata;
  wire [  1:0] rresp;
  wire         rvalid;
  reg          rready;
  wire         irq;

  always #(HalfPeriod) clk = ~clk;

  pna_gls_netlist dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axis_tdata_i  (s_tdata),
      .s_axis_tkeep_i  (s_tkeep),
      .s_axis_tlast_i  (s_tlast),
      .s_axis_tvalid_i (s_tvalid),
      .s_axis_tready_o (s_tready),
      .m_axis_tdata_o  (m_tdata),
      .m_axis_tkeep_o  (m_tkeep),
      .m_axis_tlast_o  (m_tlast),
      .m_axis_tvalid_o (m_tvalid),
      .m_axis_tready_i (m_tready),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .irq_o           (irq)
  );

  // CONTROL OUTPUTS
  wire [7:0] control = {s_tready, m_tvalid, awready, wready, bvalid, arready, rvalid, irq};
  reg [8*8-1:0] control_name[8];

  initial begin
    control_name[7] = "s_tready";
    control_name[6] = "m_tvalid";
    control_name[5] = "awready";
    control_name[4] = "wready";
    control_name[3] = "bvalid";
    control_name[2] = "arready";
    control_name[1] = "rvalid";
    control_name[0] = "irq";
  end

  // Checked at every rising edge from the second cycle of reset on: known always, and low in reset
  integer errors = 0;
  integer cycle = 0;
  integer checked = 0;
  integer init_cycles = -1;
  integer release_cycle = 0;
  reg checking = 1'b0;
  reg in_reset = 1'b0;
  integer b;

  task automatic fail(input logic [8*64-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("FAIL cycle %0d: %0s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      checked = checked + 1;
      for (b = 0; b < 8; b = b + 1) begin
        if (control[b] !== 1'b0 && control[b] !== 1'b1) begin
          errors = errors + 1;
          if (errors <= 20)
            $display(
                "FAIL cycle %0d (%0s): %0s is %b",
                cycle,
                in_reset ? "in reset" : "after reset",
                control_name[b],
                control[b]
            );
        end else if (in_reset && control[b] !== 1'b0) begin
          errors = errors + 1;
          if (errors <= 20) $display("FAIL cycle %0d (in reset): %0s is 1", cycle, control_name[b]);
        end
      end
      if (!in_reset && init_cycles < 0 && s_tready === 1'b1) init_cycles = cycle - release_cycle;
    end
  end

  // AXI4-LITE ACCESSES
  // Inputs change on the falling edge. A handshake is seen by sampling ready just before the rising edge.

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    integer wait_cycles;
    reg taken;
    begin
      @(negedge clk);
      araddr  = addr;
      arvalid = 1'b1;
      taken   = 1'b0;
      for (
          wait_cycles = 0; !taken && wait_cycles < AxilTimeout; wait_cycles = wait_cycles + 1
      ) begin
        @(posedge clk);
        taken = (arready === 1'b1);
        @(negedge clk);
      end
      arvalid = 1'b0;
      araddr = 12'hxxx;
      data = 32'hxxxx_xxxx;
      resp = 2'bxx;
      if (!taken) begin
        fail("read address not accepted");
      end else begin
        taken = 1'b0;
        for (
            wait_cycles = 0; !taken && wait_cycles < AxilTimeout; wait_cycles = wait_cycles + 1
        ) begin
          @(posedge clk);
          if (rvalid === 1'b1) begin
            taken = 1'b1;
            data  = rdata;
            resp  = rresp;
          end
        end
        if (!taken) fail("no read response");
      end
    end
  endtask

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    integer wait_cycles;
    reg aw_done;
    reg w_done;
    reg taken;
    begin
      @(negedge clk);
      awaddr  = addr;
      awvalid = 1'b1;
      wdata   = data;
      wstrb   = 4'hf;
      wvalid  = 1'b1;
      aw_done = 1'b0;
      w_done  = 1'b0;
      for (
          wait_cycles = 0;
          !(aw_done && w_done) && wait_cycles < AxilTimeout;
          wait_cycles = wait_cycles + 1
      ) begin
        @(posedge clk);
        if (awvalid && awready === 1'b1) aw_done = 1'b1;
        if (wvalid && wready === 1'b1) w_done = 1'b1;
        @(negedge clk);
        if (aw_done) begin
          awvalid = 1'b0;
          awaddr  = 12'hxxx;
        end
        if (w_done) begin
          wvalid = 1'b0;
          wdata  = 32'hxxxx_xxxx;
          wstrb  = 4'hx;
        end
      end
      resp = 2'bxx;
      if (!(aw_done && w_done)) begin
        fail("write not accepted");
      end else begin
        taken = 1'b0;
        for (
            wait_cycles = 0; !taken && wait_cycles < AxilTimeout; wait_cycles = wait_cycles + 1
        ) begin
          @(posedge clk);
          if (bvalid === 1'b1) begin
            taken = 1'b1;
            resp  = bresp;
          end
        end
        if (!taken) fail("no write response");
      end
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask);
    reg [31:0] data;
    reg [ 1:0] resp;
    begin
      axil_read(addr, data, resp);
      if (resp !== 2'b00 || (data & mask) !== (value & mask)) begin
        errors = errors + 1;
        $display("FAIL cycle %0d: register 0x%03h reads %h (resp %b), expected %h under mask %h",
                 cycle, addr, data, resp, value, mask);
      end
    end
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] value);
    reg [1:0] resp;
    begin
      axil_write(addr, value, resp);
      if (resp !== 2'b00) begin
        errors = errors + 1;
        $display("FAIL cycle %0d: write of register 0x%03h answered %b", cycle, addr, resp);
      end
    end
  endtask

  task automatic expect_irq(input logic value);
    integer wait_cycles;
    begin
      for (wait_cycles = 0; irq !== value && wait_cycles < 8; wait_cycles = wait_cycles + 1)
      @(posedge clk);
      if (irq !== value) begin
        errors = errors + 1;
        $display("FAIL cycle %0d: irq is %b, expected %b", cycle, irq, value);
      end
    end
  endtask

  // STIMULUS
  // Every register and memory of the netlist starts as X. Reset is applied by an edge, the valid inputs
  // are low and the ready inputs high from then on, and the data inputs stay X unless a transfer uses them.
  initial begin
    rst_n = 1'bx;
    s_tvalid = 1'bx;
    m_tready = 1'bx;
    awvalid = 1'bx;
    wvalid = 1'bx;
    bready = 1'bx;
    arvalid = 1'bx;
    rready = 1'bx;
    #(HalfPeriod / 2);
    rst_n = 1'b0;
    s_tvalid = 1'b0;
    m_tready = 1'b1;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b1;
    arvalid = 1'b0;
    rready = 1'b1;
    in_reset = 1'b1;
    @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles - 1) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    release_cycle = cycle;

    // The first access after reset, and STATUS during the walk
    expect_reg(RegId, IdValue, 32'hffff_ffff);
    expect_reg(RegStatus, InitBusy, InitBusy);

    // The walk ends with the input ready
    while (init_cycles < 0 && cycle - release_cycle < WalkLimit) @(posedge clk);
    if (init_cycles < 0) begin
      errors = errors + 1;
      $display("FAIL: s_axis_tready_o still low %0d cycles after reset", WalkLimit);
    end

    expect_reg(RegParam, ParamSmall, 32'hffff_ffff);
    expect_reg(RegStatus, 32'h0, InitBusy);
    expect_reg(RegIrqStatus, InitDone, InitDone);
    write_reg(RegIrqEnable, InitDone);
    expect_irq(1'b1);
    write_reg(RegIrqStatus, InitDone);
    expect_irq(1'b0);

    repeat (TailCycles) @(posedge clk);
    @(negedge clk);
    $display("GLS_RESET reset_cycles=%0d walk_cycles=%0d checked_cycles=%0d errors=%0d",
             ResetCycles, init_cycles, checked, errors);
    if (errors == 0) $display("PASS tb_reset_x");
    else $display("FAIL tb_reset_x: %0d errors", errors);
    $finish;
  end

endmodule
