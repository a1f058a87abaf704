// Command descriptor of the table manager testbench, encoded from the command layout.

typedef enum int {
  KindRaw,
  KindSidAdd,
  KindSidDel,
  KindAclAdd,
  KindAclDel,
  KindQueueOpen,
  KindQueueClose,
  KindQueueReplay,
  KindGroupSet,
  KindCommit,
  KindStatRead
} tb_kind_e;

// Queue descriptor fields as the fabric manager writes them
typedef struct {
  int unsigned qid;
  int unsigned fanin;
  int unsigned slots;
  int unsigned lines;
  int unsigned op;
  int unsigned typ;
  int unsigned sat;
  int unsigned epoch;
  int unsigned dest;
  int unsigned credit_batch;
  int unsigned up_credits;
  int unsigned line_base;
  int unsigned ctx_base;
  int unsigned guard_base;
  int unsigned ret_base;
  int unsigned local_gid;
  logic [63:0] up_prefix;
  int unsigned up_plen;
} tb_qopen_t;

class tb_cmd;
  tb_kind_e kind;
  int unsigned opcode;
  int unsigned length;
  logic [15:0] tag;
  logic [31:0] words[$];

  // SID fields
  logic [63:0] prefix;
  int unsigned plen;
  int unsigned behav;
  logic [31:0] arg;

  // ACL fields (the source prefix and length are the SID fields)
  int unsigned rule;
  bit permit;
  int unsigned qid_lo;
  int unsigned qid_hi;
  int unsigned pid_lo;
  int unsigned pid_hi;

  // Queue fields (close and replay use qid and epoch)
  tb_qopen_t q;

  // Group fields
  int unsigned gid;
  int unsigned base;
  int unsigned count;
  logic [127:0] children[$];

  // Statistics fields
  int unsigned stat_qid;
  int unsigned stat_id;
  bit stat_global;

  // Filled in while the command runs
  bit unit_decides;
  pna_status_e expected_status;
  logic [63:0] expected_data;
  int n_sid;
  int n_acl;
  int n_acl_reclaim;
  int n_qcmd;
  int n_stat;
  int n_child;
  int n_grp;
  int n_commit;
  int n_reclaim;

  function new(tb_kind_e kind_i, logic [15:0] tag_i);
    kind = kind_i;
    tag = tag_i;
    expected_data = '0;
  endfunction

  function logic [31:0] header();
    return {opcode[3:0], length[11:0], tag};
  endfunction

  // Words after the header, from the fields of the command layout
  function void encode();
    words.delete();
    unique case (kind)
      KindSidAdd: begin
        opcode = 1;
        words.push_back(prefix[63:32]);
        words.push_back(prefix[31:0]);
        words.push_back({22'd0, behav[1:0], 1'b0, plen[6:0]});
        words.push_back(arg);
      end
      KindSidDel: begin
        opcode = 2;
        words.push_back(prefix[63:32]);
        words.push_back(prefix[31:0]);
        words.push_back({25'd0, plen[6:0]});
      end
      KindAclAdd: begin
        opcode = 3;
        words.push_back({9'd0, plen[6:0], 7'd0, permit, rule[7:0]});
        words.push_back(prefix[63:32]);
        words.push_back(prefix[31:0]);
        words.push_back({pid_hi[7:0], pid_lo[7:0], qid_hi[7:0], qid_lo[7:0]});
      end
      KindAclDel: begin
        opcode = 4;
        words.push_back({24'd0, rule[7:0]});
      end
      KindQueueOpen: begin
        opcode = 5;
        words.push_back({7'd0, q.slots[8:0], 1'b0, q.fanin[6:0], q.qid[7:0]});
        words.push_back(
            {q.epoch[15:0], 1'b0, q.sat[0], q.typ[1:0], 1'b0, q.op[2:0], 2'd0, q.lines[5:0]});
        words.push_back({q.up_credits[15:0], q.credit_batch[7:0], 6'd0, q.dest[1:0]});
        words.push_back({4'd0, q.ctx_base[11:0], 4'd0, q.line_base[11:0]});
        words.push_back({5'd0, q.ret_base[10:0], 6'd0, q.guard_base[9:0]});
        words.push_back({24'd0, q.local_gid[7:0]});
        words.push_back(q.up_prefix[63:32]);
        words.push_back(q.up_prefix[31:0]);
        words.push_back({25'd0, q.up_plen[6:0]});
      end
      KindQueueClose: begin
        opcode = 6;
        words.push_back({24'd0, q.qid[7:0]});
      end
      KindQueueReplay: begin
        opcode = 7;
        words.push_back({q.epoch[15:0], 8'd0, q.qid[7:0]});
      end
      KindGroupSet: begin
        opcode = 8;
        words.push_back({5'd0, base[10:0], 1'b0, count[6:0], gid[7:0]});
        foreach (children[i]) begin
          words.push_back(children[i][127:96]);
          words.push_back(children[i][95:64]);
          words.push_back(children[i][63:32]);
          words.push_back(children[i][31:0]);
        end
      end
      KindCommit: opcode = 9;
      KindStatRead: begin
        opcode = 10;
        words.push_back({15'd0, stat_global, 3'd0, stat_id[4:0], stat_qid[7:0]});
      end
      default: ;  // raw words are set by the test
    endcase
    if (kind != KindRaw) length = words.size() + 1;
  endfunction

  // Status that the command layout rules give; unit_decides marks a pass to a unit
  function void judge(int unsigned num_queues, int unsigned pool_lines, int unsigned max_fanin);
    int unsigned exp_len;
    logic [31:0] w1;
    unit_decides = 1'b0;
    expected_status = StatusOk;
    w1 = (words.size() > 0) ? words[0] : 32'd0;
    unique case (opcode)
      1: exp_len = 5;
      2: exp_len = 4;
      3: exp_len = 5;
      4: exp_len = 2;
      5: exp_len = 10;
      6: exp_len = 2;
      7: exp_len = 2;
      8: exp_len = 2 + 4 * w1[14:8];
      9: exp_len = 1;
      10: exp_len = 2;
      default: exp_len = 0;
    endcase
    if ((opcode == 0) || (opcode > 10)) begin
      expected_status = StatusBadOpcode;
      return;
    end
    if ((opcode == 8) && (length < 2)) begin
      expected_status = StatusBadLength;
      return;
    end
    if (length != exp_len) begin
      expected_status = StatusBadLength;
      return;
    end
    unique case (opcode)
      1, 2: begin
        logic [63:0] host;
        int unsigned wplen;
        logic [63:0] wprefix;
        wprefix = {words[0], words[1]};
        wplen = words[2][6:0];
        host = (wplen >= 64) ? 64'd0 : (64'hffff_ffff_ffff_ffff >> wplen);
        if ((wplen < 16) || (wplen > 64) || ((wprefix & host) != 0)) begin
          expected_status = StatusBadParam;
        end else if (opcode == 1) begin
          logic [31:0] want;
          unique case (words[2][9:8])
            2'd0: want = 32'h0010_0608;
            2'd1, 2'd2: want = 32'h0000_0008;
            default: want = 32'h0000_0000;
          endcase
          if (words[3] != want) expected_status = StatusBadArg;
          else unit_decides = 1'b1;
        end else begin
          unit_decides = 1'b1;
        end
      end
      3: begin
        logic [63:0] host;
        int unsigned wplen;
        logic [63:0] wprefix;
        logic [31:0] w4;
        wprefix = {words[1], words[2]};
        wplen = words[0][22:16];
        w4 = words[3];
        host = (wplen >= 64) ? 64'd0 : (64'hffff_ffff_ffff_ffff >> wplen);
        if ((wplen > 64) || ((wprefix & host) != 0) || (w4[7:0] > w4[15:8])
            || (w4[23:16] > w4[31:24]) || (w4[31:24] > 63)) begin
          expected_status = StatusBadParam;
        end else begin
          unit_decides = 1'b1;
        end
      end
      4: unit_decides = 1'b1;
      5: begin
        bit ok;
        bit signed_sat;
        ok = (q.qid < num_queues);
        ok &= (q.fanin >= 1) && (q.fanin <= max_fanin);
        ok &= (q.slots >= 2) && (q.slots <= 256);
        ok &= (q.lines >= 1) && (q.lines <= 32);
        ok &= (q.op <= 5);
        ok &= !q.sat[0] || (q.op == 0);
        ok &= (q.dest <= 2);
        ok &= (q.credit_batch >= 1) && (q.credit_batch <= q.slots / 2);
        ok &= (q.line_base + q.slots * (3 + q.lines) <= pool_lines);
        ok &= (q.line_base % 4 == 0);
        ok &= (q.ctx_base + q.fanin <= 4096);
        ok &= (q.ret_base + q.fanin <= 2048);
        signed_sat = q.sat[0] && ((q.typ == 0) || (q.typ == 2));
        ok &= !signed_sat || (q.guard_base + q.slots * q.lines <= 1024);
        ok &= (q.up_plen <= 64);
        if (!ok) expected_status = StatusBadParam;
        else unit_decides = 1'b1;
      end
      6, 7: begin
        if (q.qid >= num_queues) expected_status = StatusBadParam;
        else unit_decides = 1'b1;
      end
      8: begin
        if ((count > 64) || (base + count > 2048)) expected_status = StatusBadParam;
      end
      9: ;
      10: begin
        bit qcnt;
        qcnt = stat_id inside {1, 3, 4, 6, 7, 10, 11, 12, 13, 14, 15, 17};
        if (stat_id >= 18) expected_status = StatusBadParam;
        else if (!stat_global && (!qcnt || (stat_qid >= num_queues))) begin
          expected_status = StatusBadParam;
        end else begin
          unit_decides = 1'b1;
        end
      end
      default: ;
    endcase
  endfunction

  function bit rejected();
    return !unit_decides && (expected_status != StatusOk);
  endfunction

  function string describe();
    return $sformatf("%s opcode=%0d length=%0d tag=%h", kind.name(), opcode, length, tag);
  endfunction
endclass
