// Root tables: cleared after reset, rewritten one entry per command, copied from the live table at reclaim.
module pna_sid_lpm_root #(
    parameter  int unsigned KeyW     = 64,
    parameter  int unsigned RootBits = 9,
    parameter  int unsigned Stride   = 5,
    parameter  int unsigned Levels   = 11,
    parameter  int unsigned DataW    = 2,
    parameter  int unsigned NPtrW    = 10,
    parameter  int unsigned LPtrW    = 13,
    parameter  int unsigned LeafW    = 64,
    parameter  int unsigned RtW      = 16,
    parameter  int unsigned AccW     = 94,
    parameter  int unsigned BankW    = 4,
    parameter  int unsigned AddrW    = 13,
    localparam int unsigned FanW     = 1 << Stride,
    localparam int unsigned NodeFmtW = 2 * FanW + NPtrW + LPtrW + DataW + 5
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic busy_o,

    // New content of one pending root entry: empty, a bucket of one or two leaves, or a node
    input  logic                           place_i,
    input  logic                           ver_i,
    input  logic [RootBits-1:0]            idx_i,
    input  logic [     RtW-1:0]            old_i,       // the entry as the walk read it
    input  logic                           old_node_i,  // the walk went below the entry
    input  logic [         1:0]            rep_kind_i,  // 0 empty, 1 bucket, 2 node
    input  logic [         1:0]            rep_cnt_i,
    input  logic [NodeFmtW-1:0]            rep_node_i,
    input  logic [         1:0][LeafW-1:0] rep_leaf_i,
    output logic                           done_o,
    output logic                           fail_o,

    // Copy of the live table into the pending one
    input logic copy_i,
    input logic live_ver_i,

    output logic             al_req_o,
    output logic [BankW-1:0] al_bank_o,
    output logic [      2:0] al_cls_o,
    input  logic             al_done_i,
    input  logic             al_ok_i,
    input  logic [AddrW-1:0] al_ptr_i,

    output logic             jnl_valid_o,
    output logic             jnl_new_o,
    output logic [BankW-1:0] jnl_bank_o,
    output logic [AddrW-1:0] jnl_ptr_o,
    output logic [      2:0] jnl_cls_o,
    output logic             jnl_priv_o,

    output logic             acc_req_o,
    output logic             acc_we_o,
    output logic [BankW-1:0] acc_bank_o,
    output logic [AddrW-1:0] acc_addr_o,
    output logic [ AccW-1:0] acc_wdata_o,
    input  logic             acc_gnt_i,
    input  logic             acc_rvalid_i,
    input  logic [ AccW-1:0] acc_rdata_i
);

  `include "pna_assert.svh"
  `include "pna_sid_lpm_types.svh"

  localparam int unsigned LeafBank = Levels + 2;

  if (NodeFmtW != $bits(node_t) || LeafW != LeafBits || RtW != RtBits) begin : g_width_check
    $error("pna_sid_lpm_root: port widths do not match the word formats");
  end

  typedef enum logic [3:0] {
    StClear,
    StIdle,
    StOld,
    StAlloc,
    StWait,
    StWrite,
    StEntry,
    StDone,
    StFail,
    StCopyRd,
    StCopyCap,
    StCopyWr,
    StCopyDone
  } state_e;

  state_e state_q, state_d;

  logic                 ver_q;
  logic  [RootBits-1:0] idx_q;
  rt_t                  old_q;
  logic                 old_node_q;
  logic  [         1:0] kind_q;
  logic  [         1:0] cnt_q;
  node_t                node_q;
  leaf_t [         1:0] leaf_q;
  logic [AddrW-1:0] ptr_q, ptr_d;
  logic word_q, word_d;  // second word of a bucket
  rt_t entry_q, entry_d;
  logic [RootBits:0] count_q, count_d;  // reset clear and copy position

  logic [BankW-1:0] new_bank;
  logic [      2:0] new_cls;
  logic             live_q;  // live tag of the copy, from a flop because it selects a root RAM

  assign new_bank = (kind_q == 2'd2) ? BankW'(1) : BankW'(LeafBank);
  assign new_cls  = (kind_q == 2'd2) ? '0 : class_of(LeafIdxW'(cnt_q));

  // SEQUENCER
  always_comb begin
    state_d     = state_q;
    ptr_d       = ptr_q;
    word_d      = word_q;
    entry_d     = entry_q;
    count_d     = count_q;
    al_req_o    = 1'b0;
    al_bank_o   = new_bank;
    al_cls_o    = new_cls;
    jnl_valid_o = 1'b0;
    jnl_new_o   = 1'b0;
    jnl_bank_o  = BankW'(1);
    jnl_ptr_o   = AddrW'(old_q.ptr);
    jnl_cls_o   = '0;
    jnl_priv_o  = old_q.priv;
    acc_req_o   = 1'b0;
    acc_we_o    = 1'b1;
    acc_bank_o  = '0;
    acc_addr_o  = AddrW'({ver_q, idx_q});
    acc_wdata_o = AccW'(entry_q);
    done_o      = 1'b0;
    fail_o      = 1'b0;

    unique case (state_q)
      // Both tables start empty
      StClear: begin
        acc_req_o   = 1'b1;
        acc_addr_o  = AddrW'(count_q);
        acc_wdata_o = '0;
        if (acc_gnt_i) begin
          count_d = count_q + 1'b1;
          if (count_q == '1) begin
            state_d = StIdle;
          end
        end
      end

      StIdle: begin
        count_d = '0;
        word_d  = 1'b0;
        if (place_i) begin
          state_d = StOld;
        end else if (copy_i) begin
          state_d = StCopyRd;
        end
      end

      // What the entry held is replaced: its level-1 node or its bucket
      StOld: begin
        if (old_node_q) begin
          jnl_valid_o = 1'b1;
        end else if (old_q.kind == CodeOne || old_q.kind == CodeTwo) begin
          jnl_valid_o = 1'b1;
          jnl_bank_o  = BankW'(LeafBank);
          jnl_cls_o   = (old_q.kind == CodeTwo) ? 3'd1 : 3'd0;
        end
        entry_d = '0;
        state_d = (kind_q == 2'd0) ? StEntry : StAlloc;
      end

      StAlloc: begin
        al_req_o = 1'b1;
        state_d  = StWait;
      end

      StWait: begin
        if (al_done_i) begin
          if (al_ok_i) begin
            jnl_valid_o = 1'b1;
            jnl_new_o   = 1'b1;
            jnl_bank_o  = new_bank;
            jnl_ptr_o   = al_ptr_i;
            jnl_cls_o   = new_cls;
            jnl_priv_o  = 1'b1;
            ptr_d       = al_ptr_i;
            state_d     = StWrite;
          end else begin
            state_d = StFail;
          end
        end
      end

      StWrite: begin
        acc_req_o    = 1'b1;
        acc_bank_o   = new_bank;
        acc_addr_o   = ptr_q | AddrW'(word_q);
        acc_wdata_o  = (kind_q == 2'd2) ? AccW'(node_q) : AccW'(leaf_q[word_q]);
        entry_d.ptr  = PtrW'(ptr_q);
        entry_d.priv = 1'b1;
        entry_d.kind = (kind_q == 2'd2) ? CodeChild : (cnt_q == 2'd2) ? CodeTwo : CodeOne;
        if (acc_gnt_i) begin
          word_d = 1'b1;
          if (kind_q == 2'd2 || word_q || cnt_q == 2'd1) begin
            state_d = StEntry;
          end
        end
      end

      // The pending version changes only here
      StEntry: begin
        acc_req_o = 1'b1;
        if (acc_gnt_i) begin
          state_d = StDone;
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

      // The pending table restarts as a copy of the live one, sharing every block
      StCopyRd: begin
        acc_req_o  = 1'b1;
        acc_we_o   = 1'b0;
        acc_addr_o = AddrW'({live_q, count_q[RootBits-1:0]});
        if (acc_gnt_i) begin
          state_d = StCopyCap;
        end
      end

      StCopyCap: begin
        entry_d      = rt_t'(acc_rdata_i[RtW-1:0]);
        entry_d.priv = 1'b0;
        state_d      = StCopyWr;
      end

      StCopyWr: begin
        acc_req_o  = 1'b1;
        acc_addr_o = AddrW'({!live_q, count_q[RootBits-1:0]});
        if (acc_gnt_i) begin
          count_d = count_q + 1'b1;
          state_d = (count_q[RootBits-1:0] == '1) ? StCopyDone : StCopyRd;
        end
      end

      StCopyDone: begin
        done_o  = 1'b1;
        state_d = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StClear;
      count_q <= '0;
      word_q  <= 1'b0;
      live_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      word_q  <= word_d;
      live_q  <= live_ver_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ptr_q   <= ptr_d;
    entry_q <= entry_d;
    if (state_q == StIdle && place_i) begin
      ver_q      <= ver_i;
      idx_q      <= idx_i;
      old_q      <= rt_t'(old_i);
      old_node_q <= old_node_i;
      kind_q     <= rep_kind_i;
      cnt_q      <= rep_cnt_i;
      node_q     <= node_t'(rep_node_i);
      leaf_q     <= rep_leaf_i;
    end
  end

  assign busy_o = state_q != StIdle;

  // Only the copy reads the banks, and only the entry fields
  logic unused_rdata;
  assign unused_rdata = ^{acc_rdata_i, acc_rvalid_i};

  // ASSERTIONS
  `PNA_ASSERT(request_when_idle, (place_i || copy_i) |-> state_q == StIdle)
  `PNA_ASSERT(one_request, !(place_i && copy_i))
  `PNA_ASSERT(copy_data_expected, state_q == StCopyCap |-> acc_rvalid_i)
  `PNA_ASSERT(copy_live_settled,
              (copy_i || state_q inside {StCopyRd, StCopyCap, StCopyWr}) |-> live_q == live_ver_i)
  `PNA_ASSERT(bucket_fits, (place_i && rep_kind_i == 2'd1) |-> rep_cnt_i inside {2'd1, 2'd2})

endmodule
