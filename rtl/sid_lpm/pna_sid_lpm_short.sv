// Prefixes shorter than the root index, expanded into a second root table read beside the first.
module pna_sid_lpm_short #(
    parameter  int unsigned RootBits = 9,
    parameter  int unsigned DataW    = 9,
    localparam int unsigned SLenW    = $clog2(RootBits),
    localparam int unsigned EntryW   = 1 + SLenW + DataW
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

    // Lookup read, in the same cycle as the root table
    input  logic                lkup_valid_i,
    input  logic [RootBits-1:0] lkup_idx_i,
    input  logic                lkup_ver_i,
    output logic                best_v_o,      // longest short prefix covering the index
    output logic [   DataW-1:0] best_d_o,
    output logic                busy_o,

    // Commands for prefixes shorter than the root index
    input  logic                cmd_valid_i,
    input  logic                cmd_del_i,
    input  logic [RootBits-1:0] cmd_bits_i,   // prefix bits, aligned to the top
    input  logic [   SLenW-1:0] cmd_len_i,
    input  logic [   DataW-1:0] cmd_data_i,
    input  logic                cmd_full_i,   // the table holds its maximum of prefixes
    input  logic                cmd_ver_i,    // pending version
    output logic                done_o,
    output logic [         1:0] status_o,     // 0 ok, 1 duplicate, 2 not found, 3 full

    input  logic live_ver_i,
    input  logic reclaim_i,
    output logic reclaim_done_o
);

  `include "pna_assert.svh"

  localparam int unsigned Entries = 1 << RootBits;

  typedef struct packed {
    logic             v;
    logic [SLenW-1:0] len;
    logic [DataW-1:0] data;
  } entry_t;

  typedef enum logic [3:0] {
    StInit,
    StIdle,
    StExRd,
    StExCap,
    StAncRd,
    StAncCap,
    StExWr,
    StExpRd,
    StExpCap,
    StExpWr,
    StDone,
    StRcRd,
    StRcCap,
    StRcWr,
    StRcDone
  } state_e;

  state_e state_q, state_d;

  logic                del_q;
  logic [RootBits-1:0] bits_q;
  logic [   SLenW-1:0] len_q;
  logic [   DataW-1:0] data_q;
  logic                full_q;
  logic                ver_q;
  logic [1:0] status_q, status_d;
  logic [SLenW-1:0] anc_q, anc_d;  // ancestor length being looked at
  entry_t repl_q, repl_d;  // what a deleted prefix leaves in its entries
  logic [RootBits:0] idx_q, idx_d;  // expansion, reclaim and reset counter
  entry_t word_q, word_d;

  // Existence table: one entry per (length, bits) of the pending version
  logic ex_req, ex_we;
  logic [RootBits-1:0] ex_addr;
  logic [DataW:0] ex_wdata, ex_rdata;

  // Expanded table: one entry per root index and version
  logic st_req, st_we;
  logic [RootBits:0] st_addr;
  entry_t st_wdata, st_rdata;
  logic st_lookup;

  function automatic logic [RootBits-1:0] ex_pos(input logic [SLenW-1:0] len,
                                                 input logic [RootBits-1:0] bits);
    return RootBits'((32'd1 << len) - 1) + RootBits'(bits >> (RootBits - 32'(len)));
  endfunction

  logic [RootBits:0] span;  // root entries covered by the prefix
  logic [RootBits:0] last;

  assign span = (RootBits + 1)'(1) << (RootBits - 32'(len_q));
  assign last = (RootBits + 1)'(bits_q) + span - 1'b1;

  // SEQUENCER
  always_comb begin
    state_d        = state_q;
    status_d       = status_q;
    anc_d          = anc_q;
    repl_d         = repl_q;
    idx_d          = idx_q;
    word_d         = word_q;
    ex_req         = 1'b0;
    ex_we          = 1'b0;
    ex_addr        = ex_pos(len_q, bits_q);
    ex_wdata       = {!del_q, data_q};
    st_req         = 1'b0;
    st_we          = 1'b0;
    st_addr        = {ver_q, idx_q[RootBits-1:0]};
    st_wdata       = word_q;
    done_o         = 1'b0;
    reclaim_done_o = 1'b0;

    unique case (state_q)
      // Both expanded tables and the existence table start empty
      StInit: begin
        ex_req   = 1'b1;
        ex_we    = 1'b1;
        ex_addr  = idx_q[RootBits-1:0];
        ex_wdata = '0;
        if (!lkup_valid_i) begin
          st_req   = 1'b1;
          st_we    = 1'b1;
          st_addr  = idx_q;
          st_wdata = '0;
          idx_d    = idx_q + 1'b1;
          if (idx_q == '1) begin
            state_d = StIdle;
          end
        end
      end

      StIdle: begin
        idx_d = '0;
        if (reclaim_i) begin
          state_d = StRcRd;
        end else if (cmd_valid_i) begin
          state_d = StExRd;
        end
      end

      StExRd: begin
        ex_req  = 1'b1;
        state_d = StExCap;
      end

      StExCap: begin
        status_d = 2'd0;
        if (!del_q && ex_rdata[DataW]) status_d = 2'd1;
        if (del_q && !ex_rdata[DataW]) status_d = 2'd2;
        if (!del_q && !ex_rdata[DataW] && full_q) status_d = 2'd3;
        repl_d = '0;
        anc_d  = len_q;
        idx_d  = (RootBits + 1)'(bits_q);
        if (status_d != 2'd0) begin
          state_d = StDone;
        end else begin
          state_d = (del_q && len_q != '0) ? StAncRd : StExWr;
        end
      end

      // A deleted prefix leaves behind its longest shorter ancestor
      StAncRd: begin
        ex_req  = 1'b1;
        ex_addr = ex_pos(anc_q - 1'b1, bits_q);
        state_d = StAncCap;
      end

      StAncCap: begin
        anc_d = anc_q - 1'b1;
        if (ex_rdata[DataW]) begin
          repl_d  = {1'b1, anc_d, ex_rdata[DataW-1:0]};
          state_d = StExWr;
        end else if (anc_d == '0) begin
          state_d = StExWr;
        end else begin
          state_d = StAncRd;
        end
      end

      StExWr: begin
        ex_req  = 1'b1;
        ex_we   = 1'b1;
        state_d = StExpRd;
      end

      // Every covered entry whose best prefix is shorter (insert) or is this prefix (delete) changes
      StExpRd: begin
        if (!lkup_valid_i) begin
          st_req  = 1'b1;
          state_d = StExpCap;
        end
      end

      StExpCap: begin
        word_d = st_rdata;
        if (!del_q && (!st_rdata.v || st_rdata.len < len_q)) begin
          word_d = {1'b1, len_q, data_q};
        end
        if (del_q && st_rdata.v && st_rdata.len == len_q) begin
          word_d = repl_q;
        end
        state_d = StExpWr;
      end

      StExpWr: begin
        if (!lkup_valid_i) begin
          st_req  = 1'b1;
          st_we   = 1'b1;
          idx_d   = idx_q + 1'b1;
          state_d = (idx_q == last) ? StDone : StExpRd;
        end
      end

      StDone: begin
        done_o  = 1'b1;
        state_d = StIdle;
      end

      // The pending table restarts as a copy of the live one
      StRcRd: begin
        st_addr = {live_ver_i, idx_q[RootBits-1:0]};
        if (!lkup_valid_i) begin
          st_req  = 1'b1;
          state_d = StRcCap;
        end
      end

      StRcCap: begin
        word_d  = st_rdata;
        state_d = StRcWr;
      end

      StRcWr: begin
        st_addr = {!live_ver_i, idx_q[RootBits-1:0]};
        if (!lkup_valid_i) begin
          st_req  = 1'b1;
          st_we   = 1'b1;
          idx_d   = idx_q + 1'b1;
          state_d = (idx_q[RootBits-1:0] == '1) ? StRcDone : StRcRd;
        end
      end

      StRcDone: begin
        reclaim_done_o = 1'b1;
        state_d        = StIdle;
      end

      default: state_d = StIdle;
    endcase

    // Lookups take the expanded table in their issue cycle
    if (lkup_valid_i) begin
      st_req  = 1'b1;
      st_we   = 1'b0;
      st_addr = {lkup_ver_i, lkup_idx_i};
    end
  end

  assign st_lookup = lkup_valid_i;

  pna_ram_sp #(
      .Depth(2 * Entries),
      .Width(EntryW)
  ) u_expanded (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (st_req),
      .we_i   (st_we),
      .addr_i (st_addr),
      .wdata_i(st_wdata),
      .rdata_o(st_rdata)
  );

  pna_ram_sp #(
      .Depth(Entries),
      .Width(DataW + 1)
  ) u_exists (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ex_req),
      .we_i   (ex_we),
      .addr_i (ex_addr),
      .wdata_i(ex_wdata),
      .rdata_o(ex_rdata)
  );

  // LOOKUP RESULT
  // The read data is valid in the cycle after the lookup and stays until the next read.
  assign best_v_o = st_rdata.v;
  assign best_d_o = st_rdata.data;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StInit;
      status_q <= '0;
      idx_q    <= '0;
      anc_q    <= '0;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
      idx_q    <= idx_d;
      anc_q    <= anc_d;
    end
  end

  always_ff @(posedge clk_i) begin
    repl_q <= repl_d;
    word_q <= word_d;
    if (state_q == StIdle && cmd_valid_i && !reclaim_i) begin
      del_q  <= cmd_del_i;
      bits_q <= cmd_bits_i & ~(RootBits'({RootBits{1'b1}}) >> cmd_len_i);
      len_q  <= cmd_len_i;
      data_q <= cmd_data_i;
      full_q <= cmd_full_i;
      ver_q  <= cmd_ver_i;
    end
  end

  assign init_busy_o = state_q == StInit;
  assign busy_o      = state_q != StIdle;
  assign status_o    = status_q;

  // ASSERTIONS
  `PNA_ASSERT(command_when_idle, cmd_valid_i |-> state_q == StIdle)
  `PNA_ASSERT(no_update_during_lookup, (st_we && st_req) |-> !st_lookup)
  `PNA_ASSERT(short_length, cmd_valid_i |-> 32'(cmd_len_i) < RootBits)

endmodule
