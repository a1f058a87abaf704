// Command decode, table versions and commit.
module pna_tblmgr
  import pna_pkg::*;
#(
    parameter int unsigned NumQueues = 256,
    parameter int unsigned PoolLines = 4096,
    parameter int unsigned MaxFanin  = 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Command words and results (pna_csr)
    input  logic               cmdw_valid_i,
    output logic               cmdw_ready_o,
    input  logic        [31:0] cmdw_i,
    output logic               res_valid_o,
    input  logic               res_ready_i,
    output pna_result_t        res_o,

    // Versions
    output logic        live_ver_o,
    output logic        commit_o,
    output logic [31:0] version_o,
    output logic        commit_busy_o,
    input  logic        issue_valid_i,
    input  logic        issue_ver_i,
    input  logic        take_local_aggregate_valid_i,
    input  logic        take_local_aggregate_ver_i,
    input  logic        retire_parse_valid_i,
    input  logic        retire_parse_ver_i,
    input  logic        retire_repl_valid_i,
    input  logic        retire_repl_ver_i,
    input  logic        retire_emit_valid_i,
    input  logic        retire_emit_ver_i,

    // SID table (pna_sid_lpm)
    output logic         sid_cmd_valid_o,
    input  logic         sid_cmd_ready_i,
    output pna_sid_cmd_t sid_cmd_o,
    input  logic         sid_done_valid_i,
    input  pna_status_e  sid_done_status_i,
    output logic         sid_reclaim_o,
    input  logic         sid_reclaim_done_i,

    // Producer ACL (pna_acl)
    output logic         acl_cmd_valid_o,
    input  logic         acl_cmd_ready_i,
    output pna_acl_cmd_t acl_cmd_o,
    input  logic         acl_done_valid_i,
    input  pna_status_e  acl_done_status_i,
    output logic         acl_reclaim_o,
    input  logic         acl_reclaim_done_i,

    // Queue commands (pna_ctx)
    output logic        qcmd_valid_o,
    input  logic        qcmd_ready_i,
    output pna_qcmd_t   qcmd_o,
    input  logic        qcmd_done_valid_i,
    input  pna_status_e qcmd_done_status_i,

    // Group and child tables (pna_repl)
    output logic          child_wr_valid_o,
    input  logic          child_wr_ready_i,
    output pna_child_wr_t child_wr_o,
    output logic          grp_wr_valid_o,
    output pna_grp_wr_t   grp_wr_o,

    // Statistics reads (pna_csr)
    output logic                    stat_rd_valid_o,
    input  logic                    stat_rd_ready_i,
    output pna_stat_rd_t            stat_rd_o,
    input  logic                    stat_rsp_valid_i,
    input  logic         [CntW-1:0] stat_rsp_i
);

  `include "pna_assert.svh"

  localparam int unsigned NumWords = CmdLenQueueOpen - 1;
  localparam int unsigned WordIdxW = $clog2(NumWords);
  localparam int unsigned SidWords = SidW / 32;

  typedef enum logic [4:0] {
    StIdle,
    StCollect,
    StSkip,
    StCheck,
    StSidReq,
    StSidWait,
    StAclReq,
    StAclWait,
    StQueueReq,
    StQueueWait,
    StStatReq,
    StStatWait,
    StChild,
    StChildWr,
    StGroupWr,
    StCommit,
    StPost
  } state_e;

  state_e state_q, state_d;

  // ---------------------------------------------------------------------------
  // COMMAND REGISTERS
  // ---------------------------------------------------------------------------
  logic [ 3:0] opcode_q;
  logic [11:0] length_q;
  logic [15:0] tag_q;
  pna_status_e status_q, status_d;
  logic [63:0] data_q, data_d;
  logic [NumWords-1:0][31:0] words_q;
  logic [WordIdxW-1:0] word_idx_q, word_idx_d;
  logic [11:0] remaining_q, remaining_d;
  logic [SidW-1:0] child_sid_q;
  logic [ChildCntW-1:0] child_idx_q, child_idx_d;
  logic check_start_q, check_start_d;
  logic commit_start_q, commit_start_d;

  logic pop;
  logic header_pop;
  pna_cmd_hdr_t header;

  assign header = pna_cmd_hdr_t'(cmdw_i);
  assign pop = cmdw_valid_i && cmdw_ready_o;
  assign header_pop = pop && (state_q == StIdle);

  // A header is taken only when its result can be posted, so a full result FIFO stops execution.
  always_comb begin
    unique case (state_q)
      StIdle: cmdw_ready_o = init_done_i && res_ready_i;
      StCollect, StSkip, StChild: cmdw_ready_o = 1'b1;
      default: cmdw_ready_o = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // HEADER DECODE
  // ---------------------------------------------------------------------------
  logic opcode_known;
  logic [11:0] expected_length;
  logic [11:0] skip_words;

  always_comb begin
    opcode_known = 1'b1;
    expected_length = '0;
    unique case (header.opcode)
      OpcSidAdd: expected_length = 12'(CmdLenSidAdd);
      OpcSidDel: expected_length = 12'(CmdLenSidDel);
      OpcAclAdd: expected_length = 12'(CmdLenAclAdd);
      OpcAclDel: expected_length = 12'(CmdLenAclDel);
      OpcQueueOpen: expected_length = 12'(CmdLenQueueOpen);
      OpcQueueClose: expected_length = 12'(CmdLenQueueClose);
      OpcQueueReplay: expected_length = 12'(CmdLenQueueReplay);
      OpcGroupSet: expected_length = 12'(CmdLenGroupSetBase);
      OpcCommit: expected_length = 12'(CmdLenCommit);
      OpcStatRead: expected_length = 12'(CmdLenStatRead);
      default: opcode_known = 1'b0;
    endcase
  end

  assign skip_words = (header.length == '0) ? '0 : header.length - 12'd1;

  // ---------------------------------------------------------------------------
  // FIELD DECODE AND CHECKS
  // ---------------------------------------------------------------------------
  logic check_done;
  pna_status_e check_status;
  pna_sid_cmd_t sid_cmd;
  pna_acl_cmd_t acl_cmd;
  pna_qcmd_t qcmd;
  pna_stat_rd_t stat_rd;
  logic [GidW-1:0] gid;
  pna_grp_t grp;

  pna_tblmgr_decode #(
      .NumQueues(NumQueues),
      .PoolLines(PoolLines),
      .MaxFanin (MaxFanin)
  ) u_decode (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .check_i       (check_start_q),
      .opcode_i      (pna_opcode_e'(opcode_q)),
      .length_i      (length_q),
      .words_i       (words_q),
      .check_done_o  (check_done),
      .check_status_o(check_status),
      .sid_cmd_o     (sid_cmd),
      .acl_cmd_o     (acl_cmd),
      .qcmd_o        (qcmd),
      .stat_rd_o     (stat_rd),
      .gid_o         (gid),
      .grp_o         (grp)
  );

  // ---------------------------------------------------------------------------
  // VERSIONS
  // ---------------------------------------------------------------------------
  logic commit_done;

  pna_tblmgr_ver u_ver (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .commit_start_i              (commit_start_q),
      .commit_done_o               (commit_done),
      .live_ver_o                  (live_ver_o),
      .commit_o                    (commit_o),
      .version_o                   (version_o),
      .commit_busy_o               (commit_busy_o),
      .issue_valid_i               (issue_valid_i),
      .issue_ver_i                 (issue_ver_i),
      .take_local_aggregate_valid_i(take_local_aggregate_valid_i),
      .take_local_aggregate_ver_i  (take_local_aggregate_ver_i),
      .retire_parse_valid_i        (retire_parse_valid_i),
      .retire_parse_ver_i          (retire_parse_ver_i),
      .retire_repl_valid_i         (retire_repl_valid_i),
      .retire_repl_ver_i           (retire_repl_ver_i),
      .retire_emit_valid_i         (retire_emit_valid_i),
      .retire_emit_ver_i           (retire_emit_ver_i),
      .sid_reclaim_o               (sid_reclaim_o),
      .sid_reclaim_done_i          (sid_reclaim_done_i),
      .acl_reclaim_o               (acl_reclaim_o),
      .acl_reclaim_done_i          (acl_reclaim_done_i)
  );

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d        = state_q;
    status_d       = status_q;
    data_d         = data_q;
    word_idx_d     = word_idx_q;
    remaining_d    = remaining_q;
    child_idx_d    = child_idx_q;
    check_start_d  = 1'b0;
    commit_start_d = 1'b0;

    unique case (state_q)
      StIdle: begin
        data_d = '0;
        if (header_pop) begin
          status_d    = StatusOk;
          word_idx_d  = '0;
          child_idx_d = '0;
          remaining_d = skip_words;
          if (!opcode_known) begin
            status_d = StatusBadOpcode;
            state_d  = (skip_words == '0) ? StPost : StSkip;
          end else if ((header.opcode == OpcGroupSet) ? (header.length < expected_length)
                                                      : (header.length != expected_length)) begin
            status_d = StatusBadLength;
            state_d  = (skip_words == '0) ? StPost : StSkip;
          end else if (header.opcode == OpcCommit) begin
            commit_start_d = 1'b1;
            state_d = StCommit;
          end else if (header.opcode == OpcGroupSet) begin
            // Only the first word is collected, the children stream through.
            remaining_d = 12'd1;
            state_d = StCollect;
          end else begin
            state_d = StCollect;
          end
        end
      end

      StCollect: begin
        if (pop) begin
          word_idx_d  = word_idx_q + 1'b1;
          remaining_d = remaining_q - 12'd1;
          if (remaining_q == 12'd1) begin
            check_start_d = 1'b1;
            state_d = StCheck;
          end
        end
      end

      StSkip: begin
        if (pop) begin
          remaining_d = remaining_q - 12'd1;
          if (remaining_q == 12'd1) begin
            state_d = StPost;
          end
        end
      end

      StCheck: begin
        if (check_done) begin
          if (check_status != StatusOk) begin
            status_d = check_status;
            remaining_d = length_q - 12'(CmdLenGroupSetBase);
            if ((opcode_q == OpcGroupSet) && (length_q != 12'(CmdLenGroupSetBase))) begin
              state_d = StSkip;
            end else begin
              state_d = StPost;
            end
          end else begin
            unique case (opcode_q)
              OpcSidAdd, OpcSidDel: state_d = StSidReq;
              OpcAclAdd, OpcAclDel: state_d = StAclReq;
              OpcQueueOpen, OpcQueueClose, OpcQueueReplay: state_d = StQueueReq;
              OpcStatRead: state_d = StStatReq;
              OpcGroupSet: begin
                remaining_d = 12'(SidWords);
                state_d = (grp.count == '0) ? StGroupWr : StChild;
              end
              default: state_d = StPost;
            endcase
          end
        end
      end

      StSidReq: begin
        if (sid_cmd_ready_i) begin
          state_d = StSidWait;
        end
      end

      StSidWait: begin
        if (sid_done_valid_i) begin
          status_d = sid_done_status_i;
          state_d  = StPost;
        end
      end

      StAclReq: begin
        if (acl_cmd_ready_i) begin
          state_d = StAclWait;
        end
      end

      StAclWait: begin
        if (acl_done_valid_i) begin
          status_d = acl_done_status_i;
          state_d  = StPost;
        end
      end

      StQueueReq: begin
        if (qcmd_ready_i) begin
          state_d = StQueueWait;
        end
      end

      StQueueWait: begin
        if (qcmd_done_valid_i) begin
          status_d = qcmd_done_status_i;
          state_d  = StPost;
        end
      end

      StStatReq: begin
        if (stat_rd_ready_i) begin
          state_d = StStatWait;
        end
      end

      StStatWait: begin
        data_d = 64'(stat_rsp_i);
        if (stat_rsp_valid_i) begin
          state_d = StPost;
        end
      end

      StChild: begin
        if (pop) begin
          remaining_d = remaining_q - 12'd1;
          if (remaining_q == 12'd1) begin
            state_d = StChildWr;
          end
        end
      end

      StChildWr: begin
        if (child_wr_ready_i) begin
          child_idx_d = child_idx_q + 1'b1;
          remaining_d = 12'(SidWords);
          state_d = (child_idx_q == grp.count - 1'b1) ? StGroupWr : StChild;
        end
      end

      StGroupWr: state_d = StPost;

      StCommit: begin
        if (commit_done) begin
          data_d  = 64'(version_o);
          state_d = StPost;
        end
      end

      StPost: begin
        if (res_valid_o && res_ready_i) begin
          state_d = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      word_idx_q     <= '0;
      remaining_q    <= '0;
      child_idx_q    <= '0;
      check_start_q  <= 1'b0;
      commit_start_q <= 1'b0;
      status_q       <= StatusOk;
    end else begin
      state_q        <= state_d;
      word_idx_q     <= word_idx_d;
      remaining_q    <= remaining_d;
      child_idx_q    <= child_idx_d;
      check_start_q  <= check_start_d;
      commit_start_q <= commit_start_d;
      status_q       <= status_d;
    end
  end

  // The command words are loaded from state alone, in every cycle that waits for them, so that the
  // valid and the readies reach no enable. A word taken in a cycle without a pop is replaced by the
  // real one, which arrives before the state or the index moves on.
  always_ff @(posedge clk_i) begin
    data_q <= data_d;
    if (state_q == StIdle) begin
      opcode_q <= header.opcode;
      length_q <= header.length;
      tag_q    <= header.tag;
    end
    if (state_q == StCollect) begin
      words_q[word_idx_q] <= cmdw_i;
    end
    for (int w = 0; w < SidWords; w++) begin
      if ((state_q == StChild) && (remaining_q == 12'(w + 1))) begin
        child_sid_q[32*w+:32] <= cmdw_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // UNIT REQUESTS
  // ---------------------------------------------------------------------------
  assign sid_cmd_valid_o = (state_q == StSidReq);
  assign sid_cmd_o = sid_cmd;
  assign acl_cmd_valid_o = (state_q == StAclReq);
  assign acl_cmd_o = acl_cmd;
  assign qcmd_valid_o = (state_q == StQueueReq);
  assign qcmd_o = qcmd;
  assign stat_rd_valid_o = (state_q == StStatReq);
  assign stat_rd_o = stat_rd;

  assign child_wr_valid_o = (state_q == StChildWr);
  assign child_wr_o = '{idx: grp.base + ChildW'(child_idx_q), sid: child_sid_q};
  assign grp_wr_valid_o = (state_q == StGroupWr);
  assign grp_wr_o = '{gid: gid, grp: grp};

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  // A group_set posts only once pna_repl has written its last child, which it shows by raising
  // child_wr_ready_i again, so the commit behind it never meets a child write still in its buffer.
  logic child_wr_buffered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      child_wr_buffered_q <= 1'b0;
    end else if (child_wr_valid_o && child_wr_ready_i) begin
      child_wr_buffered_q <= 1'b1;
    end else if (child_wr_ready_i) begin
      child_wr_buffered_q <= 1'b0;
    end
  end

  assign res_valid_o = (state_q == StPost) && (!child_wr_buffered_q || child_wr_ready_i);
  assign res_o = '{opcode: pna_opcode_e'(opcode_q), tag: tag_q, status: status_q, data: data_q};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(no_command_during_init, header_pop |-> init_done_i)
  `PNA_ASSERT(res_hold, (res_valid_o && !res_ready_i) |=> (res_valid_o && $stable(res_o)))
  `PNA_ASSERT(sid_cmd_hold, (sid_cmd_valid_o && !sid_cmd_ready_i) |=> (sid_cmd_valid_o && $stable
                            (sid_cmd_o)))
  `PNA_ASSERT(acl_cmd_hold, (acl_cmd_valid_o && !acl_cmd_ready_i) |=> (acl_cmd_valid_o && $stable
                            (acl_cmd_o)))
  `PNA_ASSERT(qcmd_hold, (qcmd_valid_o && !qcmd_ready_i) |=> (qcmd_valid_o && $stable(qcmd_o)))
  `PNA_ASSERT(stat_rd_hold, (stat_rd_valid_o && !stat_rd_ready_i) |=> (stat_rd_valid_o && $stable
                            (stat_rd_o)))
  `PNA_ASSERT(child_wr_hold,
              (child_wr_valid_o && !child_wr_ready_i) |=> (child_wr_valid_o && $stable(child_wr_o)))
  `PNA_ASSERT(child_in_range, child_wr_valid_o |-> (32'(child_wr_o.idx) < NumChildren))
  `PNA_ASSERT(sid_done_expected, sid_done_valid_i |-> (state_q == StSidWait))
  `PNA_ASSERT(acl_done_expected, acl_done_valid_i |-> (state_q == StAclWait))
  `PNA_ASSERT(qcmd_done_expected, qcmd_done_valid_i |-> (state_q == StQueueWait))
  `PNA_ASSERT(stat_rsp_expected, stat_rsp_valid_i |-> (state_q == StStatWait))
  `PNA_ASSERT(word_idx_in_range, (pop && (state_q == StCollect)) |-> (32'(word_idx_q) < NumWords))
  `PNA_ASSERT_KNOWN(cmdw_valid_known, cmdw_valid_i)
  `PNA_ASSERT_KNOWN(res_ready_known, res_ready_i)
  `PNA_ASSERT_KNOWN(state_known, state_q)

  // ---------------------------------------------------------------------------
  // VERSION CHECKS
  // ---------------------------------------------------------------------------
  // The properties of the tbl_version proof at this unit's ports: no table command meets a
  // commit, a commit returns only when no frame of the old version is in flight, and once it has
  // returned no lookup or local aggregate takes the old version.
  `PNA_ASSERT(table_command_outside_commit, (sid_cmd_valid_o || acl_cmd_valid_o) |-> !commit_busy_o)
  `PNA_ASSERT(
      commit_returns_drained,
      (res_valid_o && (opcode_q == OpcCommit)) |-> (!commit_busy_o && (u_ver.inflight_q[!live_ver_o] == '0)))
  `PNA_ASSERT(no_old_version_after_commit,
              (issue_valid_i && !commit_busy_o) |-> (issue_ver_i == live_ver_o))
  `PNA_ASSERT(
      no_old_aggregate_after_commit,
      (take_local_aggregate_valid_i && !commit_busy_o) |-> (take_local_aggregate_ver_i == live_ver_o))

endmodule
