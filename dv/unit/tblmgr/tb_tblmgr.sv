// Unit testbench of the table manager with models of the units at its ports.
module tb_tblmgr;
  import pna_pkg::*;

  `include "tb_tblmgr_cmd.svh"

  localparam int unsigned NumQueues = 64;
  localparam int unsigned PoolLines = 1024;
  localparam int unsigned MaxFanin = 16;
  localparam int unsigned ResDepth = 32;
  localparam int unsigned ReclaimBound = 8;  // cycles from the drained old version to reclaim

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done;
  logic cmdw_valid;
  logic cmdw_ready;
  logic [31:0] cmdw;
  logic res_valid;
  logic res_ready;
  pna_result_t res;
  logic live_ver;
  logic commit;
  logic [31:0] version;
  logic commit_busy;
  logic issue_valid;
  logic issue_ver;
  logic take_local_aggregate_valid;
  logic take_local_aggregate_ver;
  logic retire_parse_valid;
  logic retire_parse_ver;
  logic retire_repl_valid;
  logic retire_repl_ver;
  logic retire_emit_valid;
  logic retire_emit_ver;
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

  always #1 clk = ~clk;

  // Parse stamps the live version on every lookup it issues, and the replica buffer on every local
  // aggregate it takes in
  assign issue_ver = live_ver;
  assign take_local_aggregate_ver = live_ver;

  pna_tblmgr #(
      .NumQueues(NumQueues),
      .PoolLines(PoolLines),
      .MaxFanin (MaxFanin)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .init_done_i         (init_done),
      .cmdw_valid_i        (cmdw_valid),
      .cmdw_ready_o        (cmdw_ready),
      .cmdw_i              (cmdw),
      .res_valid_o         (res_valid),
      .res_ready_i         (res_ready),
      .res_o               (res),
      .live_ver_o          (live_ver),
      .commit_o            (commit),
      .version_o           (version),
      .commit_busy_o       (commit_busy),
      .issue_valid_i       (issue_valid),
      .issue_ver_i         (issue_ver),
      .take_local_aggregate_valid_i   (take_local_aggregate_valid),
      .take_local_aggregate_ver_i     (take_local_aggregate_ver),
      .retire_parse_valid_i(retire_parse_valid),
      .retire_parse_ver_i  (retire_parse_ver),
      .retire_repl_valid_i (retire_repl_valid),
      .retire_repl_ver_i   (retire_repl_ver),
      .retire_emit_valid_i (retire_emit_valid),
      .retire_emit_ver_i   (retire_emit_ver),
      .sid_cmd_valid_o     (sid_cmd_valid),
      .sid_cmd_ready_i     (sid_cmd_ready),
      .sid_cmd_o           (sid_cmd),
      .sid_done_valid_i    (sid_done_valid),
      .sid_done_status_i   (sid_done_status),
      .sid_reclaim_o       (sid_reclaim),
      .sid_reclaim_done_i  (sid_reclaim_done),
      .acl_cmd_valid_o     (acl_cmd_valid),
      .acl_cmd_ready_i     (acl_cmd_ready),
      .acl_cmd_o           (acl_cmd),
      .acl_done_valid_i    (acl_done_valid),
      .acl_done_status_i   (acl_done_status),
      .acl_reclaim_o       (acl_reclaim),
      .acl_reclaim_done_i  (acl_reclaim_done),
      .qcmd_valid_o        (qcmd_valid),
      .qcmd_ready_i        (qcmd_ready),
      .qcmd_o              (qcmd),
      .qcmd_done_valid_i   (qcmd_done_valid),
      .qcmd_done_status_i  (qcmd_done_status),
      .child_wr_valid_o    (child_wr_valid),
      .child_wr_ready_i    (child_wr_ready),
      .child_wr_o          (child_wr),
      .grp_wr_valid_o      (grp_wr_valid),
      .grp_wr_o            (grp_wr),
      .stat_rd_valid_o     (stat_rd_valid),
      .stat_rd_ready_i     (stat_rd_ready),
      .stat_rd_o           (stat_rd),
      .stat_rsp_valid_i    (stat_rsp_valid),
      .stat_rsp_i          (stat_rsp)
  );

  // ---------------------------------------------------------------------------
  // TEST STATE
  // ---------------------------------------------------------------------------
  string test_name = "tblmgr";
  int unsigned cyc = 0;
  int unsigned watchdog = 200000;
  int errors = 0;
  bit done = 1'b0;

  // Knobs set by the test
  int unsigned init_cycles = 20;
  int unsigned gap_pct = 20;  // command word gaps
  int unsigned unit_ready_pct = 60;
  int unsigned unit_delay_max = 12;
  int unsigned pop_pct = 100;  // software pops of the result FIFO
  int unsigned issue_pct = 0;  // lookups issued per cycle
  int unsigned take_pct = 0;  // local aggregates taken in per cycle
  int unsigned table_full_pct = 5;  // ACL adds the model rejects as full
  int unsigned life_max = 40;
  int unsigned long_life_pct = 0;
  int unsigned long_life = 400;

  tb_cmd pending_q[$];  // written, result not yet checked
  tb_cmd all_cmds[$];
  logic [31:0] word_q[$];
  bit word_is_header_q[$];
  int unsigned results_seen = 0;
  int unsigned status_seen[pna_status_e];
  int unsigned tb_version = 0;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cyc, msg);
  endfunction

  // The command being executed: the oldest one without a result. A request with nothing
  // outstanding is charged to a scratch command after reporting it.
  function automatic tb_cmd current_cmd(string what);
    tb_cmd scratch;
    if (pending_q.size() != 0) return pending_q[0];
    fail($sformatf("%s with no command outstanding", what));
    scratch = new(KindRaw, 16'hffff);
    return scratch;
  endfunction

  // ---------------------------------------------------------------------------
  // COMMAND WORD SOURCE
  // ---------------------------------------------------------------------------
  // The C register header packs the same command for comparison
  import "DPI-C" function int unsigned tb_pna_pack(
    input int kind,
    input int unsigned tag,
    input int unsigned fields[24],
    input int unsigned children[256],
    output int unsigned words[258]
  );

  int unsigned packed_checked = 0;

  function automatic void check_c_packing(tb_cmd c);
    int unsigned f [ 24];
    int unsigned ch[256];
    int unsigned w [258];
    int unsigned n;
    f  = '{default: 0};
    ch = '{default: 0};
    unique case (c.kind)
      KindSidAdd, KindSidDel: begin
        f[0] = c.prefix[63:32];
        f[1] = c.prefix[31:0];
        f[2] = c.plen;
        f[3] = c.behav;
        f[4] = c.arg;
      end
      KindAclAdd: begin
        f[0] = c.rule;
        f[1] = c.permit;
        f[2] = c.prefix[63:32];
        f[3] = c.prefix[31:0];
        f[4] = c.plen;
        f[5] = c.qid_lo;
        f[6] = c.qid_hi;
        f[7] = c.pid_lo;
        f[8] = c.pid_hi;
      end
      KindAclDel: f[0] = c.rule;
      KindQueueOpen: begin
        f[0]  = c.q.qid;
        f[1]  = c.q.fanin;
        f[2]  = c.q.slots;
        f[3]  = c.q.lines;
        f[4]  = c.q.op;
        f[5]  = c.q.typ;
        f[6]  = c.q.sat;
        f[7]  = c.q.epoch;
        f[8]  = c.q.dest;
        f[9]  = c.q.credit_batch;
        f[10] = c.q.up_credits;
        f[11] = c.q.line_base;
        f[12] = c.q.ctx_base;
        f[13] = c.q.guard_base;
        f[14] = c.q.ret_base;
        f[15] = c.q.local_gid;
        f[16] = c.q.up_prefix[63:32];
        f[17] = c.q.up_prefix[31:0];
        f[18] = c.q.up_plen;
      end
      KindQueueClose, KindQueueReplay: begin
        f[0] = c.q.qid;
        f[1] = c.q.epoch;
      end
      KindGroupSet: begin
        f[0] = c.gid;
        f[1] = c.base;
        f[2] = c.count;
        foreach (c.children[i]) begin
          ch[4*i]   = c.children[i][127:96];
          ch[4*i+1] = c.children[i][95:64];
          ch[4*i+2] = c.children[i][63:32];
          ch[4*i+3] = c.children[i][31:0];
        end
      end
      KindStatRead: begin
        f[0] = c.stat_qid;
        f[1] = c.stat_id;
        f[2] = c.stat_global;
      end
      default: ;
    endcase
    n = tb_pna_pack(int'(c.kind), c.tag, f, ch, w);
    if (n != c.words.size() + 1) begin
      fail($sformatf(
           "%s: C header packs %0d words, expected %0d", c.describe(), n, c.words.size() + 1));
      return;
    end
    if (w[0] != c.header())
      fail($sformatf("%s: C header word %h, expected %h", c.describe(), w[0], c.header()));
    foreach (c.words[i]) begin
      if (w[i+1] != c.words[i]) begin
        fail($sformatf(
             "%s: C header word %0d is %h, expected %h", c.describe(), i + 1, w[i+1], c.words[i]));
      end
    end
    packed_checked++;
  endfunction

  function automatic void submit(tb_cmd c);
    c.judge(NumQueues, PoolLines, MaxFanin);
    pending_q.push_back(c);
    all_cmds.push_back(c);
    word_q.push_back(c.header());
    word_is_header_q.push_back(1'b1);
    foreach (c.words[i]) begin
      word_q.push_back(c.words[i]);
      word_is_header_q.push_back(1'b0);
    end
  endfunction

  bit commit_open = 1'b0;  // a commit header was taken and its result is not yet posted

  always @(posedge clk) begin
    if (!rst_n) begin
      cmdw_valid <= 1'b0;
    end else begin
      if (cmdw_valid && cmdw_ready) begin
        if (word_is_header_q[0]) begin
          if (!init_done) fail("command header taken during initialization");
          if (!res_ready) fail("command header taken while the result FIFO is full");
          if (commit_open) fail("command header taken while a commit drains");
          if (cmdw[31:28] == 4'(OpcCommit) && cmdw[27:16] == 12'd1) commit_open = 1'b1;
        end
        void'(word_q.pop_front());
        void'(word_is_header_q.pop_front());
      end
      if (cmdw_valid && !cmdw_ready) begin
        // hold
      end else if ((word_q.size() != 0) && ($urandom_range(99) >= gap_pct)) begin
        cmdw_valid <= 1'b1;
        cmdw <= word_q[0];
      end else begin
        cmdw_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT FIFO MODEL AND CHECKS
  // ---------------------------------------------------------------------------
  int unsigned res_fifo_count = 0;

  task automatic check_result(pna_result_t r);
    tb_cmd c;
    if (pending_q.size() == 0) begin
      fail($sformatf("result with no command outstanding: tag %h", r.tag));
      return;
    end
    c = pending_q.pop_front();
    results_seen++;
    status_seen[r.status]++;
    if (r.tag != c.tag) fail($sformatf("%s: result tag %h", c.describe(), r.tag));
    if (4'(r.opcode) != c.opcode[3:0]) begin
      fail($sformatf("%s: result opcode %0d", c.describe(), r.opcode));
    end
    if (r.status != c.expected_status) begin
      fail($sformatf(
           "%s: status %s, expected %s", c.describe(), r.status.name(), c.expected_status.name()));
    end
    if (r.data != c.expected_data) begin
      fail($sformatf("%s: data %h, expected %h", c.describe(), r.data, c.expected_data));
    end
    // Unit traffic of the command
    begin
      int exp_sid, exp_acl, exp_q, exp_stat, exp_child, exp_grp, exp_commit;
      exp_sid = 0;
      exp_acl = 0;
      exp_q = 0;
      exp_stat = 0;
      exp_child = 0;
      exp_grp = 0;
      exp_commit = 0;
      if (c.unit_decides) begin
        unique case (c.opcode)
          1, 2: exp_sid = 1;
          3, 4: exp_acl = 1;
          5, 6, 7: exp_q = 1;
          10: exp_stat = 1;
          default: ;
        endcase
      end else if (c.expected_status == StatusOk) begin
        if (c.opcode == 8) begin
          exp_child = c.count;
          exp_grp   = 1;
        end
        if (c.opcode == 9) exp_commit = 1;
      end
      if ((c.n_sid != exp_sid) || (c.n_acl != exp_acl) || (c.n_qcmd != exp_q)
          || (c.n_stat != exp_stat) || (c.n_child != exp_child) || (c.n_grp != exp_grp)
          || (c.n_commit != exp_commit) || (c.n_reclaim != exp_commit)
          || (c.n_acl_reclaim != exp_commit)) begin
        fail($sformatf(
             "%s: unit traffic sid=%0d acl=%0d qcmd=%0d stat=%0d child=%0d grp=%0d commit=%0d reclaim=%0d/%0d",
             c.describe(),
             c.n_sid,
             c.n_acl,
             c.n_qcmd,
             c.n_stat,
             c.n_child,
             c.n_grp,
             c.n_commit,
             c.n_reclaim,
             c.n_acl_reclaim
             ));
      end
    end
    if (c.opcode == 9) begin
      if (sid_reclaim_busy || acl_reclaim_busy) begin
        fail($sformatf("%s: result posted before both tables reclaimed (SID %0d, ACL %0d)",
                       c.describe(), sid_reclaim_busy, acl_reclaim_busy));
      end
      commit_open = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      res_ready <= 1'b0;
      res_fifo_count = 0;
    end else begin
      if (res_valid && res_ready) begin
        check_result(res);
        res_fifo_count++;
      end
      if ((res_fifo_count != 0) && ($urandom_range(99) < pop_pct)) res_fifo_count--;
      res_ready <= (res_fifo_count < ResDepth);
    end
  end

  // ---------------------------------------------------------------------------
  // SID TABLE MODEL
  // ---------------------------------------------------------------------------
  bit sid_table[logic [70:0]];  // pending version, keyed by prefix and length
  int sid_done_at = -1;
  pna_status_e sid_next_status;
  bit between_commit_and_reclaim = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sid_cmd_ready  <= 1'b0;
      sid_done_valid <= 1'b0;
    end else begin
      sid_done_valid <= 1'b0;
      if (sid_cmd_valid && sid_cmd_ready) begin
        tb_cmd c;
        logic [70:0] key;
        c = current_cmd("unit request");
        c.n_sid++;
        if (between_commit_and_reclaim) fail("SID command between commit and reclaim");
        if (!(c.opcode inside {1, 2})) fail($sformatf("%s: unexpected SID command", c.describe()));
        else begin
          if (sid_cmd.del != (c.opcode == 2)) fail($sformatf("%s: sid del flag", c.describe()));
          if (sid_cmd.prefix != c.prefix)
            fail($sformatf("%s: sid prefix %h", c.describe(), sid_cmd.prefix));
          if (int'(sid_cmd.plen) != c.plen)
            fail($sformatf("%s: sid plen %0d", c.describe(), sid_cmd.plen));
          if ((c.opcode == 1) && (int'(sid_cmd.behav) != c.behav)) begin
            fail($sformatf("%s: sid behavior %0d", c.describe(), sid_cmd.behav));
          end
        end
        key = {sid_cmd.prefix, sid_cmd.plen};
        if (sid_cmd.del) begin
          sid_next_status = sid_table.exists(key) ? StatusOk : StatusNotFound;
          if (sid_table.exists(key)) sid_table.delete(key);
        end else if (sid_table.exists(key)) begin
          sid_next_status = StatusDuplicate;
        end else if ($urandom_range(99) < 5) begin
          sid_next_status = StatusTableFull;
        end else begin
          sid_next_status = StatusOk;
          sid_table[key]  = 1'b1;
        end
        if (c.unit_decides) c.expected_status = sid_next_status;
        sid_done_at = cyc + 1 + $urandom_range(unit_delay_max);
      end
      if ((sid_done_at >= 0) && (cyc >= sid_done_at)) begin
        sid_done_valid  <= 1'b1;
        sid_done_status <= sid_next_status;
        sid_done_at = -1;
      end
      sid_cmd_ready <= ($urandom_range(99) < unit_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // ACL MODEL
  // ---------------------------------------------------------------------------
  // An index is busy from its add until the commit after its delete has reclaimed it.
  bit acl_pending[NumAclRules];
  bit acl_busy[NumAclRules];
  int acl_done_at = -1;
  pna_status_e acl_next_status;

  function automatic void acl_free_deleted();
    foreach (acl_busy[i]) acl_busy[i] = acl_pending[i];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      acl_cmd_ready  <= 1'b0;
      acl_done_valid <= 1'b0;
      foreach (acl_pending[i]) begin
        acl_pending[i] = 1'b0;
        acl_busy[i] = 1'b0;
      end
    end else begin
      acl_done_valid <= 1'b0;
      if (acl_cmd_valid && acl_cmd_ready) begin
        tb_cmd c;
        c = current_cmd("unit request");
        c.n_acl++;
        if (between_commit_and_reclaim) fail("ACL command between commit and reclaim");
        if (!(c.opcode inside {3, 4})) fail($sformatf("%s: unexpected ACL command", c.describe()));
        else begin
          if (acl_cmd.del != (c.opcode == 4)) fail($sformatf("%s: acl del flag", c.describe()));
          if (int'(acl_cmd.rule) != c.rule) begin
            fail($sformatf("%s: acl rule %0d", c.describe(), acl_cmd.rule));
          end
          if ((c.opcode == 3) && ((acl_cmd.permit != c.permit) || (acl_cmd.prefix != c.prefix)
              || (int'(acl_cmd.plen) != c.plen) || (int'(acl_cmd.qid_lo) != c.qid_lo)
              || (int'(acl_cmd.qid_hi) != c.qid_hi) || (int'(acl_cmd.pid_lo) != c.pid_lo)
              || (int'(acl_cmd.pid_hi) != c.pid_hi))) begin
            fail($sformatf("%s: acl command %p", c.describe(), acl_cmd));
          end
        end
        if (acl_cmd.del) begin
          acl_next_status = acl_pending[acl_cmd.rule] ? StatusOk : StatusNotFound;
          acl_pending[acl_cmd.rule] = 1'b0;
        end else if (acl_busy[acl_cmd.rule]) begin
          acl_next_status = StatusIndexBusy;
        end else if ($urandom_range(99) < table_full_pct) begin
          acl_next_status = StatusTableFull;
        end else begin
          acl_next_status = StatusOk;
          acl_pending[acl_cmd.rule] = 1'b1;
          acl_busy[acl_cmd.rule] = 1'b1;
        end
        if (c.unit_decides) c.expected_status = acl_next_status;
        acl_done_at = cyc + 1 + $urandom_range(unit_delay_max);
      end
      if ((acl_done_at >= 0) && (cyc >= acl_done_at)) begin
        acl_done_valid  <= 1'b1;
        acl_done_status <= acl_next_status;
        acl_done_at = -1;
      end
      acl_cmd_ready <= ($urandom_range(99) < unit_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUE MODEL
  // ---------------------------------------------------------------------------
  bit queue_open_flag[NumQueues];
  int qcmd_done_at = -1;
  pna_status_e qcmd_next_status;

  always @(posedge clk) begin
    if (!rst_n) begin
      qcmd_ready <= 1'b0;
      qcmd_done_valid <= 1'b0;
      foreach (queue_open_flag[i]) queue_open_flag[i] = 1'b0;
    end else begin
      qcmd_done_valid <= 1'b0;
      if (qcmd_valid && qcmd_ready) begin
        tb_cmd c;
        c = current_cmd("unit request");
        c.n_qcmd++;
        if (!(c.opcode inside {5, 6, 7}))
          fail($sformatf("%s: unexpected queue command", c.describe()));
        else begin
          if (int'(qcmd.qid) != c.q.qid)
            fail($sformatf("%s: qcmd qid %0d", c.describe(), qcmd.qid));
          unique case (c.opcode)
            5: begin
              if (qcmd.kind != QcmdOpen)
                fail($sformatf("%s: qcmd kind %s", c.describe(), qcmd.kind.name()));
              if ((int'(qcmd.cfg.fanin) != c.q.fanin) || (int'(qcmd.cfg.slots) != c.q.slots)
                  || (int'(qcmd.cfg.lines) != c.q.lines) || (int'(qcmd.cfg.op) != c.q.op)
                  || (int'(qcmd.cfg.typ) != c.q.typ) || (int'(qcmd.cfg.sat) != c.q.sat)
                  || (int'(qcmd.cfg.epoch) != c.q.epoch) || (int'(qcmd.cfg.dest) != c.q.dest)
                  || (int'(qcmd.cfg.credit_batch) != c.q.credit_batch)
                  || (int'(qcmd.cfg.up_credits) != c.q.up_credits)
                  || (int'(qcmd.cfg.line_base) != c.q.line_base)
                  || (int'(qcmd.cfg.ctx_base) != c.q.ctx_base)
                  || (int'(qcmd.cfg.guard_base) != c.q.guard_base)
                  || (int'(qcmd.cfg.ret_base) != c.q.ret_base)
                  || (int'(qcmd.cfg.local_gid) != c.q.local_gid)
                  || (qcmd.cfg.up_prefix != c.q.up_prefix)
                  || (int'(qcmd.cfg.up_plen) != c.q.up_plen)) begin
                fail($sformatf("%s: qcmd cfg %p", c.describe(), qcmd.cfg));
              end
            end
            6:
            if (qcmd.kind != QcmdClose)
              fail($sformatf("%s: qcmd kind %s", c.describe(), qcmd.kind.name()));
            default: begin
              if (qcmd.kind != QcmdReplay)
                fail($sformatf("%s: qcmd kind %s", c.describe(), qcmd.kind.name()));
              if (int'(qcmd.epoch) != c.q.epoch)
                fail($sformatf("%s: qcmd epoch %0d", c.describe(), qcmd.epoch));
            end
          endcase
        end
        unique case (qcmd.kind)
          QcmdOpen: begin
            qcmd_next_status = queue_open_flag[qcmd.qid] ? StatusQueueBusy : StatusOk;
            queue_open_flag[qcmd.qid] = 1'b1;
          end
          QcmdClose: begin
            qcmd_next_status = queue_open_flag[qcmd.qid] ? StatusOk : StatusQueueClosed;
            queue_open_flag[qcmd.qid] = 1'b0;
          end
          default: qcmd_next_status = queue_open_flag[qcmd.qid] ? StatusOk : StatusQueueClosed;
        endcase
        if (c.unit_decides) c.expected_status = qcmd_next_status;
        // Close and replay drain first, so they can take long
        qcmd_done_at = cyc + 1 +
            $urandom_range(qcmd.kind == QcmdOpen ? unit_delay_max : 4 * unit_delay_max);
      end
      if ((qcmd_done_at >= 0) && (cyc >= qcmd_done_at)) begin
        qcmd_done_valid  <= 1'b1;
        qcmd_done_status <= qcmd_next_status;
        qcmd_done_at = -1;
      end
      qcmd_ready <= ($urandom_range(99) < unit_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // GROUP AND CHILD TABLE MODEL
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      child_wr_ready <= 1'b0;
    end else begin
      if (child_wr_valid && child_wr_ready) begin
        tb_cmd c;
        c = current_cmd("unit request");
        if (c.opcode != 8) fail($sformatf("%s: unexpected child write", c.describe()));
        else if (c.n_child >= c.count) fail($sformatf("%s: extra child write", c.describe()));
        else begin
          if (int'(child_wr.idx) != c.base + c.n_child) begin
            fail($sformatf("%s: child %0d index %0d", c.describe(), c.n_child, child_wr.idx));
          end
          if (child_wr.sid != c.children[c.n_child]) begin
            fail($sformatf("%s: child %0d sid %h", c.describe(), c.n_child, child_wr.sid));
          end
        end
        c.n_child++;
      end
      if (grp_wr_valid) begin
        tb_cmd c;
        c = current_cmd("unit request");
        c.n_grp++;
        if (c.opcode != 8) fail($sformatf("%s: unexpected group write", c.describe()));
        else begin
          if (c.n_child != c.count)
            fail($sformatf("%s: group written after %0d children", c.describe(), c.n_child));
          if ((int'(grp_wr.gid) != c.gid) || (int'(grp_wr.grp.base) != c.base)
              || (int'(grp_wr.grp.count) != c.count)) begin
            fail($sformatf("%s: group write %p", c.describe(), grp_wr));
          end
        end
      end
      child_wr_ready <= ($urandom_range(99) < unit_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // COUNTER READ MODEL
  // ---------------------------------------------------------------------------
  int stat_rsp_at = -1;
  logic [CntW-1:0] stat_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_rd_ready  <= 1'b0;
      stat_rsp_valid <= 1'b0;
    end else begin
      stat_rsp_valid <= 1'b0;
      if (stat_rd_valid && stat_rd_ready) begin
        tb_cmd c;
        c = current_cmd("unit request");
        c.n_stat++;
        if (c.opcode != 10) fail($sformatf("%s: unexpected counter read", c.describe()));
        else if ((stat_rd.global_cnt != c.stat_global) || (int'(stat_rd.id) != c.stat_id)
                 || (!c.stat_global && (int'(stat_rd.qid) != c.stat_qid))) begin
          fail($sformatf("%s: counter read %p", c.describe(), stat_rd));
        end
        stat_next = {$urandom(), $urandom()};
        c.expected_data = 64'(stat_next);
        if (c.unit_decides) c.expected_status = StatusOk;
        stat_rsp_at = cyc + 1 + $urandom_range(unit_delay_max);
      end
      if ((stat_rsp_at >= 0) && (cyc >= stat_rsp_at)) begin
        stat_rsp_valid <= 1'b1;
        stat_rsp <= stat_next;
        stat_rsp_at = -1;
      end
      stat_rd_ready <= ($urandom_range(99) < unit_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // LOOKUP TRAFFIC AND VERSIONS
  // ---------------------------------------------------------------------------
  // Retire sources: a frame dropped or consumed in parse, a Replicate frame or local aggregate after
  // its last copy, and a pass-through frame that left on m_axis
  typedef enum int {
    ByParse,
    ByRepl,
    ByEmit
  } retire_src_e;

  typedef struct {
    bit ver;
    int unsigned retire_at;
    retire_src_e by;
  } frame_t;

  frame_t frames[$];
  int unsigned coincident = 0;  // cycles with an issue and all three retires on one version
  int old_zero_cyc = -1;
  int unsigned flip_cyc = 0;
  bit draining = 1'b0;
  bit drain_ver;
  int reclaim_done_at = -1;
  int acl_reclaim_done_at = -1;
  bit sid_reclaim_busy = 1'b0;
  bit acl_reclaim_busy = 1'b0;
  int unsigned reclaim_acl_first = 0;  // commits whose ACL reclaim finished before the SID one
  int unsigned reclaim_sid_first = 0;
  int unsigned reclaim_together = 0;
  int unsigned takes = 0;

  function automatic int count_ver(bit v);
    int n = 0;
    foreach (frames[i]) if (frames[i].ver == v) n++;
    return n;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      take_local_aggregate_valid <= 1'b0;
      retire_parse_valid <= 1'b0;
      retire_repl_valid <= 1'b0;
      retire_emit_valid <= 1'b0;
      sid_reclaim_done <= 1'b0;
      acl_reclaim_done <= 1'b0;
      frames.delete();
    end else begin
      // Version outputs move in the cycle after the pulse
      if (version != tb_version) fail($sformatf("version %0d, expected %0d", version, tb_version));
      if (live_ver != tb_version[0]) begin
        fail($sformatf("live version %0d after %0d commits", live_ver, tb_version));
      end
      if (commit_busy && !commit_open) fail("commit busy with no commit running");
      if (draining && !commit_busy) fail("commit not busy while draining");

      // Frames of the cycle that ended
      if (issue_valid && retire_parse_valid && retire_repl_valid && retire_emit_valid
          && (retire_parse_ver == issue_ver) && (retire_repl_ver == issue_ver)
          && (retire_emit_ver == issue_ver)) begin
        coincident++;
      end
      for (int i = frames.size() - 1; i >= 0; i--) begin
        if (frames[i].retire_at == 0) frames.delete(i);
      end
      if (issue_valid) begin
        frame_t f;
        f.ver = issue_ver;
        f.by = retire_src_e'($urandom_range(2));
        f.retire_at = cyc + 1 +
            (($urandom_range(99) < long_life_pct) ? long_life : $urandom_range(life_max));
        frames.push_back(f);
      end
      if (take_local_aggregate_valid) begin
        frame_t f;
        f.ver = take_local_aggregate_ver;
        f.by = ByRepl;
        f.retire_at = cyc + 1 +
            (($urandom_range(99) < long_life_pct) ? long_life : $urandom_range(life_max));
        frames.push_back(f);
        takes++;
      end

      // Commit pulse, drain and reclaim
      if (commit) begin
        tb_cmd c;
        c = current_cmd("commit pulse");
        c.n_commit++;
        if (c.opcode != 9) fail("commit pulse outside a commit command");
        c.expected_data = 64'(tb_version + 1);
        tb_version++;
        flip_cyc = cyc;
        draining = 1'b1;
        drain_ver = live_ver;
        old_zero_cyc = -1;
        between_commit_and_reclaim = 1'b1;
      end
      if (draining && (old_zero_cyc < 0) && (count_ver(drain_ver) == 0) && (cyc > flip_cyc)) begin
        old_zero_cyc = cyc;
      end
      if (acl_reclaim != sid_reclaim) fail("SID and ACL reclaims started apart");
      if (acl_reclaim) begin
        tb_cmd c;
        c = current_cmd("ACL reclaim");
        c.n_acl_reclaim++;
        acl_reclaim_busy = 1'b1;
        acl_free_deleted();
        acl_reclaim_done_at = cyc + $urandom_range(3 * unit_delay_max);
      end
      if (sid_reclaim) begin
        tb_cmd c;
        int ready_cyc;
        c = current_cmd("reclaim");
        c.n_reclaim++;
        sid_reclaim_busy = 1'b1;
        if (c.opcode != 9) fail("reclaim outside a commit command");
        if (!draining) fail("reclaim without a commit");
        if (count_ver(drain_ver) != 0) begin
          fail($sformatf(
               "reclaim with %0d frames of the old version in flight", count_ver(drain_ver)));
        end
        ready_cyc = (old_zero_cyc > int'(flip_cyc)) ? old_zero_cyc : int'(flip_cyc);
        if (int'(cyc) > ready_cyc + int'(ReclaimBound)) begin
          fail($sformatf("reclaim %0d cycles after the old version drained", int'(cyc) - ready_cyc
               ));
        end
        draining = 1'b0;
        reclaim_done_at = cyc + $urandom_range(3 * unit_delay_max);
      end
      if (sid_reclaim_done) sid_reclaim_busy = 1'b0;
      if (acl_reclaim_done) acl_reclaim_busy = 1'b0;
      if ((sid_reclaim_done || acl_reclaim_done) && !sid_reclaim_busy && !acl_reclaim_busy) begin
        if (sid_reclaim_done && acl_reclaim_done) reclaim_together++;
        else if (sid_reclaim_done) reclaim_acl_first++;
        else reclaim_sid_first++;
        between_commit_and_reclaim = 1'b0;
      end
      sid_reclaim_done <= 1'b0;
      acl_reclaim_done <= 1'b0;
      if ((reclaim_done_at >= 0) && (int'(cyc) >= reclaim_done_at)) begin
        sid_reclaim_done <= 1'b1;
        reclaim_done_at = -1;
      end
      if ((acl_reclaim_done_at >= 0) && (int'(cyc) >= acl_reclaim_done_at)) begin
        acl_reclaim_done <= 1'b1;
        acl_reclaim_done_at = -1;
      end

      // Drive the next cycle
      issue_valid <= init_done && ($urandom_range(99) < issue_pct);
      take_local_aggregate_valid <= init_done && ($urandom_range(99) < take_pct);
      retire_parse_valid <= 1'b0;
      retire_repl_valid <= 1'b0;
      retire_emit_valid <= 1'b0;
      begin
        bit took_parse, took_repl, took_emit;
        took_parse = 1'b0;
        took_repl  = 1'b0;
        took_emit  = 1'b0;
        foreach (frames[i]) begin
          if ((frames[i].retire_at != 0) && (frames[i].retire_at <= cyc)) begin
            if ((frames[i].by == ByParse) && !took_parse) begin
              took_parse = 1'b1;
              retire_parse_valid <= 1'b1;
              retire_parse_ver   <= frames[i].ver;
              frames[i].retire_at = 0;
            end else if ((frames[i].by == ByRepl) && !took_repl) begin
              took_repl = 1'b1;
              retire_repl_valid <= 1'b1;
              retire_repl_ver   <= frames[i].ver;
              frames[i].retire_at = 0;
            end else if ((frames[i].by == ByEmit) && !took_emit) begin
              took_emit = 1'b1;
              retire_emit_valid <= 1'b1;
              retire_emit_ver   <= frames[i].ver;
              frames[i].retire_at = 0;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  int unsigned next_tag = 16'h100;

  function automatic tb_cmd new_cmd(tb_kind_e k);
    tb_cmd c;
    c = new(k, 16'(next_tag));
    next_tag++;
    return c;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [127:0] rand128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic tb_cmd mk_sid(bit del, logic [63:0] prefix, int unsigned plen,
                                   int unsigned behav, logic [31:0] arg);
    tb_cmd c;
    c = new_cmd(del ? KindSidDel : KindSidAdd);
    c.prefix = prefix;
    c.plen = plen;
    c.behav = behav;
    c.arg = arg;
    c.encode();
    return c;
  endfunction

  function automatic logic [31:0] arg_of(int unsigned behav);
    unique case (behav)
      0: return 32'h0010_0608;
      1, 2: return 32'h0000_0008;
      default: return 32'h0;
    endcase
  endfunction

  // A valid SID prefix of the given length
  function automatic logic [63:0] rand_prefix(int unsigned plen);
    logic [63:0] p;
    p = rand64();
    if (plen < 64) p &= ~(64'hffff_ffff_ffff_ffff >> plen);
    return p;
  endfunction

  function automatic tb_cmd mk_sid_ok(bit del);
    int unsigned plen;
    int unsigned behav;
    plen  = $urandom_range(64, 16);
    behav = $urandom_range(3);
    return mk_sid(del, rand_prefix(plen), plen, behav, arg_of(behav));
  endfunction

  function automatic tb_qopen_t rand_qopen();
    tb_qopen_t   q;
    int unsigned need;
    q.qid = $urandom_range(NumQueues - 1);
    q.fanin = $urandom_range(MaxFanin, 1);
    q.lines = $urandom_range(32, 1);
    q.slots = $urandom_range(PoolLines / (3 + q.lines) < 256 ? PoolLines / (3 + q.lines) : 256, 2);
    q.op = $urandom_range(5);
    q.typ = $urandom_range(3);
    q.sat = (q.op == 0) ? $urandom_range(1) : 0;
    if (q.sat && (q.typ inside {0, 2})) begin
      while (q.slots * q.lines > 1024) q.slots = q.slots / 2;
      if (q.slots < 2) q.slots = 2;
    end
    q.epoch = $urandom_range(16'hffff);
    q.dest = $urandom_range(2);
    q.credit_batch = $urandom_range(q.slots / 2, 1);
    q.up_credits = $urandom_range(16'hffff);
    need = q.slots * (3 + q.lines);
    q.line_base = 4 * $urandom_range((PoolLines - need) / 4);
    q.ctx_base = $urandom_range(4096 - q.fanin);
    q.ret_base = $urandom_range(2048 - q.fanin);
    q.guard_base = (q.sat && (q.typ inside {0, 2})) ? $urandom_range(1024 - q.slots * q.lines) :
        $urandom_range(1023);
    q.local_gid = $urandom_range(255);
    q.up_plen = $urandom_range(64);
    q.up_prefix = rand64();
    return q;
  endfunction

  function automatic tb_cmd mk_qopen(tb_qopen_t q);
    tb_cmd c;
    c   = new_cmd(KindQueueOpen);
    c.q = q;
    c.encode();
    return c;
  endfunction

  function automatic tb_cmd mk_qclose(int unsigned qid, bit replay, int unsigned epoch);
    tb_cmd c;
    c = new_cmd(replay ? KindQueueReplay : KindQueueClose);
    c.q.qid = qid;
    c.q.epoch = epoch;
    c.encode();
    return c;
  endfunction

  function automatic tb_cmd mk_group(int unsigned gid, int unsigned base, int unsigned count);
    tb_cmd c;
    c = new_cmd(KindGroupSet);
    c.gid = gid;
    c.base = base;
    c.count = count;
    for (int i = 0; i < count; i++) c.children.push_back(rand128());
    c.encode();
    return c;
  endfunction

  function automatic tb_cmd mk_stat(int unsigned qid, int unsigned id, bit global_cnt);
    tb_cmd c;
    c = new_cmd(KindStatRead);
    c.stat_qid = qid;
    c.stat_id = id;
    c.stat_global = global_cnt;
    c.encode();
    return c;
  endfunction

  function automatic tb_cmd mk_acl_add(int unsigned rule, bit permit, logic [63:0] prefix,
                                       int unsigned plen, int unsigned qid_lo, int unsigned qid_hi,
                                       int unsigned pid_lo, int unsigned pid_hi);
    tb_cmd c;
    c = new_cmd(KindAclAdd);
    c.rule = rule;
    c.permit = permit;
    c.prefix = prefix;
    c.plen = plen;
    c.qid_lo = qid_lo;
    c.qid_hi = qid_hi;
    c.pid_lo = pid_lo;
    c.pid_hi = pid_hi;
    c.encode();
    return c;
  endfunction

  function automatic tb_cmd mk_acl_del(int unsigned rule);
    tb_cmd c;
    c = new_cmd(KindAclDel);
    c.rule = rule;
    c.encode();
    return c;
  endfunction

  // A valid rule; small index ranges make busy and missing indices common
  function automatic tb_cmd mk_acl_ok(bit del);
    int unsigned plen, qlo, plo;
    if (del) return mk_acl_del($urandom_range(15));
    plen = $urandom_range(64);
    qlo  = $urandom_range(255);
    plo  = $urandom_range(63);
    return mk_acl_add($urandom_range(15), 1'($urandom_range(1)), rand_prefix(plen), plen, qlo,
                      $urandom_range(255, qlo), plo, $urandom_range(63, plo));
  endfunction

  // The same command with another length: words are cut or padded to match the header
  function automatic tb_cmd relength(tb_cmd c, int unsigned length);
    c.kind   = KindRaw;
    c.length = length;
    while (c.words.size() > ((length == 0) ? 0 : length - 1)) void'(c.words.pop_back());
    while (c.words.size() < ((length == 0) ? 0 : length - 1)) c.words.push_back($urandom());
    return c;
  endfunction

  function automatic tb_cmd mk_raw(int unsigned opcode, int unsigned length);
    tb_cmd c;
    c = new_cmd(KindRaw);
    c.opcode = opcode;
    c.length = length;
    for (int i = 1; i < length; i++) c.words.push_back($urandom());
    return c;
  endfunction

  function automatic tb_cmd mk_random_ok();
    unique case ($urandom_range(
        9
    ))
      0: return mk_sid_ok(1'b0);
      1: return mk_sid_ok(1'b1);
      2: return mk_qopen(rand_qopen());
      3: return mk_qclose($urandom_range(NumQueues - 1), 1'b0, 0);
      4: return mk_qclose($urandom_range(NumQueues - 1), 1'b1, $urandom_range(16'hffff));
      5: begin
        int unsigned count, base;
        count = $urandom_range(($urandom_range(3) == 0) ? 64 : 4);
        base  = $urandom_range(2048 - count);
        return mk_group($urandom_range(255), base, count);
      end
      6: return new_cmd_commit();
      7: return mk_stat(0, $urandom_range(NumCnt - 1), 1'b1);
      8: begin
        int unsigned ids[12] = '{1, 3, 4, 6, 7, 10, 11, 12, 13, 14, 15, 17};
        return mk_stat($urandom_range(NumQueues - 1), ids[$urandom_range(11)], 1'b0);
      end
      default: return mk_acl_ok(1'($urandom_range(1)));
    endcase
  endfunction

  function automatic tb_cmd new_cmd_commit();
    tb_cmd c;
    c = new_cmd(KindCommit);
    c.encode();
    return c;
  endfunction

  // Every rejection, each alone
  task automatic submit_rejections();
    tb_qopen_t base_q;
    tb_qopen_t q;
    // Unknown opcodes, with and without words
    submit(mk_raw(0, 1));
    submit(mk_raw(11, 3));
    submit(mk_raw(12, 0));
    submit(mk_raw(15, 7));
    submit(mk_raw(13, 2));
    submit(mk_raw(14, 1));
    // Lengths other than the opcode's
    submit(relength(mk_sid_ok(1'b0), 4));
    submit(relength(mk_sid_ok(1'b0), 6));
    submit(relength(mk_sid_ok(1'b1), 5));
    submit(relength(mk_sid_ok(1'b1), 0));
    submit(relength(mk_acl_ok(1'b0), 2));
    submit(relength(mk_acl_ok(1'b0), 6));
    submit(relength(mk_acl_ok(1'b1), 1));
    submit(relength(mk_acl_ok(1'b1), 3));
    submit(relength(mk_qopen(rand_qopen()), 9));
    submit(relength(mk_qopen(rand_qopen()), 11));
    submit(relength(mk_qclose(1, 1'b0, 0), 1));
    submit(relength(mk_qclose(1, 1'b1, 5), 3));
    submit(relength(mk_group(3, 10, 2), 9));
    submit(relength(mk_group(3, 10, 2), 11));
    submit(relength(mk_group(3, 10, 0), 1));
    submit(relength(mk_group(3, 10, 0), 0));
    submit(relength(new_cmd_commit(), 2));
    submit(relength(new_cmd_commit(), 0));
    submit(relength(mk_stat(0, 0, 1'b1), 3));
    submit(relength(mk_stat(0, 0, 1'b1), 1));
    // SID parameters and argument layouts
    submit(mk_sid(1'b0, rand_prefix(15), 15, 0, arg_of(0)));
    submit(mk_sid(1'b0, rand_prefix(64), 65, 0, arg_of(0)));
    submit(mk_sid(1'b0, rand_prefix(64), 0, 1, arg_of(1)));
    submit(mk_sid(1'b0, rand_prefix(40) | 64'h1, 40, 2, arg_of(2)));
    submit(mk_sid(1'b0, rand_prefix(16) | 64'h0000_8000_0000_0000, 16, 3, arg_of(3)));
    submit(mk_sid(1'b1, rand_prefix(32) | 64'h100, 32, 0, 0));
    submit(mk_sid(1'b1, rand_prefix(64), 127, 0, 0));
    submit(mk_sid(1'b0, rand_prefix(48), 48, 0, 32'h0000_0608));
    submit(mk_sid(1'b0, rand_prefix(48), 48, 0, 32'h0010_0607));
    submit(mk_sid(1'b0, rand_prefix(48), 48, 1, 32'h0010_0608));
    submit(mk_sid(1'b0, rand_prefix(48), 48, 1, 32'h0000_0108));
    submit(mk_sid(1'b0, rand_prefix(48), 48, 2, 32'h0000_0007));
    submit(mk_sid(1'b0, rand_prefix(48), 48, 3, 32'h0000_0008));
    // ACL parameters, one wrong at a time, then the model answers busy and not found
    submit(mk_acl_add(20, 1'b1, 64'h2001_0db8_0000_0040, 58, 17, 17, 0, 7));  // valid
    submit(mk_acl_add(21, 1'b1, 64'h2001_0db8_0000_0040, 65, 17, 17, 0, 7));
    submit(mk_acl_add(21, 1'b1, 64'h2001_0db8_0000_0041, 58, 17, 17, 0, 7));
    submit(mk_acl_add(21, 1'b1, 64'h0000_0000_0000_0001, 0, 0, 255, 0, 63));
    submit(mk_acl_add(21, 1'b0, 64'h2001_0db8_0000_0040, 58, 18, 17, 0, 7));
    submit(mk_acl_add(21, 1'b0, 64'h2001_0db8_0000_0040, 58, 17, 17, 8, 7));
    submit(mk_acl_add(21, 1'b0, 64'h2001_0db8_0000_0040, 58, 17, 17, 0, 64));
    submit(mk_acl_add(21, 1'b0, 64'h2001_0db8_0000_0040, 58, 17, 17, 64, 255));
    submit(mk_acl_add(22, 1'b0, 64'h0, 0, 0, 255, 0, 63));  // valid at every limit
    submit(mk_acl_add(23, 1'b1, 64'hffff_ffff_ffff_ffff, 64, 255, 255, 63, 63));  // valid
    submit(mk_acl_add(20, 1'b1, 64'h2001_0db8_0000_0000, 48, 0, 0, 0, 0));
    submit(mk_acl_del(24));
    submit(mk_acl_del(22));
    submit(mk_acl_del(22));
    // Queue open, one parameter wrong at a time
    base_q = rand_qopen();
    base_q.qid = 3;
    base_q.fanin = 4;
    base_q.lines = 4;
    base_q.slots = 16;
    base_q.line_base = 0;
    base_q.credit_batch = 4;
    base_q.op = 0;
    base_q.typ = 0;
    base_q.sat = 1;
    base_q.dest = 1;
    base_q.up_plen = 64;
    base_q.guard_base = 1024 - 64;
    base_q.ctx_base = 4096 - 4;
    base_q.ret_base = 2048 - 4;
    submit(mk_qopen(base_q));  // valid at every limit
    q = base_q;
    q.qid = NumQueues;
    submit(mk_qopen(q));
    q = base_q;
    q.qid = 255;
    submit(mk_qopen(q));
    q = base_q;
    q.fanin = 0;
    submit(mk_qopen(q));
    q = base_q;
    q.fanin = MaxFanin + 1;
    q.ctx_base = 0;
    q.ret_base = 0;
    submit(mk_qopen(q));
    q = base_q;
    q.slots = 1;
    q.credit_batch = 1;
    submit(mk_qopen(q));
    q = base_q;
    q.slots = 257;
    q.lines = 1;
    q.sat = 0;
    submit(mk_qopen(q));
    q = base_q;
    q.lines = 0;
    submit(mk_qopen(q));
    q = base_q;
    q.lines = 33;
    q.slots = 2;
    q.credit_batch = 1;
    q.sat = 0;
    submit(mk_qopen(q));
    q = base_q;
    q.op = 6;
    q.sat = 0;
    submit(mk_qopen(q));
    q = base_q;
    q.op = 7;
    q.sat = 0;
    submit(mk_qopen(q));
    q = base_q;
    q.op = 1;
    q.sat = 1;
    submit(mk_qopen(q));
    q = base_q;
    q.dest = 3;
    submit(mk_qopen(q));
    q = base_q;
    q.credit_batch = 0;
    submit(mk_qopen(q));
    q = base_q;
    q.credit_batch = 9;
    submit(mk_qopen(q));
    q = base_q;
    q.line_base = PoolLines - 16 * 7 + 4;
    submit(mk_qopen(q));
    q = base_q;
    q.line_base = 2;
    submit(mk_qopen(q));
    q = base_q;
    q.ctx_base = 4096 - 3;
    submit(mk_qopen(q));
    q = base_q;
    q.ret_base = 2048 - 3;
    submit(mk_qopen(q));
    q = base_q;
    q.guard_base = 1024 - 63;
    submit(mk_qopen(q));
    q = base_q;
    q.typ = 2;
    q.guard_base = 1024 - 63;
    submit(mk_qopen(q));
    q = base_q;
    q.dest = 1;
    q.up_plen = 65;
    submit(mk_qopen(q));
    // Unsigned saturating lifts the guard limit, but every destination checks the prefix length
    q = base_q;
    q.qid = 5;
    q.typ = 1;
    q.guard_base = 1023;
    submit(mk_qopen(q));
    q = base_q;
    q.qid = 6;
    q.dest = 2;
    q.up_plen = 127;
    submit(mk_qopen(q));
    q = base_q;
    q.qid = 7;
    q.line_base = PoolLines - 16 * 7;
    q.slots = 16;
    submit(mk_qopen(q));
    // Close and replay
    submit(mk_qclose(NumQueues, 1'b0, 0));
    submit(mk_qclose(200, 1'b1, 9));
    // Group limits
    submit(mk_group(1, 2048 - 3, 4));
    submit(mk_group(2, 0, 65));
    submit(mk_group(2, 2047, 2));
    submit(mk_group(4, 2048 - 64, 64));  // valid at the limit
    // Counter ids and queues
    submit(mk_stat(0, 18, 1'b1));
    submit(mk_stat(0, 31, 1'b1));
    submit(mk_stat(0, 0, 1'b0));
    submit(mk_stat(0, 2, 1'b0));
    submit(mk_stat(NumQueues, 3, 1'b0));
    submit(mk_stat(NumQueues, 3, 1'b1));
    submit(mk_stat(NumQueues - 1, 17, 1'b0));
    // The queue model answers busy and closed
    submit(mk_qclose(9, 1'b0, 0));
    submit(mk_qclose(9, 1'b1, 3));
    q = base_q;
    q.qid = 9;
    submit(mk_qopen(q));
    submit(mk_qopen(q));
    // The SID model answers duplicate and not found
    begin
      tb_cmd a;
      a = mk_sid(1'b0, 64'hfc00_000a_0001_0017, 64, 0, arg_of(0));
      submit(a);
      submit(mk_sid(1'b0, 64'hfc00_000a_0001_0017, 64, 0, arg_of(0)));
      submit(mk_sid(1'b1, 64'hfc00_000a_0001_0000, 48, 0, 0));
      submit(mk_sid(1'b1, 64'hfc00_000a_0001_0017, 64, 0, 0));
    end
  endtask

  // Every command once with valid fields
  task automatic submit_decodes();
    tb_qopen_t q;
    submit(mk_sid(1'b0, 64'hfc00_000a_0001_0017, 64, 0, arg_of(0)));
    submit(mk_sid(1'b0, 64'hfc00_000a_0001_0018, 64, 1, arg_of(1)));
    submit(mk_sid(1'b0, 64'hfc00_000a_0001_0000, 48, 2, arg_of(2)));
    submit(mk_sid(1'b0, 64'hfc00_0000_0000_0000, 16, 3, arg_of(3)));
    submit(mk_sid(1'b1, 64'hfc00_000a_0001_0000, 48, 0, 0));
    submit(mk_acl_add(12, 1'b1, 64'h2001_0db8_0000_0040, 58, 17, 17, 0, 7));
    submit(mk_acl_del(12));
    q = rand_qopen();
    q.qid = 17;
    submit(mk_qopen(q));
    for (int i = 0; i < 20; i++) submit(mk_qopen(rand_qopen()));
    submit(mk_qclose(17, 1'b1, 2));
    submit(mk_qclose(17, 1'b0, 0));
    submit(mk_group(5, 0, 2));
    submit(mk_group(255, 1000, 0));
    submit(mk_group(0, 2048 - 64, 64));
    submit(new_cmd_commit());
    for (int i = 0; i < NumCnt; i++) submit(mk_stat($urandom_range(NumQueues - 1), i, 1'b1));
    submit(mk_stat(17, 3, 1'b0));
    submit(mk_stat(NumQueues - 1, 17, 1'b0));
    for (int i = 0; i < 40; i++) submit(mk_random_ok());
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int unsigned n_random;
    string mode;
    if (!$value$plusargs("test=%s", mode)) mode = "decode";
    test_name = mode;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    n_random = 300;
    void'($value$plusargs("n=%d", n_random));
    init_done = 1'b0;

    unique case (mode)
      "decode": begin
        submit_decodes();
      end
      "reject": begin
        table_full_pct = 0;
        submit_rejections();
      end
      "init": begin
        // Commands written before the end of the initialization walk
        init_cycles = 400;
        submit_decodes();
      end
      "commit": begin
        issue_pct = 70;
        take_pct = 10;
        life_max = 60;
        long_life_pct = 3;
        long_life = 300;
        for (int i = 0; i < 12; i++) begin
          submit(new_cmd_commit());
          submit(mk_sid_ok(1'b0));
          submit(mk_sid_ok(1'b0));
          submit(mk_group($urandom_range(255), $urandom_range(2000), 3));
          submit(new_cmd_commit());
          submit(new_cmd_commit());
          submit(mk_stat(0, 0, 1'b1));
        end
      end
      "acl": begin
        // Rule batches and commits under lookups and local aggregates, with the two reclaims
        // finishing in either order
        issue_pct = 50;
        take_pct = 10;
        life_max = 60;
        long_life_pct = 2;
        long_life = 300;
        for (int i = 0; i < 24; i++) begin
          int unsigned n;
          n = $urandom_range(6, 1);
          for (int k = 0; k < n; k++) submit(mk_acl_ok(1'($urandom_range(3) == 0)));
          if ($urandom_range(1) == 0) submit(mk_sid_ok(1'b0));
          submit(new_cmd_commit());
        end
      end
      "resfull": begin
        pop_pct = 2;
        for (int i = 0; i < 120; i++) begin
          if (i % 3 == 0) submit(mk_raw(0, 1));
          else submit(mk_random_ok());
        end
      end
      default: begin  // random
        issue_pct = 40;
        take_pct = 5;
        life_max = 80;
        long_life_pct = 1;
        gap_pct = 40;
        pop_pct = 30;
        for (int i = 0; i < n_random; i++) begin
          int unsigned pick;
          pick = $urandom_range(99);
          if (pick < 70) submit(mk_random_ok());
          else if (pick < 80) submit(mk_raw($urandom_range(15, 11), $urandom_range(6)));
          else if (pick < 90) submit(relength(mk_random_ok(), $urandom_range(12)));
          else submit(new_cmd_commit());
        end
      end
    endcase

    // One call site keeps the generated code small
    // The C helpers take at most 64 children
    foreach (all_cmds[i]) begin
      if ((all_cmds[i].kind != KindRaw) && (all_cmds[i].count <= MaxChildren)) begin
        check_c_packing(all_cmds[i]);
      end
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (init_cycles) begin
      @(posedge clk);
      if (cmdw_ready) fail("command FIFO popped during initialization");
    end
    init_done <= 1'b1;

    wait (pending_q.size() == 0);
    // Let the last frames of old versions retire
    issue_pct = 0;
    repeat (20) @(posedge clk);
    done = 1'b1;

    if (word_q.size() != 0) fail($sformatf("%0d command words left unread", word_q.size()));
    if ((mode == "commit") && (coincident == 0)) fail("no issue coincided with all three retires");
    if (mode == "acl") begin
      if (takes == 0) fail("no local aggregate taken in");
      if ((reclaim_acl_first == 0) || (reclaim_sid_first == 0)) begin
        fail($sformatf("reclaim orders not covered: ACL first %0d, SID first %0d",
                       reclaim_acl_first, reclaim_sid_first));
      end
      if (!status_seen.exists(StatusIndexBusy) || !status_seen.exists(StatusNotFound)) begin
        fail("ACL model never answered INDEX_BUSY and NOT_FOUND");
      end
    end
    if (mode == "reject") begin
      pna_status_e want[] = '{
          StatusBadOpcode,
          StatusBadLength,
          StatusBadParam,
          StatusBadArg,
          StatusIndexBusy,
          StatusDuplicate,
          StatusNotFound,
          StatusQueueBusy,
          StatusQueueClosed,
          StatusOk
      };
      foreach (want[i]) begin
        if (!status_seen.exists(want[i]))
          fail($sformatf("no result with status %s", want[i].name()));
      end
    end
    foreach (status_seen[st]) $display("status %s: %0d", st.name(), status_seen[st]);
    if (errors == 0) begin
      $display(
          "PASS %s commands=%0d results=%0d commits=%0d coincident=%0d takes=%0d reclaim order acl/sid/both=%0d/%0d/%0d packed=%0d cycles=%0d",
          test_name, all_cmds.size(), results_seen, tb_version, coincident, takes,
          reclaim_acl_first, reclaim_sid_first, reclaim_together, packed_checked, cyc);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "FAIL %s", test_name);
    end
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > watchdog) begin
      $display("FAIL %s: watchdog at cycle %0d, %0d commands outstanding", test_name, cyc,
               pending_q.size());
      $fatal(1, "FAIL %s: watchdog", test_name);
    end
  end

endmodule
