// Lookup pipeline of the trie together with the banks that it reads.
//
// Each level reads its node bank and turns the word into the next level's bank address in the same
// cycle, so the banks and the lookup logic are one timing block. They are kept in one module so that
// the layout holds every such path whole.
module pna_sid_lpm_search #(
    parameter  int unsigned KeyW                = 64,
    parameter  int unsigned RootBits            = 9,
    parameter  int unsigned Stride              = 5,
    parameter  int unsigned Levels              = 11,
    parameter  int unsigned DataW               = 2,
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

    // Lookups
    input  logic             lkup_valid_i,
    input  logic [ KeyW-1:0] lkup_key_i,
    input  logic             lkup_ver_i,
    output logic             res_valid_o,
    output logic             res_hit_o,
    output logic [DataW-1:0] res_data_o,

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

  // BANK PORTS OF THE LOOKUP
  logic                         rt_req;
  logic [RootBits:0]            rt_addr;
  logic [   RtW-1:0]            rt_rdata;
  logic [Levels+1:1]            node_req;
  logic [Levels+1:1][NPtrW-1:0] node_addr;
  logic [Levels+1:1][NodeW-1:0] node_rdata;
  logic [       1:0]            leaf_req;
  logic [       1:0][LPtrW-2:0] leaf_addr;
  logic [       1:0][LeafW-1:0] leaf_rdata;
  logic [ Banks-1:0]            busy;

  pna_sid_lpm_lookup #(
      .KeyW    (KeyW),
      .RootBits(RootBits),
      .Stride  (Stride),
      .Levels  (Levels),
      .DataW   (DataW),
      .NPtrW   (NPtrW),
      .LPtrW   (LPtrW),
      .NodeW   (NodeW),
      .LeafW   (LeafW),
      .RtW     (RtW)
  ) u_lookup (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lkup_valid_i(lkup_valid_i),
      .lkup_key_i  (lkup_key_i),
      .lkup_ver_i  (lkup_ver_i),
      .rt_req_o    (rt_req),
      .rt_addr_o   (rt_addr),
      .rt_rdata_i  (rt_rdata),
      .node_req_o  (node_req),
      .node_addr_o (node_addr),
      .node_rdata_i(node_rdata),
      .leaf_req_o  (leaf_req),
      .leaf_addr_o (leaf_addr),
      .leaf_rdata_i(leaf_rdata),
      .busy_o      (busy),
      .res_valid_o (res_valid_o),
      .res_hit_o   (res_hit_o),
      .res_data_o  (res_data_o)
  );

  // BANKS
  pna_sid_lpm_mem #(
      .RootBits (RootBits),
      .Levels   (Levels),
      .NPtrW    (NPtrW),
      .LPtrW    (LPtrW),
      .NodeW    (NodeW),
      .LeafW    (LeafW),
      .RtW      (RtW),
      .AccW     (AccW),
      .BankW    (BankW),
      .AddrW    (AddrW),
      .NodeDepth(NodeDepth),
      .LeafDepth(LeafDepth)
  ) u_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rt_req_i      (rt_req),
      .rt_addr_i     (rt_addr),
      .rt_rdata_o    (rt_rdata),
      .node_req_i    (node_req),
      .node_addr_i   (node_addr),
      .node_rdata_o  (node_rdata),
      .leaf_req_i    (leaf_req),
      .leaf_addr_i   (leaf_addr),
      .leaf_rdata_o  (leaf_rdata),
      .busy_i        (busy),
      .acc_req_i     (acc_req_i),
      .acc_we_i      (acc_we_i),
      .acc_bank_i    (acc_bank_i),
      .acc_addr_i    (acc_addr_i),
      .acc_wdata_i   (acc_wdata_i),
      .acc_gnt_o     (acc_gnt_o),
      .acc_gnt_node_o(acc_gnt_node_o),
      .acc_rvalid_o  (acc_rvalid_o),
      .acc_rdata_o   (acc_rdata_o)
  );

endmodule
