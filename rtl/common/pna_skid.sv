// Skid buffer: registers valid, ready and data with full throughput.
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

  logic out_valid_q, skid_valid_q;
  logic [Width-1:0] out_data_q, skid_data_q;

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!out_valid_q || out_ready_i) begin
        out_valid_q  <= skid_valid_q || in_valid_i;
        skid_valid_q <= 1'b0;
      end else if (in_valid_i && in_ready_o) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (!out_valid_q || out_ready_i) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (in_valid_i && in_ready_o && out_valid_q && !out_ready_i) begin
      skid_data_q <= in_data_i;
    end
  end

  // ASSERTIONS
  `PNA_ASSERT(out_hold, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_data_o)))
  `PNA_ASSERT(no_overrun, skid_valid_q |-> !in_ready_o)
  `PNA_ASSERT(skid_behind_output, skid_valid_q |-> out_valid_q)
  `PNA_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `PNA_ASSERT_KNOWN(out_ready_known, out_ready_i)

endmodule
