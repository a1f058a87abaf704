// One ASAP7 single-port SRAM macro selected by kind.
module pna_asap7_sp_macro #(
    parameter  int unsigned Kind  = 0,
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "pna_assert.svh"

  // Kind order matches the table in pna_ram_sp
  case (Kind)
    0: begin : g_256x256
      fakeram7_256x256 u_ram (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    1: begin : g_64x256
      fakeram7_64x256 u_ram (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    2: begin : g_2048x39
      fakeram7_2048x39 u_ram (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    3: begin : g_256x34
      fakeram7_256x34 u_ram (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    4: begin : g_256x32
      fakeram7_256x32 u_ram (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    5: begin : g_128x64
      fakeram7_128x64 u_ram (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    6: begin : g_64x28
      fakeram7_64x28 u_ram (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    7: begin : g_64x25
      fakeram7_64x25 u_ram (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
    default:
    begin : g_64x21
      fakeram7_64x21 u_ram (
          .clk(clk_i),
          .ce_in(ce_i),
          .we_in(we_i),
          .addr_in(addr_i),
          .wd_in(wdata_i),
          .rd_out(rdata_o)
      );
    end
  endcase

  // ASSERTIONS
  `PNA_ASSERT(write_with_enable, we_i |-> ce_i)
  `PNA_ASSERT(addr_in_range, ce_i |-> (32'(addr_i) < Depth))
  `PNA_ASSERT_KNOWN(ce_known, ce_i)
  `PNA_ASSERT_KNOWN(request_known, ce_i ? {we_i, addr_i} : '0)

endmodule
