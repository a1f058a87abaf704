// Group table with a live and a pending entry per group.
module pna_repl_grp
  import pna_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Writes into the pending version, switched at commit
    input logic        wr_valid_i,
    input pna_grp_wr_t wr_i,
    input logic        live_ver_i,
    input logic        commit_i,

    // Decision read in the frame's version, one-cycle latency
    input  logic     [GidW-1:0] rd_gid_i,
    input  logic                rd_ver_i,
    output pna_grp_t            rd_o,

    // Live entry for local aggregates, data one cycle after the grant
    input  logic                live_rd_valid_i,
    output logic                live_rd_ready_o,
    input  logic     [GidW-1:0] live_rd_gid_i,
    output pna_grp_t            live_rd_o
);

  `include "pna_assert.svh"

  localparam int unsigned EntryW = $bits(pna_grp_t);
  localparam int unsigned AddrW = GidW + 1;

  // ---------------------------------------------------------------------------
  // PER-GROUP FLAGS
  // ---------------------------------------------------------------------------
  // Both entries of a group are invalid after reset and read as an empty group.
  logic [NumGroups-1:0] sel_q;  // entry holding the live version
  logic [NumGroups-1:0] pending_q;  // written since the last commit
  logic [NumGroups-1:0] changed_q;  // switched by the last commit
  logic [NumGroups-1:0] live_valid_q;
  logic [NumGroups-1:0] old_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q        <= '0;
      pending_q    <= '0;
      changed_q    <= '0;
      live_valid_q <= '0;
      old_valid_q  <= '0;
    end else if (commit_i) begin
      sel_q        <= sel_q ^ pending_q;
      pending_q    <= '0;
      changed_q    <= pending_q;
      live_valid_q <= live_valid_q | pending_q;
      old_valid_q  <= live_valid_q;
    end else if (wr_valid_i) begin
      pending_q[wr_i.gid] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // DECISION READ
  // ---------------------------------------------------------------------------
  // A frame of the previous version sees the entry that was live before the last commit, but only for
  // groups that the commit switched; every other group has one entry for both versions.
  logic use_live;
  logic rd_entry;
  logic rd_valid_d;
  logic rd_valid_q;
  logic [EntryW-1:0] rd_data;

  assign use_live   = (rd_ver_i == live_ver_i) || !changed_q[rd_gid_i];
  assign rd_entry   = use_live ? sel_q[rd_gid_i] : !sel_q[rd_gid_i];
  assign rd_valid_d = use_live ? live_valid_q[rd_gid_i] : old_valid_q[rd_gid_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_valid_d;
    end
  end

  // The decision port carries no valid, so this copy is read every cycle.
  pna_ram_1r1w #(
      .Depth(2 * NumGroups),
      .Width(EntryW)
  ) u_decision_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i({wr_i.gid, !sel_q[wr_i.gid]}),
      .wdata_i(wr_i.grp),
      .re_i   (1'b1),
      .raddr_i({rd_gid_i, rd_entry}),
      .rdata_o(rd_data)
  );

  assign rd_o = rd_valid_q ? pna_grp_t'(rd_data) : '0;

  // ---------------------------------------------------------------------------
  // LIVE READ
  // ---------------------------------------------------------------------------
  logic live_rd_grant;
  logic live_rd_valid_q;
  logic [EntryW-1:0] live_data;

  assign live_rd_ready_o = !wr_valid_i;
  assign live_rd_grant   = live_rd_valid_i && live_rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_rd_valid_q <= 1'b0;
    end else if (live_rd_grant) begin
      live_rd_valid_q <= live_valid_q[live_rd_gid_i];
    end
  end

  pna_ram_sp #(
      .Depth(2 * NumGroups),
      .Width(EntryW)
  ) u_live_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(wr_valid_i || live_rd_grant),
      .we_i(wr_valid_i),
      .addr_i (wr_valid_i ? AddrW'({wr_i.gid, !sel_q[wr_i.gid]}) :
                            AddrW'({live_rd_gid_i, sel_q[live_rd_gid_i]})),
      .wdata_i(wr_i.grp),
      .rdata_o(live_data)
  );

  assign live_rd_o = live_rd_valid_q ? pna_grp_t'(live_data) : '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(no_write_at_commit, !(commit_i && wr_valid_i))
  `PNA_ASSERT(count_in_range, wr_valid_i |-> (32'(wr_i.grp.count) <= MaxChildren))
  `PNA_ASSERT(children_in_range,
              wr_valid_i |-> ((32'(wr_i.grp.base) + 32'(wr_i.grp.count)) <= NumChildren))
  `PNA_ASSERT_KNOWN(wr_valid_known, wr_valid_i)
  `PNA_ASSERT_KNOWN(commit_known, commit_i)

endmodule
