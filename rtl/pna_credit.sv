// Producer grants, parent credits and credit-packet intake.
module pna_credit
  import pna_pkg::*;
  import pna_credit_pkg::*;
#(
    parameter int unsigned NumQueues = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue state (pna_ctx)
    input  logic                           queue_event_valid_i,
    input  pna_queue_event_t               queue_event_i,
    input  logic             [   QidW-1:0] g_rd_qid_i,
    output logic             [CreditW-1:0] g_rd_o,

    // Emission (pna_emit)
    input  logic                 slot_free_valid_i,
    input  logic [     QidW-1:0] slot_free_qid_i,
    output logic [NumQueues-1:0] parent_credit_avail_o,
    input  logic                 parent_credit_take_valid_i,
    input  logic [     QidW-1:0] parent_credit_take_qid_i,

    // Credit intake (pna_parse)
    input logic               credit_intake_valid_i,
    input pna_credit_intake_t credit_intake_i,

    // Return SIDs (pna_repl child table)
    output logic              child_rd_valid_o,
    input  logic              child_rd_ready_i,
    output logic [ChildW-1:0] child_rd_idx_o,
    input  logic              child_rd_rsp_valid_i,
    input  logic [  SidW-1:0] child_rd_rsp_i,

    // Credit packets (pna_emit)
    output logic               credit_packet_valid_o,
    input  logic               credit_packet_ready_i,
    output pna_credit_packet_t credit_packet_o,

    // Statistics
    output logic         stat_valid_o,
    output pna_stat_ev_t stat_o
);

  `include "pna_assert.svh"

  localparam int unsigned QAddrW = (NumQueues > 1) ? $clog2(NumQueues) : 1;

  // QUEUE EVENTS
  // The per-queue arrays take the queue_event one cycle late, so its broadcast to every entry starts at a
  // flop. Jobs are cancelled at once, so no packet of the queue is presented after the queue_event.
  logic             queue_event_valid_q;
  pna_queue_event_t queue_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_event_valid_q <= 1'b0;
    end else begin
      queue_event_valid_q <= queue_event_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_event_valid_i) begin
      queue_event_q <= queue_event_i;
    end
  end

  // GRANTS
  logic                 take_ready;
  logic                 take_valid;
  logic [   QAddrW-1:0] take_qid;
  logic [  CbatchW-1:0] take_batch;
  logic [NumQueues-1:0] job_pending;
  logic [NumQueues-1:0] open;

  pna_credit_grant #(
      .NumQueues(NumQueues)
  ) u_grant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .queue_event_valid_i(queue_event_valid_q),
      .queue_event_i      (queue_event_q),
      .slot_free_valid_i  (slot_free_valid_i),
      .slot_free_qid_i    (slot_free_qid_i),
      .g_rd_qid_i         (g_rd_qid_i),
      .g_rd_o             (g_rd_o),
      .take_ready_o       (take_ready),
      .take_valid_i       (take_valid),
      .take_qid_i         (take_qid),
      .take_batch_o       (take_batch),
      .job_pending_o      (job_pending),
      .open_o             (open)
  );

  // CONFIGURATION MEMORY
  // One port, and the intake read goes first. Records can come every other cycle, which is also the
  // read rate, so a read that lost its cycle would leave its record waiting for the rest of a burst.
  // An open or replay write that meets a read is held and written in the next cycle, when the record
  // is in its check and nothing is read. A held write goes before a read, which then waits a cycle,
  // but only after queue events in consecutive cycles, and pna_ctx spaces them. The job read comes
  // last, and it also takes a batch, so it needs the grant memory's update slot as well.
  logic                         cfg_write;
  logic                         intake_req;
  logic                         intake_gnt;
  logic            [QAddrW-1:0] intake_addr;
  logic                         jobs_req;
  logic                         jobs_gnt;
  logic            [QAddrW-1:0] jobs_addr;
  logic            [QAddrW-1:0] cfg_addr;
  pna_credit_cfg_t              cfg_wdata;
  pna_credit_cfg_t              cfg_rdata;

  logic                         event_write;
  pna_credit_cfg_t              event_word;
  logic                         held_load;
  logic                         held_q;  // a write waits for the port
  logic            [QAddrW-1:0] held_qid_q;
  pna_credit_cfg_t              held_word_q;

  assign event_write = queue_event_valid_q && (queue_event_q.kind != QueueEventClose);
  assign event_word = '{
          epoch: queue_event_q.cfg.epoch,
          fanin: queue_event_q.cfg.fanin,
          ret_base: queue_event_q.cfg.ret_base
      };

  assign intake_gnt = intake_req && !held_q;
  assign cfg_write = (event_write || held_q) && !intake_gnt;
  assign held_load = event_write && (intake_gnt || held_q);
  assign jobs_gnt = jobs_req && !cfg_write && !intake_req && take_ready;
  assign cfg_addr = cfg_write ? (held_q ? held_qid_q : QAddrW'(queue_event_q.qid)) :
      (intake_req ? intake_addr : jobs_addr);
  assign cfg_wdata = held_q ? held_word_q : event_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= held_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (held_load) begin
      held_qid_q  <= QAddrW'(queue_event_q.qid);
      held_word_q <= event_word;
    end
  end

  pna_ram_sp #(
      .Depth(NumQueues),
      .Width(CfgW)
  ) u_cfg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cfg_write || intake_gnt || jobs_gnt),
      .we_i   (cfg_write),
      .addr_i (cfg_addr),
      .wdata_i(cfg_wdata),
      .rdata_o(cfg_rdata)
  );

  // INTAKE AND PARENT CREDITS
  logic               rec_valid;
  logic               rec_ok;
  logic               rec_add;
  logic [ QAddrW-1:0] rec_qid;
  logic [CountSW-1:0] rec_count [4];

  pna_credit_intake #(
      .NumQueues(NumQueues)
  ) u_intake (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .queue_event_valid_i  (queue_event_valid_q),
      .queue_event_qid_i    (QAddrW'(queue_event_q.qid)),
      .open_i               (open),
      .credit_intake_valid_i(credit_intake_valid_i),
      .credit_intake_i      (credit_intake_i),
      .cfg_req_o            (intake_req),
      .cfg_gnt_i            (intake_gnt),
      .cfg_addr_o           (intake_addr),
      .cfg_epoch_i          (cfg_rdata.epoch),
      .rec_valid_o          (rec_valid),
      .rec_ok_o             (rec_ok),
      .rec_add_o            (rec_add),
      .rec_qid_o            (rec_qid),
      .rec_count_o          (rec_count)
  );

  pna_credit_parent #(
      .NumQueues(NumQueues)
  ) u_parent (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .queue_event_valid_i(queue_event_valid_q),
      .queue_event_i      (queue_event_q),
      .take_valid_i       (parent_credit_take_valid_i),
      .take_qid_i         (parent_credit_take_qid_i),
      .rec_valid_i        (rec_valid),
      .rec_ok_i           (rec_ok),
      .rec_add_i          (rec_add),
      .rec_qid_i          (rec_qid),
      .rec_count_i        (rec_count),
      .avail_o            (parent_credit_avail_o),
      .stat_valid_o       (stat_valid_o),
      .stat_o             (stat_o)
  );

  // CREDIT PACKETS
  pna_credit_jobs #(
      .NumQueues(NumQueues)
  ) u_jobs (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .queue_event_valid_i  (queue_event_valid_i),
      .queue_event_qid_i    (QAddrW'(queue_event_i.qid)),
      .job_pending_i        (job_pending),
      .take_valid_o         (take_valid),
      .take_qid_o           (take_qid),
      .take_batch_i         (take_batch),
      .cfg_req_o            (jobs_req),
      .cfg_gnt_i            (jobs_gnt),
      .cfg_addr_o           (jobs_addr),
      .cfg_rdata_i          (cfg_rdata),
      .child_rd_valid_o     (child_rd_valid_o),
      .child_rd_ready_i     (child_rd_ready_i),
      .child_rd_idx_o       (child_rd_idx_o),
      .child_rd_rsp_valid_i (child_rd_rsp_valid_i),
      .child_rd_rsp_i       (child_rd_rsp_i),
      .credit_packet_valid_o(credit_packet_valid_o),
      .credit_packet_ready_i(credit_packet_ready_i),
      .credit_packet_o      (credit_packet_o)
  );

  // ASSERTIONS
  `PNA_ASSERT_KNOWN(queue_event_valid_known, queue_event_valid_i)
  `PNA_ASSERT(
      take_not_at_queue_event,
      !(parent_credit_take_valid_i && queue_event_valid_i && (parent_credit_take_qid_i == queue_event_i.qid)))
  `PNA_ASSERT_KNOWN(slot_free_valid_known, slot_free_valid_i)
  `PNA_ASSERT_KNOWN(parent_credit_take_valid_known, parent_credit_take_valid_i)
  `PNA_ASSERT_KNOWN(child_rd_ready_known, child_rd_ready_i)
  `PNA_ASSERT(intake_kept, (intake_req && !intake_gnt) |=> (intake_req && $stable(intake_addr)))
  `PNA_ASSERT(held_not_overwritten, held_load |-> (!held_q || cfg_write))
  `PNA_ASSERT(held_written_next_cycle, held_q |-> (cfg_write && (cfg_addr == held_qid_q)))
  `PNA_COVER(event_write_held, held_load && !held_q)
  `PNA_COVER(held_write_reloaded, held_load && held_q)
  `PNA_COVER(read_waits_for_held_write, intake_req && held_q)
  `PNA_COVER(take_waits_for_grant_slot, jobs_req && !cfg_write && !intake_req && !take_ready)

  // ---------------------------------------------------------------------------
  // CREDIT INVARIANT
  // ---------------------------------------------------------------------------
  // A shadow of G per queue, kept from the queue events and the slot frees: G as read for the
  // decision is slots plus credit_batch for every credit_batch slots freed since the queue's last
  // open or replay, so G plus the grants still pending equals slots plus the slots freed, and G
  // minus a producer's credits used is the free slots ahead of it less the pending grants. A free
  // reaches the read four cycles after the port, and a queue event one cycle after it drops the
  // frees still in flight, so the shadow applies frees two cycles late.
`ifndef SYNTHESIS
  bit                        shadow_open       [NumQueues];
  int unsigned               shadow_g          [NumQueues];
  int unsigned               shadow_pend       [NumQueues];
  int unsigned               shadow_batch      [NumQueues];
  logic                      shadow_free1_q;
  logic                      shadow_free2_q;
  logic        [ QAddrW-1:0] shadow_qid1_q;
  logic        [ QAddrW-1:0] shadow_qid2_q;
  logic                      shadow_rd_valid_q;
  logic        [CreditW-1:0] shadow_rd_g_q;
  logic        [ QAddrW-1:0] shadow_free_qid;

  assign shadow_free_qid = QAddrW'(slot_free_qid_i);

  function automatic logic shadow_drop(logic [QAddrW-1:0] q);
    return queue_event_valid_q && (QAddrW'(queue_event_q.qid) == q);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (shadow_open[i]) shadow_open[i] <= 1'b0;
      shadow_free1_q    <= 1'b0;
      shadow_free2_q    <= 1'b0;
      shadow_rd_valid_q <= 1'b0;
    end else begin
      shadow_free1_q <= slot_free_valid_i && shadow_open[shadow_free_qid] && !shadow_drop(
          shadow_free_qid
      );
      shadow_qid1_q <= shadow_free_qid;
      shadow_free2_q <= shadow_free1_q && !shadow_drop(shadow_qid1_q);
      shadow_qid2_q <= shadow_qid1_q;
      if (shadow_free2_q && !shadow_drop(shadow_qid2_q)) begin
        if (shadow_pend[shadow_qid2_q] + 1 >= shadow_batch[shadow_qid2_q]) begin
          shadow_pend[shadow_qid2_q] <= 0;
          shadow_g[shadow_qid2_q] <= shadow_g[shadow_qid2_q] + shadow_batch[shadow_qid2_q];
        end else begin
          shadow_pend[shadow_qid2_q] <= shadow_pend[shadow_qid2_q] + 1;
        end
      end
      if (queue_event_valid_q) begin
        shadow_open[QAddrW'(queue_event_q.qid)]  <= queue_event_q.kind != QueueEventClose;
        shadow_g[QAddrW'(queue_event_q.qid)]     <= 32'(queue_event_q.cfg.slots);
        shadow_pend[QAddrW'(queue_event_q.qid)]  <= 0;
        shadow_batch[QAddrW'(queue_event_q.qid)] <= 32'(queue_event_q.cfg.credit_batch);
      end
      shadow_rd_valid_q <= 1'b1;
      shadow_rd_g_q <= shadow_open[QAddrW'(g_rd_qid_i)] ?
          CreditW'(shadow_g[QAddrW'(g_rd_qid_i)]) : '0;
    end
  end

  `PNA_ASSERT(granted_tracks_freed, shadow_rd_valid_q |-> (g_rd_o == shadow_rd_g_q))
`endif

endmodule
