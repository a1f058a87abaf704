// Signals of one pna_acl instance, driven and sampled by the testbench environment.
interface tb_acl_if (
    input logic clk
);
  import pna_pkg::*;

  logic          rst_n;
  logic          init_busy;
  logic          lkup_valid;
  pna_lkup_req_t lkup;
  logic          res_valid;
  pna_acl_res_t  res;
  logic          cmd_valid;
  logic          cmd_ready;
  pna_acl_cmd_t  cmd;
  logic          done_valid;
  pna_status_e   done_status;
  logic          live_ver;
  logic          commit;
  logic          reclaim;
  logic          reclaim_done;

  // Cycle count and command handshake, sampled on the rising edge and read by the environment on the
  // falling edge
  longint        cycle = 0;
  logic          cmd_fire = 1'b0;

  always @(posedge clk) begin
    cycle    <= cycle + 1;
    cmd_fire <= cmd_valid && cmd_ready && rst_n;
  end
endinterface
