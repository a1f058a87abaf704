// Synchronous FIFO in flops with valid/ready on both sides.
module pna_fifo #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned Width  = 8,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  `include "pna_assert.svh"

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] wr_ptr_d;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] rd_ptr_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // POINTERS
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (push) begin
      wr_ptr_d = (32'(wr_ptr_q) == Depth - 1) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = (32'(rd_ptr_q) == Depth - 1) ? '0 : rd_ptr_q + 1'b1;
    end
    count_d = count_q + CountW'(push) - CountW'(pop);
    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // ASSERTIONS
  `PNA_ASSERT(count_in_range, 32'(count_q) <= Depth)
  `PNA_ASSERT(
      count_matches_pointers,
      32'(wr_ptr_q) == (((32'(rd_ptr_q) + 32'(count_q)) >= Depth) ? (32'(rd_ptr_q) + 32'(count_q) - Depth) : (32'(rd_ptr_q) + 32'(count_q))))
  `PNA_ASSERT(in_stable, (in_valid_i && !in_ready_o && !flush_i) |=> in_valid_i)
  `PNA_ASSERT(in_data_held, (in_valid_i && !in_ready_o && !flush_i) |=> $stable(in_data_i))
  `PNA_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `PNA_ASSERT_KNOWN(out_ready_known, out_ready_i)

endmodule
