// Allocator of the trie for the SID version proof: its answers are free values.
// It replaces rtl/sid_lpm/pna_sid_lpm_alloc.sv in that proof only. A request is answered once,
// after one cycle or more. The harness assumes that an allocation names a free block aligned to its
// class inside its bank, which is what the buddy lists guarantee and what the simulation checks in
// pna_sid_lpm_trie.
module pna_sid_lpm_alloc #(
    parameter  int unsigned KeyW                = 64,
    parameter  int unsigned RootBits            = 9,
    parameter  int unsigned Stride              = 5,
    parameter  int unsigned Levels              = 11,
    parameter  int unsigned DataW               = 2,
    parameter  int unsigned NPtrW               = 10,
    parameter  int unsigned LPtrW               = 13,
    parameter  int unsigned AccW                = 94,
    parameter  int unsigned BankW               = 4,
    parameter  int unsigned AddrW               = 13,
    parameter  int unsigned NodeDepth[Levels+1] = '{default: 64},
    parameter  int unsigned LeafDepth           = 1024,
    localparam int unsigned FirstBank           = 1,
    localparam int unsigned LastBank            = Levels + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic init_i,
    output logic busy_o,

    input  logic             op_valid_i,
    input  logic             op_free_i,
    input  logic             op_reserve_i,
    input  logic [BankW-1:0] op_bank_i,
    input  logic [      2:0] op_cls_i,
    input  logic [AddrW-1:0] op_ptr_i,
    output logic             op_done_o,
    output logic             op_ok_o,
    output logic [AddrW-1:0] op_ptr_o,

    output logic             acc_req_o,
    output logic             acc_we_o,
    output logic [BankW-1:0] acc_bank_o,
    output logic [AddrW-1:0] acc_addr_o,
    output logic [ AccW-1:0] acc_wdata_o,
    input  logic             acc_gnt_i,
    input  logic             acc_rvalid_i,
    input  logic [ AccW-1:0] acc_rdata_i,

    output logic [LastBank:FirstBank][AddrW:0] free_words_o
);

  logic             busy_q;
  logic             init_q;
  logic             free_q;
  logic [BankW-1:0] bank_q;
  logic [      2:0] cls_q;

  // Free values, driven by the harness
  logic             answer;
  logic             ok;
  logic [AddrW-1:0] ptr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      init_q <= 1'b0;
      free_q <= 1'b0;
      bank_q <= '0;
      cls_q  <= '0;
    end else begin
      init_q <= init_i;
      if (op_done_o) begin
        busy_q <= 1'b0;
      end else if (op_valid_i) begin
        busy_q <= 1'b1;
        free_q <= op_free_i;
        bank_q <= op_bank_i;
        cls_q  <= op_cls_i;
      end
    end
  end

  assign busy_o       = busy_q || init_q;
  assign op_done_o    = busy_q && answer;
  assign op_ok_o      = free_q || ok;
  assign op_ptr_o     = ptr;
  assign acc_req_o    = 1'b0;
  assign acc_we_o     = 1'b0;
  assign acc_bank_o   = '0;
  assign acc_addr_o   = '0;
  assign acc_wdata_o  = '0;
  assign free_words_o = '0;


  logic unused;
  assign unused = ^{op_reserve_i, op_ptr_i, acc_gnt_i, acc_rvalid_i, acc_rdata_i, bank_q, cls_q};

endmodule
