// Round-robin arbiter that remembers the last grant taken.
module pna_csr_arb #(
    parameter  int unsigned Width = 4,
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] req_i,
    input  logic             take_i,   // the grant below is used this cycle
    output logic             valid_o,
    output logic [ IdxW-1:0] idx_o
);

  `include "pna_assert.svh"

  logic [IdxW-1:0] last_q;
  logic [Width-1:0] above;
  logic above_any;
  logic [IdxW-1:0] above_idx;
  logic [IdxW-1:0] low_idx;

  // Requests after the last grant first, then from the bottom
  always_comb begin
    for (int i = 0; i < Width; i++) begin
      above[i] = req_i[i] && (i > int'(last_q));
    end
  end

  always_comb begin
    above_any = 1'b0;
    above_idx = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (above[i]) begin
        above_any = 1'b1;
        above_idx = IdxW'(i);
      end
    end
  end

  always_comb begin
    low_idx = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (req_i[i]) begin
        low_idx = IdxW'(i);
      end
    end
  end

  assign valid_o = |req_i;
  assign idx_o   = above_any ? above_idx : low_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (take_i && valid_o) begin
      last_q <= idx_o;
    end
  end

  // ASSERTIONS
  `PNA_ASSERT(grant_requested, valid_o |-> req_i[idx_o])
  `PNA_ASSERT(last_in_range, 32'(last_q) < Width)

endmodule
