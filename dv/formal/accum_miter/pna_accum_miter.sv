// Miter of pna_accum against a planted-fault copy of it (pna_accum_mutant).
// The proofs read the RTL with SYNTHESIS defined, which drops the units' multi-cycle assertions
// that Yosys cannot read. The properties here are single expressions, so they are kept.
`undef SYNTHESIS
`include "pna_assert.svh"

module pna_accum_miter
  import pna_pkg::*;
#(
    parameter  int unsigned PoolLines = 16,
    localparam int unsigned CarryBits = HalfLanes * CarryW
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     acc_valid_i,
    input pna_acc_beat_t                            acc_i,
    input logic                                     readback_req_valid_i,
    input logic          [LineW-1:0]                readback_req_line_i,
    input logic          [      1:0][    DataW-1:0] pool_oracle_i,
    input logic          [      1:0][CarryBits-1:0] guard_oracle_i
);

  // ---------------------------------------------------------------------------
  // THE TWO COPIES
  // ---------------------------------------------------------------------------
  logic                      gold_fwd_valid;
  pna_acc_fwd_t              gold_fwd;
  logic                      gold_cmpl_valid;
  pna_acc_cmpl_t             gold_cmpl;
  logic                      gold_done_valid;
  pna_acc_done_t             gold_done;
  logic                      gold_readback_req_ready;
  logic                      gold_readback_rsp_valid;
  logic          [DataW-1:0] gold_readback_rsp;

  logic                      gate_fwd_valid;
  pna_acc_fwd_t              gate_fwd;
  logic                      gate_cmpl_valid;
  pna_acc_cmpl_t             gate_cmpl;
  logic                      gate_done_valid;
  pna_acc_done_t             gate_done;
  logic                      gate_readback_req_ready;
  logic                      gate_readback_rsp_valid;
  logic          [DataW-1:0] gate_readback_rsp;

  pna_accum #(
      .PoolLines(PoolLines)
  ) u_gold (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .acc_valid_i         (acc_valid_i),
      .acc_i               (acc_i),
      .fwd_valid_o         (gold_fwd_valid),
      .fwd_o               (gold_fwd),
      .cmpl_valid_o        (gold_cmpl_valid),
      .cmpl_o              (gold_cmpl),
      .done_valid_o        (gold_done_valid),
      .done_o              (gold_done),
      .readback_req_valid_i(readback_req_valid_i),
      .readback_req_ready_o(gold_readback_req_ready),
      .readback_req_line_i (readback_req_line_i),
      .readback_rsp_valid_o(gold_readback_rsp_valid),
      .readback_rsp_o      (gold_readback_rsp)
  );

  pna_accum_mutant #(
      .PoolLines(PoolLines)
  ) u_gate (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .acc_valid_i         (acc_valid_i),
      .acc_i               (acc_i),
      .fwd_valid_o         (gate_fwd_valid),
      .fwd_o               (gate_fwd),
      .cmpl_valid_o        (gate_cmpl_valid),
      .cmpl_o              (gate_cmpl),
      .done_valid_o        (gate_done_valid),
      .done_o              (gate_done),
      .readback_req_valid_i(readback_req_valid_i),
      .readback_req_ready_o(gate_readback_req_ready),
      .readback_req_line_i (readback_req_line_i),
      .readback_rsp_valid_o(gate_readback_rsp_valid),
      .readback_rsp_o      (gate_readback_rsp)
  );

  // ---------------------------------------------------------------------------
  // SHARED MEMORY CONTENTS
  // ---------------------------------------------------------------------------
  // Each bank of both copies reads one free value per cycle. This stands for any contents: the
  // checks below show that the two copies write the same words in the same cycles and read one
  // address whenever both read, so a common memory would give both copies the same word. A read by
  // one copy alone gets a free value that the other copy never sees.
  assign u_gold.g_bank[0].u_pool.u_ram.oracle  = pool_oracle_i[0];
  assign u_gold.g_bank[1].u_pool.u_ram.oracle  = pool_oracle_i[1];
  assign u_gate.g_bank[0].u_pool.u_ram.oracle  = pool_oracle_i[0];
  assign u_gate.g_bank[1].u_pool.u_ram.oracle  = pool_oracle_i[1];
  assign u_gold.g_bank[0].u_guard.u_ram.oracle = guard_oracle_i[0];
  assign u_gold.g_bank[1].u_guard.u_ram.oracle = guard_oracle_i[1];
  assign u_gate.g_bank[0].u_guard.u_ram.oracle = guard_oracle_i[0];
  assign u_gate.g_bank[1].u_guard.u_ram.oracle = guard_oracle_i[1];

  // FIRST CYCLE IN RESET
`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Both copies power up in one state, so the registers that reset does not clear start equal.
  always_comb begin
    if (!started_q) begin
      assume ({u_gold.s1_q, u_gold.s2_q, u_gold.s3_q, u_gold.s4_q, u_gold.s3_pool_q,
               u_gold.s3_carry_q, u_gold.readback1_line_q, u_gold.readback_rsp_q} ==
              {u_gate.s1_q, u_gate.s2_q, u_gate.s3_q, u_gate.s4_q, u_gate.s3_pool_q,
               u_gate.s3_carry_q, u_gate.readback1_line_q, u_gate.readback_rsp_q});
      assume ({u_gold.u_alu.op_q, u_gold.u_alu.typ_q, u_gold.u_alu.sat_q, u_gold.u_alu.pass_q,
               u_gold.u_alu.final_q, u_gold.u_alu.wide_q} ==
              {u_gate.u_alu.op_q, u_gate.u_alu.typ_q, u_gate.u_alu.sat_q, u_gate.u_alu.pass_q,
               u_gate.u_alu.final_q, u_gate.u_alu.wide_q});
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_power_up_bank
    always_comb begin
      if (!started_q) begin
        assume ({u_gold.g_bank[b].u_pool.pend_addr_q, u_gold.g_bank[b].u_pool.pend_data_q,
                 u_gold.g_bank[b].u_pool.rd_addr_q, u_gold.g_bank[b].u_pool.u_ram.rdata_o,
                 u_gold.g_bank[b].u_guard.pend_addr_q, u_gold.g_bank[b].u_guard.pend_data_q,
                 u_gold.g_bank[b].u_guard.rd_addr_q, u_gold.g_bank[b].u_guard.u_ram.rdata_o} ==
                {u_gate.g_bank[b].u_pool.pend_addr_q, u_gate.g_bank[b].u_pool.pend_data_q,
                 u_gate.g_bank[b].u_pool.rd_addr_q, u_gate.g_bank[b].u_pool.u_ram.rdata_o,
                 u_gate.g_bank[b].u_guard.pend_addr_q, u_gate.g_bank[b].u_guard.pend_data_q,
                 u_gate.g_bank[b].u_guard.rd_addr_q, u_gate.g_bank[b].u_guard.u_ram.rdata_o});
      end
    end
  end

  for (genvar w = 0; w < Lanes; w++) begin : g_power_up_lane
    always_comb begin
      if (!started_q) begin
        assume ({u_gold.u_alu.g_word[w].value_q, u_gold.u_alu.g_word[w].beat_q,
                 u_gold.u_alu.g_word[w].less_lo_q, u_gold.u_alu.g_word[w].less_hi_q,
                 u_gold.u_alu.g_word[w].equal_hi_q, u_gold.u_alu.g_word[w].carry_lo_q,
                 u_gold.u_alu.g_word[w].carry_hi_q, u_gold.u_alu.g_word[w].pool_sign_lo_q,
                 u_gold.u_alu.g_word[w].pool_sign_hi_q, u_gold.u_alu.g_word[w].beat_sign_lo_q,
                 u_gold.u_alu.g_word[w].beat_sign_hi_q, u_gold.u_alu.g_word[w].count_lo_q,
                 u_gold.u_alu.g_word[w].count_hi_q} ==
                {u_gate.u_alu.g_word[w].value_q, u_gate.u_alu.g_word[w].beat_q,
                 u_gate.u_alu.g_word[w].less_lo_q, u_gate.u_alu.g_word[w].less_hi_q,
                 u_gate.u_alu.g_word[w].equal_hi_q, u_gate.u_alu.g_word[w].carry_lo_q,
                 u_gate.u_alu.g_word[w].carry_hi_q, u_gate.u_alu.g_word[w].pool_sign_lo_q,
                 u_gate.u_alu.g_word[w].pool_sign_hi_q, u_gate.u_alu.g_word[w].beat_sign_lo_q,
                 u_gate.u_alu.g_word[w].beat_sign_hi_q, u_gate.u_alu.g_word[w].count_lo_q,
                 u_gate.u_alu.g_word[w].count_hi_q});
      end
    end
  end
`endif

  // Checks on state hold in reset too, because reset does not clear every register
  `define PNA_MITER_ASSERT(name, prop) name : assert property (@(posedge clk_i) (prop));

  // ---------------------------------------------------------------------------
  // MEMORY PORTS
  // ---------------------------------------------------------------------------
  // Both copies write the same word in the same cycle, and read the same address when both read.
  for (genvar b = 0; b < 2; b++) begin : g_ports
    logic gold_pool_wr;
    logic gate_pool_wr;
    logic gold_guard_wr;
    logic gate_guard_wr;

    assign gold_pool_wr = u_gold.g_bank[b].u_pool.u_ram.req_i && u_gold.g_bank[b].u_pool.u_ram.we_i;
    assign gate_pool_wr = u_gate.g_bank[b].u_pool.u_ram.req_i && u_gate.g_bank[b].u_pool.u_ram.we_i;
    assign gold_guard_wr = u_gold.g_bank[b].u_guard.u_ram.req_i && u_gold.g_bank[b].u_guard.u_ram.we_i;
    assign gate_guard_wr = u_gate.g_bank[b].u_guard.u_ram.req_i && u_gate.g_bank[b].u_guard.u_ram.we_i;

    `PNA_MITER_ASSERT(pool_same_writes, gold_pool_wr == gate_pool_wr)
    `PNA_MITER_ASSERT(pool_same_write_word,
                      gold_pool_wr -> (
                (u_gold.g_bank[b].u_pool.u_ram.addr_i == u_gate.g_bank[b].u_pool.u_ram.addr_i) &&
                (u_gold.g_bank[b].u_pool.u_ram.wdata_i == u_gate.g_bank[b].u_pool.u_ram.wdata_i)))
    `PNA_MITER_ASSERT(pool_same_read_address,
                      (u_gold.g_bank[b].u_pool.u_ram.req_i && !gold_pool_wr &&
                u_gate.g_bank[b].u_pool.u_ram.req_i && !gate_pool_wr) ->
                (u_gold.g_bank[b].u_pool.u_ram.addr_i == u_gate.g_bank[b].u_pool.u_ram.addr_i))
    `PNA_MITER_ASSERT(guard_same_writes, gold_guard_wr == gate_guard_wr)
    `PNA_MITER_ASSERT(guard_same_write_word,
                      gold_guard_wr -> (
                (u_gold.g_bank[b].u_guard.u_ram.addr_i == u_gate.g_bank[b].u_guard.u_ram.addr_i) &&
                (u_gold.g_bank[b].u_guard.u_ram.wdata_i == u_gate.g_bank[b].u_guard.u_ram.wdata_i)))
    `PNA_MITER_ASSERT(guard_same_read_address,
                      (u_gold.g_bank[b].u_guard.u_ram.req_i && !gold_guard_wr &&
                u_gate.g_bank[b].u_guard.u_ram.req_i && !gate_guard_wr) ->
                (u_gold.g_bank[b].u_guard.u_ram.addr_i == u_gate.g_bank[b].u_guard.u_ram.addr_i))
  end

  // ---------------------------------------------------------------------------
  // STATE THAT CAN BE HELD
  // ---------------------------------------------------------------------------
  // Induction needs the state that can be held for many cycles to be equal in both copies: the
  // valid bits and the deferred write of every bank. Everything else is reloaded before it is read.
  `PNA_MITER_ASSERT(
      same_stage_valids,
      {u_gold.s1_valid_q, u_gold.s2_valid_q, u_gold.s3_valid_q, u_gold.s4_valid_q, u_gold.running_q, u_gold.readback1_valid_q, u_gold.readback_rsp_valid_q, u_gold.cmpl_valid_q, u_gold.done_valid_q} == {u_gate.s1_valid_q, u_gate.s2_valid_q, u_gate.s3_valid_q, u_gate.s4_valid_q, u_gate.running_q, u_gate.readback1_valid_q, u_gate.readback_rsp_valid_q, u_gate.cmpl_valid_q, u_gate.done_valid_q})

  for (genvar b = 0; b < 2; b++) begin : g_held
    `PNA_MITER_ASSERT(pool_same_deferred_valid,
                      u_gold.g_bank[b].u_pool.pend_valid_q == u_gate.g_bank[b].u_pool.pend_valid_q)
    `PNA_MITER_ASSERT(pool_same_deferred_write,
                      u_gold.g_bank[b].u_pool.pend_valid_q -> (
                (u_gold.g_bank[b].u_pool.pend_addr_q == u_gate.g_bank[b].u_pool.pend_addr_q) &&
                (u_gold.g_bank[b].u_pool.pend_data_q == u_gate.g_bank[b].u_pool.pend_data_q)))
    `PNA_MITER_ASSERT(
        guard_same_deferred_valid,
        u_gold.g_bank[b].u_guard.pend_valid_q == u_gate.g_bank[b].u_guard.pend_valid_q)
    `PNA_MITER_ASSERT(guard_same_deferred_write,
                      u_gold.g_bank[b].u_guard.pend_valid_q -> (
                (u_gold.g_bank[b].u_guard.pend_addr_q == u_gate.g_bank[b].u_guard.pend_addr_q) &&
                (u_gold.g_bank[b].u_guard.pend_data_q == u_gate.g_bank[b].u_guard.pend_data_q)))
  end

  // The pool side and the lane ALU hold the same values in both copies. The carry counts read
  // from the guard banks are equal only for a beat that read them, which is the only beat that
  // uses them: its sum is saturated from them and its carries are written back.
  function automatic logic reads_guard(pna_acc_beat_t beat);
    return !beat.hdr && beat.wr && !beat.first && beat.sat && (beat.op == OpSum) &&
        ((beat.typ == TypeS32) || (beat.typ == TypeS16));
  endfunction

  `PNA_MITER_ASSERT(
      same_stages,
      {u_gold.s1_q, u_gold.s2_q, u_gold.s3_q, u_gold.s4_q} == {u_gate.s1_q, u_gate.s2_q, u_gate.s3_q, u_gate.s4_q})
  `PNA_MITER_ASSERT(same_pool_read, u_gold.s3_pool_q == u_gate.s3_pool_q)
  `PNA_MITER_ASSERT(
      same_read_back,
      {u_gold.readback1_line_q, u_gold.readback_rsp_q} == {u_gate.readback1_line_q, u_gate.readback_rsp_q})
  `PNA_MITER_ASSERT(same_carry_read, (u_gold.s3_valid_q && reads_guard(u_gold.s3_q
                    )) -> (u_gold.s3_carry_q == u_gate.s3_carry_q))
  `PNA_MITER_ASSERT(same_carry_now, (u_gold.s2_valid_q && reads_guard(u_gold.s2_q
                    )) -> (u_gold.s2_carry == u_gate.s2_carry))
  `PNA_MITER_ASSERT(same_result, u_gold.s4_pool_wr -> (u_gold.s4_result == u_gate.s4_result))
  `PNA_MITER_ASSERT(same_carry_write, u_gold.s4_guard_wr -> (u_gold.s4_carry == u_gate.s4_carry))

  for (genvar b = 0; b < 2; b++) begin : g_pool_read
    `PNA_MITER_ASSERT(same_pool_read_address,
                      u_gold.g_bank[b].u_pool.rd_addr_q == u_gate.g_bank[b].u_pool.rd_addr_q)
    `PNA_MITER_ASSERT(
        same_pool_word,
        u_gold.g_bank[b].u_pool.u_ram.rdata_o == u_gate.g_bank[b].u_pool.u_ram.rdata_o)
  end

  logic alu_read_guard;

  assign alu_read_guard = u_gold.s4_valid_q && u_gold.s4_q.wr && !u_gold.u_alu.pass_q &&
      u_gold.s4_q.sat && (u_gold.s4_q.op == OpSum) &&
      ((u_gold.s4_q.typ == TypeS32) || (u_gold.s4_q.typ == TypeS16));

  // The ALU's mode registers are loaded with the write stage, so they describe the same beat
  `PNA_MITER_ASSERT(
      alu_mode_of_beat,
      u_gold.s4_valid_q -> ((u_gold.u_alu.op_q == u_gold.s4_q.op) && (u_gold.u_alu.typ_q == u_gold.s4_q.typ) && (u_gold.u_alu.sat_q == u_gold.s4_q.sat)))

  for (genvar w = 0; w < Lanes; w++) begin : g_lane
    `PNA_MITER_ASSERT(same_lane,
                      {u_gold.u_alu.g_word[w].value_q, u_gold.u_alu.g_word[w].beat_q,
                u_gold.u_alu.g_word[w].less_lo_q, u_gold.u_alu.g_word[w].less_hi_q,
                u_gold.u_alu.g_word[w].equal_hi_q, u_gold.u_alu.g_word[w].carry_lo_q,
                u_gold.u_alu.g_word[w].carry_hi_q, u_gold.u_alu.g_word[w].pool_sign_lo_q,
                u_gold.u_alu.g_word[w].pool_sign_hi_q, u_gold.u_alu.g_word[w].beat_sign_lo_q,
                u_gold.u_alu.g_word[w].beat_sign_hi_q} == {u_gate.u_alu.g_word[w].value_q,
                u_gate.u_alu.g_word[w].beat_q, u_gate.u_alu.g_word[w].less_lo_q,
                u_gate.u_alu.g_word[w].less_hi_q, u_gate.u_alu.g_word[w].equal_hi_q,
                u_gate.u_alu.g_word[w].carry_lo_q, u_gate.u_alu.g_word[w].carry_hi_q,
                u_gate.u_alu.g_word[w].pool_sign_lo_q, u_gate.u_alu.g_word[w].pool_sign_hi_q,
                u_gate.u_alu.g_word[w].beat_sign_lo_q, u_gate.u_alu.g_word[w].beat_sign_hi_q})
    `PNA_MITER_ASSERT(same_lane_counts,
                      alu_read_guard -> (
                {u_gold.u_alu.g_word[w].count_lo_q, u_gold.u_alu.g_word[w].count_hi_q} ==
                {u_gate.u_alu.g_word[w].count_lo_q, u_gate.u_alu.g_word[w].count_hi_q}))
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  // Every valid and ready is equal in every cycle, and the data beside a valid is equal whenever
  // the valid is high, which is when pna_emit and pna_ctx read it.
  `PNA_MITER_ASSERT(same_fwd_valid, gold_fwd_valid == gate_fwd_valid)
  `PNA_MITER_ASSERT(same_fwd, gold_fwd_valid -> (gold_fwd == gate_fwd))
  `PNA_MITER_ASSERT(same_cmpl_valid, gold_cmpl_valid == gate_cmpl_valid)
  `PNA_MITER_ASSERT(same_cmpl, gold_cmpl_valid -> (gold_cmpl == gate_cmpl))
  `PNA_MITER_ASSERT(same_done_valid, gold_done_valid == gate_done_valid)
  `PNA_MITER_ASSERT(same_done, gold_done_valid -> (gold_done == gate_done))
  `PNA_MITER_ASSERT(same_readback_req_ready, gold_readback_req_ready == gate_readback_req_ready)
  `PNA_MITER_ASSERT(same_readback_rsp_valid, gold_readback_rsp_valid == gate_readback_rsp_valid)
  `PNA_MITER_ASSERT(same_readback_rsp,
                    gold_readback_rsp_valid -> (gold_readback_rsp == gate_readback_rsp))

endmodule
