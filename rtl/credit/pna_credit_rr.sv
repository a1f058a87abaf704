// Round-robin choice of a queue with batches waiting, searched from the queue after the last one served.
module pna_credit_rr #(
    parameter  int unsigned Width = 256,
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] req_i,
    input  logic             take_i,
    input  logic [ IdxW-1:0] take_idx_i,  // the choice served; the next search starts after it
    output logic             valid_o,
    output logic [ IdxW-1:0] idx_o
);

  `include "pna_assert.svh"

  localparam int unsigned Leaves = 1 << IdxW;

  // Lowest set bit as a tree of two-way selects, so the depth grows with log2 of the width.
  function automatic logic [IdxW:0] lowest(input logic [Leaves-1:0] vec);
    logic [Leaves-1:0] any;
    logic [  IdxW-1:0] idx [Leaves];
    any = vec;
    for (int unsigned i = 0; i < Leaves; i++) begin
      idx[i] = '0;
    end
    for (int unsigned level = 0; level < IdxW; level++) begin
      for (int unsigned n = 0; n < (Leaves >> (level + 1)); n++) begin
        idx[n] = any[2*n] ? idx[2*n] : (idx[2*n+1] | IdxW'(1 << level));
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    return {any[0], idx[0]};
  endfunction

  logic [IdxW-1:0] last_q;
  logic [Width-1:0] after_last;
  logic after_valid;
  logic [IdxW-1:0] after_idx;
  logic all_valid;
  logic [IdxW-1:0] all_idx;

  // SEARCH
  always_comb begin
    for (int unsigned i = 0; i < Width; i++) begin
      after_last[i] = req_i[i] && (IdxW'(i) > last_q);
    end
  end

  assign {after_valid, after_idx} = lowest(Leaves'(after_last));
  assign {all_valid, all_idx} = lowest(Leaves'(req_i));

  assign valid_o = all_valid;
  assign idx_o = after_valid ? after_idx : all_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IdxW'(Width - 1);
    end else if (take_i) begin
      last_q <= take_idx_i;
    end
  end

  // ASSERTIONS
  `PNA_ASSERT(take_requests, take_i |-> req_i[take_idx_i])
  `PNA_ASSERT(choice_requests, valid_o |-> req_i[idx_o])

endmodule
