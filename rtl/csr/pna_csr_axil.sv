// AXI4-Lite slave turning transfers into single-cycle register accesses.
module pna_csr_axil
  import pna_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Byte offset unused, every access is a whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    // Byte offset unused, every access is a whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    // Register access, one cycle per transfer
    output logic                 wr_en_o,    // a write with at least one strobe set
    output logic [AxilAddrW-1:0] wr_addr_o,
    output logic [AxilDataW-1:0] wr_data_o,
    input  logic                 wr_err_i,
    output logic                 rd_en_o,
    output logic [AxilAddrW-1:0] rd_addr_o,
    input  logic [AxilDataW-1:0] rd_data_i
);

  `include "pna_assert.svh"

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam int unsigned OffsetW = $clog2(AxilDataW / 8);  // byte offset in a word

  // Ready outputs are registered, so a transfer is taken one cycle after its valid is seen and
  // no input reaches an output through logic. Reset clears them, so the slave takes nothing in
  // reset or in the first cycle after it.

  // ---------------------------------------------------------------------------
  // WRITE
  // ---------------------------------------------------------------------------
  logic wready_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic wr_accept;

  // Address and data are taken together
  assign wr_accept = wready_q && s_axil_awvalid_i && s_axil_wvalid_i;
  assign s_axil_awready_o = wready_q;
  assign s_axil_wready_o = wready_q;

  // Word address, byte offset ignored
  assign wr_en_o = wr_accept && (s_axil_wstrb_i != '0);
  assign wr_addr_o = {s_axil_awaddr_i[AxilAddrW-1:OffsetW], OffsetW'(0)};
  assign wr_data_o = s_axil_wdata_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wready_q <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
    end else begin
      wready_q <= !wready_q && !bvalid_q && s_axil_awvalid_i && s_axil_wvalid_i;
      if (wr_accept) begin
        bvalid_q <= 1'b1;
        bresp_q  <= (wr_en_o && wr_err_i) ? RespSlvErr : RespOkay;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = bresp_q;

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  logic arready_q;
  logic rvalid_q;
  logic [AxilDataW-1:0] rdata_q;
  logic rd_accept;

  assign rd_accept = arready_q && s_axil_arvalid_i;
  assign s_axil_arready_o = arready_q;

  assign rd_en_o = rd_accept;
  assign rd_addr_o = {s_axil_araddr_i[AxilAddrW-1:OffsetW], OffsetW'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      arready_q <= !arready_q && !rvalid_q && s_axil_arvalid_i;
      if (rd_accept) begin
        rvalid_q <= 1'b1;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_accept) begin
      rdata_q <= rd_data_i;
    end
  end

  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o  = rdata_q;
  assign s_axil_rresp_o  = RespOkay;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(ready_with_valid, wready_q |-> (s_axil_awvalid_i && s_axil_wvalid_i))
  `PNA_ASSERT(ready_with_arvalid, arready_q |-> s_axil_arvalid_i)
  `PNA_ASSERT(bvalid_hold, (s_axil_bvalid_o && !s_axil_bready_i) |=> (s_axil_bvalid_o && $stable
                           (s_axil_bresp_o)))
  `PNA_ASSERT(rvalid_hold, (s_axil_rvalid_o && !s_axil_rready_i) |=> (s_axil_rvalid_o && $stable
                           (s_axil_rdata_o)))
  `PNA_ASSUME(awvalid_hold, (s_axil_awvalid_i && !s_axil_awready_o) |=> s_axil_awvalid_i)
  `PNA_ASSUME(wvalid_hold, (s_axil_wvalid_i && !s_axil_wready_o) |=> s_axil_wvalid_i)
  `PNA_ASSUME(arvalid_hold, (s_axil_arvalid_i && !s_axil_arready_o) |=> s_axil_arvalid_i)
  `PNA_ASSERT_KNOWN(awvalid_known, s_axil_awvalid_i)
  `PNA_ASSERT_KNOWN(wvalid_known, s_axil_wvalid_i)
  `PNA_ASSERT_KNOWN(arvalid_known, s_axil_arvalid_i)
  `PNA_ASSERT_KNOWN(bready_known, s_axil_bready_i)
  `PNA_ASSERT_KNOWN(rready_known, s_axil_rready_i)

endmodule
