// Formal harness of pna_accum_bank against a reference memory.
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_accum_bank_formal #(
    parameter  int unsigned Depth = 4,
    parameter  int unsigned Width = 2,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             rd_i,
    input logic [AddrW-1:0] rd_addr_i,
    input logic             wr_i,
    input logic [AddrW-1:0] wr_addr_i,
    input logic [Width-1:0] wr_data_i,
    input logic             readback_i,
    input logic [AddrW-1:0] readback_addr_i
);

  logic             readback_ready;
  logic [Width-1:0] rdata;

  pna_accum_bank #(
      .Depth(Depth),
      .Width(Width)
  ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_i            (rd_i),
      .rd_addr_i       (rd_addr_i),
      .wr_i            (wr_i),
      .wr_addr_i       (wr_addr_i),
      .wr_data_i       (wr_data_i),
      .readback_i      (readback_i),
      .readback_ready_o(readback_ready),
      .readback_addr_i (readback_addr_i),
      .rdata_o         (rdata)
  );

  // RULE OF USE
  // The accumulator's streams never bring a write into a read cycle while a deferred write waits.
  `PNA_ASSUME(no_second_deferred_write, !(wr_i && rd_i && u_bank.pend_valid_q))

  // REFERENCE MEMORY
  // A write is visible to a read in its own cycle. Words not written since reset are not checked,
  // because a reset drops a deferred write.
  logic [Depth-1:0][Width-1:0] ref_mem_q;
  logic [Depth-1:0] ref_known_q;
  logic [Depth-1:0][Width-1:0] ref_mem_d;
  logic [Depth-1:0] ref_known_d;
  logic read;
  logic [AddrW-1:0] read_addr;

  always_comb begin
    ref_mem_d   = ref_mem_q;
    ref_known_d = ref_known_q;
    if (wr_i) begin
      ref_mem_d[wr_addr_i]   = wr_data_i;
      ref_known_d[wr_addr_i] = 1'b1;
    end
  end

  assign read = rd_i || (readback_i && readback_ready);
  assign read_addr = rd_i ? rd_addr_i : readback_addr_i;

  logic             exp_valid_q;
  logic             exp_known_q;
  logic [Width-1:0] exp_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_known_q <= '0;
      exp_valid_q <= 1'b0;
    end else begin
      ref_known_q <= ref_known_d;
      exp_valid_q <= read;
    end
  end

  always_ff @(posedge clk_i) begin
    ref_mem_q   <= ref_mem_d;
    exp_known_q <= ref_known_d[read_addr];
    exp_data_q  <= ref_mem_d[read_addr];
  end

  // FIRST CYCLE IN RESET
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end
`endif

  // PROPERTIES
  `PNA_ASSERT(bank_read_newest, (exp_valid_q && exp_known_q) -> (rdata == exp_data_q))
  // A deferred write goes out in the first cycle without a beat read.
  `PNA_ASSERT(bank_deferred_drains, $past(u_bank.pend_valid_q && !rd_i && !wr_i)
              -> !u_bank.pend_valid_q)

endmodule
