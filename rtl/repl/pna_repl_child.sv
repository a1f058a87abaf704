// Child SID table shared by the copy engine, the credit unit and the table manager.
module pna_repl_child
  import pna_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,
    input logic commit_i,

    // Copy engine, from flops, granted whenever it asks; SID valid the next cycle
    input  logic              copy_req_i,
    input  logic [ChildW-1:0] copy_idx_i,
    output logic [  SidW-1:0] copy_sid_o,

    // Table writes
    input  logic          wr_valid_i,
    output logic          wr_ready_o,
    input  pna_child_wr_t wr_i,

    // Return SID reads, response two cycles after the grant
    input  logic              rd_valid_i,
    output logic              rd_ready_o,
    input  logic [ChildW-1:0] rd_idx_i,
    output logic              rd_rsp_valid_o,
    output logic [  SidW-1:0] rd_rsp_o
);

  `include "pna_assert.svh"

  // ---------------------------------------------------------------------------
  // WRITE BUFFER
  // ---------------------------------------------------------------------------
  // A write is taken into a register and written from there, so the table address and both readies
  // come from flops. The table manager posts a group_set only once its last child write has left this
  // buffer, so a commit never finds a write here and no read of a live entry can miss one.
  // The buffer loads in every cycle that it is empty, so the port valid never reaches its enable.
  logic wb_valid_q;
  pna_child_wr_t wb_q;
  logic wb_go;

  assign wr_ready_o = run_i && !wb_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= (wr_valid_i && wr_ready_o) || (wb_valid_q && !wb_go);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!wb_valid_q) begin
      wb_q <= wr_i;
    end
  end

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  // The copy engine asks at most every other cycle, so the buffered write and the credit unit share
  // the rest and take turns when both wait.
  logic write_turn_q;
  logic rd_fire;

  assign wb_go = wb_valid_q && !copy_req_i && (write_turn_q || !rd_valid_i);
  assign rd_ready_o = run_i && !copy_req_i && (!write_turn_q || !wb_valid_q);
  assign rd_fire = rd_valid_i && rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_turn_q <= 1'b0;
    end else if (wb_go) begin
      write_turn_q <= 1'b0;
    end else if (rd_fire) begin
      write_turn_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // TABLE
  // ---------------------------------------------------------------------------
  logic [ChildW-1:0] addr;
  logic [  SidW-1:0] rdata;

  always_comb begin
    if (copy_req_i) begin
      addr = copy_idx_i;
    end else if (wb_go) begin
      addr = wb_q.idx;
    end else begin
      addr = rd_idx_i;
    end
  end

  // Four deep macros in one row. The kind that wastes the fewest bits takes 32 small macros, whose
  // halos took over a third of the unit's die.
  pna_ram_sp #(
      .Compact(1'b1),
      .Depth  (NumChildren),
      .Width  (SidW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (copy_req_i || wb_go || rd_fire),
      .we_i   (wb_go),
      .addr_i (addr),
      .wdata_i(wb_q.sid),
      .rdata_o(rdata)
  );

  assign copy_sid_o = rdata;

  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  logic rd_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q      <= 1'b0;
      rd_rsp_valid_o <= 1'b0;
    end else begin
      rd_pend_q      <= rd_fire;
      rd_rsp_valid_o <= rd_pend_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pend_q) begin
      rd_rsp_o <= rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(one_grant, !(wb_go && rd_fire))
  `PNA_ASSERT(no_commit_with_buffered_write, commit_i |-> !wb_valid_q)
  `PNA_ASSERT(copy_spaced, copy_req_i |=> !copy_req_i)
  `PNA_ASSERT(wr_hold, (wr_valid_i && !wr_ready_o) |=> (wr_valid_i && $stable(wr_i)))
  `PNA_ASSERT(rd_hold, (rd_valid_i && !rd_ready_o) |=> (rd_valid_i && $stable(rd_idx_i)))
  `PNA_ASSERT_KNOWN(wr_valid_known, wr_valid_i)
  `PNA_ASSERT_KNOWN(rd_valid_known, rd_valid_i)

endmodule
