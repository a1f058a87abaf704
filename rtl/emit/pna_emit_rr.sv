// Round-robin pick over a request vector with a rotating mask, a log-depth encoder and a registered result.
module pna_emit_rr #(
    parameter  int unsigned Width = 256,
    localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] req_i,
    input  logic             take_i,   // the pick is used; the next search starts after it
    output logic             valid_o,  // pick of the previous cycle's requests
    output logic [ IdxW-1:0] idx_o
);

  `include "pna_assert.svh"

  localparam int unsigned Pow2 = 1 << IdxW;

  logic [IdxW-1:0] last_q;
  logic [Width-1:0] above;
  logic [Pow2-1:0] masked_req;
  logic [Pow2-1:0] full_req;
  logic masked_valid;
  logic full_valid;
  logic [IdxW-1:0] masked_idx;
  logic [IdxW-1:0] full_idx;
  logic pick_valid;
  logic [IdxW-1:0] pick_idx;
  logic valid_q;
  logic [IdxW-1:0] idx_q;

  // Lowest set index of a vector, as a binary tree of two-way selects.
  function automatic logic [IdxW:0] first_set(input logic [Pow2-1:0] vec);
    logic [Pow2-1:0] node_valid;
    logic [IdxW-1:0] node_idx[Pow2];
    node_valid = vec;
    for (int unsigned i = 0; i < Pow2; i++) begin
      node_idx[i] = '0;
    end
    for (int unsigned level = 0; level < IdxW; level++) begin
      for (int unsigned n = 0; n < (Pow2 >> (level + 1)); n++) begin
        node_idx[n]   = node_valid[2*n] ? node_idx[2*n] : (node_idx[2*n+1] | IdxW'(1 << level));
        node_valid[n] = node_valid[2*n] || node_valid[2*n+1];
      end
    end
    return {node_valid[0], node_idx[0]};
  endfunction

  // MASK
  always_comb begin
    for (int unsigned i = 0; i < Width; i++) begin
      above[i] = (IdxW'(i) > last_q);
    end
  end

  assign masked_req = Pow2'(req_i & above);
  assign full_req = Pow2'(req_i);

  // ENCODE
  assign {masked_valid, masked_idx} = first_set(masked_req);
  assign {full_valid, full_idx} = first_set(full_req);

  assign pick_valid = full_valid;
  assign pick_idx = masked_valid ? masked_idx : full_idx;

  // PICK AND POINTER
  // The pick is registered, so the encoder has a cycle of its own. A pick made in the cycle of a take
  // still uses the old pointer; the taker never takes in the next cycle, so it is never used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      idx_q   <= '0;
      last_q  <= IdxW'(Width - 1);
    end else begin
      valid_q <= pick_valid;
      idx_q   <= pick_idx;
      if (take_i && valid_q) begin
        last_q <= idx_q;
      end
    end
  end

  assign valid_o = valid_q;
  assign idx_o   = idx_q;

  // ASSERTIONS
  `PNA_ASSERT(pick_is_request, pick_valid |-> req_i[pick_idx])
  `PNA_ASSERT(no_take_after_take, take_i |=> !take_i)
  `PNA_ASSERT(pick_in_range, 32'(last_q) < Width)

endmodule
