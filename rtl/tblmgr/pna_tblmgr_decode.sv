// Field decode and parameter checks of one collected command descriptor.
module pna_tblmgr_decode
  import pna_pkg::*;
#(
    parameter  int unsigned NumQueues = 256,
    parameter  int unsigned PoolLines = 4096,
    parameter  int unsigned MaxFanin  = 64,
    localparam int unsigned NumWords  = CmdLenQueueOpen - 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic check_i,  // words stay stable until check_done_o
    input pna_opcode_e opcode_i,
    input logic [11:0] length_i,
    input logic [NumWords-1:0][31:0] words_i,  // index 0 holds the word after the header
    output logic check_done_o,
    output pna_status_e check_status_o,
    output pna_sid_cmd_t sid_cmd_o,
    output pna_acl_cmd_t acl_cmd_o,
    output pna_qcmd_t qcmd_o,
    output pna_stat_rd_t stat_rd_o,
    output logic [GidW-1:0] gid_o,
    output pna_grp_t grp_o
);

  `include "pna_assert.svh"

  localparam int unsigned NeedW = 16;  // pool and guard line sums
  localparam logic [31:0] ArgReduce = 32'h0010_0608;  // widths 8, 6, 16, 0
  localparam logic [31:0] ArgOneByte = 32'h0000_0008;  // widths 8, 0, 0, 0
  localparam logic [31:0] ArgNone = 32'h0000_0000;


  // ---------------------------------------------------------------------------
  // FIELDS
  // ---------------------------------------------------------------------------
  logic [LocFuncW-1:0] sid_prefix;
  logic [PlenW-1:0] sid_plen;
  pna_behav_e sid_behav;
  logic [31:0] sid_arg;

  assign sid_prefix = {words_i[0], words_i[1]};
  assign sid_plen = words_i[2][PlenW-1:0];
  assign sid_behav = pna_behav_e'(words_i[2][9:8]);
  assign sid_arg = words_i[3];

  logic [RuleW-1:0] acl_rule;
  logic [LocFuncW-1:0] acl_prefix;
  logic [PlenW-1:0] acl_plen;
  logic [QidW-1:0] acl_qid_lo;
  logic [QidW-1:0] acl_qid_hi;
  logic [7:0] acl_pid_lo;  // 8-bit fields, checked against the 6-bit pid
  logic [7:0] acl_pid_hi;

  assign acl_rule   = words_i[0][RuleW-1:0];
  assign acl_plen   = words_i[0][16+:PlenW];
  assign acl_prefix = {words_i[1], words_i[2]};
  assign acl_qid_lo = words_i[3][7:0];
  assign acl_qid_hi = words_i[3][15:8];
  assign acl_pid_lo = words_i[3][23:16];
  assign acl_pid_hi = words_i[3][31:24];

  // Queue descriptor, also used by close and replay (qid and epoch of the first word)
  pna_qcfg_t cfg;
  logic [QidW-1:0] qid;
  logic [2:0] op_raw;
  logic [1:0] dest_raw;

  assign qid = words_i[0][7:0];
  assign op_raw = words_i[1][10:8];
  assign dest_raw = words_i[2][1:0];

  always_comb begin
    cfg              = '0;
    cfg.fanin        = words_i[0][14:8];
    cfg.slots        = words_i[0][24:16];
    cfg.lines        = words_i[1][5:0];
    cfg.op           = pna_op_e'(op_raw);
    cfg.typ          = pna_type_e'(words_i[1][13:12]);
    cfg.sat          = words_i[1][14];
    cfg.epoch        = words_i[1][31:16];
    cfg.dest         = pna_dest_e'(dest_raw);
    cfg.credit_batch = words_i[2][15:8];
    cfg.up_credits   = words_i[2][31:16];
    cfg.line_base    = words_i[3][11:0];
    cfg.ctx_base     = words_i[3][27:16];
    cfg.guard_base   = words_i[4][9:0];
    cfg.ret_base     = words_i[4][26:16];
    cfg.local_gid    = words_i[5][7:0];
    cfg.up_prefix    = {words_i[6], words_i[7]};
    cfg.up_plen      = words_i[8][PlenW-1:0];
  end

  logic [ChildCntW-1:0] grp_count;
  logic [ChildW-1:0] grp_base;

  assign grp_count = words_i[0][14:8];
  assign grp_base  = words_i[0][26:16];

  logic [4:0] stat_id;
  logic stat_global;

  assign stat_id = words_i[0][12:8];
  assign stat_global = words_i[0][16];

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  always_comb begin
    sid_cmd_o        = '0;
    sid_cmd_o.del    = (opcode_i == OpcSidDel);
    sid_cmd_o.prefix = sid_prefix;
    sid_cmd_o.plen   = sid_plen;
    sid_cmd_o.behav  = (opcode_i == OpcSidDel) ? BehavReduce : sid_behav;
  end

  always_comb begin
    acl_cmd_o      = '0;
    acl_cmd_o.del  = (opcode_i == OpcAclDel);
    acl_cmd_o.rule = acl_rule;
    if (opcode_i == OpcAclAdd) begin
      acl_cmd_o.permit = words_i[0][8];
      acl_cmd_o.prefix = acl_prefix;
      acl_cmd_o.plen   = acl_plen;
      acl_cmd_o.qid_lo = acl_qid_lo;
      acl_cmd_o.qid_hi = acl_qid_hi;
      acl_cmd_o.pid_lo = acl_pid_lo[PidW-1:0];
      acl_cmd_o.pid_hi = acl_pid_hi[PidW-1:0];
    end
  end

  always_comb begin
    qcmd_o       = '0;
    qcmd_o.qid   = qid;
    qcmd_o.epoch = words_i[0][31:16];
    unique case (opcode_i)
      OpcQueueOpen: begin
        qcmd_o.kind  = QcmdOpen;
        qcmd_o.epoch = cfg.epoch;
        qcmd_o.cfg   = cfg;
      end
      OpcQueueReplay: qcmd_o.kind = QcmdReplay;
      default: qcmd_o.kind = QcmdClose;
    endcase
  end

  always_comb begin
    stat_rd_o            = '0;
    stat_rd_o.global_cnt = stat_global;
    stat_rd_o.qid        = stat_global ? '0 : qid;
    stat_rd_o.id         = pna_cnt_e'(stat_id);
  end

  assign gid_o = words_i[0][GidW-1:0];
  assign grp_o = '{base: grp_base, count: grp_count};

  // ---------------------------------------------------------------------------
  // CHECK STAGE 1
  // ---------------------------------------------------------------------------
  logic [LocFuncW-1:0] host_mask;
  logic sid_plen_ok;
  logic sid_host_zero;
  logic sid_arg_ok;

  assign host_mask = {LocFuncW{1'b1}} >> sid_plen;
  assign sid_plen_ok = (sid_plen >= PlenW'(16)) && (sid_plen <= PlenW'(LocFuncW));
  assign sid_host_zero = ((sid_prefix & host_mask) == '0);

  always_comb begin
    unique case (sid_behav)
      BehavReduce: sid_arg_ok = (sid_arg == ArgReduce);
      BehavReplicate, BehavCredit: sid_arg_ok = (sid_arg == ArgOneByte);
      default: sid_arg_ok = (sid_arg == ArgNone);
    endcase
  end

  logic acl_fields_ok;

  assign acl_fields_ok = (acl_plen <= PlenW'(LocFuncW))
      && ((acl_prefix & ({LocFuncW{1'b1}} >> acl_plen)) == '0)
      && (acl_qid_lo <= acl_qid_hi) && (acl_pid_lo <= acl_pid_hi)
      && (acl_pid_hi[7:PidW] == '0);

  logic qid_ok;
  logic open_fields_ok;
  logic signed_sat;
  logic [CtxW:0] ctx_end;
  logic [ChildW:0] ret_end;
  logic [SlotsW-1:0] half_slots;
  logic [LinesW:0] slot_lines;

  assign qid_ok = (32'(qid) < NumQueues);
  assign signed_sat = cfg.sat && ((cfg.typ == TypeS32) || (cfg.typ == TypeS16));
  assign ctx_end = 13'(cfg.ctx_base) + 13'(cfg.fanin);
  assign ret_end = 12'(cfg.ret_base) + 12'(cfg.fanin);
  assign half_slots = cfg.slots >> 1;
  assign slot_lines = 7'(HdrLines) + 7'(cfg.lines);

  always_comb begin
    open_fields_ok = qid_ok;
    if ((cfg.fanin == '0) || (32'(cfg.fanin) > MaxFanin)) open_fields_ok = 1'b0;
    if ((cfg.slots < SlotsW'(2)) || (cfg.slots > SlotsW'(256))) open_fields_ok = 1'b0;
    if ((cfg.lines == '0) || (cfg.lines > LinesW'(32))) open_fields_ok = 1'b0;
    if (op_raw > 3'(OpXor)) open_fields_ok = 1'b0;
    if (cfg.sat && (op_raw != 3'(OpSum))) open_fields_ok = 1'b0;
    if (dest_raw > 2'(DestLocal)) open_fields_ok = 1'b0;
    if ((cfg.credit_batch == '0) || (SlotsW'(cfg.credit_batch) > half_slots)) open_fields_ok = 1'b0;
    if (cfg.line_base[1:0] != 2'b00) open_fields_ok = 1'b0;
    if (32'(ctx_end) > NumCtx) open_fields_ok = 1'b0;
    if (32'(ret_end) > NumChildren) open_fields_ok = 1'b0;
    if (cfg.up_plen > PlenW'(LocFuncW)) open_fields_ok = 1'b0;
  end

  logic grp_length_ok;
  logic grp_param_ok;
  logic stat_ok;

  assign grp_length_ok = (length_i == (12'(CmdLenGroupSetBase) + {3'b000, grp_count, 2'b00}));
  assign grp_param_ok = (grp_count <= ChildCntW'(MaxChildren))
      && ((12'(grp_base) + 12'(grp_count)) <= 12'(NumChildren));
  assign stat_ok = (32'(stat_id) < NumCnt) && (stat_global || (CntQueueMask[stat_id] && qid_ok));

  pna_status_e pre_status;

  always_comb begin
    pre_status = StatusOk;
    unique case (opcode_i)
      OpcSidAdd: begin
        if (!sid_plen_ok || !sid_host_zero) pre_status = StatusBadParam;
        else if (!sid_arg_ok) pre_status = StatusBadArg;
      end
      OpcSidDel: begin
        if (!sid_plen_ok || !sid_host_zero) pre_status = StatusBadParam;
      end
      OpcAclAdd: begin
        if (!acl_fields_ok) pre_status = StatusBadParam;
      end
      OpcQueueOpen: begin
        if (!open_fields_ok) pre_status = StatusBadParam;
      end
      OpcQueueClose, OpcQueueReplay: begin
        if (!qid_ok) pre_status = StatusBadParam;
      end
      OpcGroupSet: begin
        if (!grp_length_ok) pre_status = StatusBadLength;
        else if (!grp_param_ok) pre_status = StatusBadParam;
      end
      OpcStatRead: begin
        if (!stat_ok) pre_status = StatusBadParam;
      end
      default: pre_status = StatusOk;
    endcase
  end

  // Pool and guard extents are products, so they get a stage of their own.
  logic check1_q;
  pna_status_e pre_status_q;
  logic is_open_q;
  logic signed_sat_q;
  logic [NeedW-1:0] pool_end_q;
  logic [NeedW-1:0] guard_need_q;
  logic [GuardW-1:0] guard_base_q;
  logic [LineW-1:0] line_base_q;

  always_ff @(posedge clk_i) begin
    pre_status_q <= pre_status;
    is_open_q    <= (opcode_i == OpcQueueOpen);
    signed_sat_q <= signed_sat;
    pool_end_q   <= NeedW'(cfg.slots) * NeedW'(slot_lines);
    guard_need_q <= NeedW'(cfg.slots) * NeedW'(cfg.lines);
    guard_base_q <= cfg.guard_base;
    line_base_q  <= cfg.line_base;
  end

  // ---------------------------------------------------------------------------
  // CHECK STAGE 2
  // ---------------------------------------------------------------------------
  logic pool_ok;
  logic guard_ok;
  pna_status_e status;

  assign pool_ok = (({4'b0000, pool_end_q} + 20'(line_base_q)) <= 20'(PoolLines));
  assign guard_ok = !signed_sat_q
      || (({4'b0000, guard_need_q} + 20'(guard_base_q)) <= 20'(GuardLines));

  always_comb begin
    status = pre_status_q;
    if (is_open_q && (pre_status_q == StatusOk) && (!pool_ok || !guard_ok)) begin
      status = StatusBadParam;
    end
  end

  logic check2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check1_q <= 1'b0;
      check2_q <= 1'b0;
    end else begin
      check1_q <= check_i;
      check2_q <= check1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check1_q) begin
      check_status_o <= status;
    end
  end

  assign check_done_o = check2_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `PNA_ASSERT(words_stable, check_i |=> ($stable(words_i) && $stable(opcode_i)))
  `PNA_ASSERT(check_spacing, check_i |=> !check_i)
  `PNA_ASSERT_KNOWN(check_known, check_i)

endmodule
