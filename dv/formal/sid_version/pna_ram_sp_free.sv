// Single-port RAM wrapper for the SID version proof, with a free value on the read data.
// It replaces rtl/common/pna_ram_sp.sv in that proof only. The harness drives oracle from an input
// of its own, so the solver picks the read data anew in every cycle, which covers any contents and
// the wrapper's contract that read data is defined only in the cycle after a read. An undriven
// oracle would not do: the front end reads it as a constant x, which later passes may fold to
// different values at each use.
module pna_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter bit Compact = 1'b0,  // macro mapping of the product wrapper, unused here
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

  logic [Width-1:0] oracle;

  assign rdata_o = oracle;

  logic unused;
  assign unused = ^{clk_i, rst_ni, req_i, we_i, addr_i, wdata_i};

endmodule
