// Behavioral models of the ASAP7 memory macros for gate-level simulation.

`ifdef VERILATOR
// NOISE
// Each model scrambles its output from a generator of its own, so that the testbench's random stream
// is the same whatever the RAMs do. The generator starts from the simulator's random initial value.
module pna_gls_noise #(
    parameter Width = 64
) (
    input              clk,
    output [Width-1:0] noise
);

  localparam Copies = (Width + 63) / 64;
  reg  [         63:0] state_q;
  reg  [         63:0] state_next;
  wire [Copies*64-1:0] wide = {Copies{state_next}};

  // Xorshift, restarted from a constant when the state is zero
  always @(*) begin
    state_next = (state_q == 64'd0) ? 64'h9e3779b97f4a7c15 : state_q;
    state_next = state_next ^ (state_next << 13);
    state_next = state_next ^ (state_next >> 7);
    state_next = state_next ^ (state_next << 17);
  end

  always @(posedge clk) begin
    state_q <= state_next;
  end

  assign noise = wide[Width-1:0];

endmodule
`endif

// SINGLE-PORT RAM
// A read (ce_in and not we_in) loads rd_out one clock later. After a write or an idle cycle rd_out is
// scrambled, a fresh word from the noise generator in Verilator and X in Icarus, because the macros
// define no held output.
// In Icarus an unknown enable or address reads X, and a write that may happen at an unknown address
// turns the whole array to X.
module pna_gls_ram_sp #(
    parameter Depth = 256,
    parameter Width = 256,
    parameter AddrW = 8
) (
    input                  clk,
    input                  ce_in,
    input                  we_in,
    input      [AddrW-1:0] addr_in,
    input      [Width-1:0] wd_in,
    output reg [Width-1:0] rd_out
);

  reg [Width-1:0] mem[0:Depth-1];

`ifdef VERILATOR
  wire [Width-1:0] noise;

  pna_gls_noise #(
      .Width(Width)
  ) u_noise (
      .clk  (clk),
      .noise(noise)
  );

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : noise;
  end
`else
  integer i;

  always @(posedge clk) begin
    rd_out <= (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) ? mem[addr_in] : {Width{1'bx}};
    if (ce_in !== 1'b0) begin
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (i = 0; i < Depth; i = i + 1) mem[i] <= {Width{1'bx}};
        end else begin
          mem[addr_in] <= (ce_in === 1'b1 && we_in === 1'b1) ? wd_in : {Width{1'bx}};
        end
      end
    end
  end
`endif

endmodule

// TWO-PORT REGISTER FILE
// One read port and one write port on separate clock pins. A read of the word written in the same cycle
// returns the old word. After a cycle with ren_in low rdata_out is scrambled as in the single-port RAM,
// from a noise generator on the read clock.
// The write mask is per bit.
module pna_gls_regfile #(
    parameter Depth = 128,
    parameter Width = 64,
    parameter AddrW = 7
) (
    input                  rclk,
    input                  wclk,
    input                  ren_in,
    input      [AddrW-1:0] raddr_in,
    output reg [Width-1:0] rdata_out,
    input                  wen_in,
    input      [AddrW-1:0] waddr_in,
    input      [Width-1:0] wdata_in,
    input      [Width-1:0] wmask_in
);

  reg [Width-1:0] mem[0:Depth-1];

`ifdef VERILATOR
  wire [Width-1:0] noise;

  pna_gls_noise #(
      .Width(Width)
  ) u_noise (
      .clk  (rclk),
      .noise(noise)
  );

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : noise;
  end
`else
  integer i;

  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (i = 0; i < Depth; i = i + 1) mem[i] <= {Width{1'bx}};
      end else if (wen_in === 1'b1) begin
        mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
      end else begin
        mem[waddr_in] <= {Width{1'bx}};
      end
    end
  end

  always @(posedge rclk) begin
    rdata_out <= (ren_in === 1'b1 && ^raddr_in !== 1'bx) ? mem[raddr_in] : {Width{1'bx}};
  end
`endif

endmodule

// PLATFORM MACROS
// Pin names and sizes follow the macros' Liberty and LEF views.
`define PNA_GLS_SP(name, depth, width, addr_width) \
module name ( \
    input                   clk, \
    input                   ce_in, \
    input                   we_in, \
    input  [addr_width-1:0] addr_in, \
    input  [width-1:0]      wd_in, \
    output [width-1:0]      rd_out \
); \
  pna_gls_ram_sp #( \
      .Depth(depth), \
      .Width(width), \
      .AddrW(addr_width) \
  ) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define PNA_GLS_RF(name, depth, width, addr_width) \
module name ( \
    input                   rclk, \
    input                   wclk, \
    input                   ren_in, \
    input  [addr_width-1:0] raddr_in, \
    output [width-1:0]      rdata_out, \
    input                   wen_in, \
    input  [addr_width-1:0] waddr_in, \
    input  [width-1:0]      wdata_in, \
    input  [width-1:0]      wmask_in \
); \
  pna_gls_regfile #( \
      .Depth(depth), \
      .Width(width), \
      .AddrW(addr_width) \
  ) u_model ( \
      .rclk     (rclk), \
      .wclk     (wclk), \
      .ren_in   (ren_in), \
      .raddr_in (raddr_in), \
      .rdata_out(rdata_out), \
      .wen_in   (wen_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in) \
  ); \
endmodule

`PNA_GLS_SP(fakeram7_256x256, 256, 256, 8)
`PNA_GLS_SP(fakeram7_64x256, 64, 256, 6)
`PNA_GLS_SP(fakeram7_2048x39, 2048, 39, 11)
`PNA_GLS_SP(fakeram7_256x34, 256, 34, 8)
`PNA_GLS_SP(fakeram7_256x32, 256, 32, 8)
`PNA_GLS_SP(fakeram7_128x64, 128, 64, 7)
`PNA_GLS_SP(fakeram7_64x28, 64, 28, 6)
`PNA_GLS_SP(fakeram7_64x25, 64, 25, 6)
`PNA_GLS_SP(fakeram7_64x21, 64, 21, 6)
`PNA_GLS_RF(fakeregfile_128x64, 128, 64, 7)
`PNA_GLS_RF(fakeregfile_64x64, 64, 64, 6)
`PNA_GLS_RF(fakeregfile_32x46, 32, 46, 5)

`undef PNA_GLS_SP
`undef PNA_GLS_RF
