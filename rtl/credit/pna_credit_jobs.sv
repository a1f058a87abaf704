// Credit-packet jobs: one batch of a queue at a time, one packet per producer, return SIDs from the child table.
module pna_credit_jobs
  import pna_pkg::*;
  import pna_credit_pkg::*;
#(
    parameter  int unsigned NumQueues = 256,
    localparam int unsigned QAddrW    = (NumQueues > 1) ? $clog2(NumQueues) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              queue_event_valid_i,
    input logic [QAddrW-1:0] queue_event_qid_i,

    // Batches waiting per queue, and the take of one of them; the batch size comes a cycle later
    input  logic [NumQueues-1:0] job_pending_i,
    output logic                 take_valid_o,
    output logic [   QAddrW-1:0] take_qid_o,
    input  logic [  CbatchW-1:0] take_batch_i,

    // Configuration memory read; the word returns in the next cycle
    output logic                         cfg_req_o,
    input  logic                         cfg_gnt_i,
    output logic            [QAddrW-1:0] cfg_addr_o,
    input  pna_credit_cfg_t              cfg_rdata_i,

    output logic              child_rd_valid_o,
    input  logic              child_rd_ready_i,
    output logic [ChildW-1:0] child_rd_idx_o,
    input  logic              child_rd_rsp_valid_i,
    input  logic [  SidW-1:0] child_rd_rsp_i,

    output logic               credit_packet_valid_o,
    input  logic               credit_packet_ready_i,
    output pna_credit_packet_t credit_packet_o
);

  `include "pna_assert.svh"

  // Four entries cover the request register, two reads in flight and one packet waiting.
  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = 2;
  localparam int unsigned UsedW = 3;

  logic [QAddrW-1:0] queue_event_q;

  assign queue_event_q = queue_event_qid_i;

  // SELECT
  // The round-robin choice is registered and checked again when it is used, because the queue may
  // have lost its last batch or had a queue_event since. The configuration read and the grant memory's take
  // are asked from flops only. A queue_event of the chosen queue in the same cycle cancels the take here,
  // and the grant memory drops it a cycle later, when the queue_event reaches it.
  logic              rr_valid;
  logic [QAddrW-1:0] rr_idx;
  logic              sel_valid_q;
  logic [QAddrW-1:0] sel_qid_q;
  logic              sel_live;
  logic              sel_kill;
  logic              taken;
  logic              job_valid_q;
  logic              load_q;
  logic [QAddrW-1:0] load_qid_q;

  pna_credit_rr #(
      .Width(NumQueues)
  ) u_rr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (job_pending_i),
      .take_i    (taken),
      .take_idx_i(sel_qid_q),
      .valid_o   (rr_valid),
      .idx_o     (rr_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_qid_q   <= '0;
    end else begin
      sel_valid_q <= rr_valid && !taken;
      sel_qid_q   <= rr_idx;
    end
  end

  assign sel_live = sel_valid_q && job_pending_i[sel_qid_q];
  assign sel_kill = queue_event_valid_i && (queue_event_q == sel_qid_q);
  assign cfg_req_o = sel_live && !load_q && !job_valid_q;
  assign cfg_addr_o = sel_qid_q;
  assign take_valid_o = cfg_gnt_i;
  assign take_qid_o = sel_qid_q;
  assign taken = cfg_gnt_i && !sel_kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q     <= 1'b0;
      load_qid_q <= '0;
    end else begin
      load_q <= taken;
      if (taken) begin
        load_qid_q <= sel_qid_q;
      end
    end
  end

  // JOB
  // The job walks producers 0 to fanin-1; a queue_event of its queue ends it.
  logic               job_kill;
  logic [ QAddrW-1:0] job_qid_q;
  logic [ EpochW-1:0] job_epoch_q;
  logic [ FaninW-1:0] job_fanin_q;
  logic [ ChildW-1:0] job_ret_q;
  logic [ FaninW-1:0] job_p_q;
  logic [CbatchW-1:0] job_batch_q;
  logic               issue;
  logic               req_free;
  logic [  UsedW-1:0] used_q;

  assign job_kill = queue_event_valid_i && (queue_event_q == job_qid_q);
  assign req_free = !child_rd_valid_o || child_rd_ready_i;
  assign issue = job_valid_q && !job_kill && req_free && (used_q < UsedW'(Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_qid_q   <= '0;
      job_epoch_q <= '0;
      job_fanin_q <= '0;
      job_ret_q   <= '0;
      job_p_q     <= '0;
      job_batch_q <= '0;
    end else if (load_q) begin
      job_valid_q <= !(queue_event_valid_i && (queue_event_q == load_qid_q));
      job_qid_q   <= load_qid_q;
      job_epoch_q <= cfg_rdata_i.epoch;
      job_fanin_q <= cfg_rdata_i.fanin;
      job_ret_q   <= cfg_rdata_i.ret_base;
      job_p_q     <= '0;
      job_batch_q <= take_batch_i;
    end else if (job_kill) begin
      job_valid_q <= 1'b0;
    end else if (issue) begin
      job_p_q <= job_p_q + 1'b1;
      if (job_p_q == job_fanin_q - 1'b1) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  // CHILD TABLE READS
  // A request stays up until it is granted; if its queue is cancelled meanwhile, the entry is dead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      child_rd_valid_o <= 1'b0;
      child_rd_idx_o   <= '0;
    end else if (issue) begin
      child_rd_valid_o <= 1'b1;
      child_rd_idx_o   <= job_ret_q + ChildW'(job_p_q);
    end else if (child_rd_ready_i) begin
      child_rd_valid_o <= 1'b0;
    end
  end

  // PACKET RING
  // Entries are allocated with the request, filled by the response and leave in order.
  logic [Depth-1:0] live_q;
  logic [Depth-1:0] filled_q;
  logic [QAddrW-1:0] ent_qid_q[Depth];
  logic [EpochW-1:0] ent_epoch_q[Depth];
  logic [CbatchW-1:0] ent_batch_q[Depth];
  logic [SidW-1:0] ent_sid_q[Depth];
  logic [PtrW-1:0] alloc_ptr_q;
  logic [PtrW-1:0] fill_ptr_q;
  logic [PtrW-1:0] head_ptr_q;
  logic [UsedW-1:0] reads_q;  // granted reads whose response has not arrived
  logic head_filled;
  logic head_live;
  logic out_free;
  logic pop;
  logic load_out;
  logic granted;

  assign granted = child_rd_valid_o && child_rd_ready_i;
  assign head_filled = filled_q[head_ptr_q];
  assign head_live = live_q[head_ptr_q] && !(queue_event_valid_i && (ent_qid_q[head_ptr_q] == queue_event_q));
  assign out_free = !credit_packet_valid_o || credit_packet_ready_i;
  assign load_out = head_filled && head_live && out_free;
  assign pop = head_filled && (!head_live || out_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      filled_q    <= '0;
      alloc_ptr_q <= '0;
      fill_ptr_q  <= '0;
      head_ptr_q  <= '0;
      used_q      <= '0;
      reads_q     <= '0;
    end else begin
      if (queue_event_valid_i) begin
        for (int unsigned e = 0; e < Depth; e++) begin
          if (ent_qid_q[e] == queue_event_q) begin
            live_q[e] <= 1'b0;
          end
        end
      end
      if (issue) begin
        live_q[alloc_ptr_q] <= 1'b1;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (child_rd_rsp_valid_i) begin
        filled_q[fill_ptr_q] <= 1'b1;
        fill_ptr_q <= fill_ptr_q + 1'b1;
      end
      if (pop) begin
        filled_q[head_ptr_q] <= 1'b0;
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      used_q  <= used_q + UsedW'(issue) - UsedW'(pop);
      reads_q <= reads_q + UsedW'(granted) - UsedW'(child_rd_rsp_valid_i);
    end
  end

  // The next entry to fill takes the response bus while a read is out, valid or not, so the
  // response valid never reaches the enable of its 128 flops.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      ent_qid_q[alloc_ptr_q]   <= job_qid_q;
      ent_epoch_q[alloc_ptr_q] <= job_epoch_q;
      ent_batch_q[alloc_ptr_q] <= job_batch_q;
    end
    if ((reads_q != '0) && !filled_q[fill_ptr_q]) begin
      ent_sid_q[fill_ptr_q] <= child_rd_rsp_i;
    end
  end

  // OUTPUT
  // In the cycle after the head is taken, the packet is shown straight from its ring entry and
  // copied into credit_packet_q, so the enable of those 168 flops is a flop. An issue in that cycle can take
  // the entry again, but it writes the entry only at the end of the cycle, and the response later.
  logic out_ring_q;  // packet shown from its ring entry
  logic [PtrW-1:0] out_ptr_q;
  pna_credit_packet_t out_entry;
  pna_credit_packet_t credit_packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_packet_valid_o <= 1'b0;
      out_ring_q   <= 1'b0;
      out_ptr_q    <= '0;
    end else begin
      out_ring_q <= load_out;
      if (load_out) begin
        credit_packet_valid_o <= 1'b1;
        out_ptr_q    <= head_ptr_q;
      end else if (credit_packet_ready_i) begin
        credit_packet_valid_o <= 1'b0;
      end
    end
  end

  assign out_entry = '{
          ret_sid: ent_sid_q[out_ptr_q],
          qid: QidW'(ent_qid_q[out_ptr_q]),
          epoch: ent_epoch_q[out_ptr_q],
          count: CreditW'(ent_batch_q[out_ptr_q])
      };

  always_ff @(posedge clk_i) begin
    if (out_ring_q) begin
      credit_packet_q <= out_entry;
    end
  end

  assign credit_packet_o = out_ring_q ? out_entry : credit_packet_q;

  // ASSERTIONS
  pna_credit_packet_t head_entry;

  assign head_entry = '{
          ret_sid: ent_sid_q[head_ptr_q],
          qid: QidW'(ent_qid_q[head_ptr_q]),
          epoch: ent_epoch_q[head_ptr_q],
          count: CreditW'(ent_batch_q[head_ptr_q])
      };

`ifndef SYNTHESIS
  // Queue events of the last two cycles
  logic              event_1q;
  logic              event_2q;
  logic [QAddrW-1:0] event_qid_1q;
  logic [QAddrW-1:0] event_qid_2q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_1q <= 1'b0;
      event_2q <= 1'b0;
    end else begin
      event_1q <= queue_event_valid_i;
      event_2q <= event_1q;
    end
  end

  always_ff @(posedge clk_i) begin
    event_qid_1q <= queue_event_q;
    event_qid_2q <= event_qid_1q;
  end
`endif

  `PNA_ASSERT(ring_bounded, 32'(used_q) <= Depth)
  `PNA_ASSERT(rsp_expected, child_rd_rsp_valid_i |-> (reads_q != '0))
  `PNA_ASSERT(rsp_slot_allocated, child_rd_rsp_valid_i |-> !filled_q[fill_ptr_q])
  `PNA_ASSERT(load_fanin_nonzero, load_q |-> (cfg_rdata_i.fanin != '0))
  `PNA_ASSERT(child_rd_stable,
              (child_rd_valid_o && !child_rd_ready_i) |=> (child_rd_valid_o && $stable
              (child_rd_idx_o)))
  `PNA_ASSERT(out_entry_kept, out_ring_q |-> (credit_packet_o == $past(head_entry)))
  // No job runs for a queue that had a queue_event in its take or load cycle, or since
  `PNA_ASSERT(job_after_load_event, job_valid_q |-> !(event_1q && (event_qid_1q == job_qid_q)))
  `PNA_ASSERT(job_after_take_event, job_valid_q |-> !(event_2q && (event_qid_2q == job_qid_q)))
  `PNA_ASSERT(
      credit_packet_stable,
      (credit_packet_valid_o && !credit_packet_ready_i) |=> (credit_packet_valid_o && $stable
      (credit_packet_o)))
  `PNA_ASSERT_KNOWN(child_rsp_valid_known, child_rd_rsp_valid_i)
  `PNA_ASSERT_KNOWN(credit_packet_ready_known, credit_packet_ready_i)
  `PNA_COVER(job_cancelled_mid_way, job_valid_q && job_kill && (job_p_q != '0))
  `PNA_COVER(dead_packet_dropped, pop && !head_live)
  `PNA_COVER(take_cancelled_by_queue_event, take_valid_o && sel_kill)

endmodule
