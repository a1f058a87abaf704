// Journal of the blocks one command takes and replaces, and the list of blocks that wait for the reclaim.
module pna_sid_lpm_release #(
    parameter  int unsigned BankW        = 4,
    parameter  int unsigned AddrW        = 13,
    parameter  int unsigned DeferDepth   = 256,
    parameter  int unsigned JournalDepth = 64,
    localparam int unsigned DeferW       = $clog2(DeferDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries of the running command: a block it took (new), or a block it replaced (old)
    input logic             clear_i,
    input logic             jnl_valid_i,
    input logic             jnl_new_i,
    input logic [BankW-1:0] jnl_bank_i,
    input logic [AddrW-1:0] jnl_ptr_i,
    input logic [      2:0] jnl_cls_i,
    input logic             jnl_priv_i,   // old block written in the pending batch

    // Accept: old blocks of the pending batch are freed, the others wait for the reclaim.
    // Reject: the new blocks are freed. Reclaim: every waiting block is freed.
    input  logic accept_i,
    input  logic reject_i,
    input  logic reclaim_i,
    output logic done_o,

    output logic             al_req_o,
    output logic [BankW-1:0] al_bank_o,
    output logic [AddrW-1:0] al_ptr_o,
    output logic [      2:0] al_cls_o,
    input  logic             al_done_i,

    output logic [DeferW-1:0] defer_count_o
);

  `include "pna_assert.svh"

  localparam int unsigned BlockW = BankW + AddrW + 3;
  localparam int unsigned JnlW = BlockW + 2;
  localparam int unsigned JnlAddrW = $clog2(JournalDepth);
  localparam int unsigned JnlCountW = $clog2(JournalDepth + 1);
  localparam int unsigned DeferAddrW = $clog2(DeferDepth);

  typedef enum logic [2:0] {
    StIdle,
    StScanRd,
    StScanCap,
    StFreeWait,
    StPopRd,
    StPopCap,
    StDone
  } state_e;

  state_e state_q, state_d;
  state_e after_q, after_d;  // state after a free
  logic reject_q, reject_d;
  logic [JnlCountW-1:0] jn_q;
  logic [JnlCountW-1:0] scan_q, scan_d;
  logic [DeferW-1:0] dn_q, dn_d;

  logic                jr_req;
  logic [JnlAddrW-1:0] jr_addr;
  logic [    JnlW-1:0] jr_rdata;
  logic df_req, df_we;
  logic [DeferAddrW-1:0] df_addr;
  logic [BlockW-1:0] df_wdata, df_rdata;

  logic              jr_new;
  logic              jr_priv;
  logic [BlockW-1:0] jr_block;

  assign {jr_new, jr_block, jr_priv} = jr_rdata;

  // SEQUENCER
  always_comb begin
    state_d                         = state_q;
    after_d                         = after_q;
    reject_d                        = reject_q;
    scan_d                          = scan_q;
    dn_d                            = dn_q;
    jr_req                          = 1'b0;
    jr_addr                         = scan_q[JnlAddrW-1:0];
    df_req                          = 1'b0;
    df_we                           = 1'b0;
    df_addr                         = dn_q[DeferAddrW-1:0];
    df_wdata                        = jr_block;
    al_req_o                        = 1'b0;
    {al_bank_o, al_ptr_o, al_cls_o} = jr_block;
    done_o                          = 1'b0;

    unique case (state_q)
      StIdle: begin
        scan_d = '0;
        if (accept_i || reject_i) begin
          reject_d = reject_i;
          state_d  = StScanRd;
        end else if (reclaim_i) begin
          state_d = StPopRd;
        end
      end

      StScanRd: begin
        if (scan_q == jn_q) begin
          state_d = StDone;
        end else begin
          jr_req  = 1'b1;
          state_d = StScanCap;
        end
      end

      StScanCap: begin
        scan_d  = scan_q + 1'b1;
        state_d = StScanRd;
        if (reject_q ? jr_new : (!jr_new && jr_priv)) begin
          al_req_o = 1'b1;
          after_d  = StScanRd;
          state_d  = StFreeWait;
        end else if (!reject_q && !jr_new) begin
          df_req = 1'b1;
          df_we  = 1'b1;
          dn_d   = dn_q + 1'b1;
        end
      end

      StFreeWait: begin
        if (al_done_i) begin
          state_d = after_q;
        end
      end

      StPopRd: begin
        if (dn_q == '0) begin
          state_d = StDone;
        end else begin
          df_req  = 1'b1;
          df_addr = DeferAddrW'(dn_q - 1'b1);
          state_d = StPopCap;
        end
      end

      StPopCap: begin
        al_req_o                        = 1'b1;
        {al_bank_o, al_ptr_o, al_cls_o} = df_rdata;
        dn_d                            = dn_q - 1'b1;
        after_d                         = StPopRd;
        state_d                         = StFreeWait;
      end

      StDone: begin
        done_o  = 1'b1;
        state_d = StIdle;
      end

      default: state_d = StIdle;
    endcase
  end

  // LISTS
  pna_ram_sp #(
      .Depth(JournalDepth),
      .Width(JnlW)
  ) u_journal (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (jr_req || jnl_valid_i),
      .we_i   (jnl_valid_i),
      .addr_i (jnl_valid_i ? jn_q[JnlAddrW-1:0] : jr_addr),
      .wdata_i({jnl_new_i, jnl_bank_i, jnl_ptr_i, jnl_cls_i, jnl_priv_i}),
      .rdata_o(jr_rdata)
  );

  pna_ram_sp #(
      .Depth(DeferDepth),
      .Width(BlockW)
  ) u_deferred (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (df_req),
      .we_i   (df_we),
      .addr_i (df_addr),
      .wdata_i(df_wdata),
      .rdata_o(df_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StIdle;
      after_q  <= StIdle;
      reject_q <= 1'b0;
      jn_q     <= '0;
      scan_q   <= '0;
      dn_q     <= '0;
    end else begin
      state_q  <= state_d;
      after_q  <= after_d;
      reject_q <= reject_d;
      scan_q   <= scan_d;
      dn_q     <= dn_d;
      if (clear_i) begin
        jn_q <= '0;
      end else if (jnl_valid_i) begin
        jn_q <= jn_q + 1'b1;
      end
    end
  end

  assign defer_count_o = dn_q;

  // ASSERTIONS
  `PNA_ASSERT(journal_fits, jnl_valid_i |-> 32'(jn_q) < JournalDepth)
  `PNA_ASSERT(deferred_fits, (df_req && df_we) |-> 32'(dn_q) < DeferDepth)
  `PNA_ASSERT(no_entry_while_scanning, jnl_valid_i |-> state_q == StIdle)
  `PNA_ASSERT(one_request, $onehot0({accept_i, reject_i, reclaim_i}))
  `PNA_ASSERT(request_when_idle, (accept_i || reject_i || reclaim_i) |-> state_q == StIdle)

endmodule
