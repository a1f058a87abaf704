// Single-port RAM wrapper for the accumulator miter, read data from an outside source.
// It replaces rtl/common/pna_ram_sp.sv in that proof only. It holds no words: every read returns
// the value on oracle, which the miter drives from one free input shared by the two copies of a
// bank, so both copies read the same value whenever they read in the same cycle.
module pna_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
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

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_o <= oracle;
    end
  end

  logic unused;
  assign unused = ^{rst_ni, addr_i, wdata_i};

endmodule
