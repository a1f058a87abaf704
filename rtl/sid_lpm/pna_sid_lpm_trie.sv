// Pipelined multibit trie with copy-on-write updates.
module pna_sid_lpm_trie #(
    parameter int unsigned KeyW = 64,
    parameter int unsigned RootBits = 9,
    parameter int unsigned Stride = 5,
    parameter int unsigned Levels = 11,
    parameter int unsigned DataW = 2,
    parameter int unsigned MinLen = 16,
    parameter int unsigned MaxPrefixes = 4096,
    parameter int unsigned NodeDepth[Levels+1] = '{
        32,
        64,
        64,
        64,
        128,
        704,
        448,
        704,
        256,
        128,
        64,
        32
    },
    parameter int unsigned LeafDepth = 5760,
    parameter int unsigned DeferDepth = 256,
    parameter int unsigned JournalDepth = 64,
    localparam int unsigned CmdLenW = $clog2(KeyW + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

    input  logic             lkup_valid_i,
    input  logic [ KeyW-1:0] lkup_key_i,
    input  logic             lkup_ver_i,
    output logic             res_valid_o,
    output logic             res_hit_o,
    output logic [DataW-1:0] res_data_o,

    input  logic               cmd_valid_i,
    output logic               cmd_ready_o,
    input  logic               cmd_del_i,
    input  logic [   KeyW-1:0] cmd_key_i,
    input  logic [CmdLenW-1:0] cmd_len_i,
    input  logic [  DataW-1:0] cmd_data_i,
    output logic               done_valid_o,
    output logic [        1:0] done_status_o, // 0 ok, 1 duplicate, 2 not found, 3 full

    input  logic live_ver_i,
    input  logic commit_i,
    input  logic reclaim_i,
    output logic reclaim_done_o
);

  `include "pna_assert.svh"

  function automatic int unsigned deepest(input int unsigned depth[Levels+1]);
    int unsigned d;
    d = 0;
    for (int k = 0; k <= Levels; k++) begin
      if (depth[k] > d) begin
        d = depth[k];
      end
    end
    return d;
  endfunction

  localparam int unsigned NPtrW = $clog2(deepest(NodeDepth));
  localparam int unsigned LPtrW = $clog2(LeafDepth);

  `include "pna_sid_lpm_types.svh"

  localparam int unsigned Banks = Levels + 3;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned AddrW = (PtrW > RootBits + 1) ? PtrW : RootBits + 1;
  localparam int unsigned AccW = (NodeBits > LeafBits) ? NodeBits : LeafBits;
  localparam int unsigned NodeFmtW = $bits(node_t);
  localparam int unsigned IntFmtW = $bits(intw_t);
  localparam int unsigned PfxW = $bits(pfx_t);

  if (RootBits + Stride * Levels != KeyW || RtBits > AccW) begin : g_param_check
    $error("pna_sid_lpm_trie: the root index and the levels must cover the key exactly");
  end

  // The buddy lists live in the free blocks, so every bank word must hold a free-list word
  if ($bits(free_t) > LeafBits || $bits(free_t) > NodeBits) begin : g_free_word_check
    $error("pna_sid_lpm_trie: a bank word is narrower than a free-list word");
  end

  // Every prefix reaches below the root index, so a root entry holds a node or leaves only
  if (MinLen < RootBits) begin : g_min_len_check
    $error("pna_sid_lpm_trie: prefixes must be at least as long as the root index");
  end

  logic upd_init_busy;
  logic upd_cmd_ready;

  assign init_busy_o = upd_init_busy;
  assign cmd_ready_o = upd_cmd_ready;

  // LOOKUP PIPELINE AND BANKS
  logic             acc_req;
  logic             acc_we;
  logic [BankW-1:0] acc_bank;
  logic [AddrW-1:0] acc_addr;
  logic [ AccW-1:0] acc_wdata;
  logic             acc_gnt;
  logic             acc_gnt_node;  // for the engines that never use the root table
  logic             acc_rvalid;
  logic [ AccW-1:0] acc_rdata;

  pna_sid_lpm_search #(
      .KeyW     (KeyW),
      .RootBits (RootBits),
      .Stride   (Stride),
      .Levels   (Levels),
      .DataW    (DataW),
      .NPtrW    (NPtrW),
      .LPtrW    (LPtrW),
      .NodeW    (NodeBits),
      .LeafW    (LeafBits),
      .RtW      (RtBits),
      .AccW     (AccW),
      .BankW    (BankW),
      .AddrW    (AddrW),
      .NodeDepth(NodeDepth),
      .LeafDepth(LeafDepth)
  ) u_search (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lkup_valid_i  (lkup_valid_i),
      .lkup_key_i    (lkup_key_i),
      .lkup_ver_i    (lkup_ver_i),
      .res_valid_o   (res_valid_o),
      .res_hit_o     (res_hit_o),
      .res_data_o    (res_data_o),
      .acc_req_i     (acc_req),
      .acc_we_i      (acc_we),
      .acc_bank_i    (acc_bank),
      .acc_addr_i    (acc_addr),
      .acc_wdata_i   (acc_wdata),
      .acc_gnt_o     (acc_gnt),
      .acc_gnt_node_o(acc_gnt_node),
      .acc_rvalid_o  (acc_rvalid),
      .acc_rdata_o   (acc_rdata)
  );

  // UPDATE ENGINE
  // The command engine calls the walk, the block rebuild, the subtree builder, the release lists and
  // the allocator one at a time, so their bank and allocator requests are simply merged.
  logic u_acc_req, w_acc_req, r_acc_req, m_acc_req, a_acc_req, o_acc_req;
  logic u_acc_we, r_acc_we, m_acc_we, a_acc_we, o_acc_we;
  logic [BankW-1:0] u_acc_bank, w_acc_bank, r_acc_bank, m_acc_bank, a_acc_bank, o_acc_bank;
  logic [AddrW-1:0] u_acc_addr, w_acc_addr, r_acc_addr, m_acc_addr, a_acc_addr, o_acc_addr;
  logic [AccW-1:0] u_acc_wdata, r_acc_wdata, m_acc_wdata, a_acc_wdata, o_acc_wdata;

  // At most one engine requests at a time, so the requests are merged with an AND-OR rather than a
  // priority chain, which keeps the bank, and with it the grant, a short path from the engine flops.
  always_comb begin
    acc_req = u_acc_req | w_acc_req | r_acc_req | m_acc_req | a_acc_req | o_acc_req;
    acc_we    = (u_acc_req & u_acc_we) | (r_acc_req & r_acc_we) | (m_acc_req & m_acc_we) |
        (a_acc_req & a_acc_we) | (o_acc_req & o_acc_we);
    acc_bank  = ({BankW{u_acc_req}} & u_acc_bank) | ({BankW{w_acc_req}} & w_acc_bank) |
        ({BankW{r_acc_req}} & r_acc_bank) | ({BankW{m_acc_req}} & m_acc_bank) |
        ({BankW{a_acc_req}} & a_acc_bank) | ({BankW{o_acc_req}} & o_acc_bank);
    acc_addr  = ({AddrW{u_acc_req}} & u_acc_addr) | ({AddrW{w_acc_req}} & w_acc_addr) |
        ({AddrW{r_acc_req}} & r_acc_addr) | ({AddrW{m_acc_req}} & m_acc_addr) |
        ({AddrW{a_acc_req}} & a_acc_addr) | ({AddrW{o_acc_req}} & o_acc_addr);
    acc_wdata = ({AccW{u_acc_req}} & u_acc_wdata) | ({AccW{r_acc_req}} & r_acc_wdata) |
        ({AccW{m_acc_req}} & m_acc_wdata) | ({AccW{a_acc_req}} & a_acc_wdata) |
        ({AccW{o_acc_req}} & o_acc_wdata);
  end

  // Allocator requests
  logic al_init, al_busy, al_reserve;
  logic o_al_req, r_al_req, m_al_req, l_al_req;
  logic [BankW-1:0] o_al_bank, r_al_bank, m_al_bank, l_al_bank;
  logic [2:0] o_al_cls, r_al_cls, m_al_cls, l_al_cls;
  logic [AddrW-1:0] l_al_ptr;
  logic al_req, al_done, al_ok;
  logic [BankW-1:0] al_bank;
  logic [      2:0] al_cls;
  logic [AddrW-1:0] al_ptr;

  always_comb begin
    al_req  = o_al_req | r_al_req | m_al_req | l_al_req;
    al_bank = o_al_bank;
    al_cls  = o_al_cls;
    if (l_al_req) begin
      al_bank = l_al_bank;
      al_cls  = l_al_cls;
    end else if (r_al_req) begin
      al_bank = r_al_bank;
      al_cls  = r_al_cls;
    end else if (m_al_req) begin
      al_bank = m_al_bank;
      al_cls  = m_al_cls;
    end
  end

  // Journal entries
  logic u_jnl_valid, r_jnl_valid, m_jnl_valid, o_jnl_valid;
  logic u_jnl_new, r_jnl_new, o_jnl_new;
  logic [BankW-1:0] u_jnl_bank, r_jnl_bank, m_jnl_bank, o_jnl_bank;
  logic [AddrW-1:0] u_jnl_ptr, r_jnl_ptr, m_jnl_ptr, o_jnl_ptr;
  logic [2:0] u_jnl_cls, r_jnl_cls, m_jnl_cls, o_jnl_cls;
  logic u_jnl_priv, r_jnl_priv, o_jnl_priv;
  logic jnl_valid, jnl_new, jnl_priv;
  logic [BankW-1:0] jnl_bank;
  logic [AddrW-1:0] jnl_ptr;
  logic [      2:0] jnl_cls;

  always_comb begin
    jnl_valid = u_jnl_valid | r_jnl_valid | m_jnl_valid | o_jnl_valid;
    jnl_new   = u_jnl_new;
    jnl_bank  = u_jnl_bank;
    jnl_ptr   = u_jnl_ptr;
    jnl_cls   = u_jnl_cls;
    jnl_priv  = u_jnl_priv;
    if (o_jnl_valid) begin
      jnl_new  = o_jnl_new;
      jnl_bank = o_jnl_bank;
      jnl_ptr  = o_jnl_ptr;
      jnl_cls  = o_jnl_cls;
      jnl_priv = o_jnl_priv;
    end else if (r_jnl_valid) begin
      jnl_new  = r_jnl_new;
      jnl_bank = r_jnl_bank;
      jnl_ptr  = r_jnl_ptr;
      jnl_cls  = r_jnl_cls;
      jnl_priv = r_jnl_priv;
    end else if (m_jnl_valid) begin
      jnl_new  = 1'b1;
      jnl_bank = m_jnl_bank;
      jnl_ptr  = m_jnl_ptr;
      jnl_cls  = m_jnl_cls;
      jnl_priv = 1'b1;
    end
  end

  // Walk
  logic wk_start, wk_ver, wk_done;
  logic [   KeyW-1:0]               wk_key;
  logic [   LenW-1:0]               wk_len;
  logic [ RtBits-1:0]               wk_rt;
  logic [   Levels:1][NodeFmtW-1:0] wk_path;
  logic [   Levels:1]               wk_path_priv;
  logic [ LevelW-1:0]               wk_bottom;
  logic [IntFmtW-1:0]               wk_intw;
  logic [        1:0]               wk_bucket_n;
  logic [        1:0][LeafBits-1:0] wk_bucket;

  // Block rebuild
  logic
      rebuild_start,
      rebuild_leaf,
      rebuild_tgt_v,
      rebuild_wmode,
      rebuild_wnew_v,
      rebuild_busy,
      rebuild_done,
      rebuild_fail;
  logic [LevelW-1:0] rebuild_level;
  logic [NodeFmtW-1:0] rebuild_cur, rebuild_tgt_node, rebuild_cur_out;
  logic [Fan-1:0] rebuild_old_hi, rebuild_old_lo, rebuild_new_hi, rebuild_new_lo;
  logic [ Stride-1:0]               rebuild_tgt;
  logic [        1:0][LeafBits-1:0] rebuild_tgt_leaf;
  logic [IntFmtW-1:0]               rebuild_wnew;

  // Subtree builder
  logic mk_start, mk_fb_v, mk_busy, mk_done, mk_fail;
  logic [  LevelW-1:0]           mk_top;
  logic [         2:0][PfxW-1:0] mk_pfx;
  logic [   DataW-1:0]           mk_fb_d;
  logic [NodeFmtW-1:0]           mk_node;

  // Root tables
  logic rt_place, rt_ver, rt_old_node, rt_copy, rt_busy, rt_done, rt_fail;
  logic [RootBits-1:0] rt_idx;
  logic [  RtBits-1:0] rt_old;
  logic [1:0] rt_kind, rt_cnt;
  logic [NodeFmtW-1:0] rt_node;
  logic [1:0][LeafBits-1:0] rt_leaf;

  // Release
  logic rl_clear, rl_accept, rl_reject, rl_reclaim, rl_done;
  logic [ $clog2(DeferDepth+1)-1:0] defer_count;  // blocks waiting for the reclaim
  logic [$clog2(MaxPrefixes+1)-1:0] prefix_count;  // prefixes in the pending version

  pna_sid_lpm_update #(
      .KeyW       (KeyW),
      .RootBits   (RootBits),
      .Stride     (Stride),
      .Levels     (Levels),
      .DataW      (DataW),
      .NPtrW      (NPtrW),
      .LPtrW      (LPtrW),
      .NodeW      (NodeBits),
      .LeafW      (LeafBits),
      .RtW        (RtBits),
      .AccW       (AccW),
      .BankW      (BankW),
      .AddrW      (AddrW),
      .MaxPrefixes(MaxPrefixes),
      .DeferDepth (DeferDepth)
  ) u_update (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_busy_o       (upd_init_busy),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_ready_o       (upd_cmd_ready),
      .cmd_del_i         (cmd_del_i),
      .cmd_key_i         (cmd_key_i),
      .cmd_len_i         (cmd_len_i),
      .cmd_data_i        (cmd_data_i),
      .done_valid_o      (done_valid_o),
      .done_status_o     (done_status_o),
      .reserve_o         (al_reserve),
      .live_ver_i        (live_ver_i),
      .reclaim_i         (reclaim_i),
      .reclaim_done_o    (reclaim_done_o),
      .wk_start_o        (wk_start),
      .wk_key_o          (wk_key),
      .wk_len_o          (wk_len),
      .wk_ver_o          (wk_ver),
      .wk_done_i         (wk_done),
      .wk_rt_i           (wk_rt),
      .wk_path_i         (wk_path),
      .wk_path_priv_i    (wk_path_priv),
      .wk_bottom_i       (wk_bottom),
      .wk_intw_i         (wk_intw),
      .wk_bucket_n_i     (wk_bucket_n),
      .wk_bucket_i       (wk_bucket),
      .rebuild_start_o   (rebuild_start),
      .rebuild_leaf_o    (rebuild_leaf),
      .rebuild_level_o   (rebuild_level),
      .rebuild_cur_o     (rebuild_cur),
      .rebuild_old_hi_o  (rebuild_old_hi),
      .rebuild_old_lo_o  (rebuild_old_lo),
      .rebuild_new_hi_o  (rebuild_new_hi),
      .rebuild_new_lo_o  (rebuild_new_lo),
      .rebuild_tgt_v_o   (rebuild_tgt_v),
      .rebuild_tgt_o     (rebuild_tgt),
      .rebuild_tgt_node_o(rebuild_tgt_node),
      .rebuild_tgt_leaf_o(rebuild_tgt_leaf),
      .rebuild_wmode_o   (rebuild_wmode),
      .rebuild_wnew_v_o  (rebuild_wnew_v),
      .rebuild_wnew_o    (rebuild_wnew),
      .rebuild_done_i    (rebuild_done),
      .rebuild_fail_i    (rebuild_fail),
      .rebuild_cur_i     (rebuild_cur_out),
      .mk_start_o        (mk_start),
      .mk_top_o          (mk_top),
      .mk_pfx_o          (mk_pfx),
      .mk_fb_v_o         (mk_fb_v),
      .mk_fb_d_o         (mk_fb_d),
      .mk_done_i         (mk_done),
      .mk_fail_i         (mk_fail),
      .mk_node_i         (mk_node),
      .rl_clear_o        (rl_clear),
      .rl_accept_o       (rl_accept),
      .rl_reject_o       (rl_reject),
      .rl_reclaim_o      (rl_reclaim),
      .rl_done_i         (rl_done),
      .rl_defer_count_i  (defer_count),
      .jnl_valid_o       (u_jnl_valid),
      .jnl_new_o         (u_jnl_new),
      .jnl_bank_o        (u_jnl_bank),
      .jnl_ptr_o         (u_jnl_ptr),
      .jnl_cls_o         (u_jnl_cls),
      .jnl_priv_o        (u_jnl_priv),
      .al_init_o         (al_init),
      .al_busy_i         (al_busy),
      .rt_place_o        (rt_place),
      .rt_ver_o          (rt_ver),
      .rt_idx_o          (rt_idx),
      .rt_old_o          (rt_old),
      .rt_old_node_o     (rt_old_node),
      .rt_kind_o         (rt_kind),
      .rt_cnt_o          (rt_cnt),
      .rt_node_o         (rt_node),
      .rt_leaf_o         (rt_leaf),
      .rt_copy_o         (rt_copy),
      .rt_busy_i         (rt_busy),
      .rt_done_i         (rt_done),
      .rt_fail_i         (rt_fail),
      .acc_req_o         (u_acc_req),
      .acc_we_o          (u_acc_we),
      .acc_bank_o        (u_acc_bank),
      .acc_addr_o        (u_acc_addr),
      .acc_wdata_o       (u_acc_wdata),
      .acc_gnt_i         (acc_gnt),
      .acc_rvalid_i      (acc_rvalid),
      .acc_rdata_i       (acc_rdata),
      .count_o           (prefix_count)
  );

  pna_sid_lpm_root #(
      .KeyW    (KeyW),
      .RootBits(RootBits),
      .Stride  (Stride),
      .Levels  (Levels),
      .DataW   (DataW),
      .NPtrW   (NPtrW),
      .LPtrW   (LPtrW),
      .LeafW   (LeafBits),
      .RtW     (RtBits),
      .AccW    (AccW),
      .BankW   (BankW),
      .AddrW   (AddrW)
  ) u_root (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .busy_o      (rt_busy),
      .place_i     (rt_place),
      .ver_i       (rt_ver),
      .idx_i       (rt_idx),
      .old_i       (rt_old),
      .old_node_i  (rt_old_node),
      .rep_kind_i  (rt_kind),
      .rep_cnt_i   (rt_cnt),
      .rep_node_i  (rt_node),
      .rep_leaf_i  (rt_leaf),
      .done_o      (rt_done),
      .fail_o      (rt_fail),
      .copy_i      (rt_copy),
      .live_ver_i  (live_ver_i),
      .al_req_o    (o_al_req),
      .al_bank_o   (o_al_bank),
      .al_cls_o    (o_al_cls),
      .al_done_i   (al_done),
      .al_ok_i     (al_ok),
      .al_ptr_i    (al_ptr),
      .jnl_valid_o (o_jnl_valid),
      .jnl_new_o   (o_jnl_new),
      .jnl_bank_o  (o_jnl_bank),
      .jnl_ptr_o   (o_jnl_ptr),
      .jnl_cls_o   (o_jnl_cls),
      .jnl_priv_o  (o_jnl_priv),
      .acc_req_o   (o_acc_req),
      .acc_we_o    (o_acc_we),
      .acc_bank_o  (o_acc_bank),
      .acc_addr_o  (o_acc_addr),
      .acc_wdata_o (o_acc_wdata),
      .acc_gnt_i   (acc_gnt),
      .acc_rvalid_i(acc_rvalid),
      .acc_rdata_i (acc_rdata)
  );

  pna_sid_lpm_walk #(
      .KeyW    (KeyW),
      .RootBits(RootBits),
      .Stride  (Stride),
      .Levels  (Levels),
      .DataW   (DataW),
      .NPtrW   (NPtrW),
      .LPtrW   (LPtrW),
      .NodeW   (NodeBits),
      .LeafW   (LeafBits),
      .RtW     (RtBits),
      .AccW    (AccW),
      .BankW   (BankW),
      .AddrW   (AddrW)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (wk_start),
      .key_i       (wk_key),
      .len_i       (wk_len),
      .ver_i       (wk_ver),
      .done_o      (wk_done),
      .rt_o        (wk_rt),
      .path_o      (wk_path),
      .path_priv_o (wk_path_priv),
      .bottom_o    (wk_bottom),
      .intw_o      (wk_intw),
      .bucket_n_o  (wk_bucket_n),
      .bucket_o    (wk_bucket),
      .acc_req_o   (w_acc_req),
      .acc_bank_o  (w_acc_bank),
      .acc_addr_o  (w_acc_addr),
      .acc_gnt_i   (acc_gnt),
      .acc_rvalid_i(acc_rvalid),
      .acc_rdata_i (acc_rdata)
  );

  pna_sid_lpm_rebuild #(
      .KeyW    (KeyW),
      .RootBits(RootBits),
      .Stride  (Stride),
      .Levels  (Levels),
      .DataW   (DataW),
      .NPtrW   (NPtrW),
      .LPtrW   (LPtrW),
      .NodeW   (NodeBits),
      .LeafW   (LeafBits),
      .AccW    (AccW),
      .BankW   (BankW),
      .AddrW   (AddrW)
  ) u_rebuild (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (rebuild_start),
      .leaf_i      (rebuild_leaf),
      .level_i     (rebuild_level),
      .cur_i       (rebuild_cur),
      .old_hi_i    (rebuild_old_hi),
      .old_lo_i    (rebuild_old_lo),
      .new_hi_i    (rebuild_new_hi),
      .new_lo_i    (rebuild_new_lo),
      .tgt_v_i     (rebuild_tgt_v),
      .tgt_i       (rebuild_tgt),
      .tgt_node_i  (rebuild_tgt_node),
      .tgt_leaf_i  (rebuild_tgt_leaf),
      .wmode_i     (rebuild_wmode),
      .wnew_v_i    (rebuild_wnew_v),
      .wnew_i      (rebuild_wnew),
      .busy_o      (rebuild_busy),
      .done_o      (rebuild_done),
      .fail_o      (rebuild_fail),
      .cur_o       (rebuild_cur_out),
      .al_req_o    (r_al_req),
      .al_bank_o   (r_al_bank),
      .al_cls_o    (r_al_cls),
      .al_done_i   (al_done),
      .al_ok_i     (al_ok),
      .al_ptr_i    (al_ptr),
      .acc_req_o   (r_acc_req),
      .acc_we_o    (r_acc_we),
      .acc_bank_o  (r_acc_bank),
      .acc_addr_o  (r_acc_addr),
      .acc_wdata_o (r_acc_wdata),
      .acc_gnt_i   (acc_gnt_node),
      .acc_rvalid_i(acc_rvalid),
      .acc_rdata_i (acc_rdata),
      .jnl_valid_o (r_jnl_valid),
      .jnl_new_o   (r_jnl_new),
      .jnl_bank_o  (r_jnl_bank),
      .jnl_ptr_o   (r_jnl_ptr),
      .jnl_cls_o   (r_jnl_cls),
      .jnl_priv_o  (r_jnl_priv)
  );

  pna_sid_lpm_mknode #(
      .KeyW    (KeyW),
      .RootBits(RootBits),
      .Stride  (Stride),
      .Levels  (Levels),
      .DataW   (DataW),
      .NPtrW   (NPtrW),
      .LPtrW   (LPtrW),
      .AccW    (AccW),
      .BankW   (BankW),
      .AddrW   (AddrW)
  ) u_mknode (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (mk_start),
      .top_i      (mk_top),
      .pfx_i      (mk_pfx),
      .fb_v_i     (mk_fb_v),
      .fb_d_i     (mk_fb_d),
      .busy_o     (mk_busy),
      .done_o     (mk_done),
      .fail_o     (mk_fail),
      .node_o     (mk_node),
      .al_req_o   (m_al_req),
      .al_bank_o  (m_al_bank),
      .al_cls_o   (m_al_cls),
      .al_done_i  (al_done),
      .al_ok_i    (al_ok),
      .al_ptr_i   (al_ptr),
      .acc_req_o  (m_acc_req),
      .acc_we_o   (m_acc_we),
      .acc_bank_o (m_acc_bank),
      .acc_addr_o (m_acc_addr),
      .acc_wdata_o(m_acc_wdata),
      .acc_gnt_i  (acc_gnt_node),
      .jnl_valid_o(m_jnl_valid),
      .jnl_bank_o (m_jnl_bank),
      .jnl_ptr_o  (m_jnl_ptr),
      .jnl_cls_o  (m_jnl_cls)
  );

  pna_sid_lpm_release #(
      .BankW       (BankW),
      .AddrW       (AddrW),
      .DeferDepth  (DeferDepth),
      .JournalDepth(JournalDepth)
  ) u_release (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (rl_clear),
      .jnl_valid_i  (jnl_valid),
      .jnl_new_i    (jnl_new),
      .jnl_bank_i   (jnl_bank),
      .jnl_ptr_i    (jnl_ptr),
      .jnl_cls_i    (jnl_cls),
      .jnl_priv_i   (jnl_priv),
      .accept_i     (rl_accept),
      .reject_i     (rl_reject),
      .reclaim_i    (rl_reclaim),
      .done_o       (rl_done),
      .al_req_o     (l_al_req),
      .al_bank_o    (l_al_bank),
      .al_ptr_o     (l_al_ptr),
      .al_cls_o     (l_al_cls),
      .al_done_i    (al_done),
      .defer_count_o(defer_count)
  );

  logic [Levels+2:1][AddrW:0] free_words;  // per bank, visible to the testbench

  pna_sid_lpm_alloc #(
      .KeyW     (KeyW),
      .RootBits (RootBits),
      .Stride   (Stride),
      .Levels   (Levels),
      .DataW    (DataW),
      .NPtrW    (NPtrW),
      .LPtrW    (LPtrW),
      .AccW     (AccW),
      .BankW    (BankW),
      .AddrW    (AddrW),
      .NodeDepth(NodeDepth),
      .LeafDepth(LeafDepth)
  ) u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (al_init),
      .busy_o      (al_busy),
      .op_valid_i  (al_req),
      .op_free_i   (l_al_req),
      .op_reserve_i(al_reserve),
      .op_bank_i   (al_bank),
      .op_cls_i    (al_cls),
      .op_ptr_i    (l_al_ptr),
      .op_done_o   (al_done),
      .op_ok_o     (al_ok),
      .op_ptr_o    (al_ptr),
      .acc_req_o   (a_acc_req),
      .acc_we_o    (a_acc_we),
      .acc_bank_o  (a_acc_bank),
      .acc_addr_o  (a_acc_addr),
      .acc_wdata_o (a_acc_wdata),
      .acc_gnt_i   (acc_gnt_node),
      .acc_rvalid_i(acc_rvalid),
      .acc_rdata_i (acc_rdata),
      .free_words_o(free_words)
  );

  // ASSERTIONS
  for (genvar b = 1; b <= Levels + 2; b++) begin : g_free_check
    `PNA_ASSERT(free_words_in_range,
                32'(free_words[b]) <= ((b == Levels + 2) ? LeafDepth : NodeDepth[b-1]))
  end

  `PNA_ASSERT(one_bank_user, $onehot0({u_acc_req, w_acc_req, r_acc_req, m_acc_req, a_acc_req,
                                       o_acc_req}))
  `PNA_ASSERT(root_table_users, (acc_req && acc_bank == '0) |-> (w_acc_req || o_acc_req))
  `PNA_ASSERT(one_alloc_user, $onehot0({o_al_req, r_al_req, m_al_req, l_al_req}))
  `PNA_ASSERT(sub_engines_exclusive, !(rebuild_busy && mk_busy))
  `PNA_ASSERT(one_journal_writer, $onehot0({u_jnl_valid, r_jnl_valid, m_jnl_valid, o_jnl_valid}))
  `PNA_ASSERT(no_command_after_commit, commit_i |=> !cmd_valid_i)
  `PNA_ASSERT(commit_when_idle, commit_i |-> cmd_ready_o || init_busy_o)

`ifndef SYNTHESIS
  // Lookups in flight, for the latency check only
  logic [Levels+3:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[Levels+2:0], lkup_valid_i};
    end
  end

  `PNA_ASSERT(result_latency, res_valid_o == issued_q[Levels+3])

  // VERSION CHECKS
  // After the reset clear, a root entry changes only in the half of the version that is not live,
  // and never while a lookup of that half's tag is in the pipeline.
  logic [Levels+3:0] issued_tag_q;
  logic              root_write;
  logic              root_half;
  logic              root_half_in_use;

  always_ff @(posedge clk_i) begin
    issued_tag_q <= {issued_tag_q[Levels+2:0], lkup_ver_i};
  end

  assign root_write = u_root.acc_req_o && u_root.acc_we_o && (u_root.acc_bank_o == '0) && !init_busy_o;
  assign root_half = u_root.acc_addr_o[RootBits];
  assign root_half_in_use = (lkup_valid_i && (lkup_ver_i == root_half)) ||
      ((issued_q & ~(issued_tag_q ^ {(Levels + 4){root_half}})) != '0);

  `PNA_ASSERT(root_write_pending_half, root_write |-> (root_half != live_ver_i))
  `PNA_ASSERT(root_write_not_in_use, root_write |-> !root_half_in_use)

  // A lookup reads a root half that has not been written since the commit that made it live.
  logic [1:0] root_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_dirty_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (root_write && (root_half == 1'(h))) begin
          root_dirty_q[h] <= 1'b1;
        end else if (commit_i && (live_ver_i != 1'(h))) begin
          root_dirty_q[h] <= 1'b0;
        end
      end
    end
  end

  `PNA_ASSERT(lookup_root_clean, (lkup_valid_i && !init_busy_o) |-> !root_dirty_q[lkup_ver_i])

  // OWNERSHIP CHECKS
  // Every word of the node and leaf banks is free, taken since the last commit (pending), or taken
  // before it (shared, so a live or draining version may reach it). The shadow keeps, per word, the
  // commit count at which it was taken plus one, and zero while it is free.
  localparam int unsigned NodeDeepest = deepest(NodeDepth);
  localparam int unsigned ShadowDepth = (NodeDeepest > LeafDepth) ? NodeDeepest : LeafDepth;
  localparam int unsigned ShadowBanks = Levels + 3;
  localparam int unsigned BlockMax = 1 << (Stride + 1);  // words of the largest block

  int unsigned commits_q;
  int unsigned taken_q[ShadowBanks][ShadowDepth];
  logic alloc_open_q;
  logic [BankW-1:0] alloc_bank_q;
  logic [2:0] alloc_cls_q;
  logic alloc_answer;
  logic alloc_block_free;
  logic free_block_taken;
  logic free_block_shared;
  logic upd_write;
  logic upd_write_pending;
  logic al_write;
  logic al_write_free;
  logic [Levels+1:1] node_read_shared;
  logic [1:0] leaf_read_shared;
  logic lookup_reads_ok;
  logic [BlockMax-1:0] alloc_word;  // words of the block handed out
  logic [BlockMax-1:0] free_word;  // words of the block given back
  logic [3:0] settle_q;  // cycles since the reset walk, up to the pipeline length
  logic reclaim_busy_q;  // from the release's reclaim request to the reclaim's end

  function automatic int unsigned shadow_depth(input int unsigned bank);
    if (bank == Levels + 2) begin
      return LeafDepth;
    end
    return (bank >= 1 && bank <= Levels + 1) ? NodeDepth[bank-1] : 0;
  endfunction

  // A word taken before the last commit and not given back
  function automatic logic shared(input int unsigned bank, input int unsigned word);
    return (word < shadow_depth(bank)) && (taken_q[bank][word] != 0) &&
        (taken_q[bank][word] <= commits_q);
  endfunction

  assign alloc_answer = alloc_open_q && al_done && al_ok;
  assign upd_write = acc_req && acc_we && acc_gnt && !a_acc_req && (acc_bank != '0);
  assign al_write = a_acc_req && a_acc_we && acc_gnt;

  always_comb begin
    alloc_block_free  = 1'b1;
    free_block_taken  = 1'b1;
    free_block_shared = 1'b0;
    for (int i = 0; i < BlockMax; i++) begin
      alloc_word[i] = i < (1 << alloc_cls_q) && 32'(al_ptr) + i < shadow_depth(32'(alloc_bank_q));
      free_word[i]  = i < (1 << l_al_cls) && 32'(l_al_ptr) + i < shadow_depth(32'(l_al_bank));
      if (alloc_word[i] && taken_q[alloc_bank_q][32'(al_ptr)+i] != 0) begin
        alloc_block_free = 1'b0;
      end
      if (free_word[i] && taken_q[l_al_bank][32'(l_al_ptr)+i] == 0) begin
        free_block_taken = 1'b0;
      end
      if (free_word[i] && shared(32'(l_al_bank), 32'(l_al_ptr) + i)) begin
        free_block_shared = 1'b1;
      end
    end
    upd_write_pending = (32'(acc_addr) < shadow_depth(32'(acc_bank))) &&
        (taken_q[acc_bank][acc_addr] == commits_q + 1);
    al_write_free = (32'(a_acc_addr) < shadow_depth(32'(a_acc_bank))) &&
        (taken_q[a_acc_bank][a_acc_addr] == 0);
    for (int k = 1; k <= Levels + 1; k++) begin
      node_read_shared[k] = shared(k, 32'(u_search.node_addr[k]));
    end
    for (int j = 0; j < 2; j++) begin
      leaf_read_shared[j] = shared(Levels + 2, 32'({u_search.leaf_addr[j], 1'(j)}));
    end
    lookup_reads_ok = ((u_search.node_req & ~node_read_shared) == '0) &&
        ((u_search.leaf_req & ~leaf_read_shared) == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commits_q      <= 0;
      alloc_open_q   <= 1'b0;
      alloc_bank_q   <= '0;
      alloc_cls_q    <= '0;
      settle_q       <= '0;
      reclaim_busy_q <= 1'b0;
      for (int b = 0; b < ShadowBanks; b++) begin
        for (int w = 0; w < ShadowDepth; w++) begin
          taken_q[b][w] <= 0;
        end
      end
    end else begin
      if (commit_i) begin
        commits_q <= commits_q + 1;
      end
      if (al_req && !l_al_req) begin
        alloc_open_q <= 1'b1;
        alloc_bank_q <= al_bank;
        alloc_cls_q  <= al_cls;
      end else if (al_done) begin
        alloc_open_q <= 1'b0;
      end
      if (rl_reclaim) begin
        reclaim_busy_q <= 1'b1;
      end else if (reclaim_done_o) begin
        reclaim_busy_q <= 1'b0;
      end
      if (init_busy_o) begin
        settle_q <= '0;
      end else if (32'(settle_q) < Levels + 4) begin
        settle_q <= settle_q + 1'b1;
      end
      for (int i = 0; i < BlockMax; i++) begin
        if (alloc_answer && alloc_word[i]) begin
          taken_q[alloc_bank_q][32'(al_ptr)+i] <= commits_q + 1;
        end
        if (l_al_req && free_word[i]) begin
          taken_q[l_al_bank][32'(l_al_ptr)+i] <= 0;
        end
      end
    end
  end

  // The allocator hands out free words and writes its lists only into free words
  `PNA_ASSERT(alloc_takes_free, alloc_answer |-> alloc_block_free)
  `PNA_ASSERT(alloc_writes_free, al_write |-> al_write_free)

  // Every write of an update lands in a word taken since the last commit
  `PNA_ASSERT(update_writes_pending, upd_write |-> upd_write_pending)

  // A word returns to the allocator once, and a shared one only in the reclaim after the drain
  `PNA_ASSERT(free_once, l_al_req |-> free_block_taken)
  `PNA_ASSERT(free_shared_in_reclaim, (l_al_req && free_block_shared) |-> reclaim_busy_q)

  // A lookup reads only words of a live or draining version, whatever commits meanwhile
  `PNA_ASSERT(lookup_reads_shared, (32'(settle_q) >= Levels + 4) |-> lookup_reads_ok)
`endif
  `PNA_ASSERT(counts_in_range, 32'(prefix_count) <= MaxPrefixes && 32'(defer_count) <= DeferDepth)
  `PNA_ASSERT(command_length, cmd_valid_i |-> 32'(cmd_len_i) + 1 > MinLen && 32'(cmd_len_i) <= KeyW)

endmodule
