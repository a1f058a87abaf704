// Subtree for three prefixes that no longer fit one bucket: a chain of nodes down to the level that separates them.
module pna_sid_lpm_mknode #(
    parameter  int unsigned KeyW     = 64,
    parameter  int unsigned RootBits = 9,
    parameter  int unsigned Stride   = 5,
    parameter  int unsigned Levels   = 11,
    parameter  int unsigned DataW    = 2,
    parameter  int unsigned NPtrW    = 10,
    parameter  int unsigned LPtrW    = 13,
    parameter  int unsigned AccW     = 94,
    parameter  int unsigned BankW    = 4,
    parameter  int unsigned AddrW    = 13,
    localparam int unsigned FanW     = 1 << Stride,
    localparam int unsigned NodeFmtW = 2 * FanW + NPtrW + LPtrW + DataW + 5,
    localparam int unsigned PfxW     = KeyW + $clog2(KeyW + 1) + DataW,
    localparam int unsigned LvlW     = $clog2(Levels + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic [LvlW-1:0] top_i,  // level of the node that hangs in the parent branch
    input logic [2:0][PfxW-1:0] pfx_i,
    input logic fb_v_i,  // fallback of the top node
    input logic [DataW-1:0] fb_d_i,
    output logic busy_o,
    output logic done_o,
    output logic fail_o,
    output logic [NodeFmtW-1:0] node_o,

    output logic             al_req_o,
    output logic [BankW-1:0] al_bank_o,
    output logic [      2:0] al_cls_o,
    input  logic             al_done_i,
    input  logic             al_ok_i,
    input  logic [AddrW-1:0] al_ptr_i,

    output logic             acc_req_o,
    output logic             acc_we_o,
    output logic [BankW-1:0] acc_bank_o,
    output logic [AddrW-1:0] acc_addr_o,
    output logic [ AccW-1:0] acc_wdata_o,
    input  logic             acc_gnt_i,

    output logic             jnl_valid_o,
    output logic [BankW-1:0] jnl_bank_o,
    output logic [AddrW-1:0] jnl_ptr_o,
    output logic [      2:0] jnl_cls_o
);

  `include "pna_assert.svh"
  `include "pna_sid_lpm_types.svh"

  localparam int unsigned LeafBank = Levels + 2;

  if (NodeFmtW != $bits(node_t) || PfxW != $bits(pfx_t) || LvlW != LevelW) begin : g_width_check
    $error("pna_sid_lpm_mknode: port widths do not match the word formats");
  end

  typedef enum logic [3:0] {
    StIdle,
    StSplit,
    StIntAlloc,
    StIntWait,
    StIntWr,
    StLeafAlloc,
    StLeafWait,
    StLeafWr,
    StChainAlloc,
    StChainWait,
    StChainWr,
    StDone,
    StFail
  } state_e;

  state_e state_q, state_d;

  pfx_t [      2:0] pfx_q;
  logic [ LvlW-1:0] top_q;
  logic             fb_v_q;
  logic [DataW-1:0] fb_d_q;
  logic [LvlW-1:0] lvl_q, lvl_d;
  node_t node_q, node_d;
  logic [1:0] wr_q, wr_d;  // leaf word being written
  logic [AddrW-1:0] base_q, base_d;
  logic [BankW-1:0] bank_q;  // bank of the block being taken and written

  // The bank has a register of its own, so that the level register does not also fan out into the
  // bank selects of the whole trie.
  logic [BankW-1:0] bank_d;

  always_comb begin
    unique case (state_d)
      StIntAlloc, StIntWait, StIntWr:    bank_d = BankW'(lvl_d) + 1'b1;
      StLeafAlloc, StLeafWait, StLeafWr: bank_d = BankW'(LeafBank);
      default:                           bank_d = BankW'(lvl_d);
    endcase
  end

  // PLACEMENT AT THE CURRENT LEVEL
  logic  [2:0]             inner;  // ends inside the node
  logic  [2:0][Stride-1:0] branch;
  logic                    chain;
  intw_t                   intw;
  logic  [1:0]             below_count;
  logic  [2:0][       1:0] order;  // prefix index of the i-th leaf word
  logic [Fan-1:0] leaf_hi, leaf_lo;
  logic [LenW-1:0] depth;

  assign depth = level_depth(lvl_q);

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      inner[i]  = pfx_q[i].len < depth + LenW'(Stride);
      branch[i] = level_bits(pfx_q[i].key, lvl_q);
    end
    chain = inner == '0 && branch[0] == branch[1] && branch[1] == branch[2];
  end

  // Internal word of the separating node
  always_comb begin
    logic [Stride-1:0] l;
    logic [Stride-1:0] pos;
    intw = '0;
    l    = '0;
    pos  = '0;
    for (int i = 0; i < 3; i++) begin
      if (inner[i]) begin
        l              = Stride'(pfx_q[i].len - depth);
        pos            = int_pos(l, Stride'(branch[i] >> (LenW'(Stride) - LenW'(l))));
        intw.ibm[pos]  = 1'b1;
        intw.data[pos] = pfx_q[i].data;
      end
    end
  end

  // Leaf words in branch order; two words in one branch form a bucket of two
  always_comb begin
    logic [2:0][1:0] rank;
    below_count = '0;
    leaf_hi     = '0;
    leaf_lo     = '0;
    order       = '0;
    for (int i = 0; i < 3; i++) begin
      rank[i] = '0;
      for (int j = 0; j < 3; j++) begin
        if (j != i && !inner[j] && (branch[j] < branch[i] || (branch[j] == branch[i] && j < i))) begin
          rank[i] = rank[i] + 1'b1;
        end
      end
    end
    for (int i = 0; i < 3; i++) begin
      if (!inner[i]) begin
        below_count    = below_count + 1'b1;
        order[rank[i]] = 2'(i);
        if (leaf_lo[branch[i]]) begin
          leaf_lo[branch[i]] = 1'b0;
          leaf_hi[branch[i]] = 1'b1;
        end else begin
          leaf_lo[branch[i]] = 1'b1;
        end
      end
    end
  end

  // SEQUENCER
  always_comb begin
    state_d     = state_q;
    lvl_d       = lvl_q;
    node_d      = node_q;
    wr_d        = wr_q;
    base_d      = base_q;

    al_req_o    = 1'b0;
    al_bank_o   = bank_q;
    al_cls_o    = '0;
    acc_req_o   = 1'b0;
    acc_we_o    = 1'b1;
    acc_bank_o  = bank_q;
    acc_addr_o  = base_q;
    acc_wdata_o = '0;
    jnl_valid_o = 1'b0;
    jnl_bank_o  = al_bank_o;
    jnl_ptr_o   = al_ptr_i;
    jnl_cls_o   = al_cls_o;
    done_o      = 1'b0;
    fail_o      = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StSplit;
        end
      end

      StSplit: begin
        node_d = '0;
        if (chain) begin
          lvl_d = lvl_q + 1'b1;
        end else begin
          state_d = (inner != '0) ? StIntAlloc : StLeafAlloc;
        end
      end

      // INTERNAL WORD
      StIntAlloc: begin
        al_req_o = 1'b1;
        state_d  = StIntWait;
      end

      StIntWait: begin
        if (al_done_i) begin
          if (al_ok_i) begin
            jnl_valid_o = 1'b1;
            base_d      = al_ptr_i;
            state_d     = StIntWr;
          end else begin
            state_d = StFail;
          end
        end
      end

      StIntWr: begin
        acc_req_o   = 1'b1;
        acc_wdata_o = AccW'(intw);
        if (acc_gnt_i) begin
          node_d.cptr  = NPtrW'(base_q);
          node_d.iv    = 1'b1;
          node_d.cpriv = 1'b1;
          state_d      = (below_count != '0) ? StLeafAlloc : StChainAlloc;
        end
      end

      // LEAF BLOCK
      StLeafAlloc: begin
        al_req_o = 1'b1;
        al_cls_o = class_of(LeafIdxW'(below_count));
        wr_d     = '0;
        state_d  = StLeafWait;
      end

      StLeafWait: begin
        al_cls_o  = class_of(LeafIdxW'(below_count));
        jnl_cls_o = al_cls_o;
        if (al_done_i) begin
          if (al_ok_i) begin
            jnl_valid_o = 1'b1;
            base_d      = al_ptr_i;
            state_d     = StLeafWr;
          end else begin
            state_d = StFail;
          end
        end
      end

      StLeafWr: begin
        acc_req_o   = 1'b1;
        acc_addr_o  = base_q | AddrW'(wr_q);
        acc_wdata_o = AccW'(leaf_word(pfx_q[order[wr_q]]));
        if (acc_gnt_i) begin
          wr_d = wr_q + 1'b1;
          if (wr_q + 1'b1 == below_count) begin
            node_d.hi    = leaf_hi;
            node_d.lo    = leaf_lo;
            node_d.lptr  = LPtrW'(base_q);
            node_d.lpriv = 1'b1;
            state_d      = StChainAlloc;
          end
        end
      end

      // CHAIN
      // The node built so far is written at its own level, and a node one level up points to it.
      StChainAlloc: begin
        if (lvl_q == top_q) begin
          node_d.fbv = fb_v_q;
          node_d.fbd = fb_d_q;
          state_d    = StDone;
        end else begin
          al_req_o = 1'b1;
          state_d  = StChainWait;
        end
      end

      StChainWait: begin
        if (al_done_i) begin
          if (al_ok_i) begin
            jnl_valid_o = 1'b1;
            base_d      = al_ptr_i;
            state_d     = StChainWr;
          end else begin
            state_d = StFail;
          end
        end
      end

      StChainWr: begin
        acc_req_o   = 1'b1;
        acc_wdata_o = AccW'(node_q);
        if (acc_gnt_i) begin
          node_d                                          = '0;
          node_d.hi[level_bits(pfx_q[0].key, lvl_q-1'b1)] = 1'b1;
          node_d.lo[level_bits(pfx_q[0].key, lvl_q-1'b1)] = 1'b1;
          node_d.cptr                                     = NPtrW'(base_q);
          node_d.cpriv                                    = 1'b1;
          lvl_d                                           = lvl_q - 1'b1;
          state_d                                         = StChainAlloc;
        end
      end

      StDone: begin
        done_o  = 1'b1;
        state_d = StIdle;
      end

      StFail: begin
        done_o  = 1'b1;
        fail_o  = 1'b1;
        state_d = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      lvl_q   <= '0;
      wr_q    <= '0;
      bank_q  <= '0;
    end else begin
      state_q <= state_d;
      lvl_q   <= (state_q == StIdle && start_i) ? top_i : lvl_d;
      wr_q    <= wr_d;
      bank_q  <= bank_d;
    end
  end

  always_ff @(posedge clk_i) begin
    node_q <= node_d;
    base_q <= base_d;
    if (state_q == StIdle && start_i) begin
      pfx_q  <= pfx_i;
      top_q  <= top_i;
      fb_v_q <= fb_v_i;
      fb_d_q <= fb_d_i;
    end
  end

  assign busy_o = state_q != StIdle;
  assign node_o = node_q;

  // ASSERTIONS
  `PNA_ASSERT(start_when_idle, start_i |-> state_q == StIdle)
  `PNA_ASSERT(split_within_levels, (state_q == StSplit) |-> 32'(lvl_q) <= Levels)
  `PNA_ASSERT(no_chain_at_last_level, (state_q == StSplit && 32'(lvl_q) == Levels) |-> !chain)
  `PNA_ASSERT(
      bank_of_step,
      (state_q == StIntWr || state_q == StChainWr || state_q == StLeafWr) |-> bank_q == ((state_q == StIntWr) ? BankW'(lvl_q) + 1'b1 : (state_q == StLeafWr) ? BankW'(LeafBank) : BankW'(lvl_q)))

endmodule
