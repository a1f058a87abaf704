// One ASAP7 two-port register-file macro selected by kind.
module pna_asap7_1r1w_macro #(
    parameter  int unsigned Kind  = 0,
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  `include "pna_assert.svh"

  // The write mask follows the write enable instead of a constant. Tied high, each macro needs one tie
  // cell per mask pin along its pin edge, and that many cells there cannot be legalized.
  logic [Width-1:0] wmask;

  assign wmask = {Width{we_i}};

  // Kind order matches the table in pna_ram_1r1w
  case (Kind)
    0: begin : g_128x64
      fakeregfile_128x64 u_ram (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (wmask)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_ram (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (wmask)
      );
    end
    default:
    begin : g_32x46
      fakeregfile_32x46 u_ram (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (wmask)
      );
    end
  endcase

  // ASSERTIONS
  `PNA_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < Depth))
  `PNA_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < Depth))
  `PNA_ASSERT_KNOWN(enables_known, {we_i, re_i})
  `PNA_ASSERT_KNOWN(waddr_known, we_i ? waddr_i : '0)
  `PNA_ASSERT_KNOWN(raddr_known, re_i ? raddr_i : '0)

endmodule
