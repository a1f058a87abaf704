// Pins of the engine as seen by the top-level testbench.
interface pna_tb_if (
    input logic clk
);
  import pna_pkg::*;

  logic                 rst_n;

  logic [    DataW-1:0] s_tdata;
  logic [BeatBytes-1:0] s_tkeep;
  logic                 s_tlast;
  logic                 s_tvalid;
  logic                 s_tready;

  logic [    DataW-1:0] m_tdata;
  logic [BeatBytes-1:0] m_tkeep;
  logic                 m_tlast;
  logic                 m_tvalid;
  logic                 m_tready;

  logic [AxilAddrW-1:0] awaddr;
  logic                 awvalid;
  logic                 awready;
  logic [AxilDataW-1:0] wdata;
  logic [          3:0] wstrb;
  logic                 wvalid;
  logic                 wready;
  logic [          1:0] bresp;
  logic                 bvalid;
  logic                 bready;
  logic [AxilAddrW-1:0] araddr;
  logic                 arvalid;
  logic                 arready;
  logic [AxilDataW-1:0] rdata;
  logic [          1:0] rresp;
  logic                 rvalid;
  logic                 rready;

  logic                 irq;
endinterface
