// Stimulus types and the reference model of the decision stage.
package tb_ctx_pkg;

  import pna_pkg::*;

  // The directed tests need the default sizes; TB_SMALL builds the smallest shipped sizes for the
  // random test only.
`ifdef TB_SMALL
  localparam int unsigned TbNumQueues = 16;
  localparam int unsigned TbPoolLines = 256;
  localparam int unsigned TbMaxFanin = 2;
`else
  localparam int unsigned TbNumQueues = 200;
  localparam int unsigned TbPoolLines = 4096;
  localparam int unsigned TbMaxFanin = 64;
`endif

  // ---------------------------------------------------------------------------
  // PACKETS
  // ---------------------------------------------------------------------------
  typedef struct {
    int          id;
    bit          hit;
    pna_behav_e  behav;
    int          qid;          // argument bits 63:56, also the group id
    int          pid;
    int          seq;
    int          tag;
    bit          ver;
    logic [63:0] sa;
    bit          malformed;
    bit          da_match;
    bit          sl_zero;
    bit          acl_match;    // a live ACL rule matches
    bit          acl_permit;   // action of the first matching rule
    int          hdr_bytes;
    int          pay_bytes;
    bit          acc_len_err;  // the contribution fails its length check at tlast
    bit          hold_lpm;     // SID result held back until the test releases it
    int          hdr_delay;    // -1: random
    int          want_err;     // -1: not checked
    longint      t_lkup;
    longint      t_hdr;
    longint      t_lpm;
  } pkt_t;

  typedef struct {
    pna_steer_e steer;
    pna_err_e   err;
    int         qid;
    bit         qid_valid;
    int         slot;
    int         slot_line;
    int         guard_line;
    int         lines;
    bit         first;
    bit         complete;
    pna_op_e    op;
    pna_type_e  typ;
    bit         sat;
    int         gid;
    pna_grp_t   grp;
    bit         latch;
  } exp_t;

  function automatic pkt_t pkt_default();
    pkt_t p;
    p.id          = 0;
    p.hit         = 1'b1;
    p.behav       = BehavReduce;
    p.qid         = 0;
    p.pid         = 0;
    p.seq         = 0;
    p.tag         = 0;
    p.ver         = 1'b0;
    p.sa          = '0;
    p.malformed   = 1'b0;
    p.da_match    = 1'b1;
    p.sl_zero     = 1'b0;
    p.acl_match   = 1'b1;
    p.acl_permit  = 1'b1;
    p.hdr_bytes   = 110;
    p.pay_bytes   = 64;
    p.acc_len_err = 1'b0;
    p.hold_lpm    = 1'b0;
    p.hdr_delay   = -1;
    p.want_err    = -1;
    p.t_lkup      = 0;
    p.t_hdr       = 0;
    p.t_lpm       = 0;
    return p;
  endfunction

  function automatic pna_qcfg_t cfg_default();
    pna_qcfg_t c;
    c              = '0;
    c.fanin        = 2;
    c.slots        = 4;
    c.lines        = 1;
    c.op           = OpSum;
    c.typ          = TypeS32;
    c.sat          = 1'b0;
    c.epoch        = 1;
    c.dest         = DestUp;
    c.credit_batch = 1;
    c.up_credits   = 8;
    c.up_prefix    = 64'hfc00_000a_0009_0004;
    c.up_plen      = 64;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // Written from the specification: queues, producer contexts and slot counts per (queue, slot),
  // one decision at a time in lookup order.
  class ctx_model;
    pna_qcfg_t cfg[TbNumQueues];
    bit is_open[TbNumQueues];
    bit latched[TbNumQueues];
    bit busy[TbNumQueues];  // a close, replay or open is running
    longint busy_from[TbNumQueues];  // first decision output cycle that sees it
    int exp_seq[NumCtx];
    int ptr[NumCtx];
    int count[int];  // key qid * 256 + slot
    logic [15:0] g[TbNumQueues];
    int pending[TbNumQueues];
    pna_grp_t grp[2][NumGroups];
    int latch_events;

    function new();
      for (int q = 0; q < TbNumQueues; q++) begin
        cfg[q]       = '0;
        is_open[q]   = 1'b0;
        latched[q]   = 1'b0;
        busy[q]      = 1'b0;
        busy_from[q] = 0;
        g[q]         = '0;
        pending[q]   = 0;
      end
      for (int v = 0; v < 2; v++) begin
        for (int i = 0; i < NumGroups; i++) begin
          grp[v][i] = '0;
        end
      end
      latch_events = 0;
    endfunction

    function automatic void clear_queue(int q);
      for (int p = 0; p < int'(cfg[q].fanin); p++) begin
        exp_seq[int'(cfg[q].ctx_base)+p] = 0;
        ptr[int'(cfg[q].ctx_base)+p]     = 0;
      end
      for (int s = 0; s < 256; s++) begin
        count[q*256+s] = 0;
      end
      g[q]       = 16'(cfg[q].slots);
      pending[q] = 0;
    endfunction

    function automatic void open(int q, pna_qcfg_t c);
      cfg[q]     = c;
      is_open[q] = 1'b1;
      latched[q] = 1'b0;
      busy[q]    = 1'b0;
      clear_queue(q);
    endfunction

    function automatic void replay(int q, int epoch);
      cfg[q].epoch = 16'(epoch);
      is_open[q]   = 1'b1;
      latched[q]   = 1'b0;
      busy[q]      = 1'b0;
      clear_queue(q);
    endfunction

    function automatic void close(int q);
      clear_queue(q);
      cfg[q]     = '0;
      is_open[q] = 1'b0;
      latched[q] = 1'b0;
      busy[q]    = 1'b0;
      g[q]       = '0;
    endfunction

    function automatic void latch(int q);
      if (q < TbNumQueues && is_open[q] && !latched[q]) begin
        latched[q] = 1'b1;
        latch_events++;
      end
    endfunction

    function automatic bit active(int q);
      return is_open[q] && !latched[q] && !busy[q];
    endfunction

    // One freed slot returns one credit per producer, in batches of credit_batch
    function automatic void slot_freed(int q);
      pending[q]++;
      if (pending[q] >= int'(cfg[q].credit_batch)) begin
        pending[q] -= int'(cfg[q].credit_batch);
        g[q] += 16'(cfg[q].credit_batch);
      end
    endfunction

    function automatic bit in_prefix(logic [63:0] sa, logic [63:0] prefix, int plen);
      for (int b = 0; b < plen; b++) begin
        if (sa[63-b] != prefix[63-b]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // A command takes effect for decisions made after the cycle it is accepted in; decisions leave
    // the unit two cycles after they are made.
    // A replay to the current epoch of an open queue is refused and changes nothing
    function automatic bit replay_refused(int q, int epoch);
      return is_open[q] && epoch == int'(cfg[q].epoch);
    endfunction

    function automatic void mark_busy(int q, longint accept_t);
      busy[q]      = 1'b1;
      busy_from[q] = accept_t + 3;
    endfunction

    function automatic exp_t decide(pkt_t p, longint t);
      exp_t e;
      bit   q_busy = p.qid < TbNumQueues && busy[p.qid] && t >= busy_from[p.qid];
      e = '{steer: SteerDrop, err: ErrNone, op: OpSum, typ: TypeS32, grp: '0, default: 0};
      if (!p.hit) begin
        e.steer = SteerPass;
        return e;
      end
      case (p.behav)
        BehavLocator: begin
          e.err = ErrUnmatched;
        end
        BehavReplicate: begin
          pna_grp_t ge = grp[p.ver][p.qid];
          if (p.malformed) e.err = ErrMalformed;
          else if (ge.count == 0) e.err = ErrUnmatched;
          else if (p.hdr_bytes + p.pay_bytes > 32768) e.err = ErrLength;
          else begin
            e.steer = SteerRepl;
            e.gid   = p.qid;
            e.grp   = ge;
          end
        end
        BehavCredit: begin
          bit known = p.qid < TbNumQueues;
          pna_qcfg_t c = known ? cfg[p.qid] : '0;
          if (p.malformed || !p.da_match) e.err = ErrMalformed;
          else begin
            e.qid       = known ? p.qid : 0;
            e.qid_valid = known;
            if (!known) e.err = ErrAclDeny;
            else if (!is_open[p.qid] || latched[p.qid] || q_busy) e.err = ErrInactive;
            else if (c.dest != DestUp) e.err = ErrAclDeny;
            else if (p.tag != int'(c.epoch)) e.err = ErrStale;
            else if (!in_prefix(p.sa, c.up_prefix, int'(c.up_plen))) e.err = ErrAclDeny;
            else if (p.pay_bytes != 16) e.err = ErrLength;
            else e.steer = SteerCredit;
          end
        end
        default: begin
          bit known = p.qid < TbNumQueues;
          pna_qcfg_t c = known ? cfg[p.qid] : '0;
          int ctx = int'(c.ctx_base) + p.pid;
          if (p.malformed || !p.da_match || p.sl_zero) e.err = ErrMalformed;
          else if (!known) e.err = ErrAclDeny;
          else begin
            e.qid       = p.qid;
            e.qid_valid = 1'b1;
            if (!p.acl_match || !p.acl_permit) e.err = ErrAclDeny;
            else if (!is_open[p.qid]) e.err = ErrInactive;
            else if (p.pid >= int'(c.fanin)) e.err = ErrAclDeny;
            else if (latched[p.qid] || q_busy) e.err = ErrInactive;
            else if (p.tag != int'(c.epoch)) e.err = ErrStale;
            else if (p.pay_bytes != 64 * int'(c.lines)) begin
              e.err   = ErrLength;
              e.latch = 1'b1;
            end else if (p.seq != exp_seq[ctx]) begin
              e.err   = ErrSeq;
              e.latch = 1'b1;
            end else if (g[p.qid] == 16'(p.seq)) begin
              e.err   = ErrNoCredit;
              e.latch = 1'b1;
            end else begin
              int s = ptr[ctx];
              int n = count[p.qid*256+s] + 1;
              e.steer            = SteerAccum;
              e.slot             = s;
              e.slot_line        = (int'(c.line_base) + s * (3 + int'(c.lines))) % 4096;
              e.guard_line       = (int'(c.guard_base) + s * int'(c.lines)) % 1024;
              e.lines            = int'(c.lines);
              e.first            = count[p.qid*256+s] == 0;
              e.complete         = n == int'(c.fanin);
              e.op               = c.op;
              e.typ              = c.typ;
              e.sat              = c.sat;
              count[p.qid*256+s] = e.complete ? 0 : n;
              ptr[ctx]           = (s + 1) % int'(c.slots);
              exp_seq[ctx]       = (p.seq + 1) % 65536;
            end
          end
          if (e.latch) latch(p.qid);
        end
      endcase
      return e;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Packets waiting for their lookup, and the producers of each queue. Producers send only
  // with a credit in hand.
  class ctx_stim;
    ctx_model model;
    pkt_t     pending                                                                 [$];
    int       ids;
    int       prod_seq[int];  // next sequence number per producer, key qid * 64 + pid

    function new(ctx_model m);
      model = m;
      ids   = 0;
    endfunction

    function automatic void send(pkt_t p);
      ids++;
      p.id = ids;
      pending.push_back(p);
    endfunction

    function automatic void expect_class(pkt_t p, pna_err_e want);
      p.want_err = int'(want);
      send(p);
    endfunction

    // Contribution with the queue's own length and epoch
    function automatic pkt_t reduce(int q, int pid, int seq);
      pkt_t p = pkt_default();
      p.qid       = q;
      p.pid       = pid;
      p.seq       = seq;
      p.tag       = int'(model.cfg[q].epoch);
      p.pay_bytes = 64 * int'(model.cfg[q].lines);
      return p;
    endfunction

    function automatic pkt_t credit(int q);
      pkt_t p = pkt_default();
      p.behav     = BehavCredit;
      p.qid       = q;
      p.tag       = int'(model.cfg[q].epoch);
      p.sa        = model.cfg[q].up_prefix;
      p.pay_bytes = 16;
      p.sl_zero   = 1'b1;
      return p;
    endfunction

    function automatic pkt_t replicate(int gid, bit ver);
      pkt_t p = pkt_default();
      p.behav     = BehavReplicate;
      p.qid       = gid;
      p.ver       = ver;
      p.pay_bytes = 512;
      return p;
    endfunction

    function automatic void restart(int q);
      for (int p = 0; p < 64; p++) prod_seq[q*64+p] = 0;
    endfunction

    function automatic int next_seq(int q, int pid);
      return prod_seq.exists(q * 64 + pid) ? prod_seq[q*64+pid] : 0;
    endfunction

    function automatic bit has_credit(int q, int pid);
      return next_seq(q, pid) < int'(model.g[q]);
    endfunction

    function automatic void send_next(int q, int pid);
      send(reduce(q, pid, next_seq(q, pid)));
      prod_seq[q*64+pid] = next_seq(q, pid) + 1;
    endfunction

    // A producer of the queue that holds a credit, favouring one of them, or -1 when none does
    function automatic int pick_producer(int q, int favour);
      int cand[$];
      int fanin = int'(model.cfg[q].fanin);
      if (favour >= 0 && favour < fanin && has_credit(
              q, favour
          ) && $urandom_range(
              99, 0
          ) < 70) begin
        return favour;
      end
      for (int p = 0; p < fanin; p++) begin
        if (has_credit(q, p)) cand.push_back(p);
      end
      if (cand.size() == 0) return -1;
      return cand[$urandom_range(cand.size()-1, 0)];
    endfunction
  endclass

endpackage
