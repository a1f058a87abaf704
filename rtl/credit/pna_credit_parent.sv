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

    input logic             queue_event_valid_i,
    input pna_queue_event_t queue_event_i,

    input logic            take_valid_i,
    input logic [QidW-1:0] take_qid_i,

    // Checked credit record, at most one every other cycle
    input logic               rec_valid_i,
    input logic               rec_ok_i,       // counted in CreditIn
    input logic               rec_add_i,      // and added
    input logic [ QAddrW-1:0] rec_qid_i,
    input logic [CountSW-1:0] rec_count_i[4], // clamped count minus 0, 1, 2 and 3

    output logic [NumQueues-1:0] avail_o,

    output logic         stat_valid_o,
    output pna_stat_ev_t stat_o
);

  `include "pna_assert.svh"

  localparam int unsigned SumW = CountSW + 1;
  localparam logic [CreditW-1:0] CreditMax = '1;

  // COUNTERS
  // The counts are a register array with three write ports (queue event, add, take) and two read
  // ports. A take and an add of different queues can meet in one cycle, which needs two
  // read-modify-writes, so no one-port or 1R1W memory can hold them. Beside each count, two flags
  // tell whether it is above zero and above one, so a take sets availability from a flag in its own
  // cycle and the count follows a cycle later.
  logic [  CreditW-1:0] parent_credit_q[NumQueues];
  logic [NumQueues-1:0] avail_q;
  logic [NumQueues-1:0] above_one_q;

  logic [   QAddrW-1:0] queue_event_q;
  logic [   QAddrW-1:0] take_q;

  assign queue_event_q = QAddrW'(queue_event_i.qid);
  assign take_q = QAddrW'(take_qid_i);

  function automatic logic hit_by_queue_event(logic [QAddrW-1:0] qid);
    return queue_event_valid_i && (queue_event_q == qid);
  endfunction

  function automatic logic take_of(logic [QAddrW-1:0] qid);
    return take_valid_i && (take_q == qid);
  endfunction

  function automatic logic [CreditW-1:0] saturate(logic [SumW-1:0] sum);
    return (sum[SumW-1:CreditW] != '0) ? CreditMax : sum[CreditW-1:0];
  endfunction

  // ADD PIPELINE
  // A1 reads the count and forms the saturated sums for zero to three takes not yet in it. W picks
  // the sum for the takes of its queue that the count missed: the one written at the end of the
  // A1 cycle, the one in the take stage now, and this cycle's take. W writes the count and takes
  // over those takes, so the take stage skips them.
  logic               a1_valid_q;
  logic               a1_ok_q;
  logic               a1_add_q;
  logic [ QAddrW-1:0] a1_qid_q;
  logic [CountSW-1:0] a1_count_q                                  [4];
  logic               w_valid_q;
  logic               w_ok_q;
  logic               w_add_q;
  logic [ QAddrW-1:0] w_qid_q;
  logic [CreditW-1:0] w_sum_q                                     [4];
  logic [        3:0] w_nonzero_q;
  logic [        3:0] w_above_one_q;
  logic               w_missed_q;  // a take written while A1 read

  logic               t1_valid_q;
  logic [ QAddrW-1:0] t1_qid_q;

  logic [   SumW-1:0] a1_sum                                      [4];
  logic [CreditW-1:0] a1_res                                      [4];
  logic               w_write;
  logic [        1:0] w_takes;
  logic [CreditW-1:0] w_res;
  logic               t1_hits_w;
  logic               take_hits_w;

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      a1_sum[i] = SumW'(parent_credit_q[a1_qid_q]) + SumW'(signed'(a1_count_q[i]));
      a1_res[i] = saturate(a1_sum[i]);
    end
  end

  assign w_write = w_valid_q && w_add_q && !hit_by_queue_event(w_qid_q);
  assign t1_hits_w = t1_valid_q && (t1_qid_q == w_qid_q);
  assign take_hits_w = take_of(w_qid_q);
  assign w_takes = 2'(w_missed_q) + 2'(t1_hits_w) + 2'(take_hits_w);
  assign w_res = w_sum_q[w_takes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      a1_valid_q <= rec_valid_i;
      w_valid_q  <= a1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a1_ok_q  <= rec_ok_i;
    a1_add_q <= rec_add_i && !hit_by_queue_event(rec_qid_i);
    a1_qid_q <= rec_qid_i;
    for (int unsigned i = 0; i < 4; i++) begin
      a1_count_q[i] <= rec_count_i[i];
    end

    w_ok_q     <= a1_ok_q;
    w_add_q    <= a1_add_q && !hit_by_queue_event(a1_qid_q);
    w_qid_q    <= a1_qid_q;
    w_missed_q <= t1_valid_q && (t1_qid_q == a1_qid_q);
    for (int unsigned i = 0; i < 4; i++) begin
      w_sum_q[i]       <= a1_res[i];
      w_nonzero_q[i]   <= (a1_res[i] != '0);
      w_above_one_q[i] <= (a1_res[i] > CreditW'(1));
    end
  end

  // TAKE STAGE
  // T1 writes the count one cycle after the take. A take that W has already counted is skipped.
  logic [CreditW-1:0] t1_res;
  logic               t1_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t1_qid_q   <= '0;
    end else begin
      t1_valid_q <= take_valid_i && !(w_write && (w_qid_q == take_q));
      t1_qid_q   <= take_q;
    end
  end

  assign t1_res   = parent_credit_q[t1_qid_q] - 1'b1;
  assign t1_write = t1_valid_q && !(w_write && (w_qid_q == t1_qid_q));

  // COUNT AND FLAG UPDATE
  // Priority: queue event, add, take stage, then this cycle's take, which moves the queue's flags
  // down by one. The above-one flag is refreshed by the take stage in the next cycle.
  always_ff @(posedge clk_i) begin
    if (queue_event_valid_i) begin
      parent_credit_q[queue_event_q] <= (queue_event_i.kind == QueueEventClose) ? '0 : queue_event_i.cfg.up_credits;
    end
    if (w_write) begin
      parent_credit_q[w_qid_q] <= w_res;
    end
    if (t1_write && !hit_by_queue_event(t1_qid_q)) begin
      parent_credit_q[t1_qid_q] <= t1_res;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q     <= '0;
      above_one_q <= '0;
    end else begin
      if (take_valid_i) begin
        avail_q[take_q] <= above_one_q[take_q];
      end
      if (t1_write) begin
        avail_q[t1_qid_q]     <= take_of(t1_qid_q) ? (t1_res > CreditW'(1)) : (t1_res != '0);
        above_one_q[t1_qid_q] <= (t1_res > CreditW'(1));
      end
      if (w_write) begin
        avail_q[w_qid_q]     <= w_nonzero_q[w_takes];
        above_one_q[w_qid_q] <= w_above_one_q[w_takes];
      end
      if (queue_event_valid_i) begin
        avail_q[queue_event_q]     <= (queue_event_i.kind != QueueEventClose) && (queue_event_i.cfg.up_credits != '0);
        above_one_q[queue_event_q] <= (queue_event_i.kind != QueueEventClose) && (queue_event_i.cfg.up_credits > CreditW'(1));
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
      stat_valid_o     <= w_valid_q;
      stat_o.id        <= w_ok_q ? CntCreditIn : CntErrStale;
      stat_o.qid_valid <= 1'b1;
      stat_o.qid       <= QidW'(w_qid_q);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // W takes the missed takes off the sum. A negative result would saturate to the maximum, so the
  // sign of every sum is kept for the check.
  logic [3:0] w_negative_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < 4; i++) begin
      w_negative_q[i] <= a1_sum[i][SumW-1];
    end
  end
`endif

  `PNA_ASSERT(take_qid_in_range, take_valid_i |-> (32'(take_qid_i) < NumQueues))
  `PNA_ASSERT(take_has_credit, take_valid_i |-> avail_q[take_q])
  `PNA_ASSERT(take_not_at_queue_event, !(take_valid_i && hit_by_queue_event(take_q)))
  `PNA_ASSERT(take_stage_not_at_queue_event, !(t1_valid_q && hit_by_queue_event(t1_qid_q)))
  `PNA_ASSERT(records_spaced, a1_valid_q |-> !rec_valid_i)
  `PNA_ASSERT(take_from_nonzero, t1_write |-> (parent_credit_q[t1_qid_q] != '0))
  `PNA_ASSERT(add_not_negative, w_write |-> !w_negative_q[w_takes])
  `PNA_ASSERT(add_only_counted, (a1_valid_q && a1_add_q) |-> a1_ok_q)
  `PNA_ASSERT(avail_matches_count, (t1_write && !take_of(t1_qid_q
                                   )) |-> (avail_q[t1_qid_q] == (t1_res != '0)))
  `PNA_COVER(add_meets_three_takes, w_write && (w_takes == 2'd3))
  `PNA_COVER(take_stage_meets_add, t1_valid_q && w_write && (w_qid_q == t1_qid_q))

endmodule
