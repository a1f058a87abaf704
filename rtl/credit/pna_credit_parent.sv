// Per-queue parent credits with a registered, exact availability vector.
module pna_credit_parent
  import pna_pkg::*;
  import pna_credit_pkg::*;
#(
    parameter  int unsigned NumQueues = 256,
    localparam int unsigned QAddrW    = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     qev_valid_i,
    input pna_qev_t qev_i,

    input logic            take_valid_i,
    input logic [QidW-1:0] take_qid_i,

    // Checked credit record, at most one every other cycle
    input logic               rec_valid_i,
    input logic               rec_ok_i,
    input logic [ QAddrW-1:0] rec_qid_i,
    input logic [CountSW-1:0] rec_count_i[4], // clamped count minus 0, 1, 2 and 3

    output logic [NumQueues-1:0] avail_o,

    output logic         stat_valid_o,
    output pna_stat_ev_t stat_o
);

  `include "pna_assert.svh"

  localparam int unsigned SumW = CountSW + 1;
  localparam logic [CreditW-1:0] CreditMax = '1;

  logic [CreditW-1:0] pcred_q[NumQueues];
  logic [NumQueues-1:0] avail_q;

  logic [QAddrW-1:0] qev_q;
  logic [QAddrW-1:0] take_q;

  assign qev_q  = QAddrW'(qev_i.qid);
  assign take_q = QAddrW'(take_qid_i);

  function automatic logic hit_by_qev(logic [QAddrW-1:0] qid);
    return qev_valid_i && (qev_q == qid);
  endfunction

  function automatic logic take_of(logic [QAddrW-1:0] qid);
    return take_valid_i && (take_q == qid);
  endfunction

  function automatic logic [CreditW-1:0] saturate(logic [SumW-1:0] sum);
    return (sum[SumW-1:CreditW] != '0) ? CreditMax : sum[CreditW-1:0];
  endfunction

  // ADD PIPELINE
  // A1 reads the credits, A2 adds, A3 writes. Takes of the queue in those three cycles are applied
  // before the add, so A1 and A2 pick the count already reduced by the takes seen so far, and A3
  // chooses between the two results that A2 prepared.
  logic               a1_valid_q;
  logic               a1_ok_q;
  logic [ QAddrW-1:0] a1_qid_q;
  logic [CountSW-1:0] a1_count_q [4];
  logic               a2_valid_q;
  logic               a2_ok_q;
  logic [ QAddrW-1:0] a2_qid_q;
  logic [CreditW-1:0] a2_val_q;
  logic [CountSW-1:0] a2_count_q [3];
  logic               a3_valid_q;
  logic               a3_ok_q;
  logic [ QAddrW-1:0] a3_qid_q;
  logic [CreditW-1:0] a3_res_q   [2];  // without and with a take in the A3 cycle
  logic [        1:0] a3_zero_q;

  logic               a3_write;
  logic [CreditW-1:0] a3_res;
  logic               a3_nonzero;
  logic               a1_fwd;
  logic [CreditW-1:0] a1_val;
  logic               a1_take;
  logic [   SumW-1:0] a2_sum     [3];
  logic               a2_take;

  assign a3_write   = a3_valid_q && a3_ok_q && !hit_by_qev(a3_qid_q);
  assign a3_res     = take_of(a3_qid_q) ? a3_res_q[1] : a3_res_q[0];
  assign a3_nonzero = take_of(a3_qid_q) ? !a3_zero_q[1] : !a3_zero_q[0];

  // The add in A3 writes the same queue at the end of this cycle; its result already holds this
  // cycle's take, so A1 must not count that take again.
  assign a1_fwd     = a3_write && (a3_qid_q == a1_qid_q);
  assign a1_val     = a1_fwd ? a3_res : pcred_q[a1_qid_q];
  assign a1_take    = take_of(a1_qid_q) && !a1_fwd;

  assign a2_take    = take_of(a2_qid_q);
  always_comb begin
    for (int unsigned i = 0; i < 3; i++) begin
      a2_sum[i] = SumW'(a2_val_q) + SumW'(signed'(a2_count_q[i]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
      a2_valid_q <= 1'b0;
      a3_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= rec_valid_i;
      a2_valid_q <= a1_valid_q;
      a3_valid_q <= a2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a1_ok_q  <= rec_ok_i && !hit_by_qev(rec_qid_i);
    a1_qid_q <= rec_qid_i;
    for (int unsigned i = 0; i < 4; i++) begin
      a1_count_q[i] <= rec_count_i[i];
    end

    a2_ok_q  <= a1_ok_q && !hit_by_qev(a1_qid_q);
    a2_qid_q <= a1_qid_q;
    a2_val_q <= a1_val;
    for (int unsigned i = 0; i < 3; i++) begin
      a2_count_q[i] <= a1_take ? a1_count_q[i+1] : a1_count_q[i];
    end

    a3_ok_q  <= a2_ok_q && !hit_by_qev(a2_qid_q);
    a3_qid_q <= a2_qid_q;
    for (int unsigned i = 0; i < 2; i++) begin
      a3_res_q[i]  <= saturate(a2_take ? a2_sum[i+1] : a2_sum[i]);
      a3_zero_q[i] <= (a2_take ? a2_sum[i+1] : a2_sum[i]) == '0;
    end
  end

  // PER-QUEUE UPDATE
  // A take decrements its queue locally; the add's write replaces it for the queue it hits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
      for (int unsigned q = 0; q < NumQueues; q++) begin
        pcred_q[q] <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (qev_valid_i && (qev_q == QAddrW'(q))) begin
          pcred_q[q] <= (qev_i.kind == QevClose) ? '0 : qev_i.cfg.up_credits;
          avail_q[q] <= (qev_i.kind != QevClose) && (qev_i.cfg.up_credits != '0);
        end else if (a3_write && (a3_qid_q == QAddrW'(q))) begin
          pcred_q[q] <= a3_res;
          avail_q[q] <= a3_nonzero;
        end else if (take_valid_i && (take_q == QAddrW'(q))) begin
          pcred_q[q] <= pcred_q[q] - 1'b1;
          avail_q[q] <= (pcred_q[q] != CreditW'(1));
        end
      end
    end
  end

  assign avail_o = avail_q;

  // STATISTICS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_o <= 1'b0;
      stat_o       <= '0;
    end else begin
      stat_valid_o     <= a3_valid_q;
      stat_o.id        <= a3_write ? CntCreditIn : CntErrStale;
      stat_o.qid_valid <= 1'b1;
      stat_o.qid       <= QidW'(a3_qid_q);
    end
  end

  // ASSERTIONS
  logic [NumQueues-1:0] nonzero;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      nonzero[q] = (pcred_q[q] != '0);
    end
  end

  `PNA_ASSERT(avail_exact, avail_q == nonzero)
  `PNA_ASSERT(take_qid_in_range, take_valid_i |-> (32'(take_qid_i) < NumQueues))
  `PNA_ASSERT(take_has_credit, take_valid_i |-> avail_q[take_q])
  `PNA_ASSERT(take_not_at_qev, !(take_valid_i && hit_by_qev(take_q)))
  `PNA_ASSERT(records_spaced, a1_valid_q |-> !rec_valid_i)
  `PNA_ASSERT(add_not_negative,
              (a2_valid_q && a2_ok_q) |-> !(a2_take ? a2_sum[1][SumW-1] : a2_sum[0][SumW-1]))

endmodule
