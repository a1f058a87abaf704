// Reset synchronizer: asynchronous assertion, synchronous release.
module pna_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "pna_assert.svh"

  // PARAMETER CHECK
  if (Stages < 2) begin : g_stages_check
    $error("pna_rst_sync: Stages must be at least 2");
  end

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // ASSERTIONS
  `PNA_ASSERT_KNOWN(rst_known, rst_no)
  // The output releases on a clock edge, no sooner than Stages edges after the input
  `PNA_ASSERT(release_after_stages, $rose(rst_no) |-> $past(rst_ni, Stages))

endmodule
