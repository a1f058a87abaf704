// Slot pool read-modify-write with the lane ALU.
module pna_accum
  import pna_pkg::*;
#(
    parameter int unsigned PoolLines = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    // Beats released from the ingress FIFO
    input logic          acc_valid_i,
    input pna_acc_beat_t acc_i,

    // Completing contributions (pna_emit)
    output logic          fwd_valid_o,
    output pna_acc_fwd_t  fwd_o,
    output logic          cmpl_valid_o,
    output pna_acc_cmpl_t cmpl_o,

    // Every contribution done (pna_ctx)
    output logic          done_valid_o,
    output pna_acc_done_t done_o,

    // Read-back of delayed aggregates (pna_emit)
    input  logic             readback_req_valid_i,
    output logic             readback_req_ready_o,
    input  logic [LineW-1:0] readback_req_line_i,
    output logic             readback_rsp_valid_o,
    output logic [DataW-1:0] readback_rsp_o
);

  `include "pna_assert.svh"

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankLines = PoolLines / NumBanks;
  localparam int unsigned BankAddrW = $clog2(BankLines);
  localparam int unsigned GuardBankLines = GuardLines / NumBanks;
  localparam int unsigned GuardBankAddrW = $clog2(GuardBankLines);
  localparam int unsigned CarryBits = HalfLanes * CarryW;

  // Beat fields kept by the write stage
  typedef struct packed {
    logic [LineW-1:0]  line;
    logic [GuardW-1:0] guard;
    logic              hdr;
    logic [1:0]        idx_hdr;
    logic [LinesW-1:0] idx_data;
    logic              wr;
    logic              complete;
    logic              last;
    logic              len_err;
    pna_op_e           op;
    pna_type_e         typ;
    logic              sat;
    logic [QidW-1:0]   qid;
    logic [SlotW-1:0]  slot;
  } stage_t;

  // Payload beat that keeps carry counts in the guard memory
  function automatic logic uses_guard(logic hdr, logic sat, pna_op_e op, pna_type_e typ);
    return !hdr && sat && (op == OpSum) && ((typ == TypeS32) || (typ == TypeS16));
  endfunction

  // ---------------------------------------------------------------------------
  // S1 INPUT REGISTER AND READ
  // ---------------------------------------------------------------------------
  logic          s1_valid_q;
  pna_acc_beat_t s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= acc_valid_i;
    end
  end

  // Loaded in every cycle, so that the valid reaches no enable
  always_ff @(posedge clk_i) begin
    s1_q <= acc_i;
  end

  // A payload beat of a slot that already holds data reads its line; a first arrival only writes
  logic s1_pool_rd;
  logic s1_guard_rd;

  assign s1_pool_rd  = s1_valid_q && !s1_q.hdr && s1_q.wr && !s1_q.first;
  assign s1_guard_rd = s1_pool_rd && uses_guard(s1_q.hdr, s1_q.sat, s1_q.op, s1_q.typ);

  // ---------------------------------------------------------------------------
  // S2 READ DATA
  // ---------------------------------------------------------------------------
  logic          s2_valid_q;
  pna_acc_beat_t s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q <= s1_q;
    end
  end

  logic [    DataW-1:0] pool_rdata [NumBanks];
  logic [CarryBits-1:0] guard_rdata[NumBanks];
  logic [    DataW-1:0] s2_pool;
  logic [CarryBits-1:0] s2_carry;

  assign s2_pool  = pool_rdata[s2_q.line[0]];
  assign s2_carry = guard_rdata[s2_q.guard[0]];

  // ---------------------------------------------------------------------------
  // S3 OPERATE
  // ---------------------------------------------------------------------------
  logic                          s3_valid_q;
  pna_acc_beat_t                 s3_q;
  logic          [    DataW-1:0] s3_pool_q;
  logic          [CarryBits-1:0] s3_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q       <= s2_q;
      s3_pool_q  <= s2_pool;
      s3_carry_q <= s2_carry;
    end
  end

  logic [    DataW-1:0] s4_result;
  logic [CarryBits-1:0] s4_carry;

  pna_accum_alu u_alu (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (s3_valid_q),
      .op_i    (s3_q.op),
      .typ_i   (s3_q.typ),
      .sat_i   (s3_q.sat),
      .pass_i  (s3_q.hdr || s3_q.first),
      .final_i (s3_q.complete),
      .pool_i  (s3_pool_q),
      .beat_i  (s3_q.data),
      .carry_i (s3_carry_q),
      .result_o(s4_result),
      .carry_o (s4_carry)
  );

  // ---------------------------------------------------------------------------
  // S4 SATURATE OR SELECT AND WRITE
  // ---------------------------------------------------------------------------
  logic   s4_valid_q;
  stage_t s4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_q.line     <= s3_q.line;
      s4_q.guard    <= s3_q.guard;
      s4_q.hdr      <= s3_q.hdr;
      s4_q.idx_hdr  <= s3_q.idx_hdr;
      s4_q.idx_data <= s3_q.idx_data;
      s4_q.wr       <= s3_q.wr;
      s4_q.complete <= s3_q.complete;
      s4_q.last     <= s3_q.last;
      s4_q.len_err  <= s3_q.len_err;
      s4_q.op       <= s3_q.op;
      s4_q.typ      <= s3_q.typ;
      s4_q.sat      <= s3_q.sat;
      s4_q.qid      <= s3_q.qid;
      s4_q.slot     <= s3_q.slot;
    end
  end

  // Carry counts are dropped once the slot completes, because its next arrival starts from zero
  logic s4_pool_wr;
  logic s4_guard_wr;

  assign s4_pool_wr = s4_valid_q && s4_q.wr;
  assign s4_guard_wr = s4_pool_wr && uses_guard(
      s4_q.hdr, s4_q.sat, s4_q.op, s4_q.typ
  ) && !s4_q.complete;

  // ---------------------------------------------------------------------------
  // BANKS
  // ---------------------------------------------------------------------------
  logic                running_q;  // out of reset: no read-back is taken while in reset
  logic [NumBanks-1:0] readback_ready;
  // The guard banks take no read-back
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBanks-1:0] guard_readback_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    pna_accum_bank #(
        .Depth(BankLines),
        .Width(DataW)
    ) u_pool (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rd_i            (s1_pool_rd && (s1_q.line[0] == b[0])),
        .rd_addr_i       (s1_q.line[BankAddrW:1]),
        .wr_i            (s4_pool_wr && (s4_q.line[0] == b[0])),
        .wr_addr_i       (s4_q.line[BankAddrW:1]),
        .wr_data_i       (s4_result),
        .readback_i      (running_q),
        .readback_ready_o(readback_ready[b]),
        .readback_addr_i (readback_req_line_i[BankAddrW:1]),
        .rdata_o         (pool_rdata[b])
    );

    pna_accum_bank #(
        .Depth(GuardBankLines),
        .Width(CarryBits)
    ) u_guard (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rd_i            (s1_guard_rd && (s1_q.guard[0] == b[0])),
        .rd_addr_i       (s1_q.guard[GuardBankAddrW:1]),
        .wr_i            (s4_guard_wr && (s4_q.guard[0] == b[0])),
        .wr_addr_i       (s4_q.guard[GuardBankAddrW:1]),
        .wr_data_i       (s4_carry),
        .readback_i      (1'b0),
        .readback_ready_o(guard_readback_ready[b]),
        .readback_addr_i ('0),
        .rdata_o         (guard_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  logic          cmpl_valid_q;
  pna_acc_cmpl_t cmpl_q;
  logic          done_valid_q;
  pna_acc_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      cmpl_valid_q <= s4_valid_q && s4_q.last && s4_q.complete;
      done_valid_q <= s4_valid_q && s4_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      cmpl_q.qid   <= s4_q.qid;
      cmpl_q.slot  <= s4_q.slot;
      cmpl_q.ok    <= !s4_q.len_err;
      done_q.qid   <= s4_q.qid;
      done_q.len_err <= s4_q.len_err;
    end
  end

  // The forwarded line leaves with the pool write, not a cycle after it, because the completion
  // budget has no cycle to spare. The emit buffer's write port takes it like the pool's does.
  assign fwd_valid_o  = s4_pool_wr && s4_q.complete;
  assign fwd_o.data   = s4_result;
  assign fwd_o.idx    = s4_q.hdr ? 6'(s4_q.idx_hdr) : 6'(HdrLines) + 6'(s4_q.idx_data);
  assign fwd_o.last   = s4_q.last;
  assign fwd_o.qid    = s4_q.qid;
  assign fwd_o.slot   = s4_q.slot;
  assign cmpl_valid_o = cmpl_valid_q;
  assign cmpl_o       = cmpl_q;
  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

  // ---------------------------------------------------------------------------
  // READ-BACK
  // ---------------------------------------------------------------------------
  // A read-back takes a bank cycle that no beat read or write uses. Both pool banks read the
  // requested line in every such cycle, whether or not a request is there, so that the request
  // reaches no RAM enable. The data is taken only after an accepted request. The write stage of the
  // same cycle as the read data may still hold a newer value of the line, so it is forwarded.
  logic             readback_accept;
  logic             readback1_valid_q;
  logic [LineW-1:0] readback1_line_q;
  logic             readback_rsp_valid_q;
  logic [DataW-1:0] readback_rsp_q;
  logic [DataW-1:0] readback1_data;

  assign readback_req_ready_o = running_q && readback_ready[readback_req_line_i[0]];
  assign readback_accept = readback_req_valid_i && readback_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q            <= 1'b0;
      readback1_valid_q    <= 1'b0;
      readback_rsp_valid_q <= 1'b0;
    end else begin
      running_q            <= 1'b1;
      readback1_valid_q    <= readback_accept;
      readback_rsp_valid_q <= readback1_valid_q;
    end
  end

  assign readback1_data = (s4_pool_wr && (s4_q.line == readback1_line_q)) ? s4_result
      : pool_rdata[readback1_line_q[0]];

  always_ff @(posedge clk_i) begin
    if (readback_accept) begin
      readback1_line_q <= readback_req_line_i;
    end
    if (readback1_valid_q) begin
      readback_rsp_q <= readback1_data;
    end
  end

  assign readback_rsp_valid_o = readback_rsp_valid_q;
  assign readback_rsp_o = readback_rsp_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Two beats that read one line are at least three cycles apart, because every contribution
  // starts with two or more header beats; the deferred write covers that distance and beyond.
  logic s2_pool_wr;
  logic s3_pool_wr;
  logic s2_guard_wr;
  logic s3_guard_wr;
  logic pool_read_too_close;
  logic guard_read_too_close;
  logic readback_line_in_flight;

  assign s2_pool_wr = s2_valid_q && s2_q.wr;
  assign s3_pool_wr = s3_valid_q && s3_q.wr;
  assign s2_guard_wr = s2_pool_wr && uses_guard(s2_q.hdr, s2_q.sat, s2_q.op, s2_q.typ);
  assign s3_guard_wr = s3_pool_wr && uses_guard(s3_q.hdr, s3_q.sat, s3_q.op, s3_q.typ);
  assign pool_read_too_close = (s2_pool_wr && (s2_q.line == s1_q.line))
      || (s3_pool_wr && (s3_q.line == s1_q.line));
  assign guard_read_too_close = (s2_guard_wr && (s2_q.guard == s1_q.guard))
      || (s3_guard_wr && (s3_q.guard == s1_q.guard));

  // A read-back sees every beat that has reached the operate stage
  assign readback_line_in_flight = (s1_valid_q && s1_q.wr && (s1_q.line == readback_req_line_i))
      || (s2_pool_wr && (s2_q.line == readback_req_line_i));

  `PNA_ASSERT(pool_read_spacing, s1_pool_rd |-> !pool_read_too_close)
  `PNA_ASSERT(guard_read_spacing, s1_guard_rd |-> !guard_read_too_close)
  `PNA_ASSERT(pool_line_in_range, acc_valid_i && acc_i.wr |-> 32'(acc_i.line) < PoolLines)
  `PNA_ASSERT(readback_line_in_range, readback_req_valid_i |-> 32'(readback_req_line_i) < PoolLines)
  `PNA_ASSERT(readback_not_in_flight, readback_accept |-> !readback_line_in_flight)
  `PNA_ASSERT(readback_latency, readback_accept |-> ##2 readback_rsp_valid_o)
  `PNA_ASSERT(readback_rsp_only_after_accept, readback_rsp_valid_o |-> $past(readback_accept, 2))
  `PNA_ASSERT(fwd_latency, acc_valid_i && acc_i.complete && acc_i.wr |-> ##4 fwd_valid_o)
  `PNA_ASSERT(done_latency, acc_valid_i && acc_i.last |-> ##5 done_valid_o)
  `PNA_ASSERT(cmpl_latency, acc_valid_i && acc_i.last && acc_i.complete |-> ##5 cmpl_valid_o)
  `PNA_ASSERT(header_index_legal, acc_valid_i && acc_i.hdr |-> 32'(acc_i.idx_hdr) < HdrLines)
  `PNA_ASSERT_KNOWN(acc_valid_known, acc_valid_i)
  `PNA_ASSERT_KNOWN(readback_req_valid_known, readback_req_valid_i)

endmodule
