// Single-port RAM wrapper with a one-cycle read.
module pna_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`include "pna_assert.svh"

  // BEHAVIORAL MODEL
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end
  end

  // ASSERTIONS
  `PNA_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < Depth))
  `PNA_ASSERT_KNOWN(req_known, req_i)

endmodule
