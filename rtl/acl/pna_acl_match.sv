// AND of the ACL rule vectors and a first-match priority encoder, in three stages.
module pna_acl_match
  import pna_pkg::*;
#(
    parameter int unsigned Vectors = 13,
    parameter int unsigned Rules   = NumAclRules,
    parameter int unsigned Group   = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Rows straight from the table outputs
    input logic                          valid_i,
    input logic [Vectors-1:0][Rules-1:0] vec_i,
    input logic [  Rules-1:0]            live_i,
    input logic [  Rules-1:0]            permit_i,

    output logic         valid_o,
    output pna_acl_res_t res_o
);

  `include "pna_assert.svh"

  localparam int unsigned Groups = Rules / Group;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned InW = $clog2(Group);

  if (Groups * Group != Rules || RuleW != GroupW + InW) begin : g_param_check
    $error("pna_acl_match: the groups must tile the rule vector");
  end

  // STAGE 1: AND OF THE ROWS AND THE LIVE MASK
  logic [Rules-1:0] hits_d;

  always_comb begin
    hits_d = live_i;
    for (int v = 0; v < Vectors; v++) begin
      hits_d &= vec_i[v];
    end
  end

  logic             hits_valid_q;
  logic [Rules-1:0] hits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hits_valid_q <= 1'b0;
    end else begin
      hits_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    hits_q <= hits_d;
  end

  // STAGE 2: FIRST HIT OF EACH GROUP
  logic [Groups-1:0]          any_d;
  logic [Groups-1:0][InW-1:0] first_d;
  logic [Groups-1:0]          permit_d;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      any_d[g]    = |hits_q[g*Group+:Group];
      first_d[g]  = '0;
      permit_d[g] = 1'b0;
      for (int i = Group - 1; i >= 0; i--) begin
        if (hits_q[g*Group+i]) begin
          first_d[g]  = InW'(i);
          permit_d[g] = permit_i[g*Group+i];
        end
      end
    end
  end

  logic                       group_valid_q;
  logic [Groups-1:0]          any_q;
  logic [Groups-1:0][InW-1:0] first_q;
  logic [Groups-1:0]          permit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= hits_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    any_q    <= any_d;
    first_q  <= first_d;
    permit_q <= permit_d;
  end

  // STAGE 3: FIRST GROUP
  pna_acl_res_t res_d;

  always_comb begin
    res_d = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (any_q[g]) begin
        res_d.match  = 1'b1;
        res_d.permit = permit_q[g];
        res_d.rule   = {GroupW'(g), first_q[g]};
      end
    end
  end

  logic         valid_q;
  pna_acl_res_t res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= group_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    res_q <= res_d;
  end

  assign valid_o = valid_q;
  assign res_o   = res_q;

  // ASSERTIONS
  `PNA_ASSERT(deny_without_match, valid_o && !res_o.match |-> !res_o.permit)
  `PNA_ASSERT_KNOWN(valid_known, valid_i)

endmodule
