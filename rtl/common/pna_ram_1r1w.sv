// Two-port RAM wrapper, one read port and one write port, one-cycle read.
module pna_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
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

  // BEHAVIORAL MODEL
  // A read of the address written in the same cycle returns the old word.
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  // ASSERTIONS
  `PNA_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < Depth))
  `PNA_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < Depth))
  `PNA_ASSERT_KNOWN(we_known, we_i)
  `PNA_ASSERT_KNOWN(re_known, re_i)

endmodule
