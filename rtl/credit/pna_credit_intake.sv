// Credit record intake: checks each record against its queue before the parent credits are added.
module pna_credit_intake
  import pna_pkg::*;
  import pna_credit_pkg::*;
#(
    parameter  int unsigned NumQueues = 256,
    localparam int unsigned QAddrW    = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 queue_event_valid_i,
    input logic [   QAddrW-1:0] queue_event_qid_i,
    input logic [NumQueues-1:0] open_i,

    input logic               credit_intake_valid_i,
    input pna_credit_intake_t credit_intake_i,

    // Configuration memory read; the word returns in the next cycle
    output logic              cfg_req_o,
    input  logic              cfg_gnt_i,
    output logic [QAddrW-1:0] cfg_addr_o,
    input  logic [EpochW-1:0] cfg_epoch_i,

    // Record in its check cycle, at most one every other cycle
    output logic               rec_valid_o,
    output logic               rec_ok_o,       // counted in CreditIn
    output logic               rec_add_o,      // and added to the parent credits
    output logic [ QAddrW-1:0] rec_qid_o,
    output logic [CountSW-1:0] rec_count_o[4]
);

  `include "pna_assert.svh"

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCntW = $clog2(FifoDepth + 1);

  // INPUT QUEUE
  // A frame with a late length error was counted by the parser and carries no credit.
  pna_credit_rec_t                in_rec;
  pna_credit_rec_t                head_rec;
  logic                           in_push;
  logic                           in_ready;
  logic                           head_valid;
  logic            [FifoCntW-1:0] fifo_count;

  assign in_push = credit_intake_valid_i && !credit_intake_i.len_err;
  assign in_rec = '{
          qid: credit_intake_i.qid,
          rec_qid: credit_intake_i.rec_qid,
          rec_epoch: credit_intake_i.rec_epoch,
          rec_count: credit_intake_i.rec_count,
          tag_ok: credit_intake_i.tag_ok
      };

  pna_fifo #(
      .Depth(FifoDepth),
      .Width(RecW)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_push),
      .in_ready_o (in_ready),
      .in_data_i  (in_rec),
      .out_valid_o(head_valid),
      .out_ready_i(cfg_gnt_i),
      .out_data_o (head_rec),
      .count_o    (fifo_count)
  );

  // Records leave at most every other cycle, which keeps the parent-credit adds apart.
  logic chk_valid_q;

  assign cfg_req_o  = head_valid && !chk_valid_q;
  assign cfg_addr_o = QAddrW'(head_rec.qid);

  // CHECK
  // The frame passed its decision with its Tag equal to the queue's epoch, so a record that matches
  // its qid and Tag is taken in. A close, replay or open of the queue since the decision shows as a
  // closed queue, another epoch or a queue event in the read or the check cycle. The record then
  // belonged to the old incarnation, whose parent credits the command has replaced, so it is counted
  // but adds nothing. An event in the read cycle counts as well, because its configuration write is
  // then held and the read returns the old epoch.
  pna_credit_rec_t               chk_rec_q;
  logic                          event_at_read_q;  // event of the record's queue in its read cycle
  logic            [ QAddrW-1:0] chk_qid;
  logic                          chk_ok;
  logic                          chk_live;
  logic            [CreditW-1:0] count_clamped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
    end else begin
      chk_valid_q <= cfg_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_gnt_i) begin
      chk_rec_q       <= head_rec;
      event_at_read_q <= queue_event_valid_i && (queue_event_qid_i == QAddrW'(head_rec.qid));
    end
  end

  assign chk_qid = QAddrW'(chk_rec_q.qid);
  assign chk_ok = (chk_rec_q.rec_qid == 16'(chk_rec_q.qid)) && chk_rec_q.tag_ok;
  assign chk_live = open_i[chk_qid] && (chk_rec_q.rec_epoch == cfg_epoch_i) && !event_at_read_q
      && !(queue_event_valid_i && (queue_event_qid_i == chk_qid));

  // A count above the counter range saturates it whatever the current value.
  assign count_clamped = (chk_rec_q.rec_count[31:CreditW] != '0) ? '1 : chk_rec_q.rec_count[CreditW-1:0];

  assign rec_valid_o = chk_valid_q;
  assign rec_ok_o = chk_ok;
  assign rec_add_o = chk_ok && chk_live;
  assign rec_qid_o = chk_qid;

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      rec_count_o[i] = CountSW'(count_clamped) - CountSW'(i);
    end
  end

  // Reads take the configuration port ahead of queue events, so a second record no longer waits behind a
  // first one and the count is left for the assertions of pna_fifo.
  logic unused_fifo_count;
  assign unused_fifo_count = ^fifo_count;

  // ASSERTIONS
  `PNA_ASSERT(fifo_has_room, in_push |-> in_ready)
  `PNA_ASSERT(credit_intake_qid_in_range, in_push |-> (32'(credit_intake_i.qid) < NumQueues))
  `PNA_ASSERT(gnt_when_req, cfg_gnt_i |-> cfg_req_o)
  `PNA_ASSERT_KNOWN(credit_intake_valid_known, credit_intake_valid_i)
  `PNA_COVER(event_at_read,
             cfg_gnt_i && queue_event_valid_i && (queue_event_qid_i == QAddrW'(head_rec.qid)))

endmodule
