// Local-SID table: pipelined multibit trie with copy-on-write updates.
module pna_sid_lpm
  import pna_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

    // Lookups, at most one every two cycles
    input  logic          lkup_valid_i,
    input  pna_lkup_req_t lkup_i,
    output logic          res_valid_o,
    output pna_lpm_res_t  res_o,

    // Table updates into the pending version
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    input  pna_sid_cmd_t cmd_i,
    output logic         done_valid_o,
    output pna_status_e  done_status_o,

    // Versions
    input  logic live_ver_i,
    input  logic commit_i,
    input  logic reclaim_i,
    output logic reclaim_done_o
);

  `include "pna_assert.svh"

  localparam int unsigned MinSidLen = 16;

  // Bits past the prefix length are cleared so that equal prefixes compare equal
  logic [LocFuncW-1:0] cmd_key;
  logic [         1:0] trie_status;
  logic                res_hit;
  logic [         1:0] res_data;

  assign cmd_key = cmd_i.prefix & ~({LocFuncW{1'b1}} >> cmd_i.plen);

  pna_sid_lpm_trie #(
      .KeyW       (LocFuncW),
      .DataW      (2),
      .MinLen     (MinSidLen),
      .MaxPrefixes(NumPrefixes)
  ) u_trie (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_busy_o   (init_busy_o),
      .lkup_valid_i  (lkup_valid_i),
      .lkup_key_i    (lkup_i.da[SidW-1-:LocFuncW]),
      .lkup_ver_i    (lkup_i.ver),
      .res_valid_o   (res_valid_o),
      .res_hit_o     (res_hit),
      .res_data_o    (res_data),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_del_i     (cmd_i.del),
      .cmd_key_i     (cmd_key),
      .cmd_len_i     (cmd_i.plen),
      .cmd_data_i    (cmd_i.behav),
      .done_valid_o  (done_valid_o),
      .done_status_o (trie_status),
      .live_ver_i    (live_ver_i),
      .commit_i      (commit_i),
      .reclaim_i     (reclaim_i),
      .reclaim_done_o(reclaim_done_o)
  );

  always_comb begin
    unique case (trie_status)
      2'd1:    done_status_o = StatusDuplicate;
      2'd2:    done_status_o = StatusNotFound;
      2'd3:    done_status_o = StatusTableFull;
      default: done_status_o = StatusOk;
    endcase
  end

  assign res_o.hit   = res_hit;
  assign res_o.behav = pna_behav_e'(res_data);

  // Only the locator and function bits take part in the lookup
  logic unused_lkup;
  assign unused_lkup = ^{lkup_i.da[SidW-LocFuncW-1:0], lkup_i.sa_pfx, lkup_i.tag};

  // ASSERTIONS
`ifndef SYNTHESIS
  // One result for every accepted command, before the next one is accepted
  logic cmd_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_open_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_open_q <= 1'b1;
    end else if (done_valid_o) begin
      cmd_open_q <= 1'b0;
    end
  end

  `PNA_ASSERT(done_for_command, done_valid_o |-> cmd_open_q)
  `PNA_ASSERT(command_after_done, (cmd_valid_i && cmd_ready_o) |-> !cmd_open_q)
`endif
  `PNA_ASSERT_KNOWN(cmd_valid_known, cmd_valid_i)
  `PNA_ASSERT_KNOWN(lkup_valid_known, lkup_valid_i)

endmodule
