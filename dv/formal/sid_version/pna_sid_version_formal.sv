// Formal harness of the SID trie's table versions: copy-on-write ownership, reclaim after drain and
// the root a lookup uses. The proofs read the RTL with SYNTHESIS defined, which drops the units'
// multi-cycle assertions that Yosys cannot read. The properties here are single expressions.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_sid_version_formal #(
    parameter int unsigned KeyW = 9,
    parameter int unsigned RootBits = 3,
    parameter int unsigned Stride = 2,
    parameter int unsigned Levels = 3,
    parameter int unsigned DataW = 2,
    parameter int unsigned MinLen = 3,
    parameter int unsigned MaxPrefixes = 8,
    parameter int unsigned NodeDepth[Levels+1] = '{8, 8, 8, 4},
    parameter int unsigned LeafDepth = 8,
    parameter int unsigned DeferDepth = 16,
    parameter int unsigned JournalDepth = 16,
    parameter int unsigned InflightW = 4,
    parameter int unsigned FlipGuard = 2,
    localparam int unsigned LenW = $clog2(KeyW + 1),
    localparam int unsigned Banks = Levels + 3,
    localparam int unsigned BankW = $clog2(Banks),
    parameter int unsigned AddrW = 4  // bank address, as pna_sid_lpm_trie derives it from the depths
) (
    input logic clk_i,
    input logic rst_ni,

    // Table manager
    input logic commit_start_i,
    input logic acl_reclaim_done_i,
    input logic retire_valid_i,
    input logic retire_ver_i,

    // Lookups, as pna_parse issues them
    input logic            lkup_valid_i,
    input logic [KeyW-1:0] lkup_key_i,
    input logic            lkup_ver_i,

    // Commands, as pna_tblmgr_decode hands them over
    input logic             cmd_valid_i,
    input logic             cmd_del_i,
    input logic [ KeyW-1:0] cmd_key_i,
    input logic [ LenW-1:0] cmd_len_i,
    input logic [DataW-1:0] cmd_data_i,

    // The watched word: any word of any node or leaf bank
    input logic [BankW-1:0] watch_bank_i,
    input logic [AddrW-1:0] watch_addr_i,

    // Free values: read data of every RAM and the allocator's answers
    input logic [Levels+7:0][31:0] ram_data_i,
    input logic                    alloc_answer_i,
    input logic                    alloc_ok_i,
    input logic [ AddrW-1:0]       alloc_ptr_i
);

  localparam int unsigned LeafBank = Levels + 2;

  function automatic int unsigned deepest();
    int unsigned d;
    d = LeafDepth;
    for (int k = 0; k <= Levels; k++) begin
      if (NodeDepth[k] > d) begin
        d = NodeDepth[k];
      end
    end
    return d;
  endfunction

  localparam int unsigned PtrBits = $clog2(deepest());
  localparam int unsigned TrieAddrW = (PtrBits > RootBits + 1) ? PtrBits : RootBits + 1;

  if (AddrW != TrieAddrW) begin : g_addr_check
    $error("pna_sid_version_formal: AddrW does not match the bank depths");
  end

  localparam int unsigned ModelW = InflightW + 1;
  localparam int unsigned PipeLen = Levels + 4;  // issue to result, as result_latency checks
  localparam int unsigned LeafIdxW = Stride + 2;

  // Sequencer states, as numbered in the RTL
  localparam logic [3:0] UpIdle = 4'd2;
  localparam logic [3:0] UpRcFree = 4'd12;
  localparam logic [3:0] UpRcCopy = 4'd13;
  localparam logic [3:0] UpRcDone = 4'd14;
  localparam logic [2:0] RlPopRd = 3'd4;
  localparam logic [2:0] RlPopCap = 3'd5;
  localparam logic [2:0] VerIdle = 3'd0;
  localparam logic [2:0] VerReclaim = 3'd4;
  localparam logic [2:0] VerReclaimWait = 3'd5;

  logic init_busy;
  logic cmd_ready;
  logic done_valid;
  logic [1:0] done_status;
  logic res_valid;
  logic res_hit;
  logic [DataW-1:0] res_data;

  logic commit_done;
  logic live_ver;
  logic commit;
  logic [31:0] version;
  logic commit_busy;
  logic sid_reclaim;
  logic sid_reclaim_done;
  logic acl_reclaim;

  pna_sid_lpm_trie #(
      .KeyW        (KeyW),
      .RootBits    (RootBits),
      .Stride      (Stride),
      .Levels      (Levels),
      .DataW       (DataW),
      .MinLen      (MinLen),
      .MaxPrefixes (MaxPrefixes),
      .NodeDepth   (NodeDepth),
      .LeafDepth   (LeafDepth),
      .DeferDepth  (DeferDepth),
      .JournalDepth(JournalDepth)
  ) u_trie (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_busy_o   (init_busy),
      .lkup_valid_i  (lkup_valid_i),
      .lkup_key_i    (lkup_key_i),
      .lkup_ver_i    (lkup_ver_i),
      .res_valid_o   (res_valid),
      .res_hit_o     (res_hit),
      .res_data_o    (res_data),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready),
      .cmd_del_i     (cmd_del_i),
      .cmd_key_i     (cmd_key_i),
      .cmd_len_i     (cmd_len_i),
      .cmd_data_i    (cmd_data_i),
      .done_valid_o  (done_valid),
      .done_status_o (done_status),
      .live_ver_i    (live_ver),
      .commit_i      (commit),
      .reclaim_i     (sid_reclaim),
      .reclaim_done_o(sid_reclaim_done)
  );

  pna_tblmgr_ver #(
      .InflightW(InflightW),
      .FlipGuard(FlipGuard)
  ) u_ver (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .commit_start_i              (commit_start_i),
      .commit_done_o               (commit_done),
      .live_ver_o                  (live_ver),
      .commit_o                    (commit),
      .version_o                   (version),
      .commit_busy_o               (commit_busy),
      .issue_valid_i               (lkup_valid_i),
      .issue_ver_i                 (lkup_ver_i),
      .take_local_aggregate_valid_i(1'b0),
      .take_local_aggregate_ver_i  (1'b0),
      .retire_parse_valid_i        (retire_valid_i),
      .retire_parse_ver_i          (retire_ver_i),
      .retire_repl_valid_i         (1'b0),
      .retire_repl_ver_i           (1'b0),
      .retire_emit_valid_i         (1'b0),
      .retire_emit_ver_i           (1'b0),
      .sid_reclaim_o               (sid_reclaim),
      .sid_reclaim_done_i          (sid_reclaim_done),
      .acl_reclaim_o               (acl_reclaim),
      .acl_reclaim_done_i          (acl_reclaim_done_i)
  );

  // Free values into the stand-ins, which only the proof reads
`ifdef FORMAL
  assign u_trie.u_search.u_mem.g_rt[0].u_ram.oracle = ram_data_i[0];
  assign u_trie.u_search.u_mem.g_rt[1].u_ram.oracle = ram_data_i[Levels+6];
  for (genvar k = 1; k <= Levels + 1; k++) begin : g_node_data
    assign u_trie.u_search.u_mem.g_node[k].u_ram.oracle = ram_data_i[k];
  end
  assign u_trie.u_search.u_mem.g_leaf[0].u_ram.oracle = ram_data_i[Levels+2];
  assign u_trie.u_search.u_mem.g_leaf[1].u_ram.oracle = ram_data_i[Levels+3];
  assign u_trie.u_release.u_journal.oracle = ram_data_i[Levels+4];
  assign u_trie.u_release.u_deferred.oracle = ram_data_i[Levels+5];
  assign u_trie.u_alloc.answer = alloc_answer_i;
  assign u_trie.u_alloc.ok = alloc_ok_i;
  assign u_trie.u_alloc.ptr = alloc_ptr_i;
`endif

  logic unused_data;
  assign unused_data = ^{ram_data_i[Levels+7], alloc_answer_i, alloc_ok_i, alloc_ptr_i};

  logic unused_outputs;
  assign unused_outputs = ^{done_valid, done_status, res_hit, res_data, commit_done, version};

  // ---------------------------------------------------------------------------
  // FRAMES OF EACH VERSION
  // ---------------------------------------------------------------------------
  // Lookups in the trie pipeline, and those that have left it and not yet retired
  logic [PipeLen-1:0] pipe_valid_q;
  logic [PipeLen-1:0] pipe_ver_q;
  logic [1:0][ModelW-1:0] left_q;
  logic [1:0][ModelW-1:0] in_pipe;
  logic [1:0] pipe_out;
  logic [1:0] retire_hit;
  logic [1:0] issue_hit;

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      in_pipe[v] = '0;
      for (int s = 0; s < PipeLen; s++) begin
        in_pipe[v] = in_pipe[v] + ModelW'(pipe_valid_q[s] && (pipe_ver_q[s] == 1'(v)));
      end
      pipe_out[v]   = pipe_valid_q[PipeLen-1] && (pipe_ver_q[PipeLen-1] == 1'(v));
      retire_hit[v] = retire_valid_i && (retire_ver_i == 1'(v));
      issue_hit[v]  = lkup_valid_i && (lkup_ver_i == 1'(v));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_ver_q   <= '0;
      left_q       <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PipeLen-2:0], lkup_valid_i};
      pipe_ver_q   <= {pipe_ver_q[PipeLen-2:0], lkup_ver_i};
      for (int v = 0; v < 2; v++) begin
        left_q[v] <= left_q[v] + ModelW'(pipe_out[v]) - ModelW'(retire_hit[v]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RULES OF USE
  // ---------------------------------------------------------------------------
  // A lookup stamped before the flip may still be issued for FlipGuard cycles after it.
  logic [1:0] window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else if (commit) begin
      window_q <= 2'(FlipGuard);
    end else if (window_q != '0) begin
      window_q <= window_q - 2'd1;
    end
  end

  logic lkup_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lkup_last_q <= 1'b0;
    end else begin
      lkup_last_q <= lkup_valid_i;
    end
  end

  `PNA_ASSUME(lookup_after_init, lkup_valid_i -> !init_busy)
  `PNA_ASSUME(lookup_cadence, lkup_valid_i -> !lkup_last_q)
  `PNA_ASSUME(lookup_live_tag, (lkup_valid_i && (lkup_ver_i != live_ver)) -> (window_q != '0))

  // A frame retires only after its lookup has left the trie, and the counts stay in range.
  for (genvar v = 0; v < 2; v++) begin : g_count_rules
    `PNA_ASSUME(retire_after_result, retire_hit[v] -> (left_q[v] != '0))
    `PNA_ASSUME(count_in_range,
                ((ModelW + 1)'(in_pipe[v]) + (ModelW + 1)'(left_q[v])) <=
                                (ModelW + 1)'((1 << InflightW) - 3))
  end

  // Commands after the reset walk, never while a commit runs, each well formed; a commit only
  // while the trie is idle, as pna_tblmgr_decode starts it once the previous command has posted.
  logic cmd_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_open_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready) begin
      cmd_open_q <= 1'b1;
    end else if (done_valid) begin
      cmd_open_q <= 1'b0;
    end
  end

  `PNA_ASSUME(command_after_init, cmd_valid_i -> !init_busy)
  `PNA_ASSUME(command_outside_commit, cmd_valid_i -> (!commit_busy && !commit_start_i))
  `PNA_ASSUME(command_one_at_a_time, cmd_valid_i -> !cmd_open_q)
  `PNA_ASSUME(command_length,
              cmd_valid_i -> ((32'(cmd_len_i) >= MinLen) && (32'(cmd_len_i) <= KeyW)))
  `PNA_ASSUME(command_key_clear, cmd_valid_i -> ((cmd_key_i & ({KeyW{1'b1}} >> cmd_len_i)) == '0))
  `PNA_ASSUME(commit_when_idle,
              commit_start_i -> (!commit_busy && !init_busy && !cmd_open_q && !cmd_valid_i))
  `PNA_ASSUME(acl_done_when_open,
              acl_reclaim_done_i -> (acl_reclaim || u_ver.reclaiming) && !u_ver.acl_done_q)

  // The watched word is a constant inside a node or leaf bank
  function automatic logic [AddrW:0] bank_depth(input logic [BankW-1:0] bank);
    bank_depth = '0;
    for (int b = 1; b <= Levels + 2; b++) begin
      if (bank == BankW'(b)) begin
        bank_depth = (AddrW + 1)'((b == Levels + 2) ? LeafDepth : NodeDepth[b-1]);
      end
    end
  endfunction

  `PNA_ASSUME(watch_in_bank, (AddrW + 1)'(watch_addr_i) < bank_depth(watch_bank_i))

`ifdef FORMAL
  logic started_q = 1'b0;
  logic [BankW-1:0] watch_bank_q;
  logic [AddrW-1:0] watch_addr_q;

  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    watch_bank_q <= watch_bank_i;
    watch_addr_q <= watch_addr_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume ((watch_bank_i == watch_bank_q) && (watch_addr_i == watch_addr_q));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // OWNERSHIP OF THE WATCHED WORD
  // ---------------------------------------------------------------------------
  // Pending: taken from the allocator since the last commit and not given back. Shared: taken
  // before the last commit and not given back, so a live or draining version may reach it.
  // Neither: free.
  function automatic logic covers(input logic [BankW-1:0] bank, input logic [AddrW-1:0] base,
                                  input logic [2:0] cls);
    return (bank == watch_bank_i) && (((watch_addr_i ^ base) >> cls) == '0);
  endfunction

  logic             alloc_open_q;
  logic [BankW-1:0] alloc_bank_q;
  logic [      2:0] alloc_cls_q;
  logic             taken;
  logic             given_back;
  logic             pending_q;
  logic             shared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_open_q <= 1'b0;
      alloc_bank_q <= '0;
      alloc_cls_q  <= '0;
    end else if (u_trie.al_req && !u_trie.l_al_req) begin
      alloc_open_q <= 1'b1;
      alloc_bank_q <= u_trie.al_bank;
      alloc_cls_q  <= u_trie.al_cls;
    end else if (u_trie.al_done) begin
      alloc_open_q <= 1'b0;
    end
  end

  assign taken = alloc_open_q && u_trie.al_done && u_trie.al_ok && covers(
      alloc_bank_q, u_trie.al_ptr, alloc_cls_q
  );
  assign given_back = u_trie.l_al_req && covers(u_trie.l_al_bank, u_trie.l_al_ptr, u_trie.l_al_cls);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      shared_q  <= 1'b0;
    end else if (taken) begin
      pending_q <= 1'b1;
      shared_q  <= 1'b0;
    end else if (given_back) begin
      pending_q <= 1'b0;
      shared_q  <= 1'b0;
    end else if (commit && pending_q) begin
      pending_q <= 1'b0;
      shared_q  <= 1'b1;
    end
  end

  // The allocator hands out free blocks aligned to their class inside their bank (checked in
  // simulation with the real buddy lists).
  logic           alloc_answer;
  logic [AddrW:0] alloc_end;

  assign alloc_answer = alloc_open_q && u_trie.al_done && u_trie.al_ok;
  assign alloc_end = (AddrW + 1)'(u_trie.al_ptr) + ((AddrW + 1)'(1) << alloc_cls_q);

  `PNA_ASSUME(alloc_aligned,
              alloc_answer -> ((u_trie.al_ptr & ((AddrW'(1) << alloc_cls_q) - 1'b1)) == '0))
  `PNA_ASSUME(alloc_in_bank, alloc_answer -> (alloc_end <= bank_depth(alloc_bank_q)))
  `PNA_ASSUME(alloc_free_block, taken -> (!pending_q && !shared_q))

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Every write of an update into a node or leaf bank lands in a word taken since the last commit
  logic           upd_write;
  logic           watched_write;
  logic [AddrW:0] upd_write_depth;

  assign upd_write = u_trie.acc_req && u_trie.acc_we && u_trie.acc_gnt && !u_trie.a_acc_req &&
      (u_trie.acc_bank != '0);
  assign watched_write = upd_write && (u_trie.acc_bank == watch_bank_i) &&
      (u_trie.acc_addr == watch_addr_i);
  assign upd_write_depth = bank_depth(u_trie.acc_bank);

  `PNA_ASSERT(ver_write_in_bank, upd_write -> ((AddrW + 1)'(u_trie.acc_addr) < upd_write_depth))
  `PNA_ASSERT(ver_write_pending, watched_write -> pending_q)

  // A root entry is written only in the half that is not live, and only while no frame of that
  // half's tag is in flight, in the trie pipeline or about to be issued
  logic root_write;
  logic root_half;
  logic root_half_idle;

  // A root write reaches its RAM whether or not it is granted
  assign root_write = u_trie.o_acc_req && u_trie.o_acc_we && (u_trie.o_acc_bank == '0) && !init_busy;
  assign root_half = u_trie.o_acc_addr[RootBits];
  assign root_half_idle = (in_pipe[root_half] == '0) && (left_q[root_half] == '0) &&
      !issue_hit[root_half] && (window_q == '0);

  `PNA_ASSERT(ver_root_write_pending, root_write -> (root_half != live_ver))
  `PNA_ASSERT(ver_root_write_drained, root_write -> root_half_idle)

  // A lookup reads the root half of its tag, and no entry of that half has been written since the
  // commit that made its version live
  logic [1:0] root_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_dirty_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (root_write && (root_half == 1'(h))) begin
          root_dirty_q[h] <= 1'b1;
        end else if (commit && (live_ver != 1'(h))) begin
          root_dirty_q[h] <= 1'b0;
        end
      end
    end
  end

  `PNA_ASSERT(ver_lookup_root_half, lkup_valid_i -> (u_trie.u_search.rt_req &&
              (u_trie.u_search.rt_addr[RootBits] == lkup_ver_i)))
  `PNA_ASSERT(ver_lookup_root_clean, lkup_valid_i -> !root_dirty_q[lkup_ver_i])

  // Reclaim: blocks come off the deferred list only in a reclaim, which starts only once the old
  // version has no frame in flight and no lookup in the pipeline
  logic reclaim_pop;
  logic reclaim_run;
  logic old_idle;

  assign reclaim_pop = u_trie.u_release.state_q inside {RlPopRd, RlPopCap};
  assign reclaim_run = u_trie.u_update.state_q inside {UpRcFree, UpRcCopy, UpRcDone};
  assign old_idle = (in_pipe[!live_ver] == '0) && (left_q[!live_ver] == '0) && !issue_hit[!live_ver];

  `PNA_ASSERT(ver_pop_in_reclaim, reclaim_pop -> (u_trie.u_update.state_q == UpRcFree))
  `PNA_ASSERT(ver_reclaim_drained, reclaim_run -> (u_ver.reclaiming && old_idle))

  // The trie's reclaim request and the table manager's count agree
  for (genvar v = 0; v < 2; v++) begin : g_count_checks
    `PNA_ASSERT(ver_count_exact, ModelW'(u_ver.inflight_q[v]) == (in_pipe[v] + left_q[v]))
    `PNA_ASSERT(
        inv_count_range,
        (left_q[v] <= ModelW'((1 << InflightW) - 3)) && (in_pipe[v] <= ModelW'((PipeLen + 1) / 2)))
  end


  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // How the commit sequence, the trie's sequencer and the harness models stand in every cycle.
  localparam logic [2:0] VerGuard = 3'd2;
  localparam logic [2:0] VerDone = 3'd6;
  localparam logic [3:0] UpInitRoot = 4'd0;
  localparam logic [3:0] UpInitAlloc = 4'd1;
  localparam logic [3:0] UpWalk = 4'd3;
  localparam logic [3:0] UpDone = 4'd11;
  localparam logic [3:0] UpBottom = 4'd5;
  localparam logic [3:0] UpPathCopy = 4'd7;
  localparam logic [3:0] UpRoot = 4'd8;
  localparam logic [3:0] UpRootWait = 4'd9;
  localparam logic [3:0] UpRelease = 4'd10;

  logic [3:0] up_state;
  logic [2:0] ver_state;
  logic [3:0] rt_state;
  logic [2:0] rl_state;
  logic [3:0] rebuild_state;
  logic [3:0] mk_state;
  logic       in_command;

  assign up_state = u_trie.u_update.state_q;
  assign ver_state = u_ver.state_q;
  assign rt_state = u_trie.u_root.state_q;
  assign rl_state = u_trie.u_release.state_q;
  assign rebuild_state = u_trie.u_rebuild.state_q;
  assign mk_state = u_trie.u_mknode.state_q;
  assign in_command = (up_state >= UpWalk) && (up_state <= UpDone);

  // Lookup cadence in the pipeline model
  `PNA_ASSERT(inv_pipe_cadence,
              ((pipe_valid_q & (pipe_valid_q >> 1)) == '0) && (lkup_last_q == pipe_valid_q[0]))

  // Commit sequence against the flip window and the counts
  `PNA_ASSERT(inv_window,
              (ver_state == VerGuard) ? (32'(window_q) == 32'(u_ver.guard_q)) : (window_q == '0))
  `PNA_ASSERT(
      inv_old_drained,
      (ver_state inside {VerIdle, VerReclaim, VerReclaimWait, VerDone}) -> ((in_pipe[!live_ver] == '0) && (left_q[!live_ver] == '0)))
  `PNA_ASSERT(inv_live_clean, !root_dirty_q[live_ver])
  `PNA_ASSERT(inv_old_clean_in_window, (window_q != '0) -> !root_dirty_q[!live_ver])

  // Commands run only between commits, on the half that is not live
  `PNA_ASSERT(inv_command_open, in_command == cmd_open_q)
  `PNA_ASSERT(inv_command_idle_ver,
              in_command -> ((ver_state == VerIdle) && (u_trie.u_update.pend_q != live_ver)))
  `PNA_ASSERT(
      inv_init_idle_ver,
      (up_state inside {UpInitRoot, UpInitAlloc}) -> ((ver_state == VerIdle) && !cmd_open_q))
  `PNA_ASSERT(
      inv_reclaim_pair,
      ((ver_state == VerReclaimWait) && !u_ver.sid_done_q) == (up_state inside {UpRcFree, UpRcCopy, UpRcDone}))
  `PNA_ASSERT(inv_reclaim_pulse, (ver_state == VerReclaim) -> (up_state == UpIdle))
  `PNA_ASSERT(inv_root_copy, (rt_state >= 4'd9) == (up_state == UpRcCopy))
  `PNA_ASSERT(inv_root_place, (rt_state inside {[4'd2 : 4'd8]}) == (up_state == UpRootWait))
  `PNA_ASSERT(inv_root_clear, (rt_state == 4'd0) -> (up_state == UpInitRoot))
  `PNA_ASSERT(inv_root_ver,
              (rt_state inside {[4'd2 : 4'd8]}) -> (u_trie.u_root.ver_q == u_trie.u_update.pend_q))
  `PNA_ASSERT(
      inv_release_scan,
      (rl_state inside {3'd1, 3'd2, 3'd6} || (rl_state == 3'd3 && u_trie.u_release.after_q == 3'd1)) -> ((up_state == UpRelease) || (up_state == UpRcFree)))
  `PNA_ASSERT(
      inv_release_pop,
      (rl_state inside {RlPopRd, RlPopCap} || (rl_state == 3'd3 && u_trie.u_release.after_q == RlPopRd)) -> (up_state == UpRcFree))
  `PNA_ASSERT(inv_release_after,
              (rl_state == 3'd3) -> (u_trie.u_release.after_q inside {3'd1, RlPopRd}))
  `PNA_ASSERT(inv_rebuild_caller, (rebuild_state != '0) -> (up_state inside {UpBottom, UpPathCopy}))
  `PNA_ASSERT(inv_mknode_caller, (mk_state != '0) -> (up_state == UpBottom))


  // Steps of a command against the sequencer
  logic [2:0] bt_state;
  logic [2:0] pc_state;
  logic       rebuild_active;
  logic       mk_active;

  assign bt_state = u_trie.u_update.u_bottom.state_q;
  assign pc_state = u_trie.u_update.u_pathcopy.state_q;
  assign rebuild_active = (rebuild_state != '0) || u_trie.u_update.u_bottom.rebuild_start_q ||
      u_trie.u_update.u_pathcopy.rebuild_start_q;
  assign mk_active = (mk_state != '0) || u_trie.u_update.u_bottom.mk_start_q;

  `PNA_ASSERT(inv_walk_step, (u_trie.u_walk.state_q != '0) -> (up_state == UpWalk))
  `PNA_ASSERT(inv_decide_step, (u_trie.u_update.u_decide.state_q != '0) -> (up_state == 4'd4))
  `PNA_ASSERT(inv_gather_step, (u_trie.u_update.u_gather.state_q != '0) -> (up_state == 4'd6))
  `PNA_ASSERT(inv_bottom_step, (bt_state != '0) -> (up_state == UpBottom))
  `PNA_ASSERT(inv_pathcopy_step, (pc_state != '0) -> (up_state == UpPathCopy))
  `PNA_ASSERT(
      inv_rebuild_call,
      rebuild_active == (((bt_state == 3'd3) && (up_state == UpBottom)) || ((pc_state == 3'd3) && (up_state == UpPathCopy))))
  `PNA_ASSERT(
      inv_rebuild_start_once,
      (3'(rebuild_state != '0) + 3'(u_trie.u_update.u_bottom.rebuild_start_q) + 3'(u_trie.u_update.u_pathcopy.rebuild_start_q)) <= 3'd1)
  `PNA_ASSERT(inv_mk_call, mk_active == (bt_state == 3'd1))
  `PNA_ASSERT(inv_mk_start_once, !((mk_state != '0) && u_trie.u_update.u_bottom.mk_start_q))

  // The command's prefix, and the level where the walk stops, which reaches no deeper than the prefix
  `PNA_ASSERT(
      inv_command_prefix,
      in_command -> ((32'(u_trie.u_update.pfx_q.len) >= MinLen) && (32'(u_trie.u_update.pfx_q.len) <= KeyW) && ((u_trie.u_update.pfx_q.key & ({KeyW{1'b1}} >> u_trie.u_update.pfx_q.len)) == '0) && (u_trie.u_walk.key_q == u_trie.u_update.pfx_q.key) && (u_trie.u_walk.len_q == u_trie.u_update.pfx_q.len)))
  `PNA_ASSERT(
      inv_walk_level,
      in_command -> ((32'(u_trie.u_walk.lvl_q) <= Levels + 1) && ((u_trie.u_walk.lvl_q != '0) -> (u_trie.u_walk.level_depth(
      u_trie.u_walk.lvl_q) <= u_trie.u_walk.len_q))))
  `PNA_ASSERT(
      inv_decide_level,
      (in_command && (up_state != UpWalk)) -> (u_trie.u_update.u_decide.kb_q == u_trie.u_walk.lvl_q))

  // Allocator requests against their callers
  logic rebuild_wait;
  logic mk_wait;
  logic rt_wait;
  logic rl_wait;

  assign rebuild_wait = rebuild_state == 4'd3;
  assign mk_wait = mk_state inside {4'd3, 4'd6, 4'd9};
  assign rt_wait = rt_state == 4'd4;
  assign rl_wait = rl_state == 3'd3;

  `PNA_ASSERT(inv_alloc_open, alloc_open_q == (rebuild_wait || mk_wait || rt_wait))

  // The stand-in allocator's request registers, in the proof only
`ifdef FORMAL
  `PNA_ASSERT(inv_alloc_busy,
              u_trie.u_alloc.busy_q == (rebuild_wait || mk_wait || rt_wait || rl_wait))
  `PNA_ASSERT(inv_alloc_kind, u_trie.u_alloc.busy_q -> (u_trie.u_alloc.free_q == rl_wait))
  `PNA_ASSERT(inv_alloc_one_caller,
              (3'(rebuild_wait) + 3'(mk_wait) + 3'(rt_wait) + 3'(rl_wait)) <= 3'd1)
  `PNA_ASSERT(
      inv_alloc_latched,
      alloc_open_q -> ((u_trie.u_alloc.bank_q == alloc_bank_q) && (u_trie.u_alloc.cls_q == alloc_cls_q)))
`endif

  // Block rebuild: the new block is the one taken, and every word it writes lies inside it
  logic       rebuild_after_alloc;
  logic [2:0] rebuild_cls;

  assign rebuild_after_alloc = rebuild_state inside {[4'd4 : 4'd12]};
  assign rebuild_cls = u_trie.u_rebuild.new_cls_q;

  `PNA_ASSERT(
      inv_rebuild_geometry,
      (rebuild_state inside {[4'd2 : 4'd12]}) -> ((u_trie.u_rebuild.new_size_q == u_trie.u_rebuild.new_size) && (u_trie.u_rebuild.new_nch_q == u_trie.u_rebuild.new_nch) && (u_trie.u_rebuild.new_cls_q == u_trie.u_rebuild.class_of(
      u_trie.u_rebuild.new_size_q))))
  `PNA_ASSERT(
      inv_rebuild_wait,
      rebuild_wait -> ((alloc_bank_q == u_trie.u_rebuild.bank_q) && (alloc_cls_q == rebuild_cls) && (u_trie.u_rebuild.new_size_q != '0)))
  `PNA_ASSERT(
      inv_rebuild_owned,
      rebuild_after_alloc -> ((u_trie.u_rebuild.new_size_q != '0) && ((u_trie.u_rebuild.base_q & ((AddrW'(1) << rebuild_cls) - 1'b1)) == '0) && (((AddrW + 1)'(u_trie.u_rebuild.base_q) + ((AddrW + 1)'(1) << rebuild_cls)) <= bank_depth(
      u_trie.u_rebuild.bank_q)) && (covers(u_trie.u_rebuild.bank_q, u_trie.u_rebuild.base_q,
                                           rebuild_cls) -> pending_q)))
  `PNA_ASSERT(
      inv_rebuild_rem,
      (rebuild_state inside {[4'd3 : 4'd8]}) -> ((u_trie.u_rebuild.rem_q & ~(u_trie.u_rebuild.leaf_q ? (u_trie.u_rebuild.new_hi_q ^ u_trie.u_rebuild.new_lo_q) : u_trie.u_rebuild.new_child)) == '0))
  `PNA_ASSERT(
      inv_rebuild_branch,
      (rebuild_state inside {[4'd5 : 4'd8]}) -> (u_trie.u_rebuild.rem_q[u_trie.u_rebuild.bb_q] && (u_trie.u_rebuild.sub_q -> (u_trie.u_rebuild.leaf_q && u_trie.u_rebuild.bb_two))))
  `PNA_ASSERT(inv_rebuild_next, (rebuild_state inside {4'd3, 4'd4}) -> !u_trie.u_rebuild.sub_q)
  `PNA_ASSERT(
      inv_rebuild_dst,
      (rebuild_state inside {[4'd6 : 4'd8]}) -> (u_trie.u_rebuild.dst_q == u_trie.u_rebuild.dst))
  `PNA_ASSERT(
      inv_rebuild_tail,
      (rebuild_state inside {[4'd10 : 4'd12]}) -> (!u_trie.u_rebuild.leaf_q && u_trie.u_rebuild.new_iv))

  // Subtree builder: each block is written only after it is taken, and inside it
  logic [      2:0] mk_leaf_cls;
  logic             mk_int;
  logic             mk_leaf;
  logic             mk_chain;
  logic [BankW-1:0] mk_bank;

  assign mk_leaf_cls = u_trie.u_mknode.class_of(LeafIdxW'(u_trie.u_mknode.below_count));
  assign mk_int = mk_state inside {4'd2, 4'd3, 4'd4};
  assign mk_leaf = mk_state inside {4'd5, 4'd6, 4'd7};
  assign mk_chain = mk_state inside {4'd9, 4'd10};
  assign mk_bank  = mk_int ? BankW'(u_trie.u_mknode.lvl_q) + 1'b1 :
      mk_leaf ? BankW'(LeafBank) : BankW'(u_trie.u_mknode.lvl_q);

  `PNA_ASSERT(inv_mk_bank, (mk_int || mk_leaf || mk_chain) -> (u_trie.u_mknode.bank_q == mk_bank))
  `PNA_ASSERT(
      inv_mk_wait,
      mk_wait -> ((alloc_bank_q == mk_bank) && (alloc_cls_q == (mk_leaf ? mk_leaf_cls : 3'd0))))
  `PNA_ASSERT(
      inv_mk_leaf,
      mk_leaf -> ((u_trie.u_mknode.below_count != '0) && ((mk_state == 4'd7) -> (u_trie.u_mknode.wr_q < u_trie.u_mknode.below_count)) && ((mk_state == 4'd6) -> (u_trie.u_mknode.wr_q == '0))))
  `PNA_ASSERT(
      inv_mk_owned,
      (mk_state inside {4'd4, 4'd7, 4'd10}) -> (((u_trie.u_mknode.base_q & ((AddrW'(1) << (mk_leaf ? mk_leaf_cls : 3'd0)) - 1'b1)) == '0) && (((AddrW + 1)'(u_trie.u_mknode.base_q) + ((AddrW + 1)'(1) << (mk_leaf ? mk_leaf_cls : 3'd0))) <= bank_depth(
      mk_bank)) && (covers(mk_bank, u_trie.u_mknode.base_q, mk_leaf ? mk_leaf_cls : 3'd0
      ) -> pending_q)))

  // Root entry: the new node or bucket is written only after it is taken, and inside it
  logic [BankW-1:0] rt_bank;
  logic [      2:0] rt_cls;

  assign rt_bank = u_trie.u_root.new_bank;
  assign rt_cls  = u_trie.u_root.new_cls;

  `PNA_ASSERT(
      inv_rt_kind,
      (rt_state inside {[4'd2 : 4'd5]}) -> ((u_trie.u_root.kind_q != 2'd3) && ((u_trie.u_root.kind_q == 2'd1) -> (u_trie.u_root.cnt_q != '0))))
  `PNA_ASSERT(
      inv_rt_wait,
      rt_wait -> ((alloc_bank_q == rt_bank) && (alloc_cls_q == rt_cls) && (u_trie.u_root.kind_q != '0)))
  `PNA_ASSERT(
      inv_rt_word,
      (rt_state inside {[4'd2 : 4'd5]}) -> (u_trie.u_root.word_q -> ((u_trie.u_root.kind_q == 2'd1) && (u_trie.u_root.cnt_q[1]))))
  `PNA_ASSERT(
      inv_rt_owned,
      (rt_state == 4'd5) -> ((u_trie.u_root.kind_q != '0) && ((u_trie.u_root.ptr_q & ((AddrW'(1) << rt_cls) - 1'b1)) == '0) && (((AddrW + 1)'(u_trie.u_root.ptr_q) + ((AddrW + 1)'(1) << rt_cls)) <= bank_depth(
      rt_bank)) && (covers(rt_bank, u_trie.u_root.ptr_q, rt_cls) -> pending_q)))
  `PNA_ASSERT(
      inv_rt_place_bucket,
      (up_state inside {UpPathCopy, UpRoot, UpRootWait}) -> ((u_trie.u_update.rep_q == 2'd1) -> (u_trie.u_update.rep_cnt_q != '0)))

  // A collapsing node hands at most three prefixes up, so the bucket count never wraps. With any
  // leaf words read, every leaf may be kept, which is one more than the decision counted.
  logic [2:0] ga_state;
  logic [3:0] ga_left;

  assign ga_state = u_trie.u_update.u_gather.state_q;
  assign ga_left = 4'(u_trie.u_update.rep_cnt_q) +
      4'(u_trie.u_update.u_gather.bot_lw_i - LeafIdxW'(u_trie.u_update.u_gather.gi_q)) +
      4'(u_trie.u_update.u_gather.popcount(
      {1'b0, u_trie.u_update.u_gather.wrem_q}
  )) + 4'(ga_state == 3'd5);

  `PNA_ASSERT(
      inv_gather_route,
      (up_state == 4'd6) -> (u_trie.u_update.u_decide.gather && (u_trie.u_update.u_decide.route == 3'd6)))
  `PNA_ASSERT(
      inv_gather_count,
      (up_state == 4'd6) -> ((ga_state != '0) && (LeafIdxW'(u_trie.u_update.u_gather.gi_q) <= u_trie.u_update.u_gather.bot_lw_i) && ((ga_state >= 3'd4) -> (LeafIdxW'(u_trie.u_update.u_gather.gi_q) == u_trie.u_update.u_gather.bot_lw_i)) && (ga_left <= 4'd3)))

  // ---------------------------------------------------------------------------
  // REACHED STATES
  // ---------------------------------------------------------------------------
  `PNA_COVER(cover_watched_write, watched_write)
  `PNA_COVER(cover_root_write, root_write && (up_state == UpRootWait))
  `PNA_COVER(cover_root_copy, root_write && (up_state == UpRcCopy))
  `PNA_COVER(cover_reclaim_pop, u_trie.l_al_req && (up_state == UpRcFree))
  `PNA_COVER(cover_old_lookup, lkup_valid_i && (lkup_ver_i != live_ver))
  `PNA_COVER(cover_shared_given_back, given_back && shared_q)

endmodule
