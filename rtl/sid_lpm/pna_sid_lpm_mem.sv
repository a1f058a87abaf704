// Trie banks and the arbitration of their ports between lookups and updates.
module pna_sid_lpm_mem #(
    parameter  int unsigned RootBits            = 9,
    parameter  int unsigned Levels              = 11,
    parameter  int unsigned NPtrW               = 10,
    parameter  int unsigned LPtrW               = 13,
    parameter  int unsigned NodeW               = 94,
    parameter  int unsigned LeafW               = 64,
    parameter  int unsigned RtW                 = 16,
    parameter  int unsigned AccW                = 94,
    parameter  int unsigned BankW               = 4,
    parameter  int unsigned AddrW               = 13,
    parameter  int unsigned NodeDepth[Levels+1] = '{default: 64},
    parameter  int unsigned LeafDepth           = 1024,
    localparam int unsigned Banks               = Levels + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup ports
    input  logic                         rt_req_i,
    input  logic [RootBits:0]            rt_addr_i,
    output logic [   RtW-1:0]            rt_rdata_o,
    input  logic [Levels+1:1]            node_req_i,
    input  logic [Levels+1:1][NPtrW-1:0] node_addr_i,
    output logic [Levels+1:1][NodeW-1:0] node_rdata_o,
    input  logic [       1:0]            leaf_req_i,
    input  logic [       1:0][LPtrW-2:0] leaf_addr_i,
    output logic [       1:0][LeafW-1:0] leaf_rdata_o,
    input  logic [ Banks-1:0]            busy_i,

    // Update port: one access at a time, read data one cycle after the grant
    input  logic             acc_req_i,
    input  logic             acc_we_i,
    input  logic [BankW-1:0] acc_bank_i,
    input  logic [AddrW-1:0] acc_addr_i,
    input  logic [ AccW-1:0] acc_wdata_i,
    output logic             acc_gnt_o,
    output logic             acc_gnt_node_o,  // grant of a node or leaf bank
    output logic             acc_rvalid_o,
    output logic [ AccW-1:0] acc_rdata_o
);

  `include "pna_assert.svh"

  localparam int unsigned LeafBank = Levels + 2;

  logic [Banks-1:0] acc_sel;
  logic             acc_rd_q;
  logic [BankW-1:0] acc_bank_q;
  logic             acc_odd_q;

  // Each bank grants from its own predicted use. Only the root table's comes from the lookup port,
  // so the node and leaf banks and their own grant stay off that port.
  always_comb begin
    acc_sel = '0;
    for (int b = 0; b < Banks; b++) begin
      acc_sel[b] = acc_req_i && acc_bank_i == BankW'(b) && !busy_i[b];
    end
  end

  assign acc_gnt_o      = |acc_sel;
  assign acc_gnt_node_o = |acc_sel[Banks-1:1];

  // BANK MAPPING
  // Each level's read data becomes the next level's bank address in the same cycle (the lookup), so
  // every bank takes the wrapper's Compact mapping.

  // ROOT TABLE
  // One RAM per version half, so that the pending half is written while a lookup reads the live one.
  // Both halves read in every cycle that may carry a lookup, known from the cadence flop, and an
  // update's root write goes to its RAM whether or not it is granted. A refused write is presented
  // again in the next cycle with the same word, and outside the reset clear it never meets a lookup
  // of its half. The port then reaches only the address mux and the grant.
  logic                       rt_req_q;  // lookup last cycle, so none in this one
  logic                       rt_half_q;
  logic                       rt_open;
  logic [RootBits:0]          rt_addr;
  logic [       1:0][RtW-1:0] rt_rdata;

  assign rt_open = !rt_req_q;
  assign rt_addr = rt_req_i ? rt_addr_i : acc_addr_i[RootBits:0];

  for (genvar h = 0; h < 2; h++) begin : g_rt
    logic                acc_here;
    logic                req;
    logic                we;
    logic [RootBits-1:0] addr;

    assign acc_here = acc_req_i && acc_bank_i == '0 && acc_addr_i[RootBits] == 1'(h);
    assign req      = rt_open || acc_here;
    assign we       = acc_here && acc_we_i;
    assign addr     = we ? acc_addr_i[RootBits-1:0] : rt_addr[RootBits-1:0];

    pna_ram_sp #(
        .Compact(1'b1),
        .Depth  (1 << RootBits),
        .Width  (RtW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(acc_wdata_i[RtW-1:0]),
        .rdata_o(rt_rdata[h])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_req_q  <= 1'b0;
      rt_half_q <= 1'b0;
    end else begin
      rt_req_q  <= rt_req_i;
      rt_half_q <= rt_addr[RootBits];
    end
  end

  assign rt_rdata_o = rt_rdata[rt_half_q];

  // NODE BANKS
  for (genvar k = 1; k <= Levels + 1; k++) begin : g_node
    localparam int unsigned Depth = NodeDepth[k-1];
    localparam int unsigned RowW = (Depth > 1) ? $clog2(Depth) : 1;

    logic            req;
    logic            we;
    logic [RowW-1:0] addr;

    // The port is switched by the predicted bank use, a flop, so that only the lookup's address is late
    assign req  = node_req_i[k] || acc_sel[k];
    assign we   = !busy_i[k] && acc_we_i;
    assign addr = busy_i[k] ? RowW'(node_addr_i[k]) : RowW'(acc_addr_i);

    pna_ram_sp #(
        .Compact(1'b1),
        .Depth  (Depth),
        .Width  (NodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(acc_wdata_i[NodeW-1:0]),
        .rdata_o(node_rdata_o[k])
    );
  end

  // LEAF BANKS
  // Word address bit 0 selects the bank, so both words of a bucket are read in one cycle.
  for (genvar j = 0; j < 2; j++) begin : g_leaf
    logic             req;
    logic             we;
    logic [LPtrW-2:0] addr;
    logic             acc_here;

    assign acc_here = acc_sel[LeafBank] && acc_addr_i[0] == 1'(j);
    assign req      = leaf_req_i[j] || acc_here;
    assign we       = !leaf_req_i[j] && acc_we_i;
    assign addr     = leaf_req_i[j] ? leaf_addr_i[j] : acc_addr_i[LPtrW-1:1];

    pna_ram_sp #(
        .Compact(1'b1),
        .Depth  (LeafDepth / 2),
        .Width  (LeafW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(acc_wdata_i[LeafW-1:0]),
        .rdata_o(leaf_rdata_o[j])
    );
  end

  // UPDATE READ DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_rd_q   <= 1'b0;
      acc_bank_q <= '0;
      acc_odd_q  <= 1'b0;
    end else begin
      acc_rd_q   <= acc_gnt_o && !acc_we_i;
      acc_bank_q <= acc_bank_i;
      acc_odd_q  <= acc_addr_i[0];
    end
  end

  always_comb begin
    acc_rdata_o = '0;
    if (acc_bank_q == BankW'(0)) begin
      acc_rdata_o = AccW'(rt_rdata_o);
    end else if (acc_bank_q == BankW'(LeafBank)) begin
      acc_rdata_o = AccW'(leaf_rdata_o[acc_odd_q]);
    end else begin
      for (int k = 1; k <= Levels + 1; k++) begin
        if (acc_bank_q == BankW'(k)) begin
          acc_rdata_o = AccW'(node_rdata_o[k]);
        end
      end
    end
  end

  assign acc_rvalid_o = acc_rd_q;

  // ASSERTIONS
  `PNA_ASSERT(acc_bank_valid, acc_req_i |-> 32'(acc_bank_i) < Banks)
  `PNA_ASSERT(no_port_collision, acc_gnt_o |-> !(acc_bank_i == '0 && rt_req_i))
  `PNA_ASSERT(no_node_collision, (node_req_i & acc_sel[Levels+1:1]) == '0)
  `PNA_ASSERT(no_leaf_collision, acc_sel[LeafBank] |-> !leaf_req_i[acc_addr_i[0]])
  `PNA_ASSERT(acc_stable, (acc_req_i && !acc_gnt_o) |=> acc_req_i && $stable(acc_bank_i) && $stable
                          (acc_addr_i) && $stable(acc_we_i))

endmodule
