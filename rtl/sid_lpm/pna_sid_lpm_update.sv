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
    output logic                           rb_start_o,
    output logic                           rb_leaf_o,
    output logic [    LvlW-1:0]            rb_level_o,
    output logic [NodeFmtW-1:0]            rb_cur_o,
    output logic [    FanW-1:0]            rb_old_hi_o,
    output logic [    FanW-1:0]            rb_old_lo_o,
    output logic [    FanW-1:0]            rb_new_hi_o,
    output logic [    FanW-1:0]            rb_new_lo_o,
    output logic                           rb_tgt_v_o,
    output logic [  Stride-1:0]            rb_tgt_o,
    output logic [NodeFmtW-1:0]            rb_tgt_node_o,
    output logic [         1:0][LeafW-1:0] rb_tgt_leaf_o,
    output logic                           rb_wmode_o,
    output logic                           rb_wnew_v_o,
    output logic [ IntFmtW-1:0]            rb_wnew_o,
    input  logic                           rb_done_i,
    input  logic                           rb_fail_i,
    input  logic [NodeFmtW-1:0]            rb_cur_i,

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

  localparam int unsigned LeafBank = Levels + 2;
  localparam int unsigned MaxOld = 2 * Levels + 4;  // blocks one command can replace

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

  typedef enum logic [1:0] {
    StatOk       = 2'd0,
    StatDup      = 2'd1,
    StatNotFound = 2'd2,
    StatFull     = 2'd3
  } stat_e;

  // What replaces the branch of the current node in its parent
  typedef enum logic [1:0] {
    RepEmpty,
    RepBucket,
    RepNode
  } rep_e;

  typedef enum logic [4:0] {
    StInitRoot,
    StInitAlloc,
    StIdle,
    StWalk,
    StBottom,
    StDecide,
    StRbWait,
    StMkWait,
    StBotLeaf,
    StBotChild,
    StBotDone,
    StGatherRd,
    StGatherCap,
    StGatherInt,
    StGatherPfx,
    StGatherJnl,
    StUpRd,
    StUp,
    StUpLeaf,
    StUpDone,
    StRoot,
    StRootWait,
    StRelease,
    StDone,
    StRcFree,
    StRcCopy,
    StRcDone
  } state_e;

  state_e state_q, state_d;
  state_e next_q, next_d;  // continuation after a sub-engine call

  // COMMAND
  logic del_q;
  pfx_t pfx_q;
  logic pend_q;
  stat_e stat_q, stat_d;
  logic [RootBits-1:0] idx;

  assign idx = pfx_q.key[KeyW-1-:RootBits];

  // BUILD STATE
  logic [LvlW-1:0] lvl_q, lvl_d;
  node_t cur_q, cur_d;
  rep_e rep_q, rep_d;
  logic [1:0] rep_cnt_q, rep_cnt_d;
  pfx_t [1:0] rep_pfx_q, rep_pfx_d;
  node_t rep_node_q, rep_node_d;
  intw_t wnew_q, wnew_d;
  logic [IntW-1:0] wrem_q, wrem_d;  // internal prefixes still to gather
  logic [1:0] gi_q, gi_d;
  logic gdel_q, gdel_d;  // gathering skips the deleted leaf
  logic gjnl_q, gjnl_d;
  logic [Fan-1:0] old_hi_q, old_hi_d, old_lo_q, old_lo_d;
  logic [Fan-1:0] new_hi_q, new_hi_d, new_lo_q, new_lo_d;
  logic [CountW-1:0] count_q, count_d;

  // Sub-engine requests
  logic rb_start_q, rb_start_d;
  logic rb_leaf_q, rb_leaf_d;
  logic rb_tgt_v_q, rb_tgt_v_d;
  logic rb_wmode_q, rb_wmode_d;
  logic [LvlW-1:0] rb_level_q, rb_level_d;
  logic [Stride-1:0] rb_tgt_q, rb_tgt_d;
  leaf_t [1:0] rb_leaf_w_q, rb_leaf_w_d;
  logic mk_start_q, mk_start_d;
  pfx_t [2:0] mk_pfx_q, mk_pfx_d;
  logic [LvlW-1:0] mk_top_q, mk_top_d;
  logic [DataW:0] mk_fb_q, mk_fb_d;

  // Node taken from a block of the live version loses its private flags
  function automatic node_t owned(input node_t n, input logic priv);
    node_t o;
    o = n;
    if (!priv) begin
      o.cpriv = 1'b0;
      o.lpriv = 1'b0;
    end
    return o;
  endfunction

  function automatic leaf_t leaf_word(input pfx_t p);
    return leaf_pack(p.key[LowKeyW-1:0], p.len, p.data);
  endfunction

  function automatic logic same_pfx(input logic [KeyW-1:0] key_a, input logic [LenW-1:0] len_a,
                                    input logic [KeyW-1:0] key_b, input logic [LenW-1:0] len_b);
    return key_a == key_b && len_a == len_b;
  endfunction

  // WALK RESULT
  rt_t              rt;
  node_t [Levels:1] path;
  logic  [LvlW-1:0] kb;
  intw_t            wbot;
  logic  [     1:0] qn;
  leaf_t [     1:0] qraw;

  assign rt   = rt_t'(wk_rt_i);
  assign path = wk_path_i;
  assign kb   = wk_bottom_i;
  assign wbot = intw_t'(wk_intw_i);
  assign qn   = wk_bucket_n_i;
  assign qraw = wk_bucket_i;

  // DECISION INPUTS
  // The bottom node and its counts are registered before the decision, which keeps the path mux and
  // the popcounts off the decision and off the bank request of the gather.
  logic  [    LvlW-1:0] kb_node;
  node_t                bot_in;
  node_t                bot_q;  // bottom node, owned
  node_t                bot;
  logic  [LeafIdxW-1:0] bot_lw_q;
  logic  [   RankW-1:0] bot_nch_q;
  logic  [   RankW-1:0] wcount_q;  // internal prefixes of the bottom node
  logic  [    LenW-1:0] bot_depth;
  logic                 is_int;
  logic  [  Stride-1:0] bot_branch;
  logic  [  Stride-1:0] int_l;
  logic  [  Stride-1:0] ipos;
  logic                 int_present;
  pfx_t  [         1:0] qw;
  logic  [         1:0] qhit;
  logic  [LeafIdxW-1:0] bot_lw;
  logic  [   RankW-1:0] bot_nch;
  logic  [   RankW-1:0] wcount_after;
  logic  [LeafIdxW-1:0] lw_after;
  logic                 collapse;
  logic  [         1:0] q_keep_cnt;
  pfx_t  [         1:0] q_keep;
  intw_t                wupd;

  // Level 0 stands for the root entry, which has no node; level 1 is read in its place and ignored
  assign kb_node     = (kb == '0) ? LvlW'(1) : kb;
  assign bot_in      = owned(path[kb_node], wk_path_priv_i[kb_node]);
  assign bot         = bot_q;
  assign bot_depth   = level_depth(kb);
  assign is_int      = kb != '0 && pfx_q.len < bot_depth + LenW'(Stride);
  assign bot_branch  = level_bits(pfx_q.key, kb);
  assign int_l       = Stride'(pfx_q.len - bot_depth);
  assign ipos        = int_pos(int_l, Stride'(bot_branch >> (LenW'(Stride) - LenW'(int_l))));
  assign int_present = bot.iv && wbot.ibm[ipos];
  assign bot_lw      = bot_lw_q;
  assign bot_nch     = bot_nch_q;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      qw[i]   = leaf_unpack(qraw[i].key, qraw[i].len, qraw[i].data, idx);
      qhit[i] = 32'(qn) > i && same_pfx(pfx_q.key, pfx_q.len, qw[i].key, qw[i].len);
    end
    q_keep_cnt = '0;
    q_keep     = '0;
    for (int i = 0; i < 2; i++) begin
      if (32'(qn) > i && !qhit[i]) begin
        q_keep[q_keep_cnt[0]] = qw[i];
        q_keep_cnt            = q_keep_cnt + 1'b1;
      end
    end
  end

  // A node left with two prefixes or fewer becomes a bucket in its parent
  always_comb begin
    wcount_after = wcount_q - RankW'(is_int);
    lw_after     = bot_lw - LeafIdxW'(!is_int);
    collapse     = bot_nch == '0 && 32'(lw_after) + 32'(wcount_after) <= 2;
  end

  always_comb begin
    wupd            = bot.iv ? wbot : '0;
    wupd.ibm[ipos]  = !del_q;
    wupd.data[ipos] = del_q ? '0 : pfx_q.data;
  end

  // Prefix record of an internal prefix of the bottom node
  function automatic pfx_t int_pfx(input logic [Stride-1:0] pos, input logic [DataW-1:0] data);
    pfx_t              p;
    logic [Stride-1:0] l;
    logic [  Stride:0] rel;
    logic [  KeyW-1:0] bits;
    logic [  Stride:0] first;
    rel = {1'b0, pos} + 1'b1;
    l   = '0;
    for (int i = 1; i < Stride; i++) begin
      if (32'(rel) >= (32'd1 << i)) begin
        l = Stride'(i);
      end
    end
    first = (Stride + 1)'(1) << l;  // first position of length l
    bits = KeyW'(rel - first);
    p.key = (pfx_q.key & ~({KeyW{1'b1}} >> bot_depth)) | (bits << (KeyW - 32'(bot_depth) - 32'(l)));
    p.len = bot_depth + LenW'(l);
    p.data = data;
    return p;
  endfunction

  logic [Stride-1:0] gpos;
  logic [Stride-1:0] gpos_q, gpos_d;
  leaf_t gather_word;
  pfx_t  gather_pfx;

  assign gather_word = leaf_t'(acc_rdata_i[LeafW-1:0]);
  assign gather_pfx  = leaf_unpack(gather_word.key, gather_word.len, gather_word.data, idx);

  always_comb begin
    gpos = '0;
    for (int i = IntW - 1; i >= 0; i--) begin
      if (wrem_q[i]) begin
        gpos = Stride'(i);
      end
    end
  end

  // UP LEVEL INPUTS
  // The node one level up is registered in a cycle of its own, as is the bottom node.
  logic  [  LvlW-1:0] up_lvl;
  node_t              up_in;
  logic  [Stride-1:0] up_branch;
  logic               up_chain;
  logic               up_chain_q;

  assign up_lvl = (lvl_q == '0) ? LvlW'(1) : lvl_q;
  assign up_in = owned(path[up_lvl], wk_path_priv_i[up_lvl]);
  assign up_branch = level_bits(pfx_q.key, lvl_q);
  assign up_chain = up_chain_q;

  // SEQUENCER
  always_comb begin
    state_d        = state_q;
    next_d         = next_q;
    stat_d         = stat_q;
    lvl_d          = lvl_q;
    cur_d          = cur_q;
    rep_d          = rep_q;
    rep_cnt_d      = rep_cnt_q;
    rep_pfx_d      = rep_pfx_q;
    rep_node_d     = rep_node_q;
    wnew_d         = wnew_q;
    wrem_d         = wrem_q;
    gpos_d         = gpos_q;
    gi_d           = gi_q;
    gdel_d         = gdel_q;
    gjnl_d         = gjnl_q;
    old_hi_d       = old_hi_q;
    old_lo_d       = old_lo_q;
    new_hi_d       = new_hi_q;
    new_lo_d       = new_lo_q;
    count_d        = count_q;
    rb_start_d     = 1'b0;
    rb_leaf_d      = rb_leaf_q;
    rb_tgt_v_d     = rb_tgt_v_q;
    rb_wmode_d     = rb_wmode_q;
    rb_level_d     = rb_level_q;
    rb_tgt_d       = rb_tgt_q;
    rb_leaf_w_d    = rb_leaf_w_q;
    mk_start_d     = 1'b0;
    mk_pfx_d       = mk_pfx_q;
    mk_top_d       = mk_top_q;
    mk_fb_d        = mk_fb_q;

    acc_req_o      = 1'b0;
    acc_we_o       = 1'b0;
    acc_bank_o     = '0;
    acc_addr_o     = '0;
    acc_wdata_o    = '0;
    al_init_o      = 1'b0;
    rt_place_o     = 1'b0;
    rt_copy_o      = 1'b0;
    jnl_valid_o    = 1'b0;
    jnl_new_o      = 1'b0;
    jnl_bank_o     = BankW'(LeafBank);
    jnl_ptr_o      = '0;
    jnl_cls_o      = '0;
    jnl_priv_o     = 1'b0;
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

      StWalk: begin
        if (wk_done_i) begin
          state_d = StBottom;
        end
      end

      StBottom: begin
        state_d = StDecide;
      end

      // DECIDE
      // Every rejection except a lack of blocks is found before the first write.
      StDecide: begin
        stat_d = StatOk;
        if (is_int) begin
          if (!del_q && int_present) stat_d = StatDup;
          if (del_q && !int_present) stat_d = StatNotFound;
        end else begin
          if (!del_q && qhit != '0) stat_d = StatDup;
          if (del_q && qhit == '0) stat_d = StatNotFound;
        end
        if (stat_d == StatOk && !del_q && 32'(count_q) >= MaxPrefixes) stat_d = StatFull;
        if (stat_d == StatOk && 32'(rl_defer_count_i) + MaxOld > DeferDepth) stat_d = StatFull;

        cur_d      = bot;
        old_hi_d   = bot.hi;
        old_lo_d   = bot.lo;
        new_hi_d   = bot.hi;
        new_lo_d   = bot.lo;
        wnew_d     = bot.iv ? wbot : '0;
        wrem_d     = bot.iv ? wbot.ibm : '0;
        rep_pfx_d  = q_keep;
        rep_cnt_d  = q_keep_cnt;
        rb_tgt_v_d = 1'b0;
        rb_wmode_d = 1'b0;
        rb_level_d = kb;
        rb_tgt_d   = bot_branch;
        gdel_d     = !is_int;
        gi_d       = '0;
        gjnl_d     = 1'b0;
        mk_pfx_d   = {pfx_q, qw[1], qw[0]};
        mk_fb_d    = bot.iv ? int_best(wbot.ibm, wbot.data, bot_branch) : '0;
        mk_top_d   = kb + 1'b1;

        if (stat_d != StatOk) begin
          state_d = StDone;
        end else if (kb == '0) begin
          // The prefix goes into the root entry
          if (!del_q && qn == 2'd2) begin
            mk_start_d = 1'b1;
            next_d     = StRoot;
            state_d    = StMkWait;
          end else begin
            if (!del_q) begin
              rep_pfx_d[qn[0]] = pfx_q;
              rep_cnt_d        = qn + 1'b1;
            end
            rep_d   = (rep_cnt_d == '0) ? RepEmpty : RepBucket;
            state_d = StRoot;
          end
        end else if (is_int) begin
          // The prefix ends inside the bottom node
          wnew_d = wupd;
          wrem_d = wupd.ibm;
          if (del_q && collapse) begin
            rep_cnt_d = '0;
            state_d   = StGatherRd;
          end else begin
            rb_leaf_d  = 1'b0;
            rb_wmode_d = 1'b1;
            rb_start_d = 1'b1;
            next_d     = StBotDone;
            state_d    = StRbWait;
          end
        end else if (!del_q && qn == 2'd2) begin
          // A full bucket and the new prefix move into a new node
          new_hi_d[bot_branch] = 1'b1;
          new_lo_d[bot_branch] = 1'b1;
          mk_start_d           = 1'b1;
          next_d               = StBotLeaf;
          state_d              = StMkWait;
        end else begin
          if (!del_q) begin
            rep_pfx_d[qn[0]] = pfx_q;
            rep_cnt_d        = qn + 1'b1;
          end
          {new_hi_d[bot_branch], new_lo_d[bot_branch]} = rep_cnt_d;
          if (del_q && collapse) begin
            rep_cnt_d = '0;
            state_d   = StGatherRd;
          end else begin
            rb_leaf_d   = 1'b1;
            rb_tgt_v_d  = 1'b1;
            rb_leaf_w_d = {leaf_word(rep_pfx_d[1]), leaf_word(rep_pfx_d[0])};
            rb_start_d  = 1'b1;
            next_d      = StBotDone;
            state_d     = StRbWait;
          end
        end
      end

      // SUB-ENGINE CALLS
      StRbWait: begin
        if (rb_done_i) begin
          cur_d       = node_t'(rb_cur_i);
          rl_reject_o = rb_fail_i;
          state_d     = rb_fail_i ? StRelease : next_q;
          stat_d      = rb_fail_i ? StatFull : stat_q;
        end
      end

      StMkWait: begin
        if (mk_done_i) begin
          rep_node_d  = node_t'(mk_node_i);
          rep_d       = RepNode;
          rl_reject_o = mk_fail_i;
          state_d     = mk_fail_i ? StRelease : next_q;
          stat_d      = mk_fail_i ? StatFull : stat_q;
        end
      end

      // BOTTOM NODE
      StBotLeaf: begin
        rb_leaf_d  = 1'b1;
        rb_tgt_v_d = 1'b0;
        rb_start_d = 1'b1;
        next_d     = StBotChild;
        state_d    = StRbWait;
      end

      StBotChild: begin
        rb_leaf_d  = 1'b0;
        rb_tgt_v_d = 1'b1;
        rb_start_d = 1'b1;
        next_d     = StBotDone;
        state_d    = StRbWait;
      end

      StBotDone: begin
        rep_node_d = cur_q;
        rep_d      = RepNode;
        lvl_d      = kb - 1'b1;
        state_d    = StUpRd;
      end

      // GATHER
      StGatherRd: begin
        if (32'(gi_q) == 32'(bot_lw)) begin
          state_d = StGatherInt;
        end else begin
          acc_req_o  = 1'b1;
          acc_bank_o = BankW'(LeafBank);
          acc_addr_o = AddrW'(cur_q.lptr) | AddrW'(gi_q);
          if (acc_gnt_i) begin
            state_d = StGatherCap;
          end
        end
      end

      StGatherCap: begin
        if (!(gdel_q && same_pfx(pfx_q.key, pfx_q.len, gather_pfx.key, gather_pfx.len))) begin
          rep_pfx_d[rep_cnt_q[0]] = gather_pfx;
          rep_cnt_d               = rep_cnt_q + 1'b1;
        end
        gi_d    = gi_q + 1'b1;
        state_d = StGatherRd;
      end

      // One internal prefix is picked in one cycle and turned into a prefix record in the next
      StGatherInt: begin
        gpos_d = gpos;
        if (wrem_q == '0) begin
          state_d = StGatherJnl;
        end else begin
          wrem_d[gpos] = 1'b0;
          state_d      = StGatherPfx;
        end
      end

      StGatherPfx: begin
        rep_pfx_d[rep_cnt_q[0]] = int_pfx(gpos_q, wnew_q.data[gpos_q]);
        rep_cnt_d               = rep_cnt_q + 1'b1;
        state_d                 = StGatherInt;
      end

      // The bottom node disappears: its internal word and its leaf block are released
      StGatherJnl: begin
        if (!gjnl_q) begin
          gjnl_d      = 1'b1;
          jnl_valid_o = cur_q.iv;
          jnl_bank_o  = BankW'(kb) + 1'b1;
          jnl_ptr_o   = AddrW'(cur_q.cptr);
          jnl_priv_o  = cur_q.cpriv;
        end else begin
          jnl_valid_o = bot_lw != '0;
          jnl_ptr_o   = AddrW'(cur_q.lptr);
          jnl_cls_o   = class_of(bot_lw);
          jnl_priv_o  = cur_q.lpriv;
          rep_d       = (rep_cnt_q == '0) ? RepEmpty : RepBucket;
          lvl_d       = kb - 1'b1;
          state_d     = StUpRd;
        end
      end

      // PATH COPY
      StUpRd: begin
        cur_d   = up_in;
        state_d = StUp;
      end

      StUp: begin
        old_hi_d   = cur_q.hi;
        old_lo_d   = cur_q.lo;
        new_hi_d   = cur_q.hi;
        new_lo_d   = cur_q.lo;
        rb_level_d = lvl_q;
        rb_tgt_d   = up_branch;
        rb_wmode_d = 1'b0;
        if (lvl_q == '0) begin
          state_d = StRoot;
        end else if (rep_q == RepNode) begin
          rb_leaf_d  = 1'b0;
          rb_tgt_v_d = 1'b1;
          rb_start_d = 1'b1;
          next_d     = StUpDone;
          state_d    = StRbWait;
        end else if (up_chain) begin
          // A node whose only content collapsed goes away too
          jnl_valid_o = 1'b1;
          jnl_bank_o  = BankW'(lvl_q) + 1'b1;
          jnl_ptr_o   = AddrW'(cur_q.cptr);
          jnl_priv_o  = cur_q.cpriv;
          lvl_d       = lvl_q - 1'b1;
          state_d     = StUpRd;
        end else begin
          {new_hi_d[up_branch], new_lo_d[up_branch]} = rep_cnt_q;
          rb_leaf_d = 1'b0;
          rb_tgt_v_d = 1'b0;
          rb_leaf_w_d = {leaf_word(rep_pfx_q[1]), leaf_word(rep_pfx_q[0])};
          rb_start_d = 1'b1;
          next_d = (rep_q == RepBucket) ? StUpLeaf : StUpDone;
          state_d = StRbWait;
        end
      end

      StUpLeaf: begin
        rb_leaf_d  = 1'b1;
        rb_tgt_v_d = 1'b1;
        rb_start_d = 1'b1;
        next_d     = StUpDone;
        state_d    = StRbWait;
      end

      StUpDone: begin
        rep_node_d = cur_q;
        rep_d      = RepNode;
        lvl_d      = lvl_q - 1'b1;
        state_d    = StUpRd;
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
      state_q    <= StInitRoot;
      next_q     <= StIdle;
      stat_q     <= StatOk;
      count_q    <= '0;
      lvl_q      <= '0;
      rep_q      <= RepEmpty;
      rep_cnt_q  <= '0;
      gi_q       <= '0;
      gjnl_q     <= 1'b0;
      del_q      <= 1'b0;
      pend_q     <= 1'b1;
      rb_start_q <= 1'b0;
      mk_start_q <= 1'b0;
      rb_leaf_q  <= 1'b0;
      rb_level_q <= '0;
    end else begin
      state_q    <= state_d;
      next_q     <= next_d;
      stat_q     <= stat_d;
      count_q    <= count_d;
      lvl_q      <= lvl_d;
      rep_q      <= rep_d;
      rep_cnt_q  <= rep_cnt_d;
      gi_q       <= gi_d;
      gjnl_q     <= gjnl_d;
      rb_start_q <= rb_start_d;
      mk_start_q <= mk_start_d;
      rb_leaf_q  <= rb_leaf_d;
      rb_level_q <= rb_level_d;
      if (state_q == StIdle && cmd_valid_i && !reclaim_i) begin
        del_q  <= cmd_del_i;
        pend_q <= !live_ver_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cur_q       <= cur_d;
    rep_pfx_q   <= rep_pfx_d;
    rep_node_q  <= rep_node_d;
    wnew_q      <= wnew_d;
    wrem_q      <= wrem_d;
    gpos_q      <= gpos_d;
    gdel_q      <= gdel_d;
    old_hi_q    <= old_hi_d;
    old_lo_q    <= old_lo_d;
    new_hi_q    <= new_hi_d;
    new_lo_q    <= new_lo_d;
    rb_tgt_v_q  <= rb_tgt_v_d;
    rb_wmode_q  <= rb_wmode_d;
    rb_tgt_q    <= rb_tgt_d;
    rb_leaf_w_q <= rb_leaf_w_d;
    mk_pfx_q    <= mk_pfx_d;
    mk_top_q    <= mk_top_d;
    mk_fb_q     <= mk_fb_d;
    if (state_q == StUpRd) begin
      up_chain_q <= popcount(up_in.hi & up_in.lo) == RankW'(1) &&
          leaf_rank(up_in.hi, up_in.lo, '1) == '0 && !up_in.iv;
    end
    if (state_q == StBottom) begin
      bot_q     <= bot_in;
      bot_lw_q  <= leaf_rank(bot_in.hi, bot_in.lo, '1);
      bot_nch_q <= popcount(bot_in.hi & bot_in.lo);
      wcount_q  <= bot_in.iv ? popcount({1'b0, wbot.ibm}) : '0;
    end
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

  assign rb_start_o = rb_start_q;
  assign rb_leaf_o = rb_leaf_q;
  assign rb_level_o = rb_level_q;
  assign rb_cur_o = cur_q;
  assign rb_old_hi_o = old_hi_q;
  assign rb_old_lo_o = old_lo_q;
  assign rb_new_hi_o = new_hi_q;
  assign rb_new_lo_o = new_lo_q;
  assign rb_tgt_v_o = rb_tgt_v_q;
  assign rb_tgt_o = rb_tgt_q;
  assign rb_tgt_node_o = rep_node_q;
  assign rb_tgt_leaf_o = rb_leaf_w_q;
  assign rb_wmode_o = rb_wmode_q;
  assign rb_wnew_v_o = wnew_q.ibm != '0;
  assign rb_wnew_o = wnew_q;

  assign rt_ver_o = pend_q;
  assign rt_idx_o = idx;
  assign rt_old_o = rt;
  assign rt_old_node_o = kb != '0;
  assign rt_kind_o = (rep_q == RepNode) ? 2'd2 : (rep_q == RepBucket) ? 2'd1 : 2'd0;
  assign rt_cnt_o = rep_cnt_q;
  assign rt_node_o = rep_node_q;
  assign rt_leaf_o = {leaf_word(rep_pfx_q[1]), leaf_word(rep_pfx_q[0])};

  assign mk_start_o = mk_start_q;
  assign mk_top_o = mk_top_q;
  assign mk_pfx_o = mk_pfx_q;
  assign mk_fb_v_o = mk_fb_q[DataW];
  assign mk_fb_d_o = mk_fb_q[DataW-1:0];

  assign init_busy_o = state_q == StInitRoot || state_q == StInitAlloc;
  assign cmd_ready_o = state_q == StIdle && !reclaim_i;
  assign done_status_o = stat_q;
  assign reserve_o = !del_q && state_q != StIdle && state_q != StInitRoot && state_q != StInitAlloc;
  assign count_o = count_q;

  // Read data is sampled only in the capture states; the tags and the root kind are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{acc_rdata_i, acc_rvalid_i, gather_word.tag, rt.kind, wbot.tag, qraw[0].tag,
                           qraw[1].tag};

  // ASSERTIONS
  `PNA_ASSERT(
      bucket_fits,
      (state_q == StUp || state_q == StRoot) && rep_q == RepBucket |-> rep_cnt_q inside {2'd1, 2'd2})
  `PNA_ASSERT(gather_fits, state_q == StGatherJnl |-> rep_cnt_q != 2'd3)
  `PNA_ASSERT(count_in_range, 32'(count_q) <= MaxPrefixes)
  `PNA_ASSERT(cmd_held, (cmd_valid_i && !cmd_ready_o) |=> cmd_valid_i)
  `PNA_ASSERT(gather_data_expected, state_q == StGatherCap |-> acc_rvalid_i)
  `PNA_ASSERT(path_copy_in_levels, (state_q == StUpRd || state_q == StUp) |-> 32'(lvl_q) < Levels)

endmodule
