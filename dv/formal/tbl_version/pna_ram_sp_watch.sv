// Single-port RAM wrapper for the table version proof, keeping one bit of one word.
// It replaces rtl/common/pna_ram_sp.sv in that proof only. The harness names the watched word
// (watch_addr) and bit (watch_bit); a read of that word returns the kept bit in its place and a
// free value in every other bit, and a read of any other word returns a free value. After a cycle
// without a read every bit is free, as the RAM's output is undefined then.
module pna_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned BitW  = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  logic [AddrW-1:0] watch_addr;
  logic [ BitW-1:0] watch_bit;
  logic [Width-1:0] oracle;
  logic [Width-1:0] scramble;
  logic             kept_q;
  logic [Width-1:0] rdata_q;
  logic             read_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i && (addr_i == watch_addr)) begin
      kept_q <= wdata_i[watch_bit];
    end
    read_q <= req_i && !we_i;
    if (req_i && !we_i) begin
      rdata_q <= oracle;
      if (addr_i == watch_addr) begin
        rdata_q[watch_bit] <= kept_q;
      end
    end
  end

  assign rdata_o = read_q ? rdata_q : scramble;

  logic unused;
  assign unused = rst_ni;

endmodule
