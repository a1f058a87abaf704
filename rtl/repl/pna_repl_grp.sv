// Group table with a live and a pending entry per group, in one single-port RAM.
module pna_repl_grp
  import pna_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

    // Writes into the pending version, switched at commit
    input logic        wr_valid_i,
    input pna_grp_wr_t wr_i,
    input logic        live_ver_i,
    input logic        commit_i,

    // Decision read in the frame's version, answer held until the next read
    input  logic                rd_valid_i,
    input  logic     [GidW-1:0] rd_gid_i,
    input  logic                rd_ver_i,
    output pna_grp_t            rd_o,

    // Local aggregate read in its version, data one cycle after the grant
    input  logic                lagg_rd_valid_i,
    output logic                lagg_rd_ready_o,
    input  logic     [GidW-1:0] lagg_rd_gid_i,
    input  logic                lagg_rd_ver_i,
    output pna_grp_t            lagg_rd_o
);

  `include "pna_assert.svh"

  localparam int unsigned EntryW = $bits(pna_grp_t);
  localparam int unsigned AddrW = GidW + 1;

  // ---------------------------------------------------------------------------
  // INITIALIZATION WALK
  // ---------------------------------------------------------------------------
  // Both entries of every group are written empty after reset, which saves a valid flag per entry.
  // No read or write may arrive before the walk ends.
  logic walk_q;
  logic [AddrW-1:0] walk_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q      <= 1'b1;
      walk_addr_q <= '0;
    end else if (walk_q) begin
      walk_q      <= (walk_addr_q != '1);
      walk_addr_q <= walk_addr_q + 1'b1;
    end
  end

  assign init_busy_o = walk_q;

  // ---------------------------------------------------------------------------
  // PER-GROUP FLAGS
  // ---------------------------------------------------------------------------
  logic [NumGroups-1:0] sel_q;  // entry holding the live version
  logic [NumGroups-1:0] pending_q;  // written since the last commit
  logic [NumGroups-1:0] changed_q;  // switched by the last commit

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q     <= '0;
      pending_q <= '0;
      changed_q <= '0;
    end else if (commit_i) begin
      sel_q     <= sel_q ^ pending_q;
      pending_q <= '0;
      changed_q <= pending_q;
    end else if (wr_valid_i) begin
      pending_q[wr_i.gid] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PORT ARBITRATION
  // ---------------------------------------------------------------------------
  // Decision reads have fixed timing and always win. A write that meets one waits a cycle in the
  // write buffer, which always drains next, because decision reads are two cycles apart. The local
  // aggregate read takes the cycles left. The walk's writes go through the write path.
  logic wb_valid_q;
  logic [AddrW-1:0] wb_addr_q;
  pna_grp_t wb_data_q;
  logic [AddrW-1:0] wr_addr;
  logic wr_go;
  logic lagg_go;

  assign wr_addr = walk_q ? walk_addr_q : {wr_i.gid, !sel_q[wr_i.gid]};
  assign wr_go = walk_q || (!rd_valid_i && (wb_valid_q || wr_valid_i));
  assign lagg_rd_ready_o = !walk_q && !rd_valid_i && !wb_valid_q && !wr_valid_i;
  assign lagg_go = lagg_rd_valid_i && lagg_rd_ready_o;

  // A new write that finds the buffer draining takes its place.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_addr_q  <= '0;
      wb_data_q  <= '0;
    end else begin
      wb_valid_q <= (wr_valid_i && (rd_valid_i || wb_valid_q)) || (wb_valid_q && rd_valid_i);
      if (wr_valid_i) begin
        wb_addr_q <= wr_addr;
        wb_data_q <= wr_i.grp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ ENTRY
  // ---------------------------------------------------------------------------
  // A frame of the previous version sees the entry that was live before the last commit, but only for
  // groups that the commit switched; every other group has one entry for both versions.
  logic [GidW-1:0] rd_gid;
  logic rd_ver;
  logic use_live;
  logic rd_entry;

  assign rd_gid   = rd_valid_i ? rd_gid_i : lagg_rd_gid_i;
  assign rd_ver   = rd_valid_i ? rd_ver_i : lagg_rd_ver_i;
  assign use_live = (rd_ver == live_ver_i) || !changed_q[rd_gid];
  assign rd_entry = use_live ? sel_q[rd_gid] : !sel_q[rd_gid];

  // ---------------------------------------------------------------------------
  // TABLE
  // ---------------------------------------------------------------------------
  logic ram_req;
  logic [AddrW-1:0] ram_addr;
  pna_grp_t ram_wdata;
  logic [EntryW-1:0] ram_rdata;

  assign ram_req   = rd_valid_i || wr_go || lagg_go;
  assign ram_addr  = wr_go ? (wb_valid_q ? wb_addr_q : wr_addr) : {rd_gid, rd_entry};
  assign ram_wdata = walk_q ? '0 : (wb_valid_q ? wb_data_q : wr_i.grp);

  pna_ram_sp #(
      .Depth(2 * NumGroups),
      .Width(EntryW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (wr_go),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  logic rd_arrive_q;
  pna_grp_t fresh;
  pna_grp_t hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_arrive_q <= 1'b0;
    end else begin
      rd_arrive_q <= rd_valid_i;
    end
  end

  assign fresh = pna_grp_t'(ram_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (rd_arrive_q) begin
      hold_q <= fresh;
    end
  end

  assign rd_o = rd_arrive_q ? fresh : hold_q;
  assign lagg_rd_o = fresh;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(no_read_in_walk, walk_q |-> !rd_valid_i)
  `PNA_ASSERT(no_write_in_walk, walk_q |-> !(wr_valid_i || commit_i))
  `PNA_ASSERT(decision_reads_spaced, rd_valid_i |=> !rd_valid_i)
  `PNA_ASSERT(write_buffer_no_overflow, !(wb_valid_q && wr_valid_i && rd_valid_i))
  `PNA_ASSERT(no_write_at_commit, !(commit_i && wr_valid_i))
  `PNA_ASSERT(one_access, !(wr_go && (rd_valid_i || lagg_go)))
  `PNA_ASSERT(count_in_range, wr_valid_i |-> (32'(wr_i.grp.count) <= MaxChildren))
  `PNA_ASSERT(children_in_range,
              wr_valid_i |-> ((32'(wr_i.grp.base) + 32'(wr_i.grp.count)) <= NumChildren))
  `PNA_ASSERT_KNOWN(rd_valid_known, rd_valid_i)
  `PNA_ASSERT_KNOWN(wr_valid_known, wr_valid_i)
  `PNA_ASSERT_KNOWN(commit_known, commit_i)

endmodule
