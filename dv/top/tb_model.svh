typedef class tb_probe;

// EXPECTED OUTPUT FRAMES
typedef enum int {
  ExpPass,
  ExpAgg,
  ExpRepl,
  ExpCredit
} tb_exp_kind_e;

class tb_exp;
  bytes_t frame;
  tb_exp_kind_e kind;
  bit optional;
  int qid = -1;
  int slot = -1;
  int epoch = 0;
  longint unsigned in_last_cycle;  // last input beat of the frame that produced it
  int src_index = -1;  // input frame number
  bit seen = 0;
  longint unsigned out_first_cycle;
  tb_probe probe;
endclass

// Copies of one replicated frame, sent in child order
class tb_repl_src;
  tb_exp copies[$];
  tb_exp copies_alt[$];  // copies under the other table version, inside a commit
  int version_used = -1;  // 0 old, 1 new, -1 not known
  int window;
  longint unsigned first_cycle;
  int next = 0;
  int qid = -1;  // local aggregate of this queue, or -1 for an ingress Replicate frame
  int generation = 0;  // of the queue when the aggregate was made
  bit optional = 0;
  bit entered = 0;  // local aggregate seen starting its first copy, so it is in the replica buffer
  int src_index;
  tb_probe probe;
endclass

// Contribution that one version combines and the other drops or replicates
class tb_probe;
  int src_index;
  int window;
  longint unsigned first_cycle;
  int qid;
  int pid;
  int accept_version;  // version in which it is combined
  bit is_acl;  // the ACL result differs; otherwise the SID moves between REDUCE and REPLICATE
  tb_exp agg;
  tb_repl_src repl;  // copies in the other version
  int saved_ptr;
  int saved_seq;
  int saved_used;
  bit seen_agg = 0;
  bit seen_repl = 0;
  int version_used = -1;
endclass

// Packet whose SID result differs between the two live table versions
class tb_amb;
  int src_index;
  int window;  // commit that was in flight
  longint unsigned first_cycle;
  bit [127:0] da;
  bit pass_old;  // passes through under the old version
  bit pass_new;
  tb_exp exp;  // pass-through entry, null when neither version passes it
endclass

// SID TABLE
class tb_sid_table;
  int behav[bit [70:0]];  // key: {length, prefix bits 127:64}

  function tb_sid_table copy();
    tb_sid_table c = new;
    c.behav = behav;
    return c;
  endfunction

  static function bit [70:0] key(bit [63:0] prefix, int plen);
    bit [63:0] mask = '0;
    for (int k = 0; k < plen; k++) mask[63-k] = 1'b1;
    return {7'(plen), prefix & mask};
  endfunction

  function bit exists(bit [63:0] prefix, int plen);
    return behav.exists(key(prefix, plen));
  endfunction

  // longest prefix match; -1 when nothing matches
  function int lookup(bit [63:0] addr);
    for (int plen = 64; plen >= 16; plen--) begin
      bit [70:0] k = key(addr, plen);
      if (behav.exists(k)) return behav[k];
    end
    return -1;
  endfunction
endclass

// ACL RULE
class tb_acl_rule;
  bit permit;
  bit [63:0] prefix;
  int plen;
  int qid_lo;
  int qid_hi;
  int pid_lo;
  int pid_hi;

  function bit match(bit [63:0] sa, int qid, int pid);
    bit [63:0] mask = prefix_mask(plen) >> 64;
    return (sa & mask) == (prefix & mask) && qid >= qid_lo && qid <= qid_hi && pid >= pid_lo && pid <= pid_hi;
  endfunction
endclass

// SLOT AND QUEUE MODELS
class tb_slot;
  int count = 0;
  longint lanes[];
endclass

class tb_queue;
  tb_qcfg cfg;
  bit open = 0;
  bit latched = 0;
  bit busy = 0;  // close, replay or open issued and not yet returned
  longint busy_end = -1;  // cycle its result was read
  int epoch = 0;
  int prev_epoch = -1;
  int exp_seq[64];
  int used[64];  // accepted contributions per producer in this epoch, not wrapped
  int ptr[64];
  tb_slot slots[int];
  int completed = 0;  // slots completed in this epoch that may be emitted
  int frees = 0;  // slots seen leaving in this epoch
  int frees_known = 0;  // slots a test knows are free although their aggregates have not left
  int parent_avail = 0;  // up_credits plus every accepted parent credit of this epoch
  int agg_seen = 0;
  tb_exp agg_q[$];  // aggregates (or local aggregates) not yet seen, in slot order
  int credit_seen[64];  // credit packets seen this epoch, per producer
  bit new_epoch_seen[64];
  longint late_latch_cycle = -1;  // tlast of a contribution that latches the queue late
  int opened_count = 0;
  bit [127:0] ret_sid[64];
  bit probe_pending = 0;  // a probe of this queue is not settled yet
  bit drain_held = 0;  // set by a test that holds the queue's drain: contributions now are dropped
  int local_new_window = -1;  // last commit in which a local aggregate of this queue used the new group

  // a credit packet seen means the granted count has already grown
  function int g_lo();
    int jobs = (frees + frees_known) / cfg.cbatch;
    for (int p = 0; p < cfg.fanin; p++) if (credit_seen[p] > jobs) jobs = credit_seen[p];
    return cfg.slots + cfg.cbatch * jobs;
  endfunction

  function int g_hi();
    return cfg.slots + cfg.cbatch * (completed / cfg.cbatch);
  endfunction

  int generation = 0;  // counts opens and replays

  function void restart(int new_epoch);
    generation++;
    prev_epoch = epoch;
    epoch = new_epoch;
    latched = 0;
    for (int p = 0; p < 64; p++) begin
      exp_seq[p] = 0;
      used[p] = 0;
      ptr[p] = 0;
      new_epoch_seen[p] = 0;
      credit_seen[p] = 0;
    end
    slots.delete();
    completed = 0;
    frees = 0;
    frees_known = 0;
    parent_avail = cfg.up_credits;
    agg_seen = 0;
    agg_q.delete();
    late_latch_cycle = -1;
  endfunction
endclass

typedef class tb_model;

// Input frame with its acceptance times
class tb_in_frame;
  bytes_t frame;
  int index;
  int producer_key = -1;  // qid * 64 + pid of a producer that counts this frame as sent
  longint unsigned first_cycle;
  longint unsigned last_cycle;
endclass

// REFERENCE MODEL
class tb_model;
  int num_queues;
  int pool_lines;
  int max_fanin;

  // report
  int errors = 0;
  string first_error = "";
  longint unsigned cycle = 0;
  int max_errors_printed = 30;

  // tables
  tb_sid_table sid_live;
  tb_sid_table sid_pend;
  tb_sid_table sid_next;  // snapshot taken at a commit in flight
  int grp_base_live[256];
  int grp_cnt_live[256];
  int grp_base_pend[256];
  int grp_cnt_pend[256];
  int grp_base_next[256];
  int grp_cnt_next[256];
  bit [127:0] child[2048];
  bit commit_window = 0;
  int version = 0;
  int cmd_version = 0;  // version counted at command issue

  // queues: traffic view, and the command view used for result statuses
  tb_queue queues[256];
  bit cmd_open[256];
  int cmd_epoch[256];  // epoch after the queue commands issued so far
  int ret_owner_q[bit [127:0]];
  int ret_owner_p[bit [127:0]];

  // registers as the engine should see them
  bit [127:0] reg_src_addr = '0;
  bit [47:0] reg_eth_dst = '0;
  bit [47:0] reg_eth_src = '0;
  bit [7:0] reg_hop_limit = 8'd64;

  // expected outputs
  tb_exp pass_q[$];
  tb_repl_src repl_q[$];
  tb_amb amb_q[$];

  // counters: global and per queue, as ranges
  longint cnt_lo[NumCnt];
  longint cnt_hi[NumCnt];
  longint qcnt_lo[256][NumCnt];
  longint qcnt_hi[256][NumCnt];

  int in_frames = 0;
  bit optional_mode = 0;  // aggregates made now may or may not leave
  bit verbose = 0;

  // ACL: traffic view (live, and the snapshot taken at a commit in flight) and command view (pending, and
  // the indices deleted since the last commit)
  tb_acl_rule acl_live[256];
  tb_acl_rule acl_pend[256];
  tb_acl_rule acl_next[256];
  bit acl_dirty[256];

  // first matching rule of one version; no match denies
  function bit acl_permit(ref tb_acl_rule rules[256], input bit [63:0] sa, input int qid,
                          input int pid);
    for (int i = 0; i < 256; i++)
    if (rules[i] != null && rules[i].match(sa, qid, pid)) return rules[i].permit;
    return 0;
  endfunction

  function int acl_rule_count(ref tb_acl_rule rules[256]);
    int n = 0;
    foreach (rules[i]) if (rules[i] != null) n++;
    return n;
  endfunction

  int late_window = 21;  // cycles after a late length error in which the latch may not be seen yet
  bit ignore_repl_order = 0;

  function new(int num_queues, int pool_lines, int max_fanin);
    this.num_queues = num_queues;
    this.pool_lines = pool_lines;
    this.max_fanin  = max_fanin;
    reset();
  endfunction

  function void error(string msg);
    errors++;
    if (first_error == "") first_error = msg;
    if (errors <= max_errors_printed) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Engine reset: everything is cleared, and frames in flight are lost.
  function void reset();
    sid_live = new;
    sid_pend = new;
    sid_next = null;
    commit_window = 0;
    version = 0;
    cmd_version = 0;
    for (int i = 0; i < 256; i++) begin
      acl_live[i] = null;
      acl_pend[i] = null;
      acl_next[i] = null;
      acl_dirty[i] = 0;
    end
    for (int g = 0; g < 256; g++) begin
      grp_base_live[g] = 0;
      grp_cnt_live[g]  = 0;
      grp_base_pend[g] = 0;
      grp_cnt_pend[g]  = 0;
    end
    for (int q = 0; q < 256; q++) begin
      recent[q].delete();
      queues[q] = new;
      queues[q].cfg = new;
      cmd_open[q] = 0;
      cmd_epoch[q] = -1;
      for (int id = 0; id < NumCnt; id++) begin
        qcnt_lo[q][id] = 0;
        qcnt_hi[q][id] = 0;
      end
    end
    for (int id = 0; id < NumCnt; id++) begin
      cnt_lo[id] = 0;
      cnt_hi[id] = 0;
    end
    ret_owner_q.delete();
    ret_owner_p.delete();
    pass_q.delete();
    repl_q.delete();
    amb_q.delete();
    repl_amb_q.delete();
    probes.delete();
    probes_done.delete();
    rollback_q.delete();
    reg_hop_limit = 8'd64;
    reg_src_addr  = '0;
    reg_eth_dst   = '0;
    reg_eth_src   = '0;
  endfunction

  // COUNTERS
  function void count(int id, int qid = -1, int amount = 1);
    cnt_lo[id] += amount;
    cnt_hi[id] += amount;
    if (qid >= 0 && cnt_per_queue(id)) begin
      qcnt_lo[qid][id] += amount;
      qcnt_hi[qid][id] += amount;
    end
  endfunction

  // A frame is classified when its last beat is in, but the engine decides it up to about 20 cycles
  // after its first beat; a queue command written meanwhile can still turn it into ErrInactive or,
  // after a quick reopen, ErrStale.
  typedef struct {
    longint unsigned cycle;
    int id;
  } tb_recent_t;
  tb_recent_t recent[256][$];
  int decision_window = 40;

  function void count_recent(int id, int qid, longint unsigned last_cycle);
    tb_recent_t r;
    count(id, qid);
    if (qid < 0) return;
    r.cycle = last_cycle;
    r.id = id;
    recent[qid].push_back(r);
    while (recent[qid].size() > 0 && recent[qid][0].cycle + decision_window < last_cycle)
    void'(recent[qid].pop_front());
  endfunction

  function void queue_cmd_issued(int qid);
    foreach (recent[qid][i]) begin
      if (recent[qid][i].cycle + decision_window >= cycle) begin
        cnt_lo[recent[qid][i].id]--;
        qcnt_lo[qid][recent[qid][i].id]--;
        // dropped while the queue drains, or after a quick reopen at the new epoch
        count_maybe(CntErrInactive, qid);
        count_maybe(CntErrStale, qid);
      end
    end
    recent[qid].delete();
  endfunction

  // one of several counters, not known which
  function void count_maybe(int id, int qid = -1);
    cnt_hi[id]++;
    if (qid >= 0 && cnt_per_queue(id)) qcnt_hi[qid][id]++;
  endfunction

  // COMMANDS AT ISSUE: expected status
  function void issue_cmd(tb_cmd c);
    c.exp_status = StatusOk;
    c.alt_status = -1;
    c.check_data = 0;
    // opcode and length before any field, fields and ARG layout before the tables
    if (c.opcode_override >= 0 && (c.opcode_override < 1 || c.opcode_override > 10)) begin
      c.exp_status = StatusBadOpcode;
      return;
    end
    if (c.opcode_override >= 0 && c.opcode_override != c.opcode)
      error($sformatf("TB: '%s' is written with the opcode of another command", c.text));
    if (sent_len(c) != expected_len(c)) begin
      c.exp_status = StatusBadLength;
      return;
    end
    case (c.opcode)
      OpcSidAdd: begin
        bit [63:0] pfx = c.prefix[127:64];
        // only address bits 127:64 are carried by the command
        if (c.plen < 16 || c.plen > 64 || ((c.prefix & ~prefix_mask(c.plen)) >> 64) != 0)
          c.exp_status = StatusBadParam;
        else if (c.layout != layout_of(c.behav)) c.exp_status = StatusBadArg;
        else if (sid_pend.exists(pfx, c.plen)) c.exp_status = StatusDuplicate;
        else if (sid_pend.behav.size() >= NumPrefixes) c.exp_status = StatusTableFull;
        else sid_pend.behav[tb_sid_table::key(pfx, c.plen)] = c.behav;
      end
      OpcSidDel: begin
        bit [63:0] pfx = c.prefix[127:64];
        if (c.plen < 16 || c.plen > 64 || ((c.prefix & ~prefix_mask(c.plen)) >> 64) != 0)
          c.exp_status = StatusBadParam;
        else if (!sid_pend.exists(pfx, c.plen)) c.exp_status = StatusNotFound;
        else sid_pend.behav.delete(tb_sid_table::key(pfx, c.plen));
      end
      OpcAclAdd: begin
        if (c.plen > 64 || ((c.prefix & ~prefix_mask(c.plen)) >> 64) != 0 || c.qid_lo > c.qid_hi ||
            c.pid_lo > c.pid_hi || c.pid_hi > 63)
          c.exp_status = StatusBadParam;
        else if (acl_pend[c.rule] != null || acl_dirty[c.rule]) c.exp_status = StatusIndexBusy;
        else begin
          tb_acl_rule r = new;
          r.permit = c.permit;
          r.prefix = c.prefix[127:64];
          r.plen = c.plen;
          r.qid_lo = c.qid_lo;
          r.qid_hi = c.qid_hi;
          r.pid_lo = c.pid_lo;
          r.pid_hi = c.pid_hi;
          acl_pend[c.rule] = r;
        end
      end
      OpcAclDel: begin
        if (acl_pend[c.rule] == null) c.exp_status = StatusNotFound;
        else begin
          acl_pend[c.rule]  = null;
          acl_dirty[c.rule] = 1;
        end
      end
      OpcQueueOpen: begin
        tb_qcfg q = c.cfg;
        if (q.qid >= num_queues || q.fanin < 1 || q.fanin > max_fanin || q.slots < 2 ||
            q.slots > 256 || q.bytes < 64 || q.bytes > 2048 || q.bytes % 64 != 0 || q.op > 5 ||
            (q.sat && q.op != OpSum) || q.dest > 2 || q.cbatch < 1 || q.cbatch > q.slots / 2 ||
            q.line_base + q.slots * q.slot_lines() > pool_lines || q.line_base % 4 != 0 ||
            q.ctx_base + q.fanin > NumCtx || q.ret_base + q.fanin > NumChildren ||
            (q.signed_sat() && q.guard_base + q.slots * q.lines() > GuardLines) ||
            q.up_plen > 64)
          c.exp_status = StatusBadParam;
        else if (cmd_open[q.qid]) c.exp_status = StatusQueueBusy;
        else begin
          cmd_open[q.qid] = 1;
          cmd_epoch[q.qid] = q.epoch & 16'hffff;
          queues[q.qid].busy = 1;
        end
      end
      OpcQueueClose, OpcQueueReplay: begin
        if (c.cfg.qid >= num_queues) c.exp_status = StatusBadParam;
        else if (!cmd_open[c.cfg.qid]) c.exp_status = StatusQueueClosed;
        else if (c.opcode == OpcQueueReplay && (c.cfg.epoch & 16'hffff) == cmd_epoch[c.cfg.qid])
          c.exp_status = StatusBadParam;
        else if (c.opcode == OpcQueueClose) cmd_open[c.cfg.qid] = 0;
        else cmd_epoch[c.cfg.qid] = c.cfg.epoch & 16'hffff;
        if (c.exp_status == StatusOk) begin
          // complete but unsent slots may be discarded by the drain
          tb_queue q = queues[c.cfg.qid];
          queue_cmd_issued(c.cfg.qid);
          q.busy = 1;
          foreach (q.agg_q[i]) q.agg_q[i].optional = 1;
          foreach (repl_q[i])
          if (repl_q[i].qid == q.cfg.qid && repl_q[i].next == 0 && !repl_q[i].entered)
            repl_q[i].optional = 1;
        end
      end
      OpcGroupSet: begin
        int count = group_count(c);
        if (count > MaxChildren || c.child_base + count > NumChildren || c.gid > 255)
          c.exp_status = StatusBadParam;
        else begin
          foreach (c.children[i]) child[c.child_base+i] = c.children[i];
          grp_base_pend[c.gid] = c.child_base;
          grp_cnt_pend[c.gid]  = count;
        end
      end
      OpcCommit: begin
        commit_log.push_back($sformatf("commit written by cycle %0d", cycle));
        cmd_version++;
        c.check_data = 1;
        c.exp_data = cmd_version;
        sid_next = sid_pend.copy();
        sid_pend = sid_pend.copy();
        grp_base_next = grp_base_pend;
        grp_cnt_next = grp_cnt_pend;
        acl_next = acl_pend;
        // commands behind the commit run after its result, when the deleted indices are free again
        foreach (acl_dirty[i]) acl_dirty[i] = 0;
        commit_window = 1;
        foreach (repl_q[i]) if (repl_q[i].qid >= 0) local_alt(repl_q[i]);
      end
      OpcStatRead: begin
        if (c.stat_id >= NumCnt || (!c.stat_global && (c.cfg.qid >= num_queues || !cnt_per_queue(
                c.stat_id
            ))))
          c.exp_status = StatusBadParam;
      end
      default: c.exp_status = StatusBadOpcode;
    endcase
  endfunction

  // count field of a group_set as encoded
  function int group_count(tb_cmd c);
    return ((c.count_override >= 0) ? c.count_override : c.children.size()) & 'h7f;
  endfunction

  // length field as written: the override, or the words the descriptor holds
  function int sent_len(tb_cmd c);
    if (c.len_override >= 0) return c.len_override & 'hfff;
    if (c.opcode == OpcGroupSet) return CmdLenGroupSetBase + 4 * c.children.size();
    return expected_len(c);
  endfunction

  // length that the opcode takes; a group_set's follows its count field
  function int expected_len(tb_cmd c);
    case (c.opcode)
      OpcSidAdd: return CmdLenSidAdd;
      OpcSidDel: return CmdLenSidDel;
      OpcAclAdd: return CmdLenAclAdd;
      OpcAclDel: return CmdLenAclDel;
      OpcQueueOpen: return CmdLenQueueOpen;
      OpcQueueClose: return CmdLenQueueClose;
      OpcQueueReplay: return CmdLenQueueReplay;
      OpcGroupSet: return CmdLenGroupSetBase + 4 * group_count(c);
      OpcCommit: return CmdLenCommit;
      default: return CmdLenStatRead;
    endcase
  endfunction

  function tb_layout_t layout_of(int behav);
    tb_layout_t l;
    case (behav)
      BehavReduce: l = '{8, 6, 16, 0};
      BehavReplicate, BehavCredit: l = '{8, 0, 0, 0};
      default: l = '{0, 0, 0, 0};
    endcase
    return l;
  endfunction

  // COMMANDS AT RESULT: effects that happen when the command executes
  function void cmd_done(tb_cmd c);
    if (c.got_status != StatusOk) return;
    case (c.opcode)
      OpcQueueOpen: begin
        tb_queue q = queues[c.cfg.qid];
        int closed_epoch = q.epoch;
        q.busy_end = cycle;
        q.cfg = c.cfg.copy();
        q.open = 1;
        q.busy = 0;
        q.opened_count++;
        q.epoch = c.cfg.epoch;
        q.restart(c.cfg.epoch);
        // credit packets of a closed incarnation that were already on their way may still follow
        q.prev_epoch = (q.opened_count > 1) ? closed_epoch : -1;
        for (int p = 0; p < q.cfg.fanin; p++) begin
          q.ret_sid[p] = child[q.cfg.ret_base+p];
          ret_owner_q[q.ret_sid[p]] = c.cfg.qid;
          ret_owner_p[q.ret_sid[p]] = p;
        end
      end
      OpcQueueReplay: begin
        tb_queue q = queues[c.cfg.qid];
        q.busy_end = cycle;
        if (verbose)
          $display(
              "NOTE cycle %0d: replay of q%0d to epoch %0d returned", cycle, c.cfg.qid, c.cfg.epoch
          );
        drop_optional(q);
        q.restart(c.cfg.epoch);
        q.busy = 0;
      end
      OpcQueueClose: begin
        tb_queue q = queues[c.cfg.qid];
        q.busy_end = cycle;
        drop_optional(q);
        q.generation++;
        q.open = 0;
        q.busy = 0;
        q.latched = 0;
      end
      OpcCommit: begin
        commit_log.push_back($sformatf("commit result read at cycle %0d", cycle));
        sid_live = sid_next;
        grp_base_live = grp_base_next;
        grp_cnt_live = grp_cnt_next;
        acl_live = acl_next;
        commit_window = 0;
        version++;
        // the result waits for every local aggregate of the old version, so one not seen yet takes the new
        foreach (repl_q[i])
        if (repl_q[i].qid >= 0 && repl_q[i].next == 0 && repl_q[i].copies_alt.size() > 0) begin
          repl_q[i].copies = repl_q[i].copies_alt;
          repl_q[i].copies_alt.delete();
        end
      end
      default: ;
    endcase
  endfunction

  // A local aggregate already written into the replica buffer still leaves after the drain, so its
  // copies stay expected as optional.
  function void drop_optional(tb_queue q);
    q.agg_q.delete();
    foreach (repl_q[i])
    if (repl_q[i].qid == q.cfg.qid && repl_q[i].next == 0 && !repl_q[i].entered)
      repl_q[i].optional = 1;
  endfunction

  // A local aggregate takes the group entry live when it starts to enter the replica buffer, so one
  // that has not started when a commit is written may go to the old or to the new children.
  function void local_alt(tb_repl_src r);
    int gid;
    if (r.next > 0 || r.entered || r.copies_alt.size() > 0 || !commit_window) return;
    gid = queues[r.qid].cfg.local_gid;
    if (grp_base_live[gid] == grp_base_next[gid] && grp_cnt_live[gid] == grp_cnt_next[gid]) return;
    if (grp_cnt_next[gid] == 0) begin
      error($sformatf("TB: group %0d of local queue %0d empties inside a commit", gid, r.qid));
      return;
    end
    for (int i = 0; i < grp_cnt_next[gid]; i++) begin
      tb_exp c = new;
      c.frame = r.copies[0].frame;
      put128(c.frame, 38, child[grp_base_next[gid]+i]);
      c.kind = ExpRepl;
      c.qid = r.qid;
      c.slot = r.copies[0].slot;
      c.in_last_cycle = r.copies[0].in_last_cycle;
      r.copies_alt.push_back(c);
    end
    r.window = cmd_version;
    local_amb++;
  endfunction

  int local_amb = 0;  // local aggregates that could take either group
  int local_new = 0;  // of those, the ones that went to the new children

  // First beat of an output frame: a local aggregate whose first copy starts is in the replica buffer.
  function void frame_started(const ref bytes_t f);
    foreach (repl_q[i]) begin
      tb_repl_src r = repl_q[i];
      if (r.qid < 0 || r.next > 0 || r.entered) continue;
      if (begins_with(f, r.copies[0].frame) ||
          (r.copies_alt.size() > 0 && begins_with(f, r.copies_alt[0].frame))) begin
        r.entered = 1;
        r.optional = 0;
        return;
      end
    end
  endfunction

  static function bit begins_with(const ref bytes_t head, const ref bytes_t frame);
    if (frame.size() < head.size()) return 0;
    foreach (head[i]) if (head[i] != frame[i]) return 0;
    return 1;
  endfunction

  // INGRESS
  // Called when the last beat of a frame has been accepted.
  function void ingress(tb_in_frame in);
    tb_hdr h = new(in.frame);
    int result_live;
    int result_next;
    in_frames++;
    if (!h.looked_up()) begin
      expect_pass(in, 0);
      return;
    end
    result_live = sid_live.lookup(h.da[127:64]);
    result_next = commit_window ? sid_next.lookup(h.da[127:64]) : result_live;
    if (result_live != result_next) begin
      if ((result_live == BehavReduce && result_next == BehavReplicate) ||
          (result_live == BehavReplicate && result_next == BehavReduce)) begin
        if (malformed(h, in.frame, BehavReduce)) begin
          error($sformatf("TB: frame %0d moves between REDUCE and REPLICATE and is malformed", in.index));
          return;
        end
        void'(reduce_frame(in, h, (result_live == BehavReduce) ? 0 : 1));
        return;
      end
      ambiguous_lookup(in, result_live, result_next);
      return;
    end
    case (result_live)
      -1: expect_pass(in, 0);
      BehavLocator: count(CntErrUnmatched);
      BehavReduce: begin
        if (!reduce_frame(in, h) && in.producer_key >= 0) rollback_q.push_back(in.producer_key);
        return;
      end
      BehavReplicate: replicate_frame(in, h);
      BehavCredit: credit_frame(in, h);
      default: ;
    endcase
    // a producer's frame that did not reach the Reduce
    if (in.producer_key >= 0) rollback_q.push_back(in.producer_key);
  endfunction

  function void expect_pass(tb_in_frame in, bit optional);
    tb_exp e = new;
    e.frame = in.frame;
    e.kind = ExpPass;
    e.optional = optional;
    e.src_index = in.index;
    e.in_last_cycle = in.last_cycle;
    pass_q.push_back(e);
  endfunction

  // Only pass-through against unmatched is modelled across a commit.
  function void ambiguous_lookup(tb_in_frame in, int result_old, int result_new);
    tb_amb a = new;
    tb_hdr h = new(in.frame);
    a.src_index = in.index;
    a.window = cmd_version;
    a.first_cycle = in.first_cycle;
    a.da = h.da;
    a.pass_old = result_old == -1;
    a.pass_new = result_new == -1;
    if (!((result_old == -1 || result_old == BehavLocator) && (result_new == -1 || result_new == BehavLocator))) begin
      error($sformatf(
            "TB: frame %0d changes behaviour %0d -> %0d inside a commit, not modelled",
            in.index,
            result_old,
            result_new
            ));
      return;
    end
    if (a.pass_old || a.pass_new) begin
      expect_pass(in, 1);
      a.exp = pass_q[$];
    end
    if (!a.pass_old || !a.pass_new) count_maybe(CntErrUnmatched);
    amb_q.push_back(a);
  endfunction

  // Structure checks of contract A4
  function bit malformed(tb_hdr h, const ref bytes_t f, input int behav);
    if (h.le > 7 || h.sl > h.le) return 1;
    if (h.srh_bytes < 8 + 16 * (h.le + 1)) return 1;
    if (h.hdr_bytes > HdrMaxBytes) return 1;
    if (h.ip_pay < h.srh_bytes) return 1;
    if (f.size() < h.hdr_bytes) return 1;
    if ((behav == BehavReduce || behav == BehavCredit) && h.da != h.seg(f, h.sl)) return 1;
    if (behav == BehavReduce && h.sl == 0) return 1;
    return 0;
  endfunction

  // Returns 1 when the contribution is, or may be, combined. accept_version >= 0 marks a frame whose SID
  // is REDUCE in that version only.
  function bit reduce_frame(tb_in_frame in, tb_hdr h, int accept_version = -1);
    int qid = h.da[63:56];
    int pid = h.da[55:50];
    int seq = h.da[49:34];
    tb_queue q;
    int stated_pay;
    bit late;
    bit amb;
    bit busy;
    int err;
    bit acl_old;
    bit acl_new;
    bit acl_probe = 0;
    if (malformed(h, in.frame, BehavReduce)) begin
      count(CntErrMalformed);
      return 0;
    end
    if (qid >= num_queues) begin
      count(CntErrAclDeny);
      return 0;
    end
    // The ACL decides ahead of every queue check, so a queue command in flight cannot change this drop.
    // Inside a commit the two versions can disagree, and the contribution becomes a probe.
    acl_old = acl_permit(acl_live, h.sa[127:64], qid, pid);
    acl_new = commit_window ? acl_permit(acl_next, h.sa[127:64], qid, pid) : acl_old;
    if (accept_version >= 0) begin
      if (!(accept_version ? acl_new : acl_old)) begin
        error($sformatf("TB: frame %0d moves between REDUCE and REPLICATE and is denied", in.index));
        return 0;
      end
    end else if (acl_old != acl_new) begin
      acl_probe = 1;
      accept_version = acl_old ? 0 : 1;
    end else if (!acl_old) begin
      count(CntErrAclDeny, qid);
      return 0;
    end
    q = queues[qid];
    stated_pay = h.ip_pay - h.srh_bytes;
    late = in.frame.size() != 54 + h.ip_pay;
    // a late latch of an earlier frame may not be seen yet
    amb = q.latched && q.late_latch_cycle >= 0 && in.first_cycle < q.late_latch_cycle + late_window;
    // A queue command in flight: the frame may be decided before or after it. Before, it is combined as
    // usual but nothing it completes is sure to leave; after, it is dropped as inactive or stale.
    busy = q.busy || (q.busy_end >= 0 && longint'(in.first_cycle) <= q.busy_end);
    if (busy && q.drain_held) begin
      // the pid check comes ahead of the draining queue
      if (q.open && pid >= q.cfg.fanin) begin
        count(CntErrAclDeny, qid);
        return 0;
      end
      count_maybe(CntErrInactive, qid);
      count_maybe(CntErrStale, qid);
      return 0;
    end
    if (busy && (!q.open || q.latched)) begin
      count_maybe(CntContribOk, qid);
      count_maybe(CntErrInactive, qid);
      count_maybe(CntErrStale, qid);
      count_maybe(CntErrSeq, qid);
      count_maybe(CntErrAclDeny, qid);
      count_maybe(CntErrLength, qid);
      count_maybe(CntErrNoCredit, qid);
      return 0;
    end
    err = ErrNone;
    if (!q.open) err = ErrInactive;
    else if (pid >= q.cfg.fanin) err = ErrAclDeny;
    else if (q.latched && !amb) err = ErrInactive;
    else if (h.tag != q.epoch) err = ErrStale;
    else if (stated_pay != q.cfg.bytes) err = ErrLength;
    else if (seq != q.exp_seq[pid]) err = ErrSeq;
    else if (q.used[pid] >= q.g_hi()) err = ErrNoCredit;
    else if (q.used[pid] >= q.g_lo() && !busy)
      error($sformatf(
            "TB: q%0d p%0d contribution %0d sent inside the credit window %0d..%0d",
            qid,
            pid,
            q.used[pid],
            q.g_lo(),
            q.g_hi()
            ));
    if (accept_version >= 0) begin
      if (err != ErrNone || busy || amb || late || q.cfg.fanin != 1 || q.probe_pending) begin
        error($sformatf(
              "TB: frame %0d to q%0d takes another path in each version, which is modelled only for valid contributions to an idle fan-in 1 queue",
              in.index,
              qid
              ));
        return 0;
      end
      make_probe(in, h, q, pid, accept_version, acl_probe);
      return 1;
    end
    if (busy) begin
      count_maybe(CntErrInactive, qid);
      count_maybe(CntErrStale, qid);
      if (err != ErrNone) begin
        count_maybe(err_cnt(err), qid);
        return 0;
      end
      count_maybe(CntContribOk, qid);
      if (late) count_maybe(CntErrLength, qid);
      optional_mode = 1;
      accumulate(q, pid, in, h, late);
      optional_mode = 0;
      return 1;
    end
    if (amb) begin
      count_maybe(CntErrInactive, qid);
      if (err == ErrNone) begin
        count_maybe(CntContribOk, qid);
        if (late) count_maybe(CntErrLength, qid);
      end else count_maybe(err_cnt(err), qid);
      return 0;
    end
    if (err != ErrNone) begin
      count_recent(err_cnt(err), qid, in.last_cycle);
      if (err == ErrLength || err == ErrSeq || err == ErrNoCredit) latch(q, -1);
      return 0;
    end
    count_recent(CntContribOk, qid, in.last_cycle);
    accumulate(q, pid, in, h, late);
    if (late) begin
      count(CntErrLength, qid);
      latch(q, in.last_cycle);
    end
    return 1;
  endfunction


  // PROBES
  // A contribution whose acceptance differs between the two versions of a commit is combined in the
  // model as if accepted, with an optional aggregate, and settled once the output has drained: by its
  // aggregate, by its replicas, or by neither (denied, or unmatched).
  tb_probe probes[$];
  tb_probe probes_done[$];
  int rollback_q[$];  // producer (qid * 64 + pid) whose last contribution was not combined

  function void make_probe(tb_in_frame in, tb_hdr h, tb_queue q, int pid, int accept_version,
                           bit acl_probe);
    tb_probe pr = new;
    int qid = q.cfg.qid;
    pr.src_index = in.index;
    pr.window = cmd_version;
    pr.first_cycle = in.first_cycle;
    pr.qid = qid;
    pr.pid = pid;
    pr.accept_version = accept_version;
    pr.is_acl = acl_probe;
    pr.saved_ptr = q.ptr[pid];
    pr.saved_seq = q.exp_seq[pid];
    pr.saved_used = q.used[pid];
    count_maybe(CntContribOk, qid);
    if (acl_probe) count_maybe(CntErrAclDeny, qid);
    optional_mode = 1;
    accumulate(q, pid, in, h, 0);
    optional_mode = 0;
    pr.agg = q.agg_q[$];
    pr.agg.probe = pr;
    if (!acl_probe) begin
      int gid = h.da[63:56];
      int cnt = accept_version ? grp_cnt_live[gid] : grp_cnt_next[gid];
      int base = accept_version ? grp_base_live[gid] : grp_base_next[gid];
      if (cnt == 0 || 54 + h.ip_pay > 32768) begin
        error($sformatf("TB: frame %0d would replicate to the empty group %0d", in.index, gid));
      end else begin
        tb_repl_src r = new;
        r.src_index = in.index;
        r.optional = 1;
        r.probe = pr;
        for (int i = 0; i < cnt; i++) r.copies.push_back(replica(in, child[base+i]));
        count_maybe(CntReplFrames);
        repl_q.push_back(r);
        pr.repl = r;
      end
    end
    q.probe_pending = 1;
    probes.push_back(pr);
  endfunction

  function void settle(int id, int qid, bit happened);
    if (happened) begin
      cnt_lo[id]++;
      if (qid >= 0 && cnt_per_queue(id)) qcnt_lo[qid][id]++;
    end else begin
      cnt_hi[id]--;
      if (qid >= 0 && cnt_per_queue(id)) qcnt_hi[qid][id]--;
    end
  endfunction

  // Called once the output has drained after a commit.
  function void resolve_probes();
    foreach (probes[i]) begin
      tb_probe pr = probes[i];
      tb_queue q = queues[pr.qid];
      bit combined = pr.seen_agg;
      if (pr.seen_agg && pr.seen_repl)
        error($sformatf("MISROUTE frame %0d was both combined and replicated", pr.src_index));
      if (!pr.seen_agg && !pr.seen_repl && pr.repl != null)
        error($sformatf("frame %0d: neither its aggregate nor its replicas were sent", pr.src_index));
      settle(CntContribOk, pr.qid, combined);
      if (pr.is_acl) settle(CntErrAclDeny, pr.qid, !combined);
      else settle(CntReplFrames, -1, !combined);
      pr.version_used = combined ? pr.accept_version : 1 - pr.accept_version;
      if (!combined) begin
        q.ptr[pr.pid] = pr.saved_ptr;
        q.exp_seq[pr.pid] = pr.saved_seq;
        q.used[pr.pid] = pr.saved_used;
        q.completed--;
        foreach (q.agg_q[k])
        if (q.agg_q[k] == pr.agg) begin
          q.agg_q.delete(k);
          break;
        end
        rollback_q.push_back(pr.qid * 64 + pr.pid);
      end else begin
        foreach (repl_q[k])
        if (repl_q[k] == pr.repl) begin
          repl_q.delete(k);
          break;
        end
      end
      q.probe_pending = 0;
      probes_done.push_back(pr);
    end
    probes.delete();
  endfunction

  // One version per packet across every kind of packet that can tell the versions apart: SID results,
  // ACL results, moved SIDs and groups. Within a commit, no packet may use the old version after an
  // earlier one (in input order) used the new one.
  function int version_order();
    int ver[int];
    int win[int];
    int bad = 0;
    int window = -1;
    int first_new = -1;
    foreach (amb_q[i]) begin
      bit passed = (amb_q[i].exp != null) && amb_q[i].exp.seen;
      ver[amb_q[i].src_index] = (passed == amb_q[i].pass_new) ? 1 : 0;
      win[amb_q[i].src_index] = amb_q[i].window;
    end
    foreach (repl_amb_q[i])
    if (repl_amb_q[i].version_used >= 0) begin
      ver[repl_amb_q[i].src_index] = repl_amb_q[i].version_used;
      win[repl_amb_q[i].src_index] = repl_amb_q[i].window;
    end
    foreach (probes_done[i]) begin
      ver[probes_done[i].src_index] = probes_done[i].version_used;
      win[probes_done[i].src_index] = probes_done[i].window;
    end
    foreach (ver[src]) begin
      if (win[src] != window) begin
        window = win[src];
        first_new = -1;
      end
      if (ver[src] == 1 && first_new < 0) first_new = src;
      if (ver[src] == 0 && first_new >= 0) begin
        bad++;
        if (bad <= 5)
          $display("MISROUTE frame %0d used the old tables after frame %0d used the new", src,
                   first_new);
      end
    end
    return bad;
  endfunction

  function int err_cnt(int err);
    case (err)
      ErrMalformed: return CntErrMalformed;
      ErrUnmatched: return CntErrUnmatched;
      ErrAclDeny: return CntErrAclDeny;
      ErrInactive: return CntErrInactive;
      ErrStale: return CntErrStale;
      ErrLength: return CntErrLength;
      ErrSeq: return CntErrSeq;
      default: return CntErrNoCredit;
    endcase
  endfunction

  function void latch(tb_queue q, longint late_cycle);
    if (q.latched) return;
    if (verbose)
      $display("NOTE cycle %0d: q%0d latches%s", cycle, q.cfg.qid, (late_cycle >= 0) ? " at tlast" : "");
    q.latched = 1;
    q.late_latch_cycle = late_cycle;
    foreach (q.agg_q[i]) q.agg_q[i].optional = 1;
    foreach (repl_q[i])
    if (repl_q[i].qid == q.cfg.qid && repl_q[i].next == 0 && !repl_q[i].entered)
      repl_q[i].optional = 1;
  endfunction

  // LANE ARITHMETIC
  function longint lane_value(const ref bytes_t f, input int off, input int typ);
    case (typ)
      TypeS32: return longint'($signed({f[off], f[off+1], f[off+2], f[off+3]}));
      TypeU32: return longint'({f[off], f[off+1], f[off+2], f[off+3]});
      TypeS16: return longint'($signed({f[off], f[off+1]}));
      default: return longint'({f[off], f[off+1]});
    endcase
  endfunction

  static function longint combine(int op, longint a, longint b);
    case (op)
      OpSum: return a + b;
      OpMin: return (b < a) ? b : a;
      OpMax: return (b > a) ? b : a;
      OpAnd: return a & b;
      OpOr: return a | b;
      default: return a ^ b;
    endcase
  endfunction

  static function longint finish_lane(int op, int typ, bit sat, longint v);
    int w = (typ == TypeS32 || typ == TypeU32) ? 32 : 16;
    bit sgn = (typ == TypeS32 || typ == TypeS16);
    longint maxv = sgn ? ((longint'(1) << (w - 1)) - 1) : ((longint'(1) << w) - 1);
    longint minv = sgn ? -(longint'(1) << (w - 1)) : 0;
    if (op == OpSum && sat) begin
      if (v > maxv) v = maxv;
      if (v < minv) v = minv;
    end
    return v & ((longint'(1) << w) - 1);
  endfunction

  function void accumulate(tb_queue q, int pid, tb_in_frame in, tb_hdr h, bit late);
    int slot = q.ptr[pid];
    tb_slot s;
    int w16 = (q.cfg.typ == TypeS16 || q.cfg.typ == TypeU16);
    int lane_bytes = w16 ? 2 : 4;
    int nlanes = q.cfg.bytes / lane_bytes;
    if (!q.slots.exists(slot)) begin
      q.slots[slot] = new;
    end
    s = q.slots[slot];
    if (s.count == 0) s.lanes = new[nlanes];
    for (int l = 0; l < nlanes; l++) begin
      int off = h.hdr_bytes + l * lane_bytes;
      longint v = (off + lane_bytes <= in.frame.size()) ? lane_value(in.frame, off, q.cfg.typ) : 0;
      s.lanes[l] = (s.count == 0) ? v : combine(q.cfg.op, s.lanes[l], v);
    end
    s.count++;
    q.ptr[pid] = (slot + 1) % q.cfg.slots;
    q.exp_seq[pid] = (q.exp_seq[pid] + 1) & 16'hffff;
    q.used[pid]++;
    if (s.count == q.cfg.fanin) begin
      s.count = 0;
      if (!late) complete(q, slot, s, in, h);
    end
  endfunction

  function void complete(tb_queue q, int slot, tb_slot s, tb_in_frame in, tb_hdr h);
    tb_exp e = new;
    int w16 = (q.cfg.typ == TypeS16 || q.cfg.typ == TypeU16);
    bytes_t agg;
    for (int i = 0; i < h.hdr_bytes; i++) agg.push_back(in.frame[i]);
    agg[57] = 8'(h.sl - 1);
    put128(agg, 38, h.seg(in.frame, h.sl - 1));
    foreach (s.lanes[l]) begin
      longint v = finish_lane(q.cfg.op, q.cfg.typ, q.cfg.sat, s.lanes[l]);
      if (w16) push_n(agg, v, 2);
      else push_n(agg, v, 4);
    end
    q.completed++;
    e.frame = agg;
    e.kind = ExpAgg;
    e.optional = optional_mode;
    e.qid = q.cfg.qid;
    e.slot = slot;
    e.epoch = q.epoch;
    e.in_last_cycle = in.last_cycle;
    e.src_index = in.index;
    q.agg_q.push_back(e);
    if (q.cfg.dest == DestLocal) begin
      tb_repl_src r = new;
      r.qid = q.cfg.qid;
      r.src_index = in.index;
      for (int i = 0; i < grp_cnt_live[q.cfg.local_gid]; i++) begin
        tb_exp c = new;
        c.frame = agg;
        put128(c.frame, 38, child[grp_base_live[q.cfg.local_gid]+i]);
        c.kind = ExpRepl;
        c.qid = q.cfg.qid;
        c.slot = slot;
        c.in_last_cycle = in.last_cycle;
        r.copies.push_back(c);
      end
      // an empty group: the aggregate counts in LocalAgg, sends no copy and frees its slot
      if (r.copies.size() == 0) begin
        int gid = q.cfg.local_gid;
        if (optional_mode || (commit_window && grp_cnt_next[gid] != 0))
          error($sformatf(
                "TB: local queue %0d with an empty group in a queue event or a commit, not modelled",
                q.cfg.qid));
        void'(q.agg_q.pop_back());
        count(CntLocalAgg, q.cfg.qid);
        q.agg_seen++;
        slot_freed(q);
        return;
      end
      r.optional   = optional_mode;
      r.generation = q.generation;
      local_alt(r);
      repl_q.push_back(r);
    end
  endfunction

  function void replicate_frame(tb_in_frame in, tb_hdr h);
    int gid = h.da[63:56];
    tb_repl_src r;
    if (malformed(h, in.frame, BehavReplicate)) begin
      count(CntErrMalformed);
      return;
    end
    if (commit_window && (grp_cnt_live[gid] != grp_cnt_next[gid] || grp_base_live[gid] != grp_base_next[gid])) begin
      if (grp_cnt_live[gid] == 0 || grp_cnt_next[gid] == 0)
        error($sformatf(
              "TB: Replicate frame %0d to group %0d that empties or fills inside a commit, not modelled",
              in.index,
              gid
              ));
      else if (54 + h.ip_pay <= 32768 && in.frame.size() == 54 + h.ip_pay) begin
        count(CntReplFrames);
        r = new;
        r.src_index = in.index;
        r.window = cmd_version;
        r.first_cycle = in.first_cycle;
        for (int i = 0; i < grp_cnt_live[gid]; i++)
        r.copies.push_back(replica(in, child[grp_base_live[gid]+i]));
        for (int i = 0; i < grp_cnt_next[gid]; i++)
        r.copies_alt.push_back(replica(in, child[grp_base_next[gid]+i]));
        repl_q.push_back(r);
        repl_amb_q.push_back(r);
        return;
      end
    end
    if (grp_cnt_live[gid] == 0) begin
      count(CntErrUnmatched);
      return;
    end
    if (54 + h.ip_pay > 32768 || in.frame.size() != 54 + h.ip_pay) begin
      // a frame that enters the replica buffer is counted there, and again when tlast discards it
      count(CntErrLength);
      if (54 + h.ip_pay <= 32768) begin
        count(CntReplFrames);
        repl_discarded[in.index] = 1;
      end
      return;
    end
    count(CntReplFrames);
    r = new;
    r.src_index = in.index;
    for (int i = 0; i < grp_cnt_live[gid]; i++) begin
      tb_exp c = new;
      c.frame = in.frame;
      put128(c.frame, 38, child[grp_base_live[gid]+i]);
      c.kind = ExpRepl;
      c.in_last_cycle = in.last_cycle;
      c.src_index = in.index;
      r.copies.push_back(c);
    end
    repl_q.push_back(r);
  endfunction

  tb_repl_src repl_amb_q[$];
  string commit_log[$];

  function tb_exp replica(tb_in_frame in, bit [127:0] sid);
    tb_exp c = new;
    c.frame = in.frame;
    put128(c.frame, 38, sid);
    c.kind = ExpRepl;
    c.in_last_cycle = in.last_cycle;
    c.src_index = in.index;
    return c;
  endfunction

  // Replicate frames inside a commit: every copy from one version, and the old version never after the new one
  function int repl_misrouted();
    int bad = 0;
    int first_new = -1;
    int window = -1;
    foreach (repl_amb_q[i]) begin
      if (repl_amb_q[i].window != window) begin
        window = repl_amb_q[i].window;
        first_new = -1;
      end
      if (repl_amb_q[i].version_used == 1 && first_new < 0) first_new = i;
      if (repl_amb_q[i].version_used == 0 && first_new >= 0) begin
        bad++;
        if (bad <= 5)
          $display(
              "MISROUTE Replicate frame %0d (beat 0 at cycle %0d) used the old group after frame %0d (cycle %0d) used the new",
              repl_amb_q[i].src_index,
              repl_amb_q[i].first_cycle,
              repl_amb_q[first_new].src_index,
              repl_amb_q[first_new].first_cycle
          );
      end
    end
    return bad;
  endfunction

  function void credit_frame(tb_in_frame in, tb_hdr h);
    int qid = h.da[63:56];
    tb_queue q;
    int stated_pay;
    bit [63:0] up_mask;
    int rec_qid;
    int rec_epoch;
    longint unsigned rec_count;
    int err = ErrNone;
    bit busy;
    bit amb;
    if (malformed(h, in.frame, BehavCredit)) begin
      count(CntErrMalformed);
      return;
    end
    if (qid >= num_queues) begin
      count(CntErrAclDeny);
      return;
    end
    q = queues[qid];
    busy = q.busy || (q.busy_end >= 0 && longint'(in.first_cycle) <= q.busy_end);
    if (!q.open) begin
      if (busy) begin
        count_maybe(CntErrInactive, qid);
        count_maybe(CntErrStale, qid);
        count_maybe(CntErrAclDeny, qid);
      end else count_recent(CntErrInactive, qid, in.last_cycle);
      return;
    end
    up_mask = prefix_mask(q.cfg.up_plen) >> 64;
    stated_pay = h.ip_pay - h.srh_bytes;
    // a late latch of an earlier contribution may not be seen yet, as for contributions
    amb = q.latched && q.late_latch_cycle >= 0 && in.first_cycle < q.late_latch_cycle + late_window;
    if (q.latched && !amb) err = ErrInactive;
    else if (q.cfg.dest != DestUp) err = ErrAclDeny;
    else if (h.tag != q.epoch) err = ErrStale;
    else if ((h.sa[127:64] & up_mask) != (q.cfg.up_prefix[127:64] & up_mask)) err = ErrAclDeny;
    else if (stated_pay != 16 || in.frame.size() != 54 + h.ip_pay) err = ErrLength;
    else begin
      rec_qid   = get16(in.frame, h.hdr_bytes);
      rec_epoch = get16(in.frame, h.hdr_bytes + 2);
      rec_count = get32(in.frame, h.hdr_bytes + 4);
      if (rec_qid != qid || rec_epoch != q.epoch) err = ErrStale;
    end
    if (busy) begin
      // decided before or after the queue command in flight
      count_maybe(CntErrInactive, qid);
      count_maybe(CntErrStale, qid);
    end
    if (amb) count_maybe(CntErrInactive, qid);
    if (verbose && err != ErrNone)
      $display("NOTE cycle %0d: credit frame %0d (beat 0 at %0d) for q%0d epoch %0d dropped as %0d%s%s",
               cycle, in.index, in.first_cycle, qid, h.tag, err, busy ? " or other" : "",
               amb ? " or accepted" : "");
    if (err != ErrNone) begin
      if (busy || amb) count_maybe(err_cnt(err), qid);
      else count_recent(err_cnt(err), qid, in.last_cycle);
      return;
    end
    if (verbose)
      $display(
          "NOTE cycle %0d: credit frame %0d (beat 0 at %0d) for q%0d epoch %0d accepted%s (last queue command result at %0d)",
          cycle,
          in.index,
          in.first_cycle,
          qid,
          h.tag,
          (busy || amb) ? " or dropped" : "",
          q.busy_end
      );
    q.parent_avail += int'(rec_count);
    if (q.parent_avail > 65535 + q.agg_seen) q.parent_avail = 65535 + q.agg_seen;
    if (busy || amb) count_maybe(CntCreditIn, qid);
    else count_recent(CntCreditIn, qid, in.last_cycle);
  endfunction

  // OUTPUT MATCHING
  // Returns a short class name for the frame, or "" when it matched nothing.
  function string observe(const ref bytes_t f, input bit gap, input longint unsigned first_cycle);
    tb_hdr h = new(f);
    last_src   = -1;
    last_first = 0;
    if (h.size == 94 && h.eth_ipv6 && ret_owner_q.exists(h.da)) begin
      check_credit(f, h);
      if (gap) error("credit packet sent with a gap");
      return "credit";
    end
    // pass-through, in order, skipping frames that may have been dropped
    for (int i = 0; i < pass_q.size(); i++) begin
      if (bytes_equal(pass_q[i].frame, f)) begin
        for (int k = 0; k < i; k++) begin
          if (!pass_q[0].optional)
            error($sformatf(
                  "pass-through frame %0d overtaken by frame %0d or lost",
                  pass_q[0].src_index,
                  pass_q[i].src_index
                  ));
          void'(pass_q.pop_front());
        end
        pass_q[0].seen = 1;
        pass_q[0].out_first_cycle = first_cycle;
        last_src = pass_q[0].src_index;
        void'(pass_q.pop_front());
        count(CntPassThrough);
        return "pass";
      end
      if (!pass_q[i].optional && i > 64) break;
    end
    // aggregates, in slot order per queue
    for (int qid = 0; qid < num_queues; qid++) begin
      tb_queue q = queues[qid];
      if (q.agg_q.size() == 0 || q.cfg.dest == DestLocal) continue;
      if (bytes_equal(q.agg_q[0].frame, f)) begin
        tb_exp e = q.agg_q.pop_front();
        e.seen = 1;
        if (e.probe != null) e.probe.seen_agg = 1;
        e.out_first_cycle = first_cycle;
        last_agg = e;
        if (gap) error($sformatf("aggregate of q%0d slot %0d sent with a gap", qid, e.slot));
        if (q.cfg.dest == DestUp) begin
          if (q.agg_seen + 1 > q.parent_avail)
            error($sformatf(
                  "q%0d sent aggregate %0d with only %0d parent credits",
                  qid,
                  q.agg_seen + 1,
                  q.parent_avail
                  ));
        end
        q.agg_seen++;
        count(CntAggSent, qid);
        slot_freed(q);
        return "aggregate";
      end
    end
    // replicas: next copy of some frame
    foreach (repl_q[i]) begin
      tb_repl_src r = repl_q[i];
      if (r.next == 0 && r.copies_alt.size() > 0 && bytes_equal(r.copies_alt[0].frame, f)) begin
        r.copies = r.copies_alt;
        r.version_used = 1;
        r.copies_alt.delete();
        local_version(r);
      end else if (r.next == 0 && r.copies_alt.size() > 0 && bytes_equal(
              r.copies[0].frame, f
          )) begin
        r.version_used = 0;
        r.copies_alt.delete();
        local_version(r);
      end
      if (bytes_equal(r.copies[r.next].frame, f)) begin
        if (gap) error("replica sent with a gap");
        r.copies[r.next].out_first_cycle = first_cycle;
        last_src = r.src_index;
        last_first = r.qid < 0 && r.next == 0;
        r.next++;
        if (r.probe != null) r.probe.seen_repl = 1;
        count(CntReplicaSent);
        if (r.qid >= 0 && r.next == 1) begin
          tb_queue q = queues[r.qid];
          count(CntLocalAgg, r.qid);
          // a copy of an aggregate made before a replay or close frees nothing now
          if (r.generation == q.generation) begin
            if (q.agg_q.size() == 0)
              error($sformatf("local aggregate of q%0d not expected", r.qid));
            else begin
              last_agg = q.agg_q.pop_front();
              last_agg.out_first_cycle = first_cycle;
            end
            q.agg_seen++;
            slot_freed(q);
          end
        end
        if (r.next == r.copies.size()) repl_q.delete(i);
        return "replica";
      end
    end
    describe_miss(f, h);
    return "";
  endfunction

  tb_exp last_agg;
  int last_src = -1;  // input frame of the pass-through frame or replica matched last
  bit last_first = 0;  // that replica is the first copy of a Replicate frame from the input
  bit repl_discarded[int];  // Replicate frames from the input that fail the length check at tlast

  // aggregates of one local queue enter the replica buffer in slot order, so the old group never
  // follows the new one within a commit
  function void local_version(tb_repl_src r);
    tb_queue q;
    if (r.qid < 0) return;
    q = queues[r.qid];
    if (r.version_used == 1) begin
      local_new++;
      q.local_new_window = r.window;
    end else if (q.local_new_window == r.window)
      error($sformatf(
            "MISROUTE local aggregate of q%0d (frame %0d) went to the old group after one went to the new",
            r.qid,
            r.src_index
            ));
  endfunction

  function void slot_freed(tb_queue q);
    q.frees++;
    if (q.frees_known > 0) q.frees_known--;
  endfunction

  // credit packet of contract A6
  function bytes_t credit_packet(int qid, bit [127:0] ret_sid, int epoch, int count);
    bytes_t exp;
    push_n(exp, reg_eth_dst, 6);
    push_n(exp, reg_eth_src, 6);
    push_n(exp, 16'h86dd, 2);
    push_n(exp, 32'h6000_0000, 4);
    push_n(exp, 40, 2);
    exp.push_back(8'd43);
    exp.push_back(reg_hop_limit);
    push128(exp, reg_src_addr);
    push128(exp, ret_sid);
    exp.push_back(8'd59);
    exp.push_back(8'd2);
    exp.push_back(8'd4);
    exp.push_back(8'd0);
    exp.push_back(8'd0);
    exp.push_back(8'd0);
    push_n(exp, epoch, 2);
    push128(exp, ret_sid);
    push_n(exp, qid, 2);
    push_n(exp, epoch, 2);
    push_n(exp, count, 4);
    push_n(exp, 0, 8);
    return exp;
  endfunction

  function void check_credit(const ref bytes_t f, input tb_hdr h);
    int qid = ret_owner_q[h.da];
    int pid = ret_owner_p[h.da];
    tb_queue q = queues[qid];
    bytes_t exp;
    int epoch;
    int k;
    epoch = get16(f, 78 + 2);
    if (epoch == q.epoch) begin
      q.new_epoch_seen[pid] = 1;
    end else if (!(epoch == q.prev_epoch && !q.new_epoch_seen[pid])) begin
      error($sformatf(
            "credit packet to q%0d p%0d with epoch %0d, queue epoch %0d", qid, pid, epoch, q.epoch
            ));
      return;
    end
    exp = credit_packet(qid, h.da, epoch, q.cfg.cbatch);
    k   = bytes_diff(exp, f);
    if (k >= 0) begin
      error($sformatf(
            "credit packet to q%0d p%0d differs at byte %0d: expected %s got %s",
            qid,
            pid,
            k,
            bytes_hex(
                exp, k - k % 16, 16
            ),
            bytes_hex(
                f, k - k % 16, 16
            )
            ));
      return;
    end
    count(CntCreditSent, qid);
    if (epoch != q.epoch) return;
    q.credit_seen[pid]++;
    if (q.credit_seen[pid] > q.completed / q.cfg.cbatch)
      error($sformatf(
            "q%0d p%0d got credit packet %0d but only %0d slots can have been freed",
            qid,
            pid,
            q.credit_seen[pid],
            q.completed
            ));
    // an up slot is freed only after its aggregate has taken a parent credit
    if (q.cfg.dest == DestUp && q.credit_seen[pid] * q.cfg.cbatch > q.parent_avail)
      error($sformatf(
            "q%0d p%0d got credit packet %0d at batch %0d, but the queue has had only %0d parent credits",
            qid,
            pid,
            q.credit_seen[pid],
            q.cfg.cbatch,
            q.parent_avail
            ));
    for (int o = 0; o < pid; o++)
    if (q.credit_seen[o] < q.credit_seen[pid])
      error($sformatf(
            "q%0d: credit packet %0d for p%0d before the one for p%0d",
            qid,
            q.credit_seen[pid],
            pid,
            o
            ));
  endfunction

  function void describe_miss(const ref bytes_t f, input tb_hdr h);
    string msg = $sformatf("unexpected output frame of %0d bytes, DA %s", f.size(), ip6_str(h.da));
    // compare with the closest candidate to help the diagnosis
    for (int qid = 0; qid < num_queues; qid++) begin
      tb_queue q = queues[qid];
      if (q.agg_q.size() > 0 && q.cfg.dest != DestLocal) begin
        int k = bytes_diff(q.agg_q[0].frame, f);
        if (k >= 54 || (k >= 0 && q.agg_q[0].frame.size() == f.size() && get128(
                q.agg_q[0].frame, 38
            ) == h.da)) begin
          msg = {
            msg,
            $sformatf(
                "; nearest: q%0d slot %0d aggregate, first difference at byte %0d",
                qid,
                q.agg_q[0].slot,
                k
            )
          };
          if (k < f.size() && k < q.agg_q[0].frame.size())
            msg = {
              msg,
              $sformatf(
                  " expected %s got %s",
                  bytes_hex(
                      q.agg_q[0].frame, k - k % 4, 16
                  ),
                  bytes_hex(
                      f, k - k % 4, 16
                  )
              )
            };
          else msg = {msg, $sformatf(" (length expected %0d)", q.agg_q[0].frame.size())};
          break;
        end
      end
    end
    if (pass_q.size() > 0) begin
      int k = bytes_diff(pass_q[0].frame, f);
      msg = {
        msg,
        $sformatf(
            "; next pass-through is frame %0d (%0d bytes), differs at %0d",
            pass_q[0].src_index,
            pass_q[0].frame.size(),
            k
        )
      };
    end
    error(msg);
  endfunction

  // END OF TEST
  function int mandatory_pending();
    int n = 0;
    foreach (pass_q[i]) if (!pass_q[i].optional) n++;
    for (int qid = 0; qid < num_queues; qid++)
    foreach (queues[qid].agg_q[i]) if (!queues[qid].agg_q[i].optional) n++;
    foreach (repl_q[i]) if (!repl_q[i].optional || repl_q[i].next > 0) n++;
    return n;
  endfunction

  function void final_check();
    foreach (pass_q[i])
    if (!pass_q[i].optional) begin
      error($sformatf("pass-through frame %0d never sent", pass_q[i].src_index));
      break;
    end
    for (int qid = 0; qid < num_queues; qid++) begin
      tb_queue q = queues[qid];
      foreach (q.agg_q[i])
      if (!q.agg_q[i].optional) begin
        error($sformatf(
              "q%0d: aggregate of slot %0d (from frame %0d) never sent, %0d pending",
              qid,
              q.agg_q[i].slot,
              q.agg_q[i].src_index,
              q.agg_q.size()
              ));
        break;
      end
      if (q.open) begin
        for (int p = 0; p < q.cfg.fanin; p++) begin
          if (q.credit_seen[p] != q.frees / q.cfg.cbatch) begin
            error($sformatf(
                  "q%0d p%0d: %0d credit packets seen, %0d slots freed at batch %0d",
                  qid,
                  p,
                  q.credit_seen[p],
                  q.frees,
                  q.cfg.cbatch
                  ));
            break;
          end
        end
      end
    end
    foreach (repl_q[i])
    if (!repl_q[i].optional || repl_q[i].next > 0) begin
      error($sformatf(
            "replicas of frame %0d: %0d of %0d sent",
            repl_q[i].src_index,
            repl_q[i].next,
            repl_q[i].copies.size()
            ));
      break;
    end
  endfunction

  function void print_commits();
    foreach (commit_log[i]) $display("NOTE %s", commit_log[i]);
  endfunction

  // One version per packet: inside one commit, the packets that saw the new table must follow every packet
  // that saw the old one.
  function int misrouted();
    int bad = 0;
    int first_new = -1;
    int window = -1;
    foreach (amb_q[i]) begin
      tb_amb a = amb_q[i];
      bit passed = (a.exp != null) && a.exp.seen;
      if (a.window != window) begin
        window = a.window;
        first_new = -1;
      end
      if (passed != a.pass_new && first_new >= 0) begin
        bad++;
        if (bad <= 5)
          $display(
              "MISROUTE frame %0d (beat 0 at cycle %0d, DA %s, %s) used the old table after frame %0d (cycle %0d, DA %s) used the new",
              a.src_index,
              a.first_cycle,
              ip6_str(
                  a.da
              ),
              passed ? "passed" : "dropped",
              amb_q[first_new].src_index,
              amb_q[first_new].first_cycle,
              ip6_str(
                  amb_q[first_new].da
              )
          );
      end
      if (passed == a.pass_new && first_new < 0) first_new = i;
    end
    return bad;
  endfunction
endclass
