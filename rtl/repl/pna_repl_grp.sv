// Group table with a live and a pending entry per group, one single-port RAM per entry.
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

    // Local aggregate read in its version, from flops, data one cycle after the grant
    input  logic                local_aggregate_rd_valid_i,
    output logic                local_aggregate_rd_ready_o,
    input  logic     [GidW-1:0] local_aggregate_rd_gid_i,
    input  logic                local_aggregate_rd_ver_i,
    output pna_grp_t            local_aggregate_rd_o
);

  `include "pna_assert.svh"

  localparam int unsigned EntryW = $bits(pna_grp_t);
  localparam int unsigned NumEntries = 2;

  // ---------------------------------------------------------------------------
  // INITIALIZATION WALK
  // ---------------------------------------------------------------------------
  // Both entries of every group are written empty after reset, which saves a valid flag per entry.
  // No read or write may arrive before the walk ends.
  logic walk_q;
  logic [GidW-1:0] walk_gid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q     <= 1'b1;
      walk_gid_q <= '0;
    end else if (walk_q) begin
      walk_q     <= (walk_gid_q != '1);
      walk_gid_q <= walk_gid_q + 1'b1;
    end
  end

  assign init_busy_o = walk_q;

  // ---------------------------------------------------------------------------
  // PER-GROUP FLAGS
  // ---------------------------------------------------------------------------
  // A commit and a write reach the flag vectors one cycle late, from flops, so neither port drives
  // the enable of 768 flops. In that cycle the one flag a read or a write looks at is taken as if
  // the update had landed. A commit never meets a write, so the two updates never meet either.
  logic [NumGroups-1:0] sel_q;  // entry holding the live version
  logic [NumGroups-1:0] pending_q;  // written since the last commit
  logic [NumGroups-1:0] changed_q;  // switched by the last commit
  logic commit_q;
  logic wr_new_q;  // write buffer loaded in the previous cycle
  logic [GidW-1:0] wb_gid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= 1'b0;
      wr_new_q <= 1'b0;
    end else begin
      commit_q <= commit_i;
      wr_new_q <= wr_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q     <= '0;
      pending_q <= '0;
      changed_q <= '0;
    end else if (commit_q) begin
      sel_q     <= sel_q ^ pending_q;
      pending_q <= '0;
      changed_q <= pending_q;
    end else if (wr_new_q) begin
      pending_q[wb_gid_q] <= 1'b1;
    end
  end

  // Flags of one group with the late update applied
  function automatic logic sel_now(input logic [GidW-1:0] gid);
    return sel_q[gid] ^ (commit_q && pending_q[gid]);
  endfunction

  function automatic logic changed_now(input logic [GidW-1:0] gid);
    return commit_q ? pending_q[gid] : changed_q[gid];
  endfunction

  function automatic logic pending_now(input logic [GidW-1:0] gid);
    return !commit_q && (pending_q[gid] || (wr_new_q && (wb_gid_q == gid)));
  endfunction

  // ---------------------------------------------------------------------------
  // WRITE BUFFER
  // ---------------------------------------------------------------------------
  // Every write waits here for one cycle at least, with its entry resolved, so that the table
  // address never depends on a flag select of an input. It drains within two cycles, because
  // decision reads are two cycles apart. The entry is resolved when the write comes in, and the
  // group counts as pending from the next cycle, so a commit in the cycle after the write switches
  // the group to the entry that the write still has to land in, and no read of the new version can
  // come before it lands.
  logic wb_valid_q;
  logic wb_entry_q;
  pna_grp_t wb_data_q;
  logic wb_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_gid_q   <= '0;
      wb_entry_q <= 1'b0;
      wb_data_q  <= '0;
    end else begin
      wb_valid_q <= wr_valid_i || (wb_valid_q && !wb_go);
      if (wr_valid_i) begin
        wb_gid_q   <= wr_i.gid;
        wb_entry_q <= !sel_now(wr_i.gid);
        wb_data_q  <= wr_i.grp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PORT ARBITRATION
  // ---------------------------------------------------------------------------
  // Decision reads have fixed timing and always win. The write buffer goes next, and the local
  // aggregate read takes the cycles left. The walk writes both entries at once.
  logic rd_go;
  logic local_aggregate_go;

  assign wb_go = wb_valid_q && !rd_valid_i && !walk_q;
  assign local_aggregate_rd_ready_o = !walk_q && !rd_valid_i && !wb_valid_q;
  assign local_aggregate_go = local_aggregate_rd_valid_i && local_aggregate_rd_ready_o;
  assign rd_go = rd_valid_i || local_aggregate_go;

  // ---------------------------------------------------------------------------
  // READ ENTRY
  // ---------------------------------------------------------------------------
  // Both entries are read, and the one to answer with is chosen beside the access. A frame of the
  // previous version sees the entry that was live before the last commit, but only for groups that
  // the commit switched; every other group has one entry for both versions.
  logic [GidW-1:0] local_aggregate_gid;
  logic local_aggregate_entry;
  logic rd_entry;
  logic entry_q;
  logic rd_sel;
  logic rd_changed;
  logic local_aggregate_sel;
  logic local_aggregate_changed;

  assign local_aggregate_gid = local_aggregate_rd_gid_i;
  assign rd_sel = sel_now(rd_gid_i);
  assign rd_changed = changed_now(rd_gid_i);
  assign local_aggregate_sel = sel_now(local_aggregate_gid);
  assign local_aggregate_changed = changed_now(local_aggregate_gid);

  assign rd_entry = ((rd_ver_i == live_ver_i) || !rd_changed) ? rd_sel : !rd_sel;
  assign local_aggregate_entry = ((local_aggregate_rd_ver_i == live_ver_i) || !local_aggregate_changed) ? local_aggregate_sel : !local_aggregate_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= 1'b0;
    end else if (rd_go) begin
      entry_q <= rd_valid_i ? rd_entry : local_aggregate_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // TABLE
  // ---------------------------------------------------------------------------
  logic [GidW-1:0] ram_addr;
  pna_grp_t ram_wdata;
  logic [EntryW-1:0] ram_rdata[NumEntries];

  always_comb begin
    if (walk_q) begin
      ram_addr = walk_gid_q;
    end else if (rd_valid_i) begin
      ram_addr = rd_gid_i;
    end else if (wb_valid_q) begin
      ram_addr = wb_gid_q;
    end else begin
      ram_addr = local_aggregate_gid;
    end
  end

  assign ram_wdata = walk_q ? '0 : wb_data_q;

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    logic wr_here;

    assign wr_here = walk_q || (wb_go && (wb_entry_q == 1'(e)));

    pna_ram_sp #(
        .Depth(NumGroups),
        .Width(EntryW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (rd_go || wr_here),
        .we_i   (wr_here),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[e])
    );
  end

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

  assign fresh = pna_grp_t'(ram_rdata[entry_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (rd_arrive_q) begin
      hold_q <= fresh;
    end
  end

  assign rd_o = rd_arrive_q ? fresh : hold_q;
  assign local_aggregate_rd_o = fresh;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic wb_pending;
  logic wb_sel;

  assign wb_pending = pending_now(wb_gid_q);
  assign wb_sel = sel_now(wb_gid_q);

  `PNA_ASSERT(no_read_in_walk, walk_q |-> !(rd_valid_i || local_aggregate_rd_valid_i))
  `PNA_ASSERT(no_write_in_walk, walk_q |-> !(wr_valid_i || commit_i))
  `PNA_ASSERT(decision_reads_spaced, rd_valid_i |=> !rd_valid_i)
  `PNA_ASSERT(writes_spaced, wr_valid_i |=> !wr_valid_i)
  `PNA_ASSERT(write_buffer_no_overflow, wr_valid_i |-> (!wb_valid_q || wb_go))
  `PNA_ASSERT(no_write_at_commit, !(commit_i && wr_valid_i))
  `PNA_ASSERT(buffered_write_pending,
              (commit_i && wb_valid_q) |-> (wb_pending && (wb_entry_q != wb_sel)))
  `PNA_ASSERT(
      local_aggregate_hold,
      (local_aggregate_rd_valid_i && !local_aggregate_rd_ready_o) |=> (local_aggregate_rd_valid_i && $stable
      (local_aggregate_rd_gid_i) && $stable(local_aggregate_rd_ver_i)))
  `PNA_ASSERT(count_in_range, wr_valid_i |-> (32'(wr_i.grp.count) <= MaxChildren))
  `PNA_ASSERT(children_in_range,
              wr_valid_i |-> ((32'(wr_i.grp.base) + 32'(wr_i.grp.count)) <= NumChildren))
  `PNA_ASSERT_KNOWN(rd_valid_known, rd_valid_i)
  `PNA_ASSERT_KNOWN(wr_valid_known, wr_valid_i)
  `PNA_ASSERT_KNOWN(commit_known, commit_i)
  `PNA_ASSERT_KNOWN(local_aggregate_rd_valid_known, local_aggregate_rd_valid_i)

endmodule
