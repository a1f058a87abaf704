// Reference model of the credit unit, from the grant, parent-credit and intake rules of the specification.
package credit_model_pkg;

  import pna_pkg::*;

  typedef struct {
    logic [SidW-1:0]    ret_sid;
    logic [QidW-1:0]    qid;
    logic [EpochW-1:0]  epoch;
    logic [CreditW-1:0] count;
  } credit_packet_exp_t;

  typedef struct {
    int unsigned qid;
    int unsigned rec_qid;
    int unsigned rec_epoch;
    longint unsigned rec_count;
    bit tag_ok;  // record epoch equals the frame's Tag, which its decision found live
  } rec_t;

  // Return SID held by child table entry idx
  function automatic logic [SidW-1:0] child_sid(int unsigned idx);
    return {32'hfc00_00a1, 32'(idx) * 32'h9e37_79b9, ~32'(idx), 32'h0001_0000 | 32'(idx)};
  endfunction

  class credit_model;

    int unsigned        num_queues;

    bit                 open           [];
    int unsigned        g              [];
    int unsigned        pend           [];
    int unsigned        batch          [];
    int unsigned        slots          [];
    int unsigned        fanin          [];
    int unsigned        epoch          [];
    int unsigned        ret_base       [];
    int unsigned        parent_credit  [];

    credit_packet_exp_t exp_pkts       [256][$];

    int unsigned        pkts_granted;
    int unsigned        pkts_cancelled;
    int unsigned        pkts_seen;

    function new(int unsigned nq);
      num_queues = nq;
      open = new[nq];
      g = new[nq];
      pend = new[nq];
      batch = new[nq];
      slots = new[nq];
      fanin = new[nq];
      epoch = new[nq];
      ret_base = new[nq];
      parent_credit = new[nq];
      for (int unsigned q = 0; q < nq; q++) begin
        open[q] = 0;
        parent_credit[q] = 0;
        g[q] = 0;
      end
      pkts_granted = 0;
      pkts_cancelled = 0;
      pkts_seen = 0;
    endfunction

    // Every queue_event cancels the queue's packets not yet presented; the caller keeps the one presented at
    // that moment.
    function void queue_event_cancel(int unsigned q, bit keep_head);
      credit_packet_exp_t head;
      bit have_head;
      have_head = keep_head && (exp_pkts[q].size() > 0);
      if (have_head) head = exp_pkts[q][0];
      pkts_cancelled += exp_pkts[q].size();
      exp_pkts[q].delete();
      if (have_head) begin
        exp_pkts[q].push_back(head);
        pkts_cancelled--;
      end
    endfunction

    // Open and replay initialize the queue's counters; close clears them. This takes effect one cycle
    // after the queue_event.
    function void queue_event_state(pna_queue_event_kind_e kind, int unsigned q, pna_qcfg_t cfg);
      pend[q] = 0;
      if (kind == QueueEventClose) begin
        open[q] = 0;
        parent_credit[q] = 0;
      end else begin
        open[q] = 1;
        g[q] = cfg.slots;
        batch[q] = cfg.credit_batch;
        slots[q] = cfg.slots;
        fanin[q] = cfg.fanin;
        epoch[q] = cfg.epoch;
        ret_base[q] = cfg.ret_base;
        parent_credit[q] = cfg.up_credits;
      end
    endfunction

    // One freed slot: one more pending grant for every producer
    function void slot_free(int unsigned q);
      if (!open[q]) return;
      pend[q]++;
      if (pend[q] == batch[q]) begin
        pend[q] = 0;
        g[q] = (g[q] + batch[q]) % 65536;
        for (int unsigned p = 0; p < fanin[q]; p++) begin
          credit_packet_exp_t pkt;
          pkt.ret_sid = child_sid((ret_base[q] + p) % NumChildren);
          pkt.qid = QidW'(q);
          pkt.epoch = EpochW'(epoch[q]);
          pkt.count = CreditW'(batch[q]);
          exp_pkts[q].push_back(pkt);
          pkts_granted++;
        end
      end
    endfunction

    function void take(int unsigned q);
      parent_credit[q]--;
    endfunction

    // A record that matches its frame is counted. It adds its count only while its queue is still
    // the incarnation whose epoch the frame carried.
    function bit rec_ok(rec_t r);
      return (r.rec_qid == r.qid) && r.tag_ok;
    endfunction

    function bit rec_live(rec_t r);
      return open[r.qid] && (r.rec_epoch == epoch[r.qid]);
    endfunction

    function void add(int unsigned q, longint unsigned count);
      longint unsigned sum;
      sum = longint'(parent_credit[q]) + count;
      parent_credit[q] = (sum > 65535) ? 65535 : int'(sum);
    endfunction

    function int unsigned outstanding();
      int unsigned n;
      n = 0;
      for (int unsigned q = 0; q < num_queues; q++) begin
        n += exp_pkts[q].size();
      end
      return n;
    endfunction

  endclass

endpackage
