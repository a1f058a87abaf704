// Walk of the pending version along the path of one prefix, one node per level.
module pna_sid_lpm_walk #(
    parameter  int unsigned KeyW     = 64,
    parameter  int unsigned RootBits = 9,
    parameter  int unsigned Stride   = 5,
    parameter  int unsigned Levels   = 11,
    parameter  int unsigned DataW    = 2,
    parameter  int unsigned NPtrW    = 10,
    parameter  int unsigned LPtrW    = 13,
    parameter  int unsigned NodeW    = 94,
    parameter  int unsigned LeafW    = 64,
    parameter  int unsigned RtW      = 16,
    parameter  int unsigned AccW     = 94,
    parameter  int unsigned BankW    = 4,
    parameter  int unsigned AddrW    = 13,
    localparam int unsigned FanW     = 1 << Stride,
    localparam int unsigned NodeFmtW = 2 * FanW + NPtrW + LPtrW + DataW + 5,
    localparam int unsigned IntFmtW  = (FanW - 1) * (DataW + 1) + 1,
    localparam int unsigned LvlW     = $clog2(Levels + 2),
    localparam int unsigned KLenW    = $clog2(KeyW + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             start_i,
    input  logic [ KeyW-1:0] key_i,
    input  logic [KLenW-1:0] len_i,
    input  logic             ver_i,
    output logic             done_o,

    // Path of the prefix: root entry, nodes down to the bottom level, and what the bottom branch holds
    output logic [RtW-1:0] rt_o,
    output logic [Levels:1][NodeFmtW-1:0] path_o,
    output logic [Levels:1] path_priv_o,  // node sits in a block of the pending batch
    output logic [LvlW-1:0] bottom_o,  // 0 when the root entry holds no node
    output logic [IntFmtW-1:0] intw_o,  // internal word of the bottom node, zero if none
    output logic [1:0] bucket_n_o,
    output logic [1:0][LeafW-1:0] bucket_o,

    output logic             acc_req_o,
    output logic [BankW-1:0] acc_bank_o,
    output logic [AddrW-1:0] acc_addr_o,
    input  logic             acc_gnt_i,
    input  logic             acc_rvalid_i,
    input  logic [ AccW-1:0] acc_rdata_i
);

  `include "pna_assert.svh"
  `include "pna_sid_lpm_types.svh"

  localparam int unsigned LeafBank = Levels + 2;

  if (NodeFmtW != $bits(
          node_t
      ) || IntFmtW != $bits(
          intw_t
      ) || LvlW != LevelW || KLenW != LenW || NodeW != NodeBits || LeafW != LeafBits ||
          RtW != RtBits || AccW < NodeW) begin : g_width_check
    $error("pna_sid_lpm_walk: port widths do not match the word formats");
  end

  typedef enum logic [3:0] {
    StIdle,
    StRootRd,
    StRootCap,
    StNodeRd,
    StNodeCap,
    StNodeStep,
    StIntRd,
    StIntCap,
    StBucketRd,
    StBucketCap,
    StDone
  } state_e;

  state_e state_q, state_d;

  logic  [KeyW-1:0] key_q;
  logic  [LenW-1:0] len_q;
  logic             ver_q;
  rt_t              rt_q;
  node_t [Levels:1] path_q;
  logic  [Levels:1] priv_q;
  logic [LvlW-1:0] lvl_q, lvl_d;
  logic [NPtrW-1:0] naddr_q, naddr_d;
  logic npriv_q, npriv_d;
  intw_t intw_q;
  logic [1:0] qn_q, qn_d;
  logic qi_q, qi_d;
  logic [AddrW-1:0] qaddr_q, qaddr_d;
  leaf_t [       1:0] bucket_q;
  node_t              node_q;  // node read last, a copy of its path entry
  logic  [ AddrW-1:0] int_addr_q;  // its internal word, after its children

  node_t              walk;
  code_e              code;
  rt_t                rt_in;

  // The branch of the level, its mask and whether the prefix ends in the level are decoded while the
  // node is captured, which keeps the level register off the step.
  logic  [Stride-1:0] branch_q;
  logic  [   Fan-1:0] below_q;
  logic               ends_q;

  assign walk  = node_q;
  assign code  = code_at(walk.hi, walk.lo, branch_q);
  assign rt_in = rt_t'(acc_rdata_i[RtW-1:0]);

  // SEQUENCER
  always_comb begin
    state_d    = state_q;
    lvl_d      = lvl_q;
    naddr_d    = naddr_q;
    npriv_d    = npriv_q;
    qn_d       = qn_q;
    qi_d       = qi_q;
    qaddr_d    = qaddr_q;
    acc_req_o  = 1'b0;
    acc_bank_o = '0;
    acc_addr_o = '0;
    done_o     = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          lvl_d   = '0;
          qn_d    = '0;
          qi_d    = 1'b0;
          state_d = StRootRd;
        end
      end

      StRootRd: begin
        acc_req_o  = 1'b1;
        acc_addr_o = AddrW'({ver_q, key_q[KeyW-1-:RootBits]});
        if (acc_gnt_i) begin
          state_d = StRootCap;
        end
      end

      StRootCap: begin
        if (rt_in.kind == CodeChild) begin
          lvl_d   = LvlW'(1);
          naddr_d = NPtrW'(rt_in.ptr);
          npriv_d = rt_in.priv;
          state_d = StNodeRd;
        end else if (rt_in.kind == CodeEmpty) begin
          state_d = StDone;
        end else begin
          qn_d    = (rt_in.kind == CodeTwo) ? 2'd2 : 2'd1;
          qaddr_d = AddrW'(rt_in.ptr);
          state_d = StBucketRd;
        end
      end

      StNodeRd: begin
        acc_req_o  = 1'b1;
        acc_bank_o = BankW'(lvl_q);
        acc_addr_o = AddrW'(naddr_q);
        if (acc_gnt_i) begin
          state_d = StNodeCap;
        end
      end

      StNodeCap: begin
        state_d = StNodeStep;
      end

      // Stop at the node that holds the prefix inside it or in one of its branches
      StNodeStep: begin
        if (ends_q) begin
          state_d = walk.iv ? StIntRd : StDone;
        end else if (code == CodeChild) begin
          lvl_d   = lvl_q + 1'b1;
          naddr_d = walk.cptr | NPtrW'(popcount(walk.hi & walk.lo & below_q));
          npriv_d = npriv_q && walk.cpriv;
          state_d = StNodeRd;
        end else begin
          qn_d    = (code == CodeTwo) ? 2'd2 : (code == CodeOne) ? 2'd1 : 2'd0;
          qaddr_d = AddrW'(walk.lptr) | AddrW'(leaf_rank(walk.hi, walk.lo, below_q));
          state_d = walk.iv ? StIntRd : (code == CodeEmpty ? StDone : StBucketRd);
        end
      end

      StIntRd: begin
        acc_req_o  = 1'b1;
        acc_bank_o = BankW'(lvl_q) + 1'b1;
        acc_addr_o = int_addr_q;
        if (acc_gnt_i) begin
          state_d = StIntCap;
        end
      end

      StIntCap: begin
        state_d = (qn_q != '0) ? StBucketRd : StDone;
      end

      // A bucket may start at an odd word, so its second word is found by an add
      StBucketRd: begin
        acc_req_o  = 1'b1;
        acc_bank_o = BankW'(LeafBank);
        acc_addr_o = qaddr_q + AddrW'(qi_q);
        if (acc_gnt_i) begin
          state_d = StBucketCap;
        end
      end

      StBucketCap: begin
        qi_d    = 1'b1;
        state_d = (qi_q || qn_q == 2'd1) ? StDone : StBucketRd;
      end

      StDone: begin
        done_o  = 1'b1;
        state_d = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      lvl_q   <= '0;
      qn_q    <= '0;
      qi_q    <= 1'b0;
    end else begin
      state_q <= state_d;
      lvl_q   <= lvl_d;
      qn_q    <= qn_d;
      qi_q    <= qi_d;
    end
  end

  always_ff @(posedge clk_i) begin
    naddr_q <= naddr_d;
    npriv_q <= npriv_d;
    qaddr_q <= qaddr_d;
    if (state_q == StNodeStep) begin
      int_addr_q <= AddrW'(walk.cptr) | AddrW'(popcount(walk.hi & walk.lo));
    end
    if (state_q == StIdle && start_i) begin
      key_q  <= key_i;
      len_q  <= len_i;
      ver_q  <= ver_i;
      rt_q   <= '0;
      intw_q <= '0;
    end
    if (state_q == StRootCap) begin
      rt_q <= rt_in;
    end
    if (state_q == StNodeCap) begin
      branch_q      <= level_bits(key_q, lvl_q);
      below_q       <= below(level_bits(key_q, lvl_q));
      ends_q        <= len_q < level_depth(lvl_q) + LenW'(Stride);
      path_q[lvl_q] <= node_t'(acc_rdata_i[$bits(node_t)-1:0]);
      priv_q[lvl_q] <= npriv_q;
      node_q        <= node_t'(acc_rdata_i[$bits(node_t)-1:0]);
    end
    if (state_q == StIntCap) begin
      intw_q <= intw_t'(acc_rdata_i[$bits(intw_t)-1:0]);
    end
    if (state_q == StBucketCap) begin
      bucket_q[qi_q] <= leaf_t'(acc_rdata_i[LeafW-1:0]);
    end
  end

  assign rt_o        = rt_q;
  assign path_o      = path_q;
  assign path_priv_o = priv_q;
  assign bottom_o    = lvl_q;
  assign intw_o      = intw_q;
  assign bucket_n_o  = qn_q;
  assign bucket_o    = bucket_q;

  // The read data is only sampled in the capture states; the walk needs no fallback or leaf flag
  logic unused_inputs;
  assign unused_inputs = ^{acc_rdata_i, walk.fbv, walk.fbd, walk.lpriv, walk.tag};

  // ASSERTIONS
  `PNA_ASSERT(start_when_idle, start_i |-> state_q == StIdle)
  `PNA_ASSERT(
      read_data_expected,
      (state_q == StRootCap || state_q == StNodeCap || state_q == StIntCap || state_q == StBucketCap) |-> acc_rvalid_i)
  `PNA_ASSERT(walk_in_levels, state_q == StNodeRd |-> lvl_q != '0 && 32'(lvl_q) <= Levels)
  `PNA_ASSERT(
      no_child_below_last,
      (state_q == StNodeStep && 32'(lvl_q) == Levels) |-> code != CodeChild || len_q < level_depth(
      lvl_q) + LenW'(Stride))

endmodule
