// Buddy allocator of the node and leaf banks with free lists kept in the free blocks.
module pna_sid_lpm_alloc #(
    parameter  int unsigned KeyW                = 64,
    parameter  int unsigned RootBits            = 9,
    parameter  int unsigned Stride              = 5,
    parameter  int unsigned Levels              = 11,
    parameter  int unsigned DataW               = 2,
    parameter  int unsigned NPtrW               = 10,
    parameter  int unsigned LPtrW               = 13,
    parameter  int unsigned AccW                = 94,
    parameter  int unsigned BankW               = 4,
    parameter  int unsigned AddrW               = 13,
    parameter  int unsigned NodeDepth[Levels+1] = '{default: 64},
    parameter  int unsigned LeafDepth           = 1024,
    localparam int unsigned FirstBank           = 1,
    localparam int unsigned LastBank            = Levels + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic init_i,
    output logic busy_o,

    // One request at a time: allocate a block of class cls_i, or free the block at ptr_i
    input  logic             op_valid_i,
    input  logic             op_free_i,
    input  logic             op_reserve_i,  // leave the delete reserve untouched
    input  logic [BankW-1:0] op_bank_i,
    input  logic [      2:0] op_cls_i,
    input  logic [AddrW-1:0] op_ptr_i,
    output logic             op_done_o,
    output logic             op_ok_o,
    output logic [AddrW-1:0] op_ptr_o,

    output logic             acc_req_o,
    output logic             acc_we_o,
    output logic [BankW-1:0] acc_bank_o,
    output logic [AddrW-1:0] acc_addr_o,
    output logic [ AccW-1:0] acc_wdata_o,
    input  logic             acc_gnt_i,
    input  logic             acc_rvalid_i,
    input  logic [ AccW-1:0] acc_rdata_i,

    output logic [LastBank:FirstBank][AddrW:0] free_words_o
);

  `include "pna_assert.svh"
  `include "pna_sid_lpm_types.svh"

  localparam int unsigned Classes = Stride + 2;  // leaf blocks reach 2 * Fan words

  function automatic int unsigned bank_depth(input int unsigned bank);
    return (bank == LastBank) ? LeafDepth : NodeDepth[bank-1];
  endfunction

  function automatic int unsigned bank_top(input int unsigned bank);
    return (bank == LastBank) ? Stride + 1 : Stride;
  endfunction

  // Words kept free for deletes, which need new blocks for their path copies
  function automatic int unsigned bank_reserve(input int unsigned bank);
    int unsigned largest;
    largest = 1 << bank_top(bank);
    return (bank_depth(bank) / 8 < largest) ? bank_depth(bank) / 8 : largest;
  endfunction

  for (genvar b = FirstBank; b <= LastBank; b++) begin : g_depth_check
    if (bank_depth(b) % (1 << bank_top(b)) != 0 || bank_depth(b) > (1 << AddrW)) begin : g_bad
      $error("pna_sid_lpm_alloc: bank depth must be a multiple of the largest block");
    end
    // Block sizes are formed in AddrW bits
    if (bank_top(b) >= AddrW) begin : g_bad_size
      $error("pna_sid_lpm_alloc: the largest block does not fit the bank address");
    end
  end

  typedef enum logic [4:0] {
    StIdle,
    StInit,
    StFind,
    StPopRd,
    StPopCap,
    StNextRd,
    StNextCap,
    StNextWr,
    StSplit,
    StPushHeadRd,
    StPushHeadCap,
    StPushHeadWr,
    StPushWr,
    StBuddyRd,
    StBuddyCap,
    StPrevRd,
    StPrevCap,
    StPrevWr,
    StUnlinkNext,
    StUnlinkNextRd,
    StUnlinkNextCap,
    StUnlinkNextWr,
    StMerge,
    StFreeDone,
    StDone
  } state_e;

  state_e state_q, state_d;

  logic [LastBank:FirstBank][Classes-1:0][AddrW-1:0] head_q, head_d;
  logic [LastBank:FirstBank][Classes-1:0] head_v_q, head_v_d;
  logic [LastBank:FirstBank][AddrW:0] free_q, free_d;

  logic [BankW-1:0] bank_q, bank_d;
  logic [2:0] want_q, want_d;  // requested class
  logic [2:0] cls_q, cls_d;  // class of the block in hand
  logic [AddrW-1:0] ptr_q, ptr_d;  // block in hand
  logic ok_q, ok_d;
  logic reserve_q, reserve_d;
  logic [AddrW:0] reserve_words;
  logic push_split_q, push_split_d;  // return to the split loop after a push
  free_t word_q, word_d;  // free word of the block in hand or of its buddy
  free_t link_q, link_d;  // neighbour being relinked
  logic [AddrW-1:0] init_ptr_q, init_ptr_d;
  logic [BankW-1:0] init_bank_q, init_bank_d;

  logic [AddrW-1:0] blk_size;
  logic [AddrW-1:0] buddy;
  logic [      2:0] top_cls;
  logic [AddrW-1:0] init_blk;
  logic [  AddrW:0] init_depth;
  logic [      2:0] found_cls;
  logic             found;
  logic [AddrW-1:0] head_now;
  logic             head_now_v;

  assign blk_size   = AddrW'(1) << cls_q;
  assign buddy      = ptr_q ^ blk_size;
  assign top_cls    = 3'(bank_top(32'(bank_q)));
  assign init_blk   = AddrW'(1) << bank_top(32'(init_bank_q));
  assign init_depth = (AddrW + 1)'(bank_depth(32'(init_bank_q)));
  assign head_now   = head_q[bank_q][cls_q];
  assign head_now_v = head_v_q[bank_q][cls_q];

  always_comb begin
    reserve_words = '0;
    for (int b = FirstBank; b <= LastBank; b++) begin
      if (bank_q == BankW'(b)) begin
        reserve_words = (AddrW + 1)'(bank_reserve(b));
      end
    end
  end

  // Smallest non-empty class at or above the request
  always_comb begin
    found     = 1'b0;
    found_cls = '0;
    for (int c = Classes - 1; c >= 0; c--) begin
      if (c >= 32'(want_q) && c <= 32'(top_cls) && head_v_q[bank_q][c]) begin
        found     = 1'b1;
        found_cls = 3'(c);
      end
    end
  end

  // The bank address can be wider than a block pointer when the root table is the deepest bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic free_t free_word(input logic [2:0] cls, input logic prev_v,
                                      input logic [AddrW-1:0] prev, input logic next_v,
                                      input logic [AddrW-1:0] next);
    free_t w;
    w.tag    = 1'b1;
    w.cls    = cls;
    w.prev_v = prev_v;
    w.prev   = PtrW'(prev);
    w.next_v = next_v;
    w.next   = PtrW'(next);
    return w;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SEQUENCER
  always_comb begin
    state_d      = state_q;
    head_d       = head_q;
    head_v_d     = head_v_q;
    free_d       = free_q;
    bank_d       = bank_q;
    want_d       = want_q;
    cls_d        = cls_q;
    ptr_d        = ptr_q;
    ok_d         = ok_q;
    reserve_d    = reserve_q;
    push_split_d = push_split_q;
    word_d       = word_q;
    link_d       = link_q;
    init_ptr_d   = init_ptr_q;
    init_bank_d  = init_bank_q;

    acc_req_o    = 1'b0;
    acc_we_o     = 1'b0;
    acc_bank_o   = bank_q;
    acc_addr_o   = '0;
    acc_wdata_o  = '0;
    op_done_o    = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (init_i) begin
          for (int b = FirstBank; b <= LastBank; b++) begin
            head_d[b] = '0;
            head_v_d[b] = '0;
            head_v_d[b][bank_top(b)] = 1'b1;
            free_d[b] = (AddrW + 1)'(bank_depth(b));
          end
          init_bank_d = BankW'(FirstBank);
          init_ptr_d  = '0;
          state_d     = StInit;
        end else if (op_valid_i) begin
          bank_d    = op_bank_i;
          want_d    = op_cls_i;
          cls_d     = op_cls_i;
          ptr_d     = op_ptr_i;
          ok_d      = 1'b1;
          reserve_d = op_reserve_i;
          state_d   = op_free_i ? StBuddyRd : StFind;
        end
      end

      // Thread every largest block of every bank into its list
      StInit: begin
        acc_req_o = 1'b1;
        acc_we_o = 1'b1;
        acc_bank_o = init_bank_q;
        acc_addr_o = init_ptr_q;
        acc_wdata_o = AccW'(free_word(
          3'(bank_top(
            32'(init_bank_q)
          )),
          init_ptr_q != '0,
          init_ptr_q - init_blk,
          (AddrW + 1)'(init_ptr_q) + (AddrW + 1)'(init_blk) < init_depth,
          init_ptr_q + init_blk
        ));
        if (acc_gnt_i) begin
          if ((AddrW + 1)'(init_ptr_q) + (AddrW + 1)'(init_blk) >= init_depth) begin
            init_ptr_d = '0;
            if (init_bank_q == BankW'(LastBank)) begin
              state_d = StIdle;
            end else begin
              init_bank_d = init_bank_q + 1'b1;
            end
          end else begin
            init_ptr_d = init_ptr_q + init_blk;
          end
        end
      end

      // ALLOCATE
      StFind: begin
        if (!found || (reserve_q && free_q[bank_q] < ((AddrW + 1)'(1) << want_q) + reserve_words)) begin
          ok_d    = 1'b0;
          state_d = StDone;
        end else begin
          cls_d   = found_cls;
          ptr_d   = head_q[bank_q][found_cls];
          state_d = StPopRd;
        end
      end

      StPopRd: begin
        acc_req_o  = 1'b1;
        acc_addr_o = ptr_q;
        if (acc_gnt_i) begin
          state_d = StPopCap;
        end
      end

      StPopCap: begin
        word_d                  = free_t'(acc_rdata_i[$bits(free_t)-1:0]);
        head_d[bank_q][cls_q]   = AddrW'(word_d.next);
        head_v_d[bank_q][cls_q] = word_d.next_v;
        state_d                 = word_d.next_v ? StNextRd : StSplit;
      end

      StNextRd: begin
        acc_req_o  = 1'b1;
        acc_addr_o = AddrW'(word_q.next);
        if (acc_gnt_i) begin
          state_d = StNextCap;
        end
      end

      StNextCap: begin
        link_d        = free_t'(acc_rdata_i[$bits(free_t)-1:0]);
        link_d.prev_v = 1'b0;
        state_d       = StNextWr;
      end

      StNextWr: begin
        acc_req_o   = 1'b1;
        acc_we_o    = 1'b1;
        acc_addr_o  = AddrW'(word_q.next);
        acc_wdata_o = AccW'(link_q);
        if (acc_gnt_i) begin
          state_d = StSplit;
        end
      end

      // Return the upper halves until the block has the requested class
      StSplit: begin
        if (cls_q != want_q) begin
          cls_d        = cls_q - 1'b1;
          push_split_d = 1'b1;
          state_d      = head_v_q[bank_q][cls_q-1'b1] ? StPushHeadRd : StPushWr;
        end else begin
          free_d[bank_q] = free_q[bank_q] - ((AddrW + 1)'(1) << want_q);
          state_d        = StDone;
        end
      end

      // PUSH
      // Pushes the block at ptr | size(cls) during a split, or the block at ptr when freeing.
      StPushHeadRd: begin
        acc_req_o  = 1'b1;
        acc_addr_o = head_now;
        if (acc_gnt_i) begin
          state_d = StPushHeadCap;
        end
      end

      StPushHeadCap: begin
        link_d        = free_t'(acc_rdata_i[$bits(free_t)-1:0]);
        link_d.prev_v = 1'b1;
        link_d.prev   = PtrW'(push_split_q ? (ptr_q | blk_size) : ptr_q);
        state_d       = StPushHeadWr;
      end

      StPushHeadWr: begin
        acc_req_o   = 1'b1;
        acc_we_o    = 1'b1;
        acc_addr_o  = head_now;
        acc_wdata_o = AccW'(link_q);
        if (acc_gnt_i) begin
          state_d = StPushWr;
        end
      end

      StPushWr: begin
        acc_req_o   = 1'b1;
        acc_we_o    = 1'b1;
        acc_addr_o  = push_split_q ? (ptr_q | blk_size) : ptr_q;
        acc_wdata_o = AccW'(free_word(cls_q, 1'b0, '0, head_now_v, head_now));
        if (acc_gnt_i) begin
          head_d[bank_q][cls_q]   = acc_addr_o;
          head_v_d[bank_q][cls_q] = 1'b1;
          state_d                 = push_split_q ? StSplit : StFreeDone;
        end
      end

      // FREE
      // Merge with the buddy while it is a free block of the same class.
      StBuddyRd: begin
        if (cls_q == top_cls) begin
          push_split_d = 1'b0;
          state_d      = head_now_v ? StPushHeadRd : StPushWr;
        end else begin
          acc_req_o  = 1'b1;
          acc_addr_o = buddy;
          if (acc_gnt_i) begin
            state_d = StBuddyCap;
          end
        end
      end

      StBuddyCap: begin
        word_d = free_t'(acc_rdata_i[$bits(free_t)-1:0]);
        if (word_d.tag && word_d.cls == cls_q) begin
          if (word_d.prev_v) begin
            state_d = StPrevRd;
          end else begin
            head_d[bank_q][cls_q]   = AddrW'(word_d.next);
            head_v_d[bank_q][cls_q] = word_d.next_v;
            state_d                 = StUnlinkNext;
          end
        end else begin
          push_split_d = 1'b0;
          state_d      = head_now_v ? StPushHeadRd : StPushWr;
        end
      end

      StPrevRd: begin
        acc_req_o  = 1'b1;
        acc_addr_o = AddrW'(word_q.prev);
        if (acc_gnt_i) begin
          state_d = StPrevCap;
        end
      end

      StPrevCap: begin
        link_d        = free_t'(acc_rdata_i[$bits(free_t)-1:0]);
        link_d.next_v = word_q.next_v;
        link_d.next   = word_q.next;
        state_d       = StPrevWr;
      end

      StPrevWr: begin
        acc_req_o   = 1'b1;
        acc_we_o    = 1'b1;
        acc_addr_o  = AddrW'(word_q.prev);
        acc_wdata_o = AccW'(link_q);
        if (acc_gnt_i) begin
          state_d = StUnlinkNext;
        end
      end

      StUnlinkNext: begin
        state_d = word_q.next_v ? StUnlinkNextRd : StMerge;
      end

      StUnlinkNextRd: begin
        acc_req_o  = 1'b1;
        acc_addr_o = AddrW'(word_q.next);
        if (acc_gnt_i) begin
          state_d = StUnlinkNextCap;
        end
      end

      StUnlinkNextCap: begin
        link_d        = free_t'(acc_rdata_i[$bits(free_t)-1:0]);
        link_d.prev_v = word_q.prev_v;
        link_d.prev   = word_q.prev;
        state_d       = StUnlinkNextWr;
      end

      StUnlinkNextWr: begin
        acc_req_o   = 1'b1;
        acc_we_o    = 1'b1;
        acc_addr_o  = AddrW'(word_q.next);
        acc_wdata_o = AccW'(link_q);
        if (acc_gnt_i) begin
          state_d = StMerge;
        end
      end

      StMerge: begin
        ptr_d   = ptr_q & ~blk_size;
        cls_d   = cls_q + 1'b1;
        state_d = StBuddyRd;
      end

      StFreeDone: begin
        free_d[bank_q] = free_q[bank_q] + ((AddrW + 1)'(1) << want_q);
        state_d        = StDone;
      end

      StDone: begin
        op_done_o = 1'b1;
        state_d   = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      head_q       <= '0;
      head_v_q     <= '0;
      free_q       <= '0;
      bank_q       <= '0;
      want_q       <= '0;
      cls_q        <= '0;
      ptr_q        <= '0;
      ok_q         <= 1'b0;
      reserve_q    <= 1'b0;
      push_split_q <= 1'b0;
      word_q       <= '0;
      link_q       <= '0;
      init_ptr_q   <= '0;
      init_bank_q  <= '0;
    end else begin
      state_q      <= state_d;
      head_q       <= head_d;
      head_v_q     <= head_v_d;
      free_q       <= free_d;
      bank_q       <= bank_d;
      want_q       <= want_d;
      cls_q        <= cls_d;
      ptr_q        <= ptr_d;
      ok_q         <= ok_d;
      reserve_q    <= reserve_d;
      push_split_q <= push_split_d;
      word_q       <= word_d;
      link_q       <= link_d;
      init_ptr_q   <= init_ptr_d;
      init_bank_q  <= init_bank_d;
    end
  end

  // Only the free-word fields of a bank word are read here
  logic unused_rdata;
  assign unused_rdata = ^acc_rdata_i[AccW-1:$bits(free_t)];

  assign busy_o       = state_q != StIdle;
  assign op_ok_o      = ok_q;
  assign op_ptr_o     = ptr_q;
  assign free_words_o = free_q;

  // ASSERTIONS
  `PNA_ASSERT(request_when_idle, op_valid_i |-> state_q == StIdle && !init_i)
  `PNA_ASSERT(request_bank_valid,
              op_valid_i |-> op_bank_i >= BankW'(FirstBank) && op_bank_i <= BankW'(LastBank))
  `PNA_ASSERT(free_aligned,
              (op_valid_i && op_free_i) |-> (op_ptr_i & ((AddrW'(1) << op_cls_i) - 1'b1)) == '0)
  `PNA_ASSERT(alloc_aligned, (op_done_o && ok_q) |-> (ptr_q & ((AddrW'(1) << want_q) - 1'b1)) == '0)
  `PNA_ASSERT(
      read_data_expected,
      (state_q == StPopCap || state_q == StNextCap || state_q == StPushHeadCap || state_q == StBuddyCap || state_q == StPrevCap || state_q == StUnlinkNextCap) |-> acc_rvalid_i)
  for (genvar b = FirstBank; b <= LastBank; b++) begin : g_free_check
    `PNA_ASSERT(free_in_range, 32'(free_q[b]) <= bank_depth(b))
  end

endmodule
