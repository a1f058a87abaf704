// Skid buffer of two entries, written in turn and read in turn, with full throughput.
module pna_skid #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  `include "pna_assert.svh"

  logic [      1:0] full_q;
  logic             wr_sel_q;
  logic             rd_sel_q;
  logic [Width-1:0] entry_q  [2];
  logic             load;
  logic             take;

  assign in_ready_o  = !full_q[wr_sel_q];
  assign out_valid_o = full_q[rd_sel_q];
  assign out_data_o  = entry_q[rd_sel_q];
  assign load        = in_valid_i && in_ready_o;
  assign take        = out_valid_o && out_ready_i;

  // CONTROL
  // Only the flags and the pointers see the valid and the ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q   <= '0;
      wr_sel_q <= 1'b0;
      rd_sel_q <= 1'b0;
    end else begin
      if (load) begin
        full_q[wr_sel_q] <= 1'b1;
        wr_sel_q <= !wr_sel_q;
      end
      if (take) begin
        full_q[rd_sel_q] <= 1'b0;
        rd_sel_q <= !rd_sel_q;
      end
    end
  end

  // DATA
  // An empty entry loads the input in every cycle, so the load enable of the data flops is a flop.
  for (genvar e = 0; e < 2; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (!full_q[e]) begin
        entry_q[e] <= in_data_i;
      end
    end
  end

  // ASSERTIONS
  `PNA_ASSERT(out_hold, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_data_o)))
  `PNA_ASSERT(read_behind_write, (full_q == 2'b11) || (full_q == 2'b00) || (wr_sel_q != rd_sel_q))
  `PNA_ASSERT(full_at_read, full_q[!rd_sel_q] |-> full_q[rd_sel_q])
  `PNA_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `PNA_ASSERT_KNOWN(out_ready_known, out_ready_i)

endmodule
