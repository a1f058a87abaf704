// One single-port bank of the slot pool or the guard memory, with a deferred write.
module pna_accum_bank #(
    parameter  int unsigned Depth = 2048,
    parameter  int unsigned Width = 512,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat read, always served in its cycle
    input logic             rd_i,
    input logic [AddrW-1:0] rd_addr_i,

    // Write stage
    input logic             wr_i,
    input logic [AddrW-1:0] wr_addr_i,
    input logic [Width-1:0] wr_data_i,

    // Read-back, served only in a free cycle
    input  logic             readback_i,
    output logic             readback_ready_o,
    input  logic [AddrW-1:0] readback_addr_i,

    // Newest value of the address read in the previous cycle
    output logic [Width-1:0] rdata_o
);

  `include "pna_assert.svh"

  // DEFERRED WRITE
  // A write that meets a beat read is held here and goes out in the bank's next free cycle. For every
  // beat stream of the accumulator the read and write three cycles apart leave at most one write
  // waiting per bank, so one entry is enough; the assertion below checks it.
  logic             pend_valid_q;
  logic [AddrW-1:0] pend_addr_q;
  logic [Width-1:0] pend_data_q;
  logic             pend_load;
  logic             pend_valid_d;

  logic             ram_req;
  logic             ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [Width-1:0] ram_wdata;
  logic [Width-1:0] ram_rdata;
  logic             readback_grant;
  logic             do_write;
  logic             do_read;

  assign do_write = !rd_i && (pend_valid_q || wr_i);
  assign readback_ready_o = !rd_i && !pend_valid_q && !wr_i;
  assign readback_grant = readback_i && readback_ready_o;
  assign do_read = rd_i || readback_grant;

  assign pend_load = wr_i && (rd_i || pend_valid_q);
  assign pend_valid_d = pend_load || (pend_valid_q && rd_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= pend_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pend_load) begin
      pend_addr_q <= wr_addr_i;
      pend_data_q <= wr_data_i;
    end
  end

  // RAM PORT
  always_comb begin
    ram_addr = readback_addr_i;
    if (rd_i) begin
      ram_addr = rd_addr_i;
    end else if (pend_valid_q) begin
      ram_addr = pend_addr_q;
    end else if (wr_i) begin
      ram_addr = wr_addr_i;
    end
  end

  assign ram_req = do_read || do_write;
  assign ram_we = do_write;
  assign ram_wdata = pend_valid_q ? pend_data_q : wr_data_i;

  pna_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // READ FORWARDING
  // The only write younger than the RAM word is the deferred one, because a write can not share the
  // read's cycle and every older write went out before it.
  logic [AddrW-1:0] rd_addr_q;

  always_ff @(posedge clk_i) begin
    if (do_read) begin
      rd_addr_q <= ram_addr;
    end
  end

  assign rdata_o = (pend_valid_q && (pend_addr_q == rd_addr_q)) ? pend_data_q : ram_rdata;

  // ASSERTIONS
  `PNA_ASSERT(one_deferred_write, !(wr_i && rd_i && pend_valid_q))
  `PNA_ASSERT(deferred_write_drains, pend_valid_q && !rd_i |=> !pend_valid_q || $past(wr_i))
  `PNA_ASSERT_KNOWN(rd_known, rd_i)
  `PNA_ASSERT_KNOWN(wr_known, wr_i)
  `PNA_ASSERT_KNOWN(readback_known, readback_i)

endmodule
