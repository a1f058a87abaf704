// Command engine of the trie: copy-on-write inserts and deletes, root table reclaim and the reset walk.
module pna_sid_lpm_update #(
    parameter int unsigned KeyW = 64,
    parameter int unsigned RootBits = 9,
    parameter int unsigned Stride = 5,
    parameter int unsigned Levels = 11,
    parameter int unsigned DataW = 2,
    parameter int unsigned NPtrW = 10,
    parameter int unsigned LPtrW = 13,
    parameter int unsigned NodeW = 94,
    parameter int unsigned LeafW = 64,
    parameter int unsigned RtW = 16,
    parameter int unsigned AccW = 94,
    parameter int unsigned BankW = 4,
    parameter int unsigned AddrW = 13,
    parameter int unsigned MaxPrefixes = 4096,
    parameter int unsigned DeferDepth = 256,
    localparam int unsigned FanW = 1 << Stride,
    localparam int unsigned NodeFmtW = 2 * FanW + NPtrW + LPtrW + DataW + 5,
    localparam int unsigned IntFmtW = (FanW - 1) * (DataW + 1) + 1,
    localparam int unsigned PfxW = KeyW + $clog2(KeyW + 1) + DataW,
    localparam int unsigned LvlW = $clog2(Levels + 2),
    localparam int unsigned KLenW = $clog2(KeyW + 1),
    localparam int unsigned CountW = $clog2(MaxPrefixes + 1),
    localparam int unsigned DeferW = $clog2(DeferDepth + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

    // Commands into the pending version
    input  logic             cmd_valid_i,
    output logic             cmd_ready_o,
    input  logic             cmd_del_i,
    input  logic [ KeyW-1:0] cmd_key_i,      // bits past the length are zero
    input  logic [KLenW-1:0] cmd_len_i,
    input  logic [DataW-1:0] cmd_data_i,
    output logic             done_valid_o,
    output logic [      1:0] done_status_o,
    output logic             reserve_o,      // an insert runs: keep the reserve for deletes

    input  logic live_ver_i,
    input  logic reclaim_i,
    output logic reclaim_done_o,

    // Path walk
    output logic                             wk_start_o,
    output logic [   KeyW-1:0]               wk_key_o,
    output logic [  KLenW-1:0]               wk_len_o,
    output logic                             wk_ver_o,
    input  logic                             wk_done_i,
    input  logic [    RtW-1:0]               wk_rt_i,
    input  logic [   Levels:1][NodeFmtW-1:0] wk_path_i,
    input  logic [   Levels:1]               wk_path_priv_i,
    input  logic [   LvlW-1:0]               wk_bottom_i,
    input  logic [IntFmtW-1:0]               wk_intw_i,
    input  logic [        1:0]               wk_bucket_n_i,
    input  logic [        1:0][   LeafW-1:0] wk_bucket_i,

    // Block rebuild
    output logic                           rebuild_start_o,
    output logic                           rebuild_leaf_o,
    output logic [    LvlW-1:0]            rebuild_level_o,
    output logic [NodeFmtW-1:0]            rebuild_cur_o,
    output logic [    FanW-1:0]            rebuild_old_hi_o,
    output logic [    FanW-1:0]            rebuild_old_lo_o,
    output logic [    FanW-1:0]            rebuild_new_hi_o,
    output logic [    FanW-1:0]            rebuild_new_lo_o,
    output logic                           rebuild_tgt_v_o,
    output logic [  Stride-1:0]            rebuild_tgt_o,
    output logic [NodeFmtW-1:0]            rebuild_tgt_node_o,
    output logic [         1:0][LeafW-1:0] rebuild_tgt_leaf_o,
    output logic                           rebuild_wmode_o,
    output logic                           rebuild_wnew_v_o,
    output logic [ IntFmtW-1:0]            rebuild_wnew_o,
    input  logic                           rebuild_done_i,
    input  logic                           rebuild_fail_i,
    input  logic [NodeFmtW-1:0]            rebuild_cur_i,

    // Subtree builder
    output logic                          mk_start_o,
    output logic [    LvlW-1:0]           mk_top_o,
    output logic [         2:0][PfxW-1:0] mk_pfx_o,
    output logic                          mk_fb_v_o,
    output logic [   DataW-1:0]           mk_fb_d_o,
    input  logic                          mk_done_i,
    input  logic                          mk_fail_i,
    input  logic [NodeFmtW-1:0]           mk_node_i,

    // Release of the blocks taken and replaced
    output logic              rl_clear_o,
    output logic              rl_accept_o,
    output logic              rl_reject_o,
    output logic              rl_reclaim_o,
    input  logic              rl_done_i,
    input  logic [DeferW-1:0] rl_defer_count_i,
    output logic              jnl_valid_o,
    output logic              jnl_new_o,
    output logic [ BankW-1:0] jnl_bank_o,
    output logic [ AddrW-1:0] jnl_ptr_o,
    output logic [       2:0] jnl_cls_o,
    output logic              jnl_priv_o,

    // Allocator
    output logic al_init_o,
    input  logic al_busy_i,

    // Root tables
    output logic                           rt_place_o,
    output logic                           rt_ver_o,
    output logic [RootBits-1:0]            rt_idx_o,
    output logic [     RtW-1:0]            rt_old_o,
    output logic                           rt_old_node_o,
    output logic [         1:0]            rt_kind_o,
    output logic [         1:0]            rt_cnt_o,
    output logic [NodeFmtW-1:0]            rt_node_o,
    output logic [         1:0][LeafW-1:0] rt_leaf_o,
    output logic                           rt_copy_o,
    input  logic                           rt_busy_i,
    input  logic                           rt_done_i,
    input  logic                           rt_fail_i,

    output logic             acc_req_o,
    output logic             acc_we_o,
    output logic [BankW-1:0] acc_bank_o,
    output logic [AddrW-1:0] acc_addr_o,
    output logic [ AccW-1:0] acc_wdata_o,
    input  logic             acc_gnt_i,
    input  logic             acc_rvalid_i,
    input  logic [ AccW-1:0] acc_rdata_i,

    output logic [CountW-1:0] count_o
);

  `include "pna_assert.svh"
  `include "pna_sid_lpm_types.svh"

  localparam int unsigned WordsW = Stride + 2;

  if (NodeFmtW != $bits(
          node_t
      ) || IntFmtW != $bits(
          intw_t
      ) || PfxW != $bits(
          pfx_t
      ) || LvlW != LevelW || NodeW != NodeBits || LeafW != LeafBits ||
          RtW != RtBits) begin : g_width_check
    $error("pna_sid_lpm_update: port widths do not match the word formats");
  end

  // Each step of a command runs in a module of its own and reports done; the sequencer waits for it
  typedef enum logic [3:0] {
    StInitRoot,
    StInitAlloc,
    StIdle,
    StWalk,
    StDecide,
    StBottom,
    StGather,
    StPathCopy,
    StRoot,
    StRootWait,
    StRelease,
    StDone,
    StRcFree,
    StRcCopy,
    StRcDone
  } state_e;

  state_e state_q, state_d;

  // COMMAND
  logic del_q;
  pfx_t pfx_q;
  logic pend_q;
  stat_e stat_q, stat_d;
  logic [CountW-1:0] count_q, count_d;
  logic [RootBits-1:0] idx;

  assign idx = pfx_q.key[KeyW-1-:RootBits];

  // REPLACEMENT
  // What replaces the branch of the node one level up, handed from step to step up to the root entry.
  rep_e rep_q, rep_d;
  logic [1:0] rep_cnt_q, rep_cnt_d;
  pfx_t [1:0] rep_pfx_q, rep_pfx_d;
  node_t rep_node_q, rep_node_d;
  logic [LvlW-1:0] lvl_q, lvl_d;  // level of the node that takes it

  // WALK RESULT
  rt_t             rt;
  logic [LvlW-1:0] kb;  // bottom level, from the decision

  assign rt = rt_t'(wk_rt_i);

  // STEPS
  logic dc_start, dc_done, dc_int;
  stat_e dc_status;
  route_e dc_route;
  logic [2:0] dc_route_bits;
  logic [1:0] dc_status_bits;
  logic [NodeFmtW-1:0] dc_bot;
  logic [WordsW-1:0] dc_bot_lw;
  logic [Stride-1:0] dc_branch;
  logic [Fan-1:0] dc_new_hi, dc_new_lo;
  intw_t dc_wnew;
  logic [1:0] dc_rep_cnt;
  pfx_t [1:0] dc_rep_pfx;
  pfx_t [2:0] dc_mk_pfx;
  logic [DataW:0] dc_mk_fb;

  assign dc_start  = state_q == StWalk && wk_done_i;
  assign dc_status = stat_e'(dc_status_bits);
  assign dc_route  = route_e'(dc_route_bits);

  pna_sid_lpm_decide #(
      .KeyW       (KeyW),
      .RootBits   (RootBits),
      .Stride     (Stride),
      .Levels     (Levels),
      .DataW      (DataW),
      .NPtrW      (NPtrW),
      .LPtrW      (LPtrW),
      .LeafW      (LeafW),
      .MaxPrefixes(MaxPrefixes),
      .DeferDepth (DeferDepth)
  ) u_decide (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (dc_start),
      .done_o       (dc_done),
      .del_i        (del_q),
      .pfx_i        (pfx_q),
      .count_i      (count_q),
      .defer_count_i(rl_defer_count_i),
      .path_i       (wk_path_i),
      .path_priv_i  (wk_path_priv_i),
      .bottom_i     (wk_bottom_i),
      .intw_i       (wk_intw_i),
      .bucket_n_i   (wk_bucket_n_i),
      .bucket_i     (wk_bucket_i),
      .status_o     (dc_status_bits),
      .route_o      (dc_route_bits),
      .level_o      (kb),
      .bot_o        (dc_bot),
      .bot_lw_o     (dc_bot_lw),
      .branch_o     (dc_branch),
      .new_hi_o     (dc_new_hi),
      .new_lo_o     (dc_new_lo),
      .wnew_o       (dc_wnew),
      .int_o        (dc_int),
      .rep_cnt_o    (dc_rep_cnt),
      .rep_pfx_o    (dc_rep_pfx),
      .mk_pfx_o     (dc_mk_pfx),
      .mk_fb_o      (dc_mk_fb)
  );

  // Bottom node
  logic bt_start, bt_done, bt_fail, bt_node_valid, bt_rebuild_start;
  logic [NodeFmtW-1:0] bt_node;
  rebuild_req_t bt_rebuild_req;

  assign bt_start = dc_done && dc_route inside {RouteRootNode, RouteInt, RouteNewNode, RouteBucket};

  pna_sid_lpm_bottom #(
      .KeyW    (KeyW),
      .RootBits(RootBits),
      .Stride  (Stride),
      .Levels  (Levels),
      .DataW   (DataW),
      .NPtrW   (NPtrW),
      .LPtrW   (LPtrW)
  ) u_bottom (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (bt_start),
      .route_i        (dc_route_bits),
      .level_i        (kb),
      .bot_i          (dc_bot),
      .branch_i       (dc_branch),
      .new_hi_i       (dc_new_hi),
      .new_lo_i       (dc_new_lo),
      .mk_pfx_i       (dc_mk_pfx),
      .mk_fb_i        (dc_mk_fb),
      .done_o         (bt_done),
      .fail_o         (bt_fail),
      .node_valid_o   (bt_node_valid),
      .node_o         (bt_node),
      .rebuild_start_o(bt_rebuild_start),
      .rebuild_req_o  (bt_rebuild_req),
      .rebuild_done_i (rebuild_done_i),
      .rebuild_fail_i (rebuild_fail_i),
      .rebuild_cur_i  (rebuild_cur_i),
      .mk_start_o     (mk_start_o),
      .mk_top_o       (mk_top_o),
      .mk_pfx_o       (mk_pfx_o),
      .mk_fb_v_o      (mk_fb_v_o),
      .mk_fb_d_o      (mk_fb_d_o),
      .mk_done_i      (mk_done_i),
      .mk_fail_i      (mk_fail_i),
      .mk_node_i      (mk_node_i)
  );

  // Gather
  logic ga_start, ga_done, ga_push;
  pfx_t ga_pfx;
  logic ga_jnl_valid, ga_jnl_priv;
  logic [BankW-1:0] ga_jnl_bank;
  logic [AddrW-1:0] ga_jnl_ptr;
  logic [2:0] ga_jnl_cls;

  assign ga_start = dc_done && dc_route == RouteGather;

  pna_sid_lpm_gather #(
      .KeyW    (KeyW),
      .RootBits(RootBits),
      .Stride  (Stride),
      .Levels  (Levels),
      .DataW   (DataW),
      .NPtrW   (NPtrW),
      .LPtrW   (LPtrW),
      .LeafW   (LeafW),
      .AccW    (AccW),
      .BankW   (BankW),
      .AddrW   (AddrW)
  ) u_gather (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (ga_start),
      .pfx_i       (pfx_q),
      .del_int_i   (dc_int),
      .level_i     (kb),
      .bot_i       (dc_bot),
      .bot_lw_i    (dc_bot_lw),
      .wnew_i      (dc_wnew),
      .done_o      (ga_done),
      .push_o      (ga_push),
      .push_pfx_o  (ga_pfx),
      .acc_req_o   (acc_req_o),
      .acc_bank_o  (acc_bank_o),
      .acc_addr_o  (acc_addr_o),
      .acc_gnt_i   (acc_gnt_i),
      .acc_rvalid_i(acc_rvalid_i),
      .acc_rdata_i (acc_rdata_i),
      .jnl_valid_o (ga_jnl_valid),
      .jnl_bank_o  (ga_jnl_bank),
      .jnl_ptr_o   (ga_jnl_ptr),
      .jnl_cls_o   (ga_jnl_cls),
      .jnl_priv_o  (ga_jnl_priv)
  );

  // Path copy
  logic pc_start, pc_done, pc_fail, pc_root, pc_removed, pc_rebuild_start;
  logic [NodeFmtW-1:0] pc_node;
  rebuild_req_t pc_rebuild_req;
  logic pc_jnl_valid, pc_jnl_priv;
  logic [BankW-1:0] pc_jnl_bank;
  logic [AddrW-1:0] pc_jnl_ptr;

  pna_sid_lpm_pathcopy #(
      .KeyW    (KeyW),
      .RootBits(RootBits),
      .Stride  (Stride),
      .Levels  (Levels),
      .DataW   (DataW),
      .NPtrW   (NPtrW),
      .LPtrW   (LPtrW),
      .BankW   (BankW),
      .AddrW   (AddrW)
  ) u_pathcopy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (pc_start),
      .level_i        (lvl_q),
      .key_i          (pfx_q.key),
      .path_i         (wk_path_i),
      .path_priv_i    (wk_path_priv_i),
      .rep_i          (rep_q),
      .rep_cnt_i      (rep_cnt_q),
      .done_o         (pc_done),
      .fail_o         (pc_fail),
      .root_o         (pc_root),
      .removed_o      (pc_removed),
      .node_o         (pc_node),
      .rebuild_start_o(pc_rebuild_start),
      .rebuild_req_o  (pc_rebuild_req),
      .rebuild_done_i (rebuild_done_i),
      .rebuild_fail_i (rebuild_fail_i),
      .rebuild_cur_i  (rebuild_cur_i),
      .jnl_valid_o    (pc_jnl_valid),
      .jnl_bank_o     (pc_jnl_bank),
      .jnl_ptr_o      (pc_jnl_ptr),
      .jnl_priv_o     (pc_jnl_priv)
  );

  // SEQUENCER
  always_comb begin
    state_d        = state_q;
    stat_d         = stat_q;
    count_d        = count_q;
    lvl_d          = lvl_q;
    rep_d          = rep_q;
    rep_cnt_d      = rep_cnt_q;
    rep_pfx_d      = rep_pfx_q;
    rep_node_d     = rep_node_q;
    pc_start       = 1'b0;

    al_init_o      = 1'b0;
    rt_place_o     = 1'b0;
    rt_copy_o      = 1'b0;
    wk_start_o     = 1'b0;
    rl_clear_o     = 1'b0;
    rl_accept_o    = 1'b0;
    rl_reject_o    = 1'b0;
    rl_reclaim_o   = 1'b0;
    done_valid_o   = 1'b0;
    reclaim_done_o = 1'b0;

    unique case (state_q)
      // RESET WALK
      // Both root tables are cleared; then the allocator threads its free lists.
      StInitRoot: begin
        if (!rt_busy_i) begin
          al_init_o = 1'b1;
          state_d   = StInitAlloc;
        end
      end

      StInitAlloc: begin
        if (!al_busy_i) begin
          state_d = StIdle;
        end
      end

      StIdle: begin
        if (reclaim_i) begin
          rl_reclaim_o = 1'b1;
          state_d      = StRcFree;
        end else if (cmd_valid_i) begin
          rl_clear_o = 1'b1;
          wk_start_o = 1'b1;
          state_d    = StWalk;
        end
      end

      // WALK AND DECIDE
      StWalk: begin
        if (wk_done_i) begin
          state_d = StDecide;
        end
      end

      StDecide: begin
        if (dc_done) begin
          stat_d    = dc_status;
          rep_pfx_d = dc_rep_pfx;
          rep_cnt_d = dc_rep_cnt;
          unique case (dc_route)
            RouteReject: state_d = StDone;
            RouteRoot: begin
              rep_d   = (dc_rep_cnt == '0) ? RepEmpty : RepBucket;
              state_d = StRoot;
            end
            RouteGather: state_d = StGather;
            default: state_d = StBottom;
          endcase
        end
      end

      // BOTTOM NODE
      StBottom: begin
        if (bt_node_valid) begin
          rep_node_d = bt_node;
          rep_d      = RepNode;
        end
        if (bt_done) begin
          rl_reject_o = bt_fail;
          stat_d      = bt_fail ? StatFull : stat_q;
          if (bt_fail) begin
            state_d = StRelease;
          end else if (kb == '0) begin
            state_d = StRoot;
          end else begin
            lvl_d    = kb - 1'b1;
            pc_start = 1'b1;
            state_d  = StPathCopy;
          end
        end
      end

      // GATHER
      StGather: begin
        if (ga_push) begin
          rep_pfx_d[rep_cnt_q[0]] = ga_pfx;
          rep_cnt_d               = rep_cnt_q + 1'b1;
        end
        if (ga_done) begin
          rep_d    = (rep_cnt_q == '0) ? RepEmpty : RepBucket;
          lvl_d    = kb - 1'b1;
          pc_start = 1'b1;
          state_d  = StPathCopy;
        end
      end

      // PATH COPY
      // One node per call, from the level above the bottom up to level 1, then one more call at level 0.
      StPathCopy: begin
        if (pc_done) begin
          rl_reject_o = pc_fail;
          stat_d      = pc_fail ? StatFull : stat_q;
          if (pc_fail) begin
            state_d = StRelease;
          end else if (pc_root) begin
            state_d = StRoot;
          end else begin
            if (!pc_removed) begin
              rep_node_d = pc_node;
              rep_d      = RepNode;
            end
            lvl_d    = lvl_q - 1'b1;
            pc_start = 1'b1;
          end
        end
      end

      // ROOT ENTRY
      StRoot: begin
        rt_place_o = 1'b1;
        state_d    = StRootWait;
      end

      StRootWait: begin
        if (rt_done_i) begin
          rl_accept_o = !rt_fail_i;
          rl_reject_o = rt_fail_i;
          stat_d      = rt_fail_i ? StatFull : stat_q;
          state_d     = StRelease;
        end
      end

      // RELEASE
      StRelease: begin
        if (rl_done_i) begin
          if (stat_q == StatOk) begin
            count_d = del_q ? count_q - 1'b1 : count_q + 1'b1;
          end
          state_d = StDone;
        end
      end

      StDone: begin
        done_valid_o = 1'b1;
        state_d      = StIdle;
      end

      // RECLAIM
      // Blocks of the drained version are freed, then the pending root table restarts as a copy of the live one.
      StRcFree: begin
        if (rl_done_i) begin
          rt_copy_o = 1'b1;
          state_d   = StRcCopy;
        end
      end

      StRcCopy: begin
        if (rt_done_i) begin
          state_d = StRcDone;
        end
      end

      StRcDone: begin
        reclaim_done_o = 1'b1;
        state_d        = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StInitRoot;
      stat_q    <= StatOk;
      count_q   <= '0;
      lvl_q     <= '0;
      rep_q     <= RepEmpty;
      rep_cnt_q <= '0;
      del_q     <= 1'b0;
      pend_q    <= 1'b1;
    end else begin
      state_q   <= state_d;
      stat_q    <= stat_d;
      count_q   <= count_d;
      lvl_q     <= lvl_d;
      rep_q     <= rep_d;
      rep_cnt_q <= rep_cnt_d;
      if (state_q == StIdle && cmd_valid_i && !reclaim_i) begin
        del_q  <= cmd_del_i;
        pend_q <= !live_ver_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rep_pfx_q  <= rep_pfx_d;
    rep_node_q <= rep_node_d;
    if (state_q == StIdle && cmd_valid_i && !reclaim_i) begin
      pfx_q.key  <= cmd_key_i;
      pfx_q.len  <= cmd_len_i;
      pfx_q.data <= cmd_data_i;
    end
  end

  // OUTPUTS
  assign wk_key_o = cmd_key_i;
  assign wk_len_o = cmd_len_i;
  assign wk_ver_o = !live_ver_i;

  // The block rebuild serves the bottom node and the path copy, which call it one at a time
  rebuild_req_t rebuild_req;

  assign rebuild_req        = (state_q == StPathCopy) ? pc_rebuild_req : bt_rebuild_req;
  assign rebuild_leaf_o     = rebuild_req.leaf;
  assign rebuild_level_o    = rebuild_req.level;
  assign rebuild_cur_o      = rebuild_req.cur;
  assign rebuild_old_hi_o   = rebuild_req.old_hi;
  assign rebuild_old_lo_o   = rebuild_req.old_lo;
  assign rebuild_new_hi_o   = rebuild_req.new_hi;
  assign rebuild_new_lo_o   = rebuild_req.new_lo;
  assign rebuild_tgt_v_o    = rebuild_req.tgt_v;
  assign rebuild_tgt_o      = rebuild_req.tgt;
  assign rebuild_wmode_o    = rebuild_req.wmode;

  assign rebuild_start_o    = bt_rebuild_start || pc_rebuild_start;
  assign rebuild_tgt_node_o = rep_node_q;
  assign rebuild_tgt_leaf_o = {leaf_word(rep_pfx_q[1]), leaf_word(rep_pfx_q[0])};
  assign rebuild_wnew_v_o   = dc_wnew.ibm != '0;
  assign rebuild_wnew_o     = dc_wnew;

  // Journal entries of the gather and of the path copy
  always_comb begin
    jnl_valid_o = ga_jnl_valid || pc_jnl_valid;
    jnl_new_o   = 1'b0;
    jnl_bank_o  = ga_jnl_bank;
    jnl_ptr_o   = ga_jnl_ptr;
    jnl_cls_o   = ga_jnl_cls;
    jnl_priv_o  = ga_jnl_priv;
    if (pc_jnl_valid) begin
      jnl_bank_o = pc_jnl_bank;
      jnl_ptr_o  = pc_jnl_ptr;
      jnl_cls_o  = '0;
      jnl_priv_o = pc_jnl_priv;
    end
  end

  // The gather only reads
  assign acc_we_o = 1'b0;
  assign acc_wdata_o = '0;

  assign rt_ver_o = pend_q;
  assign rt_idx_o = idx;
  assign rt_old_o = rt;
  assign rt_old_node_o = kb != '0;
  assign rt_kind_o = (rep_q == RepNode) ? 2'd2 : (rep_q == RepBucket) ? 2'd1 : 2'd0;
  assign rt_cnt_o = rep_cnt_q;
  assign rt_node_o = rep_node_q;
  assign rt_leaf_o = {leaf_word(rep_pfx_q[1]), leaf_word(rep_pfx_q[0])};

  assign init_busy_o = state_q == StInitRoot || state_q == StInitAlloc;
  assign cmd_ready_o = state_q == StIdle && !reclaim_i;
  assign done_status_o = stat_q;
  assign reserve_o = !del_q && state_q != StIdle && state_q != StInitRoot && state_q != StInitAlloc;
  assign count_o = count_q;

  // The root kind and the read valid are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{rt.kind, acc_rvalid_i};

  // ASSERTIONS
  `PNA_ASSERT(bucket_fits,
              state_q == StRoot && rep_q == RepBucket |-> rep_cnt_q inside {2'd1, 2'd2})
  `PNA_ASSERT(gather_fits, ga_done |-> rep_cnt_q != 2'd3)
  `PNA_ASSERT(count_in_range, 32'(count_q) <= MaxPrefixes)
  `PNA_ASSERT(cmd_held, (cmd_valid_i && !cmd_ready_o) |=> cmd_valid_i)
  `PNA_ASSERT(decide_done_expected, dc_done |-> state_q == StDecide)
  `PNA_ASSERT(bottom_done_expected, bt_done |-> state_q == StBottom)
  `PNA_ASSERT(gather_done_expected, ga_done |-> state_q == StGather)
  `PNA_ASSERT(path_copy_done_expected, pc_done |-> state_q == StPathCopy)
  `PNA_ASSERT(one_rebuild_caller, !(bt_rebuild_start && pc_rebuild_start))

endmodule
