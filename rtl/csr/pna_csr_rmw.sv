// Counter memory with one read-modify-write per cycle and forwarding between updates.
module pna_csr_rmw
  import pna_pkg::*;
#(
    parameter  int unsigned Depth  = 256,
    parameter  int unsigned DeltaW = 1,
    localparam int unsigned AddrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,       // initialization walk writes zero at clear_addr_i
    input  logic [ AddrW-1:0] clear_addr_i,
    input  logic              req_valid_i,
    input  logic [ AddrW-1:0] req_addr_i,
    input  logic [DeltaW-1:0] req_delta_i,
    input  logic              req_read_i,    // return the updated value
    output logic              rsp_valid_o,
    output logic [  CntW-1:0] rsp_value_o
);

  `include "pna_assert.svh"

  // Stage 0 reads the memory, stage 1 takes the word or a forwarded value, stage 2 adds,
  // stage 3 writes. Stage 4 keeps the last written word for one more cycle, because a read
  // issued in the cycle of a write returns the old word.

  // ---------------------------------------------------------------------------
  // PIPELINE CONTROL
  // ---------------------------------------------------------------------------
  logic s0_valid_q;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  logic s0_read_q;
  logic s1_read_q;
  logic s2_read_q;
  logic s3_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s0_read_q  <= 1'b0;
      s1_read_q  <= 1'b0;
      s2_read_q  <= 1'b0;
      s3_read_q  <= 1'b0;
    end else begin
      s0_valid_q <= req_valid_i;
      s1_valid_q <= s0_valid_q;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s0_read_q  <= req_valid_i && req_read_i;
      s1_read_q  <= s0_read_q;
      s2_read_q  <= s1_read_q;
      s3_read_q  <= s2_read_q;
    end
  end

  // ---------------------------------------------------------------------------
  // DATAPATH
  // ---------------------------------------------------------------------------
  logic [ AddrW-1:0] s0_addr_q;
  logic [ AddrW-1:0] s1_addr_q;
  logic [ AddrW-1:0] s2_addr_q;
  logic [ AddrW-1:0] s3_addr_q;
  logic [ AddrW-1:0] s4_addr_q;
  logic [DeltaW-1:0] s0_delta_q;
  logic [DeltaW-1:0] s1_delta_q;
  logic [DeltaW-1:0] s2_delta_q;
  logic [  CntW-1:0] s2_base_q;
  logic [  CntW-1:0] s3_sum_q;
  logic [  CntW-1:0] s4_sum_q;
  logic [  CntW-1:0] ram_rdata;
  logic [  CntW-1:0] s1_base;
  logic [  CntW-1:0] s2_sum;

  assign s2_sum = s2_base_q + CntW'(s2_delta_q);

  // Youngest older update wins
  always_comb begin
    if (s2_valid_q && (s2_addr_q == s1_addr_q)) begin
      s1_base = s2_sum;
    end else if (s3_valid_q && (s3_addr_q == s1_addr_q)) begin
      s1_base = s3_sum_q;
    end else if (s4_valid_q && (s4_addr_q == s1_addr_q)) begin
      s1_base = s4_sum_q;
    end else begin
      s1_base = ram_rdata;
    end
  end

  always_ff @(posedge clk_i) begin
    s0_addr_q  <= req_addr_i;
    s0_delta_q <= req_delta_i;
    s1_addr_q  <= s0_addr_q;
    s1_delta_q <= s0_delta_q;
    s2_addr_q  <= s1_addr_q;
    s2_delta_q <= s1_delta_q;
    s2_base_q  <= s1_base;
    s3_addr_q  <= s2_addr_q;
    s3_sum_q   <= s2_sum;
    s4_addr_q  <= s3_addr_q;
    s4_sum_q   <= s3_sum_q;
  end

  // ---------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------
  logic ram_we;
  logic [AddrW-1:0] ram_waddr;
  logic [CntW-1:0] ram_wdata;

  // A read request writes back its unchanged value, which keeps the write port logic plain.
  assign ram_we = clear_i || s3_valid_q;
  assign ram_waddr = clear_i ? clear_addr_i : s3_addr_q;
  assign ram_wdata = clear_i ? '0 : s3_sum_q;

  pna_ram_1r1w #(
      .Depth(Depth),
      .Width(CntW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (s0_valid_q),
      .raddr_i(s0_addr_q),
      .rdata_o(ram_rdata)
  );

  assign rsp_valid_o = s3_valid_q && s3_read_q;
  assign rsp_value_o = s3_sum_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(no_request_while_clearing,
              clear_i |-> !(req_valid_i || s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q))
  `PNA_ASSERT(addr_in_range, req_valid_i |-> (32'(req_addr_i) < Depth))
  `PNA_ASSERT_KNOWN(req_valid_known, req_valid_i)
  `PNA_ASSERT_KNOWN(clear_known, clear_i)

endmodule
