// Producer ACL: source chunk, qid and pid rule vectors and a first-match encoder.
module pna_acl
  import pna_pkg::*;
  import pna_acl_pkg::*;
(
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

  localparam int unsigned ResultDelay = AclLatency - 2 - MatchStages;  // after issue, read and match

  // LOOKUP REQUEST
  logic                               lk_valid_q;  // the lookup owns the tables in this cycle
  logic                               lk_ver_q;
  logic [NumShort-1:0][ShortRowW-1:0] lk_short_q;
  logic [    QidW-1:0]                lk_qid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
    end else begin
      lk_valid_q <= lkup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lk_ver_q <= lkup_i.ver;
    for (int unsigned k = 0; k < NumChunks; k++) begin
      lk_short_q[k] <= src_chunk(lkup_i.sa_pfx, k);
    end
    lk_short_q[ShortPid] <= lkup_i.da[SidW-LocFuncW-QidW-1-:PidW];
    lk_qid_q             <= lkup_i.da[SidW-LocFuncW-1-:QidW];
  end

  // TABLES
  logic [       QidW-1:0]                  upd_row;
  logic                                    upd_we;
  logic                                    upd_qid_req;
  logic [NumAclRules-1:0]                  qid_wdata;
  logic [NumAclRules-1:0]                  qid_rdata;
  logic [   NumShort-1:0]                  upd_short_req;
  logic [   NumShort-1:0][NumAclRules-1:0] short_wdata;
  logic [   NumShort-1:0][NumAclRules-1:0] short_rdata;

  for (genvar j = 0; j < NumShort; j++) begin : g_short
    logic                 req;
    logic                 we;
    logic [ShortRowW-1:0] addr;

    assign req  = lk_valid_q || upd_short_req[j];
    assign we   = !lk_valid_q && upd_we;
    assign addr = lk_valid_q ? lk_short_q[j] : upd_row[ShortRowW-1:0];

    pna_ram_sp #(
        .Depth(ChunkRows),
        .Width(NumAclRules)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(short_wdata[j]),
        .rdata_o(short_rdata[j])
    );
  end

  logic            qid_req;
  logic            qid_we;
  logic [QidW-1:0] qid_addr;

  assign qid_req  = lk_valid_q || upd_qid_req;
  assign qid_we   = !lk_valid_q && upd_we;
  assign qid_addr = lk_valid_q ? lk_qid_q : upd_row;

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
  logic                                    live_q;  // selects the masks, off the port

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q   <= '0;
      permit_q <= '0;
      live_q   <= 1'b0;
    end else begin
      live_q <= live_ver_i;
      if (mask_set) begin
        mask_q[!live_q][mask_rule] <= 1'b1;
      end
      if (mask_clr) begin
        mask_q[!live_q][mask_rule] <= 1'b0;
      end
      if (mask_copy) begin
        mask_q[!live_q] <= mask_q[live_q];
      end
      if (permit_we) begin
        permit_q[mask_rule] <= permit;
      end
    end
  end

  // MATCH
  // The rows come out one cycle after the read, and the mask is that of the lookup's own tag.
  logic                                          rd_valid_q;
  logic                                          rd_ver_q;
  logic         [NumTables-1:0][NumAclRules-1:0] rows;
  logic                                          match_valid;
  pna_acl_res_t                                  match_res;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= lk_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_ver_q <= lk_ver_q;
  end

  assign rows = {qid_rdata, short_rdata};

  pna_acl_match #(
      .Vectors(NumTables)
  ) u_match (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (rd_valid_q),
      .vec_i   (rows),
      .live_i  (mask_q[rd_ver_q]),
      .permit_i(permit_q),
      .valid_o (match_valid),
      .res_o   (match_res)
  );

  // RESULT DELAY
  logic         [ResultDelay-1:0] res_valid_q;
  pna_acl_res_t [ResultDelay-1:0] res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= '0;
    end else begin
      res_valid_q <= {res_valid_q[ResultDelay-2:0], match_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    res_q <= {res_q[ResultDelay-2:0], match_res};
  end

  assign res_valid_o = res_valid_q[ResultDelay-1];
  assign res_o       = res_q[ResultDelay-1];

  // UPDATES
  pna_acl_upd u_upd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_busy_o   (init_busy_o),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd_i),
      .done_valid_o  (done_valid_o),
      .done_status_o (done_status_o),
      .live_mask_i   (mask_q[live_q]),
      .pend_mask_i   (mask_q[!live_q]),
      .mask_set_o    (mask_set),
      .mask_clr_o    (mask_clr),
      .mask_copy_o   (mask_copy),
      .mask_rule_o   (mask_rule),
      .permit_we_o   (permit_we),
      .permit_o      (permit),
      .reclaim_i     (reclaim_i),
      .reclaim_done_o(reclaim_done_o),
      .tbl_free_i    (!lk_valid_q),
      .row_o         (upd_row),
      .we_o          (upd_we),
      .qid_req_o     (upd_qid_req),
      .qid_wdata_o   (qid_wdata),
      .qid_rdata_i   (qid_rdata),
      .short_req_o   (upd_short_req),
      .short_wdata_o (short_wdata),
      .short_rdata_i (short_rdata)
  );

  // The version flips through live_ver_i alone; only the source prefix, the qid and the pid take part
  logic unused;
  assign unused = ^{commit_i, lkup_i.da[SidW-1:SidW-LocFuncW],
                    lkup_i.da[SidW-LocFuncW-QidW-PidW-1:0], lkup_i.tag};

  // ASSERTIONS
  `PNA_ASSERT(lookup_cadence, lkup_valid_i |=> !lkup_valid_i)
  `PNA_ASSERT(no_lookup_in_init, lkup_valid_i |-> !init_busy_o)
  `PNA_ASSERT(update_off_lookup, lk_valid_q |-> !(upd_qid_req || (|upd_short_req)))
  `PNA_ASSERT(mask_one_change, $onehot0({mask_set, mask_clr, mask_copy}))
  `PNA_ASSERT(reclaim_without_command, reclaim_i |-> !cmd_valid_i)
  `PNA_ASSERT(
      live_settled,
      (mask_set || mask_clr || mask_copy || cmd_valid_i || (!cmd_ready_o && !init_busy_o)) |-> live_q == live_ver_i)

`ifndef SYNTHESIS
  // One result per lookup, exactly 15 cycles after it
  logic [AclLatency-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[AclLatency-2:0], lkup_valid_i};
    end
  end

  `PNA_ASSERT(result_latency, res_valid_o == issued_q[AclLatency-1])

  // A lookup takes its tag's mask in the cycle after its read, so that mask holds still meanwhile
  logic mask_change;

  assign mask_change = mask_set || mask_clr || mask_copy;

  `PNA_ASSERT(
      tag_mask_stable,
      mask_change |-> !(lkup_valid_i && lkup_i.ver != live_ver_i) && !(lk_valid_q && lk_ver_q != live_ver_i))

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

  // ---------------------------------------------------------------------------
  // VERSION CHECKS
  // ---------------------------------------------------------------------------
  // The properties of the tbl_version proof in this unit: the live version's mask is never
  // written, and a lookup's mask holds still from its issue to the match stage that reads it.
`ifndef SYNTHESIS
  logic                   chk_live_ver_q;
  logic [NumAclRules-1:0] chk_live_mask_q;

  always_ff @(posedge clk_i) begin
    chk_live_ver_q  <= live_ver_i;
    chk_live_mask_q <= mask_q[live_ver_i];
  end

  `PNA_ASSERT(live_mask_never_written,
              (live_ver_i == chk_live_ver_q) |-> (mask_q[live_ver_i] == chk_live_mask_q))
  `PNA_ASSERT(tag_mask_stable_to_match,
              (mask_set || mask_clr || mask_copy) |-> !(rd_valid_q && (rd_ver_q != live_ver_i)))
`endif

endmodule
