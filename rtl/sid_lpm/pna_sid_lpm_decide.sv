// Decision of one command from the walk of its path, before any write.
module pna_sid_lpm_decide #(
    parameter  int unsigned KeyW        = 64,
    parameter  int unsigned RootBits    = 9,
    parameter  int unsigned Stride      = 5,
    parameter  int unsigned Levels      = 11,
    parameter  int unsigned DataW       = 2,
    parameter  int unsigned NPtrW       = 10,
    parameter  int unsigned LPtrW       = 13,
    parameter  int unsigned LeafW       = 64,
    parameter  int unsigned MaxPrefixes = 4096,
    parameter  int unsigned DeferDepth  = 256,
    localparam int unsigned FanW        = 1 << Stride,
    localparam int unsigned NodeFmtW    = 2 * FanW + NPtrW + LPtrW + DataW + 5,
    localparam int unsigned IntFmtW     = (FanW - 1) * (DataW + 1) + 1,
    localparam int unsigned PfxW        = KeyW + $clog2(KeyW + 1) + DataW,
    localparam int unsigned LvlW        = $clog2(Levels + 2),
    localparam int unsigned WordsW      = Stride + 2,
    localparam int unsigned CountW      = $clog2(MaxPrefixes + 1),
    localparam int unsigned DeferW      = $clog2(DeferDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic start_i,  // the walk has ended
    output logic done_o,

    input logic              del_i,
    input logic [  PfxW-1:0] pfx_i,
    input logic [CountW-1:0] count_i,
    input logic [DeferW-1:0] defer_count_i,

    // Walk of the pending version
    input logic [   Levels:1][NodeFmtW-1:0] path_i,
    input logic [   Levels:1]               path_priv_i,
    input logic [   LvlW-1:0]               bottom_i,
    input logic [IntFmtW-1:0]               intw_i,
    input logic [        1:0]               bucket_n_i,
    input logic [        1:0][   LeafW-1:0] bucket_i,

    // Status and route are valid with done_o; the rest holds until the next start_i and describes the
    // change as if the command were accepted
    output logic [1:0] status_o,
    output logic [2:0] route_o,
    output logic [LvlW-1:0] level_o,  // level of the bottom node, 0 for the root entry
    output logic [NodeFmtW-1:0] bot_o,  // bottom node, owned
    output logic [WordsW-1:0] bot_lw_o,  // its leaf words
    output logic [Stride-1:0] branch_o,  // branch of the prefix in the bottom node
    output logic [FanW-1:0] new_hi_o,  // bottom node planes after the change
    output logic [FanW-1:0] new_lo_o,
    output logic [IntFmtW-1:0] wnew_o,  // bottom internal word after the change
    output logic int_o,  // the prefix ends inside the bottom node
    output logic [1:0] rep_cnt_o,  // bucket that takes the place of the branch
    output logic [1:0][PfxW-1:0] rep_pfx_o,
    output logic [2:0][PfxW-1:0] mk_pfx_o,  // prefixes of a new node
    output logic [DataW:0] mk_fb_o  // and its fallback
);

  `include "pna_assert.svh"
  `include "pna_sid_lpm_types.svh"

  if (NodeFmtW != $bits(
          node_t
      ) || IntFmtW != $bits(
          intw_t
      ) || PfxW != $bits(
          pfx_t
      ) || LvlW != LevelW || WordsW != LeafIdxW || LeafW != $bits(
          leaf_t
      )) begin : g_width_check
    $error("pna_sid_lpm_decide: port widths do not match the word formats");
  end

  localparam int unsigned MaxOld = 2 * Levels + 4;  // blocks one command can replace

  typedef enum logic [1:0] {
    StIdle,
    StBottom,
    StDecide
  } state_e;

  state_e state_q, state_d;

  pfx_t pfx;
  logic [RootBits-1:0] idx;
  logic [LvlW-1:0] kb;
  logic [LvlW-1:0] kb_q;  // a copy of the walk's bottom level, which keeps its fan-out in the walk
  intw_t wbot;
  logic [1:0] qn;
  leaf_t [1:0] qraw;

  assign pfx  = pfx_t'(pfx_i);
  assign idx  = pfx.key[KeyW-1-:RootBits];
  assign kb   = kb_q;
  assign wbot = intw_t'(intw_i);
  assign qn   = bucket_n_i;
  assign qraw = bucket_i;

  // BOTTOM NODE
  // The bottom node and its counts are registered before the decision, which keeps the path mux and
  // the popcounts off the decision and off the bank request of the gather.
  logic  [    LvlW-1:0] kb_node;
  node_t                bot_in;
  node_t                bot_q;  // bottom node, owned
  node_t                bot;
  logic  [LeafIdxW-1:0] bot_lw_q;
  logic  [   RankW-1:0] bot_nch_q;
  logic  [   RankW-1:0] wcount_q;  // internal prefixes of the bottom node

  // Level 0 stands for the root entry, which has no node; level 1 is read in its place and ignored
  assign kb_node = (kb == '0) ? LvlW'(1) : kb;
  assign bot_in  = owned(path_i[kb_node], path_priv_i[kb_node]);
  assign bot     = bot_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      kb_q <= bottom_i;
    end
    if (state_q == StBottom) begin
      bot_q     <= bot_in;
      bot_lw_q  <= leaf_rank(bot_in.hi, bot_in.lo, '1);
      bot_nch_q <= popcount(bot_in.hi & bot_in.lo);
      wcount_q  <= bot_in.iv ? popcount({1'b0, wbot.ibm}) : '0;
    end
  end

  // DECISION INPUTS
  logic  [    LenW-1:0] bot_depth;
  logic                 is_int;
  logic  [  Stride-1:0] bot_branch;
  logic  [  Stride-1:0] int_l;
  logic  [  Stride-1:0] ipos;
  logic                 int_present;
  pfx_t  [         1:0] qw;
  logic  [         1:0] qhit;
  logic  [   RankW-1:0] wcount_after;
  logic  [LeafIdxW-1:0] lw_after;
  logic                 collapse;
  logic  [         1:0] q_keep_cnt;
  pfx_t  [         1:0] q_keep;
  intw_t                wupd;

  assign bot_depth   = level_depth(kb);
  assign is_int      = kb != '0 && pfx.len < bot_depth + LenW'(Stride);
  assign bot_branch  = level_bits(pfx.key, kb);
  assign int_l       = Stride'(pfx.len - bot_depth);
  assign ipos        = int_pos(int_l, Stride'(bot_branch >> (LenW'(Stride) - LenW'(int_l))));
  assign int_present = bot.iv && wbot.ibm[ipos];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      qw[i]   = leaf_unpack(qraw[i].key, qraw[i].len, qraw[i].data, idx);
      qhit[i] = 32'(qn) > i && same_pfx(pfx.key, pfx.len, qw[i].key, qw[i].len);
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
    lw_after     = bot_lw_q - LeafIdxW'(!is_int);
    collapse     = bot_nch_q == '0 && 32'(lw_after) + 32'(wcount_after) <= 2;
  end

  always_comb begin
    wupd            = bot.iv ? wbot : '0;
    wupd.ibm[ipos]  = !del_i;
    wupd.data[ipos] = del_i ? '0 : pfx.data;
  end

  // DECISION
  // Every rejection except a lack of blocks is found before the first write. The change itself is
  // worked out without the status, which keeps the compares off the steps' registers.
  stat_e            status;
  route_e           route;
  logic             new_node;  // a full bucket and the new prefix move into a new node
  logic             joins;  // the new prefix joins a bucket
  logic             gather;  // the bottom node collapses into a bucket of its parent
  logic   [    1:0] rep_cnt;
  pfx_t   [    1:0] rep_pfx;
  logic   [Fan-1:0] new_hi;
  logic   [Fan-1:0] new_lo;

  assign new_node = !del_i && !is_int && qn == 2'd2;
  assign joins    = !del_i && !is_int && qn != 2'd2;
  assign gather   = del_i && kb != '0 && collapse;

  always_comb begin
    status = StatOk;
    if (is_int) begin
      if (!del_i && int_present) begin
        status = StatDup;
      end
      if (del_i && !int_present) begin
        status = StatNotFound;
      end
    end else begin
      if (!del_i && qhit != '0) begin
        status = StatDup;
      end
      if (del_i && qhit == '0) begin
        status = StatNotFound;
      end
    end
    if (status == StatOk && !del_i && 32'(count_i) >= MaxPrefixes) begin
      status = StatFull;
    end
    if (status == StatOk && 32'(defer_count_i) + MaxOld > DeferDepth) begin
      status = StatFull;
    end

    if (status != StatOk) begin
      route = RouteReject;
    end else if (kb == '0) begin
      route = new_node ? RouteRootNode : RouteRoot;
    end else if (gather) begin
      route = RouteGather;
    end else if (is_int) begin
      route = RouteInt;
    end else begin
      route = new_node ? RouteNewNode : RouteBucket;
    end
  end

  // An insert joins the bucket; a collapsing node is gathered from nothing
  always_comb begin
    rep_pfx = q_keep;
    rep_cnt = q_keep_cnt;
    if (joins) begin
      rep_pfx[qn[0]] = pfx;
      rep_cnt        = qn + 1'b1;
    end
    new_hi = bot.hi;
    new_lo = bot.lo;
    if (new_node) begin
      new_hi[bot_branch] = 1'b1;
      new_lo[bot_branch] = 1'b1;
    end else if (!is_int) begin
      {new_hi[bot_branch], new_lo[bot_branch]} = rep_cnt;
    end
    if (gather) begin
      rep_cnt = '0;
    end
  end

  // SEQUENCER
  always_comb begin
    state_d = state_q;
    done_o  = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StBottom;
        end
      end

      StBottom: begin
        state_d = StDecide;
      end

      StDecide: begin
        done_o  = 1'b1;
        state_d = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // OUTPUTS
  assign status_o  = status;
  assign route_o   = route;
  assign level_o   = kb_q;
  assign bot_o     = bot;
  assign bot_lw_o  = bot_lw_q;
  assign branch_o  = bot_branch;
  assign new_hi_o  = new_hi;
  assign new_lo_o  = new_lo;
  assign wnew_o    = is_int ? wupd : (bot.iv ? wbot : '0);
  assign int_o     = is_int;
  assign rep_cnt_o = rep_cnt;
  assign rep_pfx_o = rep_pfx;
  assign mk_pfx_o  = {pfx, qw[1], qw[0]};
  assign mk_fb_o   = bot.iv ? int_best(wbot.ibm, wbot.data, bot_branch) : '0;

  // The tags are not needed here
  logic unused_tags;
  assign unused_tags = ^{wbot.tag, qraw[0].tag, qraw[1].tag};

  // ASSERTIONS
  `PNA_ASSERT(start_when_idle, start_i |-> state_q == StIdle)

endmodule
