// Producer ACL: source trie, qid and pid range vectors and a first-match encoder.
module pna_acl
  import pna_pkg::*;
  import pna_acl_pkg::*;
#(
    parameter int unsigned NumVectors = NumAclVectors
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_busy_o,

    // Lookups, at most one every two cycles
    input  logic          lkup_valid_i,
    input  pna_lkup_req_t lkup_i,
    output logic          res_valid_o,
    output pna_acl_res_t  res_o,

    // Rule updates into the pending version
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    input  pna_acl_cmd_t cmd_i,
    output logic         done_valid_o,
    output pna_status_e  done_status_o,

    // Versions
    input  logic live_ver_i,
    input  logic commit_i,
    input  logic reclaim_i,
    output logic reclaim_done_o
);

  `include "pna_assert.svh"

  localparam int unsigned VecW = $clog2(NumVectors);
  localparam int unsigned ReadStage = SrcTrieLatency - 1;  // vector reads, counted from the issue
  localparam int unsigned LeafWords = 2 * NumVectors;
  localparam int unsigned SrcLeafDepth = (LeafWords > 256) ? (LeafWords + 127) / 128 * 128 : 256;

  // SOURCE TRIE
  logic                trie_init_busy;
  logic                trie_res_valid;
  logic                trie_res_hit;
  logic [    VecW-1:0] trie_res_data;
  logic                early_valid;
  logic                early_hit;
  logic [    VecW-1:0] early_data;
  logic                trie_cmd_valid;
  logic                trie_cmd_ready;
  logic                trie_cmd_del;
  logic [LocFuncW-1:0] trie_cmd_key;
  logic [   PlenW-1:0] trie_cmd_len;
  logic [    VecW-1:0] trie_cmd_data;
  logic                trie_done_valid;
  logic [         1:0] trie_done_status;
  logic                trie_reclaim_done;

  pna_sid_lpm_trie #(
      .KeyW       (LocFuncW),
      .RootBits   (SrcRootBits),
      .Stride     (SrcStride),
      .Levels     (SrcLevels),
      .DataW      (VecW),
      .MinLen     (0),
      .MaxPrefixes(NumVectors),
      .NodeDepth  ('{default: 64}),
      .LeafDepth  (SrcLeafDepth)
  ) u_trie (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_busy_o   (trie_init_busy),
      .lkup_valid_i  (lkup_valid_i),
      .lkup_key_i    (lkup_i.sa_pfx),
      .lkup_ver_i    (lkup_i.ver),
      .res_valid_o   (trie_res_valid),
      .res_hit_o     (trie_res_hit),
      .res_data_o    (trie_res_data),
      .early_valid_o (early_valid),
      .early_hit_o   (early_hit),
      .early_data_o  (early_data),
      .cmd_valid_i   (trie_cmd_valid),
      .cmd_ready_o   (trie_cmd_ready),
      .cmd_del_i     (trie_cmd_del),
      .cmd_key_i     (trie_cmd_key),
      .cmd_len_i     (trie_cmd_len),
      .cmd_data_i    (trie_cmd_data),
      .done_valid_o  (trie_done_valid),
      .done_status_o (trie_done_status),
      .live_ver_i    (live_ver_i),
      .commit_i      (commit_i),
      .reclaim_i     (reclaim_i),
      .reclaim_done_o(trie_reclaim_done)
  );

  // The registered trie result is only checked against the early one
  logic unused_trie;
  assign unused_trie = ^{trie_res_valid, trie_res_hit, trie_res_data};

  // LOOKUP DELAY LINE
  // The qid and pid rows are read beside the source vector, so only the row numbers wait for the trie.
  logic [ReadStage-1:0]           dl_valid_q;
  logic [ReadStage-1:0]           dl_ver_q;
  logic [ReadStage-1:0][QidW-1:0] dl_qid_q;
  logic [ReadStage-1:0][PidW-1:0] dl_pid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_valid_q <= '0;
    end else begin
      dl_valid_q <= {dl_valid_q[ReadStage-2:0], lkup_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    dl_ver_q <= {dl_ver_q[ReadStage-2:0], lkup_i.ver};
    dl_qid_q <= {dl_qid_q[ReadStage-2:0], lkup_i.da[SidW-LocFuncW-1-:QidW]};
    dl_pid_q <= {dl_pid_q[ReadStage-2:0], lkup_i.da[SidW-LocFuncW-QidW-1-:PidW]};
  end

  logic lk_read;  // the lookup owns the vector tables in this cycle

  assign lk_read = dl_valid_q[ReadStage-1];

  // VECTOR TABLES
  logic                   vec_req;
  logic                   vec_we;
  logic [       VecW-1:0] vec_addr;
  logic [NumAclRules-1:0] vec_wdata;
  logic [NumAclRules-1:0] vec_rdata;
  logic                   qid_req;
  logic                   qid_we;
  logic [       QidW-1:0] qid_addr;
  logic [NumAclRules-1:0] qid_wdata;
  logic [NumAclRules-1:0] qid_rdata;
  logic                   pid_req;
  logic                   pid_we;
  logic [       PidW-1:0] pid_addr;
  logic [NumAclRules-1:0] pid_wdata;
  logic [NumAclRules-1:0] pid_rdata;

  logic                   u_vec_req;
  logic                   u_vec_we;
  logic [       VecW-1:0] u_vec_addr;
  logic                   u_qid_req;
  logic                   u_qid_we;
  logic [       QidW-1:0] u_qid_addr;
  logic                   u_pid_req;
  logic                   u_pid_we;
  logic [       PidW-1:0] u_pid_addr;

  assign vec_req  = lk_read || u_vec_req;
  assign vec_we   = !lk_read && u_vec_we;
  assign vec_addr = lk_read ? early_data : u_vec_addr;
  assign qid_req  = lk_read || u_qid_req;
  assign qid_we   = !lk_read && u_qid_we;
  assign qid_addr = lk_read ? dl_qid_q[ReadStage-1] : u_qid_addr;
  assign pid_req  = lk_read || u_pid_req;
  assign pid_we   = !lk_read && u_pid_we;
  assign pid_addr = lk_read ? dl_pid_q[ReadStage-1] : u_pid_addr;

  pna_ram_sp #(
      .Depth(NumVectors),
      .Width(NumAclRules)
  ) u_vec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (vec_req),
      .we_i   (vec_we),
      .addr_i (vec_addr),
      .wdata_i(vec_wdata),
      .rdata_o(vec_rdata)
  );

  pna_ram_sp #(
      .Depth(NumQidRows),
      .Width(NumAclRules)
  ) u_qid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (qid_req),
      .we_i   (qid_we),
      .addr_i (qid_addr),
      .wdata_i(qid_wdata),
      .rdata_o(qid_rdata)
  );

  pna_ram_sp #(
      .Depth(NumPidRows),
      .Width(NumAclRules)
  ) u_pid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pid_req),
      .we_i   (pid_we),
      .addr_i (pid_addr),
      .wdata_i(pid_wdata),
      .rdata_o(pid_rdata)
  );

  // RULE-LIVE MASKS AND ACTIONS
  // One mask per version tag; the pending one is the tag that is not live.
  logic [            1:0][NumAclRules-1:0] mask_q;
  logic [NumAclRules-1:0]                  permit_q;
  logic                                    mask_set;
  logic                                    mask_clr;
  logic                                    mask_copy;
  logic [      RuleW-1:0]                  mask_rule;
  logic                                    permit_we;
  logic                                    permit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q   <= '0;
      permit_q <= '0;
    end else begin
      if (mask_set) begin
        mask_q[!live_ver_i][mask_rule] <= 1'b1;
      end
      if (mask_clr) begin
        mask_q[!live_ver_i][mask_rule] <= 1'b0;
      end
      if (mask_copy) begin
        mask_q[!live_ver_i] <= mask_q[live_ver_i];
      end
      if (permit_we) begin
        permit_q[mask_rule] <= permit;
      end
    end
  end

  // MATCH
  logic match_valid_q;
  logic match_hit_q;
  logic match_ver_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_valid_q <= 1'b0;
    end else begin
      match_valid_q <= lk_read;
    end
  end

  always_ff @(posedge clk_i) begin
    match_hit_q <= early_hit;
    match_ver_q <= dl_ver_q[ReadStage-1];
  end

  pna_acl_match u_match (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (match_valid_q),
      .src_hit_i(match_hit_q),
      .src_vec_i(vec_rdata),
      .qid_vec_i(qid_rdata),
      .pid_vec_i(pid_rdata),
      .live_i   (mask_q[match_ver_q]),
      .permit_i (permit_q),
      .valid_o  (res_valid_o),
      .res_o    (res_o)
  );

  // UPDATES
  pna_acl_upd #(
      .NumVectors(NumVectors)
  ) u_upd (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_busy_o        (init_busy_o),
      .trie_init_busy_i   (trie_init_busy),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_ready_o        (cmd_ready_o),
      .cmd_i              (cmd_i),
      .done_valid_o       (done_valid_o),
      .done_status_o      (done_status_o),
      .live_mask_i        (mask_q[live_ver_i]),
      .pend_mask_i        (mask_q[!live_ver_i]),
      .mask_set_o         (mask_set),
      .mask_clr_o         (mask_clr),
      .mask_copy_o        (mask_copy),
      .mask_rule_o        (mask_rule),
      .permit_we_o        (permit_we),
      .permit_o           (permit),
      .reclaim_i          (reclaim_i),
      .reclaim_done_o     (reclaim_done_o),
      .trie_cmd_valid_o   (trie_cmd_valid),
      .trie_cmd_ready_i   (trie_cmd_ready),
      .trie_cmd_del_o     (trie_cmd_del),
      .trie_cmd_key_o     (trie_cmd_key),
      .trie_cmd_len_o     (trie_cmd_len),
      .trie_cmd_data_o    (trie_cmd_data),
      .trie_done_valid_i  (trie_done_valid),
      .trie_done_status_i (trie_done_status),
      .trie_reclaim_done_i(trie_reclaim_done),
      .tbl_free_i         (!lk_read),
      .vec_req_o          (u_vec_req),
      .vec_we_o           (u_vec_we),
      .vec_addr_o         (u_vec_addr),
      .vec_wdata_o        (vec_wdata),
      .vec_rdata_i        (vec_rdata),
      .qid_req_o          (u_qid_req),
      .qid_we_o           (u_qid_we),
      .qid_addr_o         (u_qid_addr),
      .qid_wdata_o        (qid_wdata),
      .qid_rdata_i        (qid_rdata),
      .pid_req_o          (u_pid_req),
      .pid_we_o           (u_pid_we),
      .pid_addr_o         (u_pid_addr),
      .pid_wdata_o        (pid_wdata),
      .pid_rdata_i        (pid_rdata)
  );

  // Only the source prefix, the qid and the pid take part
  logic unused_lkup;
  assign unused_lkup = ^{lkup_i.da[SidW-1:SidW-LocFuncW], lkup_i.da[SidW-LocFuncW-QidW-PidW-1:0],
                         lkup_i.tag};

  // ASSERTIONS
  `PNA_ASSERT(vector_read_with_trie, lk_read == early_valid)
  `PNA_ASSERT(trie_result_follows, early_valid |=> trie_res_valid)
  `PNA_ASSERT(lookup_cadence, lkup_valid_i |=> !lkup_valid_i)
  `PNA_ASSERT(no_lookup_in_init, lkup_valid_i |-> !init_busy_o)
  `PNA_ASSERT(mask_one_change, $onehot0({mask_set, mask_clr, mask_copy}))
  `PNA_ASSERT(reclaim_without_command, reclaim_i |-> !cmd_valid_i)

`ifndef SYNTHESIS
  // One result per lookup, exactly 15 cycles after it
  logic [14:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[13:0], lkup_valid_i};
    end
  end

  `PNA_ASSERT(result_latency, res_valid_o == issued_q[14])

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
  `PNA_ASSERT_KNOWN(res_valid_known, res_valid_o)

endmodule
