// Copy of a child or leaf block into a new block with one branch changed.
module pna_sid_lpm_rebuild #(
    parameter  int unsigned KeyW     = 64,
    parameter  int unsigned RootBits = 9,
    parameter  int unsigned Stride   = 5,
    parameter  int unsigned Levels   = 11,
    parameter  int unsigned DataW    = 2,
    parameter  int unsigned NPtrW    = 10,
    parameter  int unsigned LPtrW    = 13,
    parameter  int unsigned NodeW    = 94,
    parameter  int unsigned LeafW    = 64,
    parameter  int unsigned AccW     = 94,
    parameter  int unsigned BankW    = 4,
    parameter  int unsigned AddrW    = 13,
    localparam int unsigned FanW     = 1 << Stride,
    localparam int unsigned NodeFmtW = 2 * FanW + NPtrW + LPtrW + DataW + 5,
    localparam int unsigned IntFmtW  = (FanW - 1) * (DataW + 1) + 1,
    localparam int unsigned LvlW     = $clog2(Levels + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic leaf_i,  // rebuild the leaf block, else the child block
    input logic [LvlW-1:0] level_i,  // level of the node that owns the block
    input logic [NodeFmtW-1:0] cur_i,  // owned node word
    input logic [FanW-1:0] old_hi_i,
    input logic [FanW-1:0] old_lo_i,
    input logic [FanW-1:0] new_hi_i,
    input logic [FanW-1:0] new_lo_i,
    input logic tgt_v_i,  // branch tgt_i gets new content
    input logic [Stride-1:0] tgt_i,
    input logic [NodeFmtW-1:0] tgt_node_i,
    input logic [1:0][LeafW-1:0] tgt_leaf_i,
    input logic wmode_i,  // replace the internal word and recompute child fallbacks
    input logic wnew_v_i,
    input logic [IntFmtW-1:0] wnew_i,
    output logic busy_o,
    output logic done_o,
    output logic fail_o,
    output logic [NodeFmtW-1:0] cur_o,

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
    input  logic             acc_rvalid_i,
    input  logic [ AccW-1:0] acc_rdata_i,

    output logic             jnl_valid_o,
    output logic             jnl_new_o,
    output logic [BankW-1:0] jnl_bank_o,
    output logic [AddrW-1:0] jnl_ptr_o,
    output logic [      2:0] jnl_cls_o,
    output logic             jnl_priv_o
);

  `include "pna_assert.svh"
  `include "pna_sid_lpm_types.svh"

  localparam int unsigned LeafBank = Levels + 2;

  if (NodeFmtW != $bits(
          node_t
      ) || IntFmtW != $bits(
          intw_t
      ) || LeafW != LeafBits || NodeW != NodeBits) begin : g_width_check
    $error("pna_sid_lpm_rebuild: word widths do not match the word formats");
  end

  typedef enum logic [3:0] {
    StIdle,
    StSize,
    StAlloc,
    StAllocWait,
    StNext,
    StAddr,
    StRd,
    StCap,
    StWr,
    StTail,
    StTailRd,
    StTailCap,
    StTailWr,
    StJournal,
    StDone,
    StFail
  } state_e;

  state_e state_q, state_d;

  logic              leaf_q;
  logic  [BankW-1:0] bank_q;
  node_t             cur_q;
  logic [Fan-1:0] old_hi_q, old_lo_q, new_hi_q, new_lo_q;
  logic               tgt_v_q;
  logic  [Stride-1:0] tgt_q;
  node_t              tgt_node_q;
  leaf_t [       1:0] tgt_leaf_q;
  logic               wmode_q;
  logic               wnew_v_q;
  intw_t              wnew_q;

  logic [Fan-1:0] rem_q, rem_d;  // branches still to copy
  logic sub_q, sub_d;  // second word of a bucket
  logic [AddrW-1:0] base_q, base_d;  // new block
  logic [AccW-1:0] word_q, word_d;

  // BLOCK GEOMETRY
  // The block sizes are counted in a cycle of their own after the start and then held, which keeps the
  // popcounts off the allocator request, the journal write and the tail address.
  logic [Fan-1:0] old_child, new_child;
  logic [RankW-1:0] old_nch, new_nch;
  logic [RankW-1:0] old_nch_q, new_nch_q;
  logic new_iv;
  logic [LeafIdxW-1:0] old_size, new_size;
  logic [LeafIdxW-1:0] old_size_q, new_size_q;
  logic [ClassW-1:0] old_cls_q, new_cls_q;
  logic [LeafIdxW-1:0] old_lw, new_lw;
  logic [Stride-1:0] bb_next;
  logic [Stride-1:0] bb_q, bb_d;  // branch being copied
  logic [Fan-1:0] bb_below;
  logic [AddrW-1:0] src, dst;
  logic [AddrW-1:0] src_q, src_d, dst_q, dst_d;
  logic             bb_is_tgt;
  logic             bb_two;
  logic [AddrW-1:0] old_base;
  logic             old_priv;

  assign old_child = old_hi_q & old_lo_q;
  assign new_child = new_hi_q & new_lo_q;
  assign old_nch   = popcount(old_child);
  assign new_nch   = popcount(new_child);
  assign new_iv    = wmode_q ? wnew_v_q : cur_q.iv;
  assign old_lw    = leaf_rank(old_hi_q, old_lo_q, '1);
  assign new_lw    = leaf_rank(new_hi_q, new_lo_q, '1);
  assign old_size  = leaf_q ? old_lw : LeafIdxW'(old_nch) + LeafIdxW'(cur_q.iv);
  assign new_size  = leaf_q ? new_lw : LeafIdxW'(new_nch) + LeafIdxW'(new_iv);
  assign old_base  = leaf_q ? AddrW'(cur_q.lptr) : AddrW'(cur_q.cptr);
  assign old_priv  = leaf_q ? cur_q.lpriv : cur_q.cpriv;

  always_comb begin
    bb_next = '0;
    for (int i = Fan - 1; i >= 0; i--) begin
      if (rem_q[i]) begin
        bb_next = Stride'(i);
      end
    end
  end

  assign bb_below  = below(bb_q);
  assign bb_is_tgt = tgt_v_q && bb_q == tgt_q;
  assign bb_two    = code_at(new_hi_q, new_lo_q, bb_q) == CodeTwo;

  always_comb begin
    if (leaf_q) begin
      src = AddrW'(cur_q.lptr) | AddrW'(leaf_rank(old_hi_q, old_lo_q, bb_below) + LeafIdxW'(sub_q));
      dst = base_q | AddrW'(leaf_rank(new_hi_q, new_lo_q, bb_below) + LeafIdxW'(sub_q));
    end else begin
      src = AddrW'(cur_q.cptr) | AddrW'(popcount(old_child & bb_below));
      dst = base_q | AddrW'(popcount(new_child & bb_below));
    end
  end

  // Child nodes copied out of a shared block lose their private flags.
  function automatic logic [AccW-1:0] child_copy(input node_t n, input logic [Stride-1:0] b);
    node_t    w;
    logic [DataW:0] fb;
    w  = n;
    fb = int_best(wnew_q.ibm, wnew_q.data, b);
    if (!cur_q.cpriv) begin
      w.cpriv = 1'b0;
      w.lpriv = 1'b0;
    end
    if (wmode_q) begin
      w.fbv = wnew_v_q && fb[DataW];
      w.fbd = fb[DataW-1:0];
    end
    return AccW'(w);
  endfunction

  // SEQUENCER
  always_comb begin
    state_d     = state_q;
    bb_d        = bb_q;
    src_d       = src_q;
    dst_d       = dst_q;
    rem_d       = rem_q;
    sub_d       = sub_q;
    base_d      = base_q;
    word_d      = word_q;

    al_req_o    = 1'b0;
    al_bank_o   = bank_q;
    al_cls_o    = new_cls_q;
    acc_req_o   = 1'b0;
    acc_we_o    = 1'b0;
    acc_bank_o  = bank_q;
    acc_addr_o  = src_q;
    acc_wdata_o = word_q;
    jnl_valid_o = 1'b0;
    jnl_new_o   = 1'b1;
    jnl_bank_o  = bank_q;
    jnl_ptr_o   = al_ptr_i;
    jnl_cls_o   = new_cls_q;
    jnl_priv_o  = 1'b1;
    done_o      = 1'b0;
    fail_o      = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StSize;
        end
      end

      StSize: begin
        state_d = StAlloc;
      end

      StAlloc: begin
        rem_d = leaf_q ? (new_hi_q ^ new_lo_q) : new_child;
        sub_d = 1'b0;
        if (new_size_q == '0) begin
          base_d  = '0;
          state_d = StJournal;
        end else begin
          al_req_o = 1'b1;
          state_d  = StAllocWait;
        end
      end

      StAllocWait: begin
        if (al_done_i) begin
          if (al_ok_i) begin
            base_d      = al_ptr_i;
            jnl_valid_o = 1'b1;
            state_d     = StNext;
          end else begin
            state_d = StFail;
          end
        end
      end  // The next branch is picked in one cycle and its word addresses are formed in the next
      StNext: begin
        bb_d    = bb_next;
        state_d = (rem_q == '0) ? StTail : StAddr;
      end

      StAddr: begin
        src_d = src;
        dst_d = dst;
        if (bb_is_tgt) begin
          word_d  = leaf_q ? AccW'(tgt_leaf_q[sub_q]) : AccW'(tgt_node_q);
          state_d = StWr;
        end else begin
          state_d = StRd;
        end
      end

      StRd: begin
        acc_req_o = 1'b1;
        if (acc_gnt_i) begin
          state_d = StCap;
        end
      end

      StCap: begin
        word_d  = leaf_q ? acc_rdata_i : child_copy(node_t'(acc_rdata_i[$bits(node_t)-1:0]), bb_q);
        state_d = StWr;
      end

      StWr: begin
        acc_req_o  = 1'b1;
        acc_we_o   = 1'b1;
        acc_addr_o = dst_q;
        if (acc_gnt_i) begin
          if (leaf_q && bb_two && !sub_q) begin
            sub_d   = 1'b1;
            state_d = StAddr;
          end else begin
            sub_d       = 1'b0;
            rem_d[bb_q] = 1'b0;
            state_d     = StNext;
          end
        end
      end

      // The internal word follows the children in a child block
      StTail: begin
        if (leaf_q || !new_iv) begin
          state_d = StJournal;
        end else if (wmode_q) begin
          word_d  = AccW'(wnew_q);
          state_d = StTailWr;
        end else begin
          state_d = StTailRd;
        end
      end

      StTailRd: begin
        acc_req_o  = 1'b1;
        acc_addr_o = AddrW'(cur_q.cptr) | AddrW'(old_nch_q);
        if (acc_gnt_i) begin
          state_d = StTailCap;
        end
      end

      StTailCap: begin
        word_d  = acc_rdata_i;
        state_d = StTailWr;
      end

      StTailWr: begin
        acc_req_o  = 1'b1;
        acc_we_o   = 1'b1;
        acc_addr_o = base_q | AddrW'(new_nch_q);
        if (acc_gnt_i) begin
          state_d = StJournal;
        end
      end

      StJournal: begin
        if (old_size_q != '0) begin
          jnl_valid_o = 1'b1;
          jnl_new_o   = 1'b0;
          jnl_ptr_o   = old_base;
          jnl_cls_o   = old_cls_q;
          jnl_priv_o  = old_priv;
        end
        state_d = StDone;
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

  // RESULT
  always_comb begin
    node_t n;
    n    = cur_q;
    n.hi = new_hi_q;
    n.lo = new_lo_q;
    if (leaf_q) begin
      n.lptr  = LPtrW'(base_q);
      n.lpriv = new_size_q != '0;
    end else begin
      n.cptr  = NPtrW'(base_q);
      n.cpriv = new_size_q != '0;
      n.iv    = new_iv;
    end
    cur_o = n;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      rem_q   <= '0;
      sub_q   <= 1'b0;
      base_q  <= '0;
    end else begin
      state_q <= state_d;
      rem_q   <= rem_d;
      sub_q   <= sub_d;
      base_q  <= base_d;
    end
  end

  always_ff @(posedge clk_i) begin
    word_q <= word_d;
    bb_q   <= bb_d;
    if (state_q == StSize) begin
      old_nch_q  <= old_nch;
      new_nch_q  <= new_nch;
      old_size_q <= old_size;
      new_size_q <= new_size;
      old_cls_q  <= class_of(old_size);
      new_cls_q  <= class_of(new_size);
    end
    src_q <= src_d;
    dst_q <= dst_d;
    if (state_q == StIdle && start_i) begin
      leaf_q     <= leaf_i;
      bank_q     <= leaf_i ? BankW'(LeafBank) : BankW'(level_i) + 1'b1;
      cur_q      <= node_t'(cur_i);
      old_hi_q   <= old_hi_i;
      old_lo_q   <= old_lo_i;
      new_hi_q   <= new_hi_i;
      new_lo_q   <= new_lo_i;
      tgt_v_q    <= tgt_v_i;
      tgt_q      <= tgt_i;
      tgt_node_q <= node_t'(tgt_node_i);
      tgt_leaf_q <= tgt_leaf_i;
      wmode_q    <= wmode_i;
      wnew_v_q   <= wnew_v_i;
      wnew_q     <= intw_t'(wnew_i);
    end
  end

  assign busy_o = state_q != StIdle;

  // ASSERTIONS
  `PNA_ASSERT(start_when_idle, start_i |-> state_q == StIdle)
  `PNA_ASSERT(read_data_expected, (state_q == StCap || state_q == StTailCap) |-> acc_rvalid_i)
  `PNA_ASSERT(block_fits, (state_q == StAlloc && new_size_q != '0) |-> 32'(new_size_q) <= 2 * Fan)
  `PNA_ASSERT(no_target_outside,
              (state_q == StAlloc && tgt_v_q && !leaf_q) |-> new_child[tgt_q] || wmode_q)

endmodule
