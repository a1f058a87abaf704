// Gather of the prefixes that stay in a collapsing bottom node, and release of its blocks.
module pna_sid_lpm_gather #(
    parameter  int unsigned KeyW     = 64,
    parameter  int unsigned RootBits = 9,
    parameter  int unsigned Stride   = 5,
    parameter  int unsigned Levels   = 11,
    parameter  int unsigned DataW    = 2,
    parameter  int unsigned NPtrW    = 10,
    parameter  int unsigned LPtrW    = 13,
    parameter  int unsigned LeafW    = 64,
    parameter  int unsigned AccW     = 94,
    parameter  int unsigned BankW    = 4,
    parameter  int unsigned AddrW    = 13,
    localparam int unsigned FanW     = 1 << Stride,
    localparam int unsigned NodeFmtW = 2 * FanW + NPtrW + LPtrW + DataW + 5,
    localparam int unsigned IntFmtW  = (FanW - 1) * (DataW + 1) + 1,
    localparam int unsigned PfxW     = KeyW + $clog2(KeyW + 1) + DataW,
    localparam int unsigned LvlW     = $clog2(Levels + 2),
    localparam int unsigned WordsW   = Stride + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Decision
    input  logic                start_i,
    input  logic [    PfxW-1:0] pfx_i,
    input  logic                del_int_i,  // the deleted prefix is internal, no leaf to skip
    input  logic [    LvlW-1:0] level_i,
    input  logic [NodeFmtW-1:0] bot_i,
    input  logic [  WordsW-1:0] bot_lw_i,
    input  logic [ IntFmtW-1:0] wnew_i,
    output logic                done_o,

    // One remaining prefix per push
    output logic            push_o,
    output logic [PfxW-1:0] push_pfx_o,

    output logic             acc_req_o,
    output logic [BankW-1:0] acc_bank_o,
    output logic [AddrW-1:0] acc_addr_o,
    input  logic             acc_gnt_i,
    input  logic             acc_rvalid_i,
    input  logic [ AccW-1:0] acc_rdata_i,

    output logic             jnl_valid_o,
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
      ) || PfxW != $bits(
          pfx_t
      ) || LvlW != LevelW || WordsW != LeafIdxW || LeafW != LeafBits ||
          AccW < LeafW) begin : g_width_check
    $error("pna_sid_lpm_gather: port widths do not match the word formats");
  end

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StCapture,
    StCompare,
    StPick,
    StRecord,
    StFreeInt,
    StFreeLeaf
  } state_e;

  state_e state_q, state_d;

  pfx_t                 pfx;
  node_t                bot;
  intw_t                wnew;
  logic  [RootBits-1:0] idx;
  logic  [    LenW-1:0] bot_depth;

  assign pfx       = pfx_t'(pfx_i);
  assign bot       = node_t'(bot_i);
  assign wnew      = intw_t'(wnew_i);
  assign idx       = pfx.key[KeyW-1-:RootBits];
  assign bot_depth = level_depth(level_i);

  logic [1:0] gi_q, gi_d;  // leaf words read
  logic [IntW-1:0] wrem_q, wrem_d;  // internal prefixes still to gather
  logic [Stride-1:0] gpos;
  logic [Stride-1:0] gpos_q, gpos_d;
  leaf_t word_q;  // leaf word read last
  pfx_t  gather_pfx;

  assign gather_pfx = leaf_unpack(word_q.key, word_q.len, word_q.data, idx);

  always_comb begin
    gpos = '0;
    for (int i = IntW - 1; i >= 0; i--) begin
      if (wrem_q[i]) begin
        gpos = Stride'(i);
      end
    end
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
    first  = (Stride + 1)'(1) << l;  // first position of length l
    bits   = KeyW'(rel - first);
    p.key  = (pfx.key & ~({KeyW{1'b1}} >> bot_depth)) | (bits << (KeyW - 32'(bot_depth) - 32'(l)));
    p.len  = bot_depth + LenW'(l);
    p.data = data;
    return p;
  endfunction

  // SEQUENCER
  always_comb begin
    state_d     = state_q;
    gi_d        = gi_q;
    wrem_d      = wrem_q;
    gpos_d      = gpos_q;
    push_o      = 1'b0;
    push_pfx_o  = gather_pfx;
    acc_req_o   = 1'b0;
    acc_bank_o  = '0;
    acc_addr_o  = '0;
    jnl_valid_o = 1'b0;
    jnl_bank_o  = BankW'(LeafBank);
    jnl_ptr_o   = '0;
    jnl_cls_o   = '0;
    jnl_priv_o  = 1'b0;
    done_o      = 1'b0;

    unique case (state_q)
      // Loaded while idle, so that the start does not reach the registers
      StIdle: begin
        gi_d   = '0;
        wrem_d = wnew.ibm;
        if (start_i) begin
          state_d = StRead;
        end
      end

      // LEAVES
      StRead: begin
        if (32'(gi_q) == 32'(bot_lw_i)) begin
          state_d = StPick;
        end else begin
          acc_req_o  = 1'b1;
          acc_bank_o = BankW'(LeafBank);
          acc_addr_o = AddrW'(bot.lptr) | AddrW'(gi_q);
          if (acc_gnt_i) begin
            state_d = StCapture;
          end
        end
      end

      // The word is registered before the compare, which keeps the bank read mux off the replacement
      StCapture: begin
        state_d = StCompare;
      end

      StCompare: begin
        push_o  = !(!del_int_i && same_pfx(pfx.key, pfx.len, gather_pfx.key, gather_pfx.len));
        gi_d    = gi_q + 1'b1;
        state_d = StRead;
      end

      // INTERNAL PREFIXES
      // One internal prefix is picked in one cycle and turned into a prefix record in the next
      StPick: begin
        gpos_d = gpos;
        if (wrem_q == '0) begin
          state_d = StFreeInt;
        end else begin
          wrem_d[gpos] = 1'b0;
          state_d      = StRecord;
        end
      end

      StRecord: begin
        push_o     = 1'b1;
        push_pfx_o = int_pfx(gpos_q, wnew.data[gpos_q]);
        state_d    = StPick;
      end

      // RELEASE
      // The bottom node disappears: its internal word and its leaf block are released
      StFreeInt: begin
        jnl_valid_o = bot.iv;
        jnl_bank_o  = BankW'(level_i) + 1'b1;
        jnl_ptr_o   = AddrW'(bot.cptr);
        jnl_priv_o  = bot.cpriv;
        state_d     = StFreeLeaf;
      end

      StFreeLeaf: begin
        jnl_valid_o = bot_lw_i != '0;
        jnl_ptr_o   = AddrW'(bot.lptr);
        jnl_cls_o   = class_of(bot_lw_i);
        jnl_priv_o  = bot.lpriv;
        done_o      = 1'b1;
        state_d     = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      gi_q    <= '0;
    end else begin
      state_q <= state_d;
      gi_q    <= gi_d;
    end
  end

  always_ff @(posedge clk_i) begin
    wrem_q <= wrem_d;
    gpos_q <= gpos_d;
    if (state_q == StCapture) begin
      word_q <= leaf_t'(acc_rdata_i[LeafW-1:0]);
    end
  end

  // Read data is sampled only in the capture state; the node pointers and flags are used only in part
  logic unused_inputs;
  assign unused_inputs = ^{acc_rdata_i, word_q.tag, wnew.tag, pfx.data, bot.hi, bot.lo, bot.fbv, bot.fbd,
                           bot.tag};

  // ASSERTIONS
  `PNA_ASSERT(start_when_idle, start_i |-> state_q == StIdle)
  `PNA_ASSERT(gather_data_expected, state_q == StCapture |-> acc_rvalid_i)

endmodule
