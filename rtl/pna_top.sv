// Panaro-INA top level: unit instances and their connections.
module pna_top
  import pna_pkg::*;
#(
    parameter int unsigned NumQueues = 256,
    parameter int unsigned PoolLines = 4096,
    parameter int unsigned MaxFanin  = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Switch ingress
    input  logic [    DataW-1:0] s_axis_tdata_i,
    input  logic [BeatBytes-1:0] s_axis_tkeep_i,
    input  logic                 s_axis_tlast_i,
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,

    // Switch egress
    output logic [    DataW-1:0] m_axis_tdata_o,
    output logic [BeatBytes-1:0] m_axis_tkeep_o,
    output logic                 m_axis_tlast_o,
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,

    // Fabric manager
    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,
    output logic                 irq_o
);

  `include "pna_assert.svh"

  localparam int unsigned NumInit = 4;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic rst_n;

  pna_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // INTERCONNECT
  // ---------------------------------------------------------------------------
  logic init_done;
  logic sid_init_busy;
  logic acl_init_busy;
  logic repl_init_busy;
  logic ctx_init_busy;

  logic live_ver;
  logic commit;
  logic [31:0] version;
  logic commit_busy;

  logic lkup_valid;
  pna_lkup_req_t lkup;
  logic hdr_valid;
  pna_hdr_info_t hdr;
  logic lpm_valid;
  pna_lpm_res_t lpm_res;
  logic dec_valid;
  pna_decision_t dec;

  logic acc_valid;
  pna_acc_beat_t acc_beat;
  logic cmpl_rel_valid;
  pna_cmpl_rel_t cmpl_rel;
  logic cmpl_len_valid;
  logic cmpl_len_ok;
  logic pass_valid;
  logic pass_ready;
  pna_beat_t pass_beat;
  logic pass_retire;
  logic pass_ver;
  logic rpl_in_valid;
  logic rpl_in_ready;
  pna_rpl_beat_t rpl_in_beat;
  logic credit_intake_valid;
  pna_credit_intake_t credit_intake;
  logic late_latch_valid;
  logic [QidW-1:0] late_latch_qid;
  logic retire_parse_valid;
  logic retire_parse_ver;
  logic retire_repl_valid;
  logic retire_repl_ver;
  logic retire_emit_valid;
  logic retire_emit_ver;

  logic fwd_valid;
  pna_acc_fwd_t fwd;
  logic acc_cmpl_valid;
  pna_acc_cmpl_t acc_cmpl;
  logic acc_done_valid;
  pna_acc_done_t acc_done;
  logic readback_req_valid;
  logic readback_req_ready;
  logic [LineW-1:0] readback_req_line;
  logic readback_rsp_valid;
  logic [DataW-1:0] readback_rsp;

  logic [QidW-1:0] g_rd_qid;
  logic [CreditW-1:0] g_rd;
  logic grp_rd_valid;
  logic [GidW-1:0] grp_rd_gid;
  logic grp_rd_ver;
  pna_grp_t grp_rd;
  logic agg_tx_busy;
  logic [QidW-1:0] agg_tx_qid;
  logic queue_event_valid;
  pna_queue_event_t queue_event;
  logic [NumQueues-1:0] q_active;
  logic latch_ev;

  logic slot_free_valid;
  logic [QidW-1:0] slot_free_qid;
  logic [NumQueues-1:0] parent_credit_avail;
  logic parent_credit_take_valid;
  logic [QidW-1:0] parent_credit_take_qid;
  logic child_rd_valid;
  logic child_rd_ready;
  logic [ChildW-1:0] child_rd_idx;
  logic child_rd_rsp_valid;
  logic [SidW-1:0] child_rd_rsp;
  logic credit_packet_valid;
  logic credit_packet_ready;
  pna_credit_packet_t credit_packet;

  logic [ReplLineW:0] local_aggregate_space;
  logic local_aggregate_resv_valid;
  logic [5:0] local_aggregate_resv_lines;
  logic local_aggregate_cancel_valid;
  logic [5:0] local_aggregate_cancel_lines;
  logic local_aggregate_valid;
  logic local_aggregate_ready;
  pna_local_aggregate_beat_t local_aggregate_beat;
  logic rpl_out_valid;
  logic rpl_out_ready;
  pna_beat_t rpl_out_beat;
  logic rpl_out_retire;
  logic rpl_out_ver;

  logic cmdw_valid;
  logic cmdw_ready;
  logic [31:0] cmdw;
  logic res_valid;
  logic res_ready;
  pna_result_t res;
  logic sid_cmd_valid;
  logic sid_cmd_ready;
  pna_sid_cmd_t sid_cmd;
  logic sid_done_valid;
  pna_status_e sid_done_status;
  logic sid_reclaim;
  logic sid_reclaim_done;
  logic acl_cmd_valid;
  logic acl_cmd_ready;
  pna_acl_cmd_t acl_cmd;
  logic acl_done_valid;
  pna_status_e acl_done_status;
  logic acl_reclaim;
  logic acl_reclaim_done;
  logic acl_valid;
  pna_acl_res_t acl_res;
  logic local_aggregate_take_valid;
  logic local_aggregate_take_ver;
  logic qcmd_valid;
  logic qcmd_ready;
  pna_qcmd_t qcmd;
  logic qcmd_done_valid;
  pna_status_e qcmd_done_status;
  logic child_wr_valid;
  logic child_wr_ready;
  pna_child_wr_t child_wr;
  logic grp_wr_valid;
  pna_grp_wr_t grp_wr;
  logic stat_rd_valid;
  logic stat_rd_ready;
  pna_stat_rd_t stat_rd;
  logic stat_rsp_valid;
  logic [CntW-1:0] stat_rsp;

  pna_regs_t regs;
  logic [NumStatSrc-1:0] stat_valid;
  pna_stat_ev_t [NumStatSrc-1:0] stat;

  // ---------------------------------------------------------------------------
  // INGRESS
  // ---------------------------------------------------------------------------
  pna_parse u_parse (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .init_done_i          (init_done),
      .s_axis_tdata_i       (s_axis_tdata_i),
      .s_axis_tkeep_i       (s_axis_tkeep_i),
      .s_axis_tlast_i       (s_axis_tlast_i),
      .s_axis_tvalid_i      (s_axis_tvalid_i),
      .s_axis_tready_o      (s_axis_tready_o),
      .live_ver_i           (live_ver),
      .lkup_valid_o         (lkup_valid),
      .lkup_o               (lkup),
      .hdr_valid_o          (hdr_valid),
      .hdr_o                (hdr),
      .dec_valid_i          (dec_valid),
      .dec_i                (dec),
      .acc_valid_o          (acc_valid),
      .acc_o                (acc_beat),
      .cmpl_rel_valid_o     (cmpl_rel_valid),
      .cmpl_rel_o           (cmpl_rel),
      .cmpl_len_valid_o     (cmpl_len_valid),
      .cmpl_len_ok_o        (cmpl_len_ok),
      .pass_valid_o         (pass_valid),
      .pass_ready_i         (pass_ready),
      .pass_o               (pass_beat),
      .pass_retire_o        (pass_retire),
      .pass_ver_o           (pass_ver),
      .rpl_valid_o          (rpl_in_valid),
      .rpl_ready_i          (rpl_in_ready),
      .rpl_o                (rpl_in_beat),
      .credit_intake_valid_o(credit_intake_valid),
      .credit_intake_o      (credit_intake),
      .late_latch_valid_o   (late_latch_valid),
      .late_latch_qid_o     (late_latch_qid),
      .retire_valid_o       (retire_parse_valid),
      .retire_ver_o         (retire_parse_ver),
      .stat_in_valid_o      (stat_valid[1]),
      .stat_in_o            (stat[1]),
      .stat_rel_valid_o     (stat_valid[2]),
      .stat_rel_o           (stat[2])
  );

  pna_sid_lpm u_sid_lpm (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .init_busy_o   (sid_init_busy),
      .lkup_valid_i  (lkup_valid),
      .lkup_i        (lkup),
      .res_valid_o   (lpm_valid),
      .res_o         (lpm_res),
      .cmd_valid_i   (sid_cmd_valid),
      .cmd_ready_o   (sid_cmd_ready),
      .cmd_i         (sid_cmd),
      .done_valid_o  (sid_done_valid),
      .done_status_o (sid_done_status),
      .live_ver_i    (live_ver),
      .commit_i      (commit),
      .reclaim_i     (sid_reclaim),
      .reclaim_done_o(sid_reclaim_done)
  );

  pna_acl u_acl (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .init_busy_o   (acl_init_busy),
      .lkup_valid_i  (lkup_valid),
      .lkup_i        (lkup),
      .res_valid_o   (acl_valid),
      .res_o         (acl_res),
      .cmd_valid_i   (acl_cmd_valid),
      .cmd_ready_o   (acl_cmd_ready),
      .cmd_i         (acl_cmd),
      .done_valid_o  (acl_done_valid),
      .done_status_o (acl_done_status),
      .live_ver_i    (live_ver),
      .commit_i      (commit),
      .reclaim_i     (acl_reclaim),
      .reclaim_done_o(acl_reclaim_done)
  );

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  pna_ctx #(
      .NumQueues(NumQueues),
      .PoolLines(PoolLines),
      .MaxFanin (MaxFanin)
  ) u_ctx (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .init_busy_o        (ctx_init_busy),
      .lkup_valid_i       (lkup_valid),
      .lkup_i             (lkup),
      .hdr_valid_i        (hdr_valid),
      .hdr_i              (hdr),
      .lpm_valid_i        (lpm_valid),
      .lpm_i              (lpm_res),
      .acl_valid_i        (acl_valid),
      .acl_i              (acl_res),
      .dec_valid_o        (dec_valid),
      .dec_o              (dec),
      .g_rd_qid_o         (g_rd_qid),
      .g_rd_i             (g_rd),
      .grp_rd_valid_o     (grp_rd_valid),
      .grp_rd_gid_o       (grp_rd_gid),
      .grp_rd_ver_o       (grp_rd_ver),
      .grp_rd_i           (grp_rd),
      .late_latch_valid_i (late_latch_valid),
      .late_latch_qid_i   (late_latch_qid),
      .acc_done_valid_i   (acc_done_valid),
      .acc_done_i         (acc_done),
      .agg_tx_busy_i      (agg_tx_busy),
      .agg_tx_qid_i       (agg_tx_qid),
      .qcmd_valid_i       (qcmd_valid),
      .qcmd_ready_o       (qcmd_ready),
      .qcmd_i             (qcmd),
      .qcmd_done_valid_o  (qcmd_done_valid),
      .qcmd_done_status_o (qcmd_done_status),
      .queue_event_valid_o(queue_event_valid),
      .queue_event_o      (queue_event),
      .q_active_o         (q_active),
      .latch_ev_o         (latch_ev),
      .stat_valid_o       (stat_valid[0]),
      .stat_o             (stat[0])
  );

  // ---------------------------------------------------------------------------
  // REDUCTION
  // ---------------------------------------------------------------------------
  pna_accum #(
      .PoolLines(PoolLines)
  ) u_accum (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .acc_valid_i         (acc_valid),
      .acc_i               (acc_beat),
      .fwd_valid_o         (fwd_valid),
      .fwd_o               (fwd),
      .cmpl_valid_o        (acc_cmpl_valid),
      .cmpl_o              (acc_cmpl),
      .done_valid_o        (acc_done_valid),
      .done_o              (acc_done),
      .readback_req_valid_i(readback_req_valid),
      .readback_req_ready_o(readback_req_ready),
      .readback_req_line_i (readback_req_line),
      .readback_rsp_valid_o(readback_rsp_valid),
      .readback_rsp_o      (readback_rsp)
  );

  pna_credit #(
      .NumQueues(NumQueues)
  ) u_credit (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .queue_event_valid_i       (queue_event_valid),
      .queue_event_i             (queue_event),
      .g_rd_qid_i                (g_rd_qid),
      .g_rd_o                    (g_rd),
      .slot_free_valid_i         (slot_free_valid),
      .slot_free_qid_i           (slot_free_qid),
      .parent_credit_avail_o     (parent_credit_avail),
      .parent_credit_take_valid_i(parent_credit_take_valid),
      .parent_credit_take_qid_i  (parent_credit_take_qid),
      .credit_intake_valid_i     (credit_intake_valid),
      .credit_intake_i           (credit_intake),
      .child_rd_valid_o          (child_rd_valid),
      .child_rd_ready_i          (child_rd_ready),
      .child_rd_idx_o            (child_rd_idx),
      .child_rd_rsp_valid_i      (child_rd_rsp_valid),
      .child_rd_rsp_i            (child_rd_rsp),
      .credit_packet_valid_o     (credit_packet_valid),
      .credit_packet_ready_i     (credit_packet_ready),
      .credit_packet_o           (credit_packet),
      .stat_valid_o              (stat_valid[4]),
      .stat_o                    (stat[4])
  );

  // ---------------------------------------------------------------------------
  // REPLICATION
  // ---------------------------------------------------------------------------
  pna_repl u_repl (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_n),
      .init_busy_o                   (repl_init_busy),
      .rpl_valid_i                   (rpl_in_valid),
      .rpl_ready_o                   (rpl_in_ready),
      .rpl_i                         (rpl_in_beat),
      .local_aggregate_space_o       (local_aggregate_space),
      .local_aggregate_resv_valid_i  (local_aggregate_resv_valid),
      .local_aggregate_resv_lines_i  (local_aggregate_resv_lines),
      .local_aggregate_cancel_valid_i(local_aggregate_cancel_valid),
      .local_aggregate_cancel_lines_i(local_aggregate_cancel_lines),
      .local_aggregate_valid_i       (local_aggregate_valid),
      .local_aggregate_ready_o       (local_aggregate_ready),
      .local_aggregate_i             (local_aggregate_beat),
      .out_valid_o                   (rpl_out_valid),
      .out_ready_i                   (rpl_out_ready),
      .out_o                         (rpl_out_beat),
      .out_retire_o                  (rpl_out_retire),
      .out_ver_o                     (rpl_out_ver),
      .child_wr_valid_i              (child_wr_valid),
      .child_wr_ready_o              (child_wr_ready),
      .child_wr_i                    (child_wr),
      .grp_wr_valid_i                (grp_wr_valid),
      .grp_wr_i                      (grp_wr),
      .live_ver_i                    (live_ver),
      .commit_i                      (commit),
      .grp_rd_valid_i                (grp_rd_valid),
      .grp_rd_gid_i                  (grp_rd_gid),
      .grp_rd_ver_i                  (grp_rd_ver),
      .grp_rd_o                      (grp_rd),
      .child_rd_valid_i              (child_rd_valid),
      .child_rd_ready_o              (child_rd_ready),
      .child_rd_idx_i                (child_rd_idx),
      .child_rd_rsp_valid_o          (child_rd_rsp_valid),
      .child_rd_rsp_o                (child_rd_rsp),
      .local_aggregate_take_valid_o  (local_aggregate_take_valid),
      .local_aggregate_take_ver_o    (local_aggregate_take_ver),
      .retire_valid_o                (retire_repl_valid),
      .retire_ver_o                  (retire_repl_ver),
      .stat_valid_o                  (stat_valid[5]),
      .stat_o                        (stat[5])
  );

  // ---------------------------------------------------------------------------
  // EGRESS
  // ---------------------------------------------------------------------------
  pna_emit #(
      .NumQueues(NumQueues),
      .PoolLines(PoolLines)
  ) u_emit (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_n),
      .init_done_i                   (init_done),
      .m_axis_tdata_o                (m_axis_tdata_o),
      .m_axis_tkeep_o                (m_axis_tkeep_o),
      .m_axis_tlast_o                (m_axis_tlast_o),
      .m_axis_tvalid_o               (m_axis_tvalid_o),
      .m_axis_tready_i               (m_axis_tready_i),
      .pass_valid_i                  (pass_valid),
      .pass_ready_o                  (pass_ready),
      .pass_i                        (pass_beat),
      .pass_retire_i                 (pass_retire),
      .pass_ver_i                    (pass_ver),
      .rpl_valid_i                   (rpl_out_valid),
      .rpl_ready_o                   (rpl_out_ready),
      .rpl_i                         (rpl_out_beat),
      .rpl_retire_i                  (rpl_out_retire),
      .rpl_ver_i                     (rpl_out_ver),
      .credit_packet_valid_i         (credit_packet_valid),
      .credit_packet_ready_o         (credit_packet_ready),
      .credit_packet_i               (credit_packet),
      .regs_i                        (regs),
      .cmpl_rel_valid_i              (cmpl_rel_valid),
      .cmpl_rel_i                    (cmpl_rel),
      .cmpl_len_valid_i              (cmpl_len_valid),
      .cmpl_len_ok_i                 (cmpl_len_ok),
      .fwd_valid_i                   (fwd_valid),
      .fwd_i                         (fwd),
      .cmpl_valid_i                  (acc_cmpl_valid),
      .cmpl_i                        (acc_cmpl),
      .readback_req_valid_o          (readback_req_valid),
      .readback_req_ready_i          (readback_req_ready),
      .readback_req_line_o           (readback_req_line),
      .readback_rsp_valid_i          (readback_rsp_valid),
      .readback_rsp_i                (readback_rsp),
      .queue_event_valid_i           (queue_event_valid),
      .queue_event_i                 (queue_event),
      .q_active_i                    (q_active),
      .agg_tx_busy_o                 (agg_tx_busy),
      .agg_tx_qid_o                  (agg_tx_qid),
      .parent_credit_avail_i         (parent_credit_avail),
      .parent_credit_take_valid_o    (parent_credit_take_valid),
      .parent_credit_take_qid_o      (parent_credit_take_qid),
      .slot_free_valid_o             (slot_free_valid),
      .slot_free_qid_o               (slot_free_qid),
      .local_aggregate_space_i       (local_aggregate_space),
      .local_aggregate_resv_valid_o  (local_aggregate_resv_valid),
      .local_aggregate_resv_lines_o  (local_aggregate_resv_lines),
      .local_aggregate_cancel_valid_o(local_aggregate_cancel_valid),
      .local_aggregate_cancel_lines_o(local_aggregate_cancel_lines),
      .local_aggregate_valid_o       (local_aggregate_valid),
      .local_aggregate_ready_i       (local_aggregate_ready),
      .local_aggregate_o             (local_aggregate_beat),
      .retire_valid_o                (retire_emit_valid),
      .retire_ver_o                  (retire_emit_ver),
      .stat_valid_o                  (stat_valid[3]),
      .stat_o                        (stat[3])
  );

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  pna_tblmgr #(
      .NumQueues(NumQueues),
      .PoolLines(PoolLines),
      .MaxFanin (MaxFanin)
  ) u_tblmgr (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_n),
      .init_done_i                 (init_done),
      .cmdw_valid_i                (cmdw_valid),
      .cmdw_ready_o                (cmdw_ready),
      .cmdw_i                      (cmdw),
      .res_valid_o                 (res_valid),
      .res_ready_i                 (res_ready),
      .res_o                       (res),
      .live_ver_o                  (live_ver),
      .commit_o                    (commit),
      .version_o                   (version),
      .commit_busy_o               (commit_busy),
      .issue_valid_i               (lkup_valid),
      .issue_ver_i                 (lkup.ver),
      .take_local_aggregate_valid_i(local_aggregate_take_valid),
      .take_local_aggregate_ver_i  (local_aggregate_take_ver),
      .retire_parse_valid_i        (retire_parse_valid),
      .retire_parse_ver_i          (retire_parse_ver),
      .retire_repl_valid_i         (retire_repl_valid),
      .retire_repl_ver_i           (retire_repl_ver),
      .retire_emit_valid_i         (retire_emit_valid),
      .retire_emit_ver_i           (retire_emit_ver),
      .sid_cmd_valid_o             (sid_cmd_valid),
      .sid_cmd_ready_i             (sid_cmd_ready),
      .sid_cmd_o                   (sid_cmd),
      .sid_done_valid_i            (sid_done_valid),
      .sid_done_status_i           (sid_done_status),
      .sid_reclaim_o               (sid_reclaim),
      .sid_reclaim_done_i          (sid_reclaim_done),
      .acl_cmd_valid_o             (acl_cmd_valid),
      .acl_cmd_ready_i             (acl_cmd_ready),
      .acl_cmd_o                   (acl_cmd),
      .acl_done_valid_i            (acl_done_valid),
      .acl_done_status_i           (acl_done_status),
      .acl_reclaim_o               (acl_reclaim),
      .acl_reclaim_done_i          (acl_reclaim_done),
      .qcmd_valid_o                (qcmd_valid),
      .qcmd_ready_i                (qcmd_ready),
      .qcmd_o                      (qcmd),
      .qcmd_done_valid_i           (qcmd_done_valid),
      .qcmd_done_status_i          (qcmd_done_status),
      .child_wr_valid_o            (child_wr_valid),
      .child_wr_ready_i            (child_wr_ready),
      .child_wr_o                  (child_wr),
      .grp_wr_valid_o              (grp_wr_valid),
      .grp_wr_o                    (grp_wr),
      .stat_rd_valid_o             (stat_rd_valid),
      .stat_rd_ready_i             (stat_rd_ready),
      .stat_rd_o                   (stat_rd),
      .stat_rsp_valid_i            (stat_rsp_valid),
      .stat_rsp_i                  (stat_rsp)
  );

  pna_csr #(
      .NumQueues(NumQueues),
      .PoolLines(PoolLines),
      .MaxFanin (MaxFanin),
      .NumInit  (NumInit)
  ) u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .irq_o           (irq_o),
      .init_busy_i     ({repl_init_busy, acl_init_busy, ctx_init_busy, sid_init_busy}),
      .init_done_o     (init_done),
      .cmdw_valid_o    (cmdw_valid),
      .cmdw_ready_i    (cmdw_ready),
      .cmdw_o          (cmdw),
      .res_valid_i     (res_valid),
      .res_ready_o     (res_ready),
      .res_i           (res),
      .version_i       (version),
      .commit_busy_i   (commit_busy),
      .regs_o          (regs),
      .latch_ev_i      (latch_ev),
      .stat_valid_i    (stat_valid),
      .stat_i          (stat),
      .stat_rd_valid_i (stat_rd_valid),
      .stat_rd_ready_o (stat_rd_ready),
      .stat_rd_i       (stat_rd),
      .stat_rsp_valid_o(stat_rsp_valid),
      .stat_rsp_o      (stat_rsp)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic             s_axis_wait;
  logic             m_axis_wait;
  logic             axil_aw_wait;
  logic             axil_w_wait;
  logic             axil_b_wait;
  logic             axil_ar_wait;
  logic             axil_r_wait;
  logic [DataW-1:0] s_axis_kept_data;  // null bytes of a waiting beat may change, as in pna_parse
  logic             outputs_quiet;

  assign s_axis_wait = s_axis_tvalid_i && !s_axis_tready_o;
  assign m_axis_wait = m_axis_tvalid_o && !m_axis_tready_i;
  assign axil_aw_wait = s_axil_awvalid_i && !s_axil_awready_o;
  assign axil_w_wait = s_axil_wvalid_i && !s_axil_wready_o;
  assign axil_b_wait = s_axil_bvalid_o && !s_axil_bready_i;
  assign axil_ar_wait = s_axil_arvalid_i && !s_axil_arready_o;
  assign axil_r_wait = s_axil_rvalid_o && !s_axil_rready_i;
  assign outputs_quiet = !(s_axis_tready_o || m_axis_tvalid_o || irq_o || s_axil_awready_o ||
      s_axil_wready_o || s_axil_bvalid_o || s_axil_arready_o || s_axil_rvalid_o);

  always_comb begin
    for (int j = 0; j < BeatBytes; j++) begin
      s_axis_kept_data[8*j+:8] = s_axis_tkeep_i[j] ? s_axis_tdata_i[8*j+:8] : 8'h00;
    end
  end

  // Valid held until ready, payload stable
  `PNA_ASSERT(s_axis_held, s_axis_wait |=> s_axis_tvalid_i && $stable
                           ({s_axis_tkeep_i, s_axis_tlast_i, s_axis_kept_data}))
  `PNA_ASSERT(m_axis_held, m_axis_wait |=> m_axis_tvalid_o && $stable
                           ({m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o}))
  `PNA_ASSERT(axil_aw_held, axil_aw_wait |=> s_axil_awvalid_i && $stable(s_axil_awaddr_i))
  `PNA_ASSERT(axil_w_held, axil_w_wait |=> s_axil_wvalid_i && $stable
                           ({s_axil_wdata_i, s_axil_wstrb_i}))
  `PNA_ASSERT(axil_b_held, axil_b_wait |=> s_axil_bvalid_o && $stable(s_axil_bresp_o))
  `PNA_ASSERT(axil_ar_held, axil_ar_wait |=> s_axil_arvalid_i && $stable(s_axil_araddr_i))
  `PNA_ASSERT(axil_r_held, axil_r_wait |=> s_axil_rvalid_o && $stable
                           ({s_axil_rdata_o, s_axil_rresp_o}))

  // Outputs quiet until the synchronized reset is released
  `PNA_ASSERT(quiet_in_reset, !rst_n |-> outputs_quiet)
`endif

  // Known handshakes
  `PNA_ASSERT_KNOWN(s_axis_tvalid_known, s_axis_tvalid_i)
  `PNA_ASSERT_KNOWN(s_axis_tready_known, s_axis_tready_o)
  `PNA_ASSERT_KNOWN(m_axis_tvalid_known, m_axis_tvalid_o)
  `PNA_ASSERT_KNOWN(m_axis_tready_known, m_axis_tready_i)
  `PNA_ASSERT_KNOWN(m_axis_control_known, m_axis_tvalid_o ? {m_axis_tkeep_o, m_axis_tlast_o} : '0)
  `PNA_ASSERT_KNOWN(axil_valid_known, {s_axil_awvalid_i, s_axil_wvalid_i, s_axil_arvalid_i})
  `PNA_ASSERT_KNOWN(axil_ready_known, {s_axil_bready_i, s_axil_rready_i})
  `PNA_ASSERT_KNOWN(axil_handshake_known, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o,
                                           s_axil_bvalid_o, s_axil_rvalid_o})
  `PNA_ASSERT_KNOWN(irq_known, irq_o)

endmodule
