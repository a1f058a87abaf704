// Output buffer of pass-through and Replicate beats between the release and their targets.
module pna_parse_outbuf
  import pna_pkg::*;
  import pna_parse_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Release
    input  logic           in_offer_i,  // a beat may be written, before the decision
    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  pna_parse_out_t in_i,

    // Pass-through and replica targets
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output pna_parse_out_t out_o
);

  `include "pna_assert.svh"

  // ---------------------------------------------------------------------------
  // BEAT RAM
  // ---------------------------------------------------------------------------
  // The head beat is shown on the RAM output and read again in every cycle it waits, because the RAM
  // keeps no output between reads. It keeps its entry until the skid takes it, so the count includes
  // the head. The read enable, the address and every select below come from flops, because
  // out_ready_i arrives late from pna_emit and pna_repl and only reaches the output flags.
  // The RAM writes every offered beat into the free word at the write pointer, and in_valid_i only
  // moves the pointer, because the release decision arrives too late for the write enable.
  if (OutDepth != 2 ** OutPtrW) begin : g_depth_check
    $error("pna_parse_outbuf: the pointers wrap by overflow, so OutDepth must be a power of two");
  end

  logic           [  OutPtrW-1:0] wr_ptr_q;
  logic           [  OutPtrW-1:0] rd_ptr_q;  // next word to fetch
  logic           [OutCountW-1:0] count_q;  // words written and not taken, head included
  logic                           head_valid_q;
  pna_parse_out_t                 head;
  logic                           skid_ready;
  logic                           head_take;
  logic                           fetch;
  logic                           read;
  logic           [  OutPtrW-1:0] raddr;
  logic                           write;
  logic                           ram_write;
  logic                           empty;

  // An empty buffer hands the beat straight to the skid, so a free path adds no cycle.
  assign empty      = (count_q == '0);
  assign write      = in_valid_i && !(empty && skid_ready);
  assign head_take  = head_valid_q && skid_ready;
  assign fetch      = (count_q != OutCountW'(head_valid_q)) && (!head_valid_q || head_take);
  assign read       = fetch || (head_valid_q && !head_take);
  assign raddr      = fetch ? rd_ptr_q : rd_ptr_q - 1'b1;
  assign in_ready_o = (count_q != OutCountW'(OutDepth));
  assign ram_write  = in_offer_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q      <= count_q + OutCountW'(write) - OutCountW'(head_take);
      head_valid_q <= read;
    end
  end

  pna_ram_1r1w #(
      .Depth(OutDepth),
      .Width($bits(pna_parse_out_t))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_i),
      .re_i   (read),
      .raddr_i(raddr),
      .rdata_o(head)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT ENTRIES
  // ---------------------------------------------------------------------------
  // Two entries, written in turn and read in turn, with the handshakes of a skid buffer. An empty
  // entry loads in every cycle, so that neither the release decision nor out_ready_i reaches the
  // load enable of the data flops.
  logic           skid_in_valid;
  pna_parse_out_t skid_in;

  assign skid_in_valid = empty ? in_valid_i : head_valid_q;
  assign skid_in       = empty ? in_i : head;

  pna_skid #(
      .Width($bits(pna_parse_out_t))
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skid_in_valid),
      .in_ready_o (skid_ready),
      .in_data_i  (skid_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Retire tags held, so that none is lost or made up on the way through
  logic [OutCountW:0] tags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_q <= '0;
    end else begin
      tags_q <= tags_q + (OutCountW + 1)'(in_valid_i && in_i.retire) -
          (OutCountW + 1)'(out_valid_o && out_ready_i && out_o.retire);
    end
  end

  `PNA_ASSERT(retire_on_pass_last, (in_valid_i && in_i.retire) |-> (in_i.beat.last && !in_i.repl))
  `PNA_ASSERT(retire_tag_held, (out_valid_o && out_ready_i && out_o.retire) |-> (tags_q != '0))
  `PNA_ASSERT(retire_tag_kept, (empty && !out_valid_o) |-> (tags_q == '0))
  `PNA_ASSERT(in_has_room, in_valid_i |-> in_ready_o)
  `PNA_ASSERT(in_offered, in_valid_i |-> in_offer_i)
  `PNA_ASSERT(write_in_ram, write |-> ram_write)
  `PNA_ASSERT(out_hold, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_o)))
  `PNA_ASSERT(count_in_range, 32'(count_q) <= OutDepth)
  `PNA_ASSERT(count_matches_pointers,
              wr_ptr_q == rd_ptr_q - OutPtrW'(head_valid_q) + OutPtrW'(count_q))
  `PNA_ASSERT(head_waits_for_skid, (head_valid_q && !skid_ready) |=> head_valid_q)
  `PNA_ASSERT(head_read, head_valid_q |-> $past(read))
  `PNA_ASSERT(head_in_count, head_valid_q |-> (count_q != '0))
  `PNA_ASSERT(head_kept, (head_valid_q && !skid_ready) |=> $stable(head))
  `PNA_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `PNA_COVER(cover_outbuf_full, !in_ready_o)
  `PNA_COVER(cover_outbuf_bypass, in_valid_i && empty && skid_ready)

endmodule
