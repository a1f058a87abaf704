-- SIZES
const
  MAXFANIN  : 2;   -- the queue runs at fan-in 1 or 2, chosen by the start state
  SLOTS     : 2;
  BATCH     : 1;   -- credit_batch
  UPC       : 1;   -- up_credits
  SEQMOD    : 4;   -- sequence numbers, rounds and G modulo this
  NEPOCH    : 2;
  MAXREPLAY : 1;
  DEC       : 3;   -- lookup to decision, in cycles
  ACCW      : 3;   -- data line read to write, in cycles
  MAXJOBS   : 2;   -- SLOTS / BATCH
  MAXFLY    : 4;   -- decided contributions not yet out of the accumulator

  -- Rules under test; the defaults are the plan. The other settings reproduce the counterexamples
  -- described in Protocol models.
  HOLDOFF     : DEC;   -- cycles the queue stays inactive after the reopen write
  QEV_WINS    : true;  -- a slot_free in the cycle of the queue's qev is discarded
  SF_DELAY    : 2;     -- cycles from the last line in the emit buffer to slot_free at pna_credit (1 to 3)
  CTX_FWD     : true;  -- producer-context forwarding at the decision

type
  prod_t  : 0..MAXFANIN-1;
  slot_t  : 0..SLOTS-1;
  seq_t   : 0..SEQMOD-1;
  epoch_t : 0..NEPOCH-1;
  mask_t  : array[prod_t] of boolean;

  -- Contribution between lookup and decision, with its speculative reads
  look_t : record
    v        : boolean;
    pid      : prod_t;
    epoch    : epoch_t;
    round    : seq_t;     -- sequence number in the ARG
    bad      : boolean;   -- length error found at tlast
    rd_epoch : epoch_t;   -- descriptor epoch read at lookup
    rd_seq   : seq_t;     -- producer context read at lookup, corrected by forwarding
    rd_ptr   : slot_t;
  end;

  -- Accepted contribution, from the decision to the end of the accumulator
  acc_t : record
    v        : boolean;
    pid      : prod_t;
    epoch    : epoch_t;
    round    : seq_t;
    bad      : boolean;
    slot     : slot_t;
    rd_cnt   : 0..MAXFANIN;  -- slot count read after the pointer is resolved
    first    : boolean;
    complete : boolean;
    mask     : mask_t;    -- data line value after this beat combines (accumulator stages)
  end;

  line_t : record
    v     : boolean;      -- the line holds data of some round
    mask  : mask_t;
    round : seq_t;
    epoch : epoch_t;
  end;

  fwd_t : record
    v     : boolean;
    slot  : slot_t;
    round : seq_t;
  end;

  rb_t : record
    v     : boolean;
    data  : boolean;      -- data line (else header line)
    ok    : boolean;      -- the pool held the whole aggregate of the expected round when read
  end;

  buf_t   : enum { BufFree, BufStaged, BufRead, BufSend };
  out_t   : enum { OutNone, OutCredit, OutAgg };
  job_t   : enum { JobIdle, JobRead, JobPresent };
  fm_t    : enum { FmIdle, FmDrain, FmReopen, FmDone };

  state_t : record
    fanin       : 1..MAXFANIN;

    -- PRODUCERS
    p_epoch     : array[prod_t] of epoch_t;
    p_seq       : array[prod_t] of seq_t;
    p_cred      : array[prod_t] of 0..SLOTS;
    p_restarted : array[prod_t] of boolean;
    gap         : boolean;                    -- a lookup entered last cycle

    -- DECISION PATH (pna_ctx)
    look        : array[0..DEC-1] of look_t;  -- look[DEC-1] is decided this cycle
    ctx_seq     : array[prod_t] of seq_t;
    ctx_ptr     : array[prod_t] of slot_t;
    cnt         : array[slot_t] of 0..MAXFANIN-1;
    cnt_st      : acc_t;                      -- count read returns, first and complete resolved
    q_epoch     : epoch_t;
    q_latched   : boolean;
    q_draining  : boolean;
    q_hold      : 0..HOLDOFF;
    q_active    : boolean;                    -- registered
    q_fly       : 0..MAXFLY;
    qev         : boolean;                    -- registered pulse to pna_credit and pna_emit

    -- ACCUMULATOR
    hdr_beat    : acc_t;                      -- header beat issued this cycle
    data_beat   : acc_t;                      -- data beat issued this cycle (line read)
    alu         : array[0..ACCW-1] of acc_t;  -- alu[ACCW-1] writes the line this cycle
    fwd_hdr     : array[0..1] of fwd_t;       -- header line on its way to the emit buffer
    pool        : array[slot_t] of line_t;

    -- EMIT (pna_emit)
    -- A slot is freed once its aggregate is in the emit buffer, so it can complete again before that
    -- aggregate has left: both counts reach SLOTS + 1.
    e_rc        : 0..SLOTS+1;                 -- released complete, not sent
    e_rdy       : 0..SLOTS+1;                 -- of those, accumulator completion ok
    e_next      : slot_t;
    e_sreq      : fwd_t;                      -- staging decision due this cycle
    e_sreq_1st  : boolean;                    -- no older released-unsent slot
    e_sreq_ok   : boolean;                    -- tlast length check passed
    e_buf       : buf_t;
    e_bslot     : slot_t;
    e_bround    : seq_t;
    e_bh        : boolean;
    e_bd        : boolean;
    e_rb_d      : boolean;                    -- read-back of the data line is due this cycle
    e_rb        : array[0..1] of rb_t;        -- read-back responses, e_rb[1] arrives this cycle
    e_sf        : array[0..2] of boolean;     -- slot_free pulse pipeline
    o_kind      : out_t;
    o_beat      : 0..1;
    o_pid       : prod_t;
    o_epoch     : epoch_t;
    o_round     : seq_t;

    -- CREDIT (pna_credit)
    c_epoch     : epoch_t;
    c_g         : seq_t;
    c_grd       : seq_t;                      -- g_rd, one cycle behind
    c_pend      : 0..BATCH-1;
    c_jobs      : 0..MAXJOBS;
    c_job       : job_t;
    c_jp        : prod_t;
    c_rt        : 0..1;                       -- child read latency
    c_cepoch    : epoch_t;                    -- epoch of the presented credit packet
    c_cancel    : boolean;
    c_pcred     : 0..UPC;

    -- PARENT AND FABRIC MANAGER
    pa_epoch    : epoch_t;
    pa_held     : 0..UPC;                     -- aggregates the parent will return a credit for
    pa_stale    : 0..UPC;                     -- old-epoch parent credits still in flight
    fm          : fm_t;
    fm_replays  : 0..MAXREPLAY;
    fm_errors   : 0..1;

    -- GHOSTS
    g_hold      : array[slot_t] of boolean;   -- complete aggregate not yet in the emit buffer
    g_out       : seq_t;                      -- round of the next aggregate on the output
  end;

var
  s : state_t;

-- HELPERS
procedure look_clear(var x : look_t);
begin
  undefine x;
  x.v := false;
end;

procedure acc_clear(var x : acc_t);
begin
  undefine x;
  x.v := false;
end;

procedure fwd_clear(var x : fwd_t);
begin
  undefine x;
  x.v := false;
end;

procedure rb_clear(var x : rb_t);
begin
  undefine x;
  x.v := false;
end;

procedure line_clear(var x : line_t);
begin
  undefine x;
  x.v := false;
end;

function full(m : mask_t) : boolean;
begin
  return forall p : prod_t do p < s.fanin -> m[p] end;
end;

-- Credits granted to producer p that it does not hold yet
function owed(p : prod_t) : 0..MAXJOBS*BATCH+BATCH;
var n : 0..MAXJOBS*BATCH+BATCH;
begin
  n := s.c_jobs * BATCH;
  if s.c_job != JobIdle & !s.c_cancel then
    if s.c_jp > p then
      n := n - BATCH;
    end;
  end;
  if s.o_kind = OutCredit then
    if s.o_pid = p & s.o_epoch = s.c_epoch then
      n := n + BATCH;
    end;
  end;
  return n;
end;

-- Parent credits taken by the aggregate in the emit buffer or on the output
function pcred_in_emit() : 0..1;
begin
  return (s.e_buf != BufFree ? 1 : 0);
end;

-- CLOCK
-- One cycle of the whole queue. Every stage reads the state at the start of the cycle (s) and writes
-- the state at its end (n).
procedure clock(inc : 0..4; fmc : 0..3; cinc : 0..2; rdy : boolean);
var
  n          : state_t;
  p          : prod_t;
  k          : slot_t;
  x          : acc_t;
  lk         : look_t;
  base       : line_t;
  agg_done   : boolean;
  cpkt_taken : boolean;
  take       : boolean;
  staging    : boolean;
  sf_now     : boolean;
  rc         : 0..SLOTS+1;
  dec_wr     : boolean;   -- the decision writes a producer context this cycle
  dec_pid    : prod_t;
  dec_seq    : seq_t;
  dec_ptr    : slot_t;
  cnt_wr     : boolean;   -- the count stage writes a slot count this cycle
  cnt_slot   : slot_t;
  cnt_val    : 0..MAXFANIN-1;
  found      : boolean;
begin
  n := s;
  agg_done := false;
  cpkt_taken := false;
  take := false;
  staging := false;
  dec_wr := false;
  cnt_wr := false;
  undefine dec_pid;
  undefine dec_seq;
  undefine dec_ptr;
  undefine cnt_slot;
  undefine cnt_val;

  -- OUTPUT
  -- Frames are two beats and are chosen at frame boundaries, credit packets first.
  if s.o_kind != OutNone then
    if rdy then
      if s.o_beat = 1 then
        if s.o_kind = OutAgg then
          agg_done := true;
          if s.o_round != s.g_out then
            error "aggregates of the queue left out of slot order";
          end;
          n.g_out := (s.g_out + 1) % SEQMOD;
          if s.o_epoch = s.pa_epoch then
            if s.pa_held = UPC then
              error "aggregate reached the parent without a parent credit";
            end;
            n.pa_held := s.pa_held + 1;
          end;
        else
          -- the producer drops a credit packet of another epoch
          p := s.o_pid;
          if s.o_epoch = s.p_epoch[p] then
            if s.p_cred[p] + BATCH > SLOTS then
              error "producer credit overrun: more credits than slots";
            end;
            n.p_cred[p] := s.p_cred[p] + BATCH;
          end;
        end;
        n.o_kind := OutNone;
        undefine n.o_beat;
        undefine n.o_pid;
        undefine n.o_epoch;
        undefine n.o_round;
      else
        n.o_beat := 1;
      end;
    end;
  else
    if s.c_job = JobPresent then
      cpkt_taken := true;
      n.o_kind := OutCredit;
      n.o_pid := s.c_jp;
      n.o_epoch := s.c_cepoch;
      n.o_beat := (rdy ? 1 : 0);
    elsif s.e_buf != BufFree & s.e_bh & s.e_bd & s.q_active then
      n.o_kind := OutAgg;
      n.o_epoch := s.q_epoch;
      n.o_round := s.e_bround;
      n.o_beat := (rdy ? 1 : 0);
      n.e_buf := BufSend;
    end;
  end;

  -- Released-complete count after this cycle's send
  rc := s.e_rc;
  if agg_done then
    if s.e_rdy = 0 | s.e_rc = 0 then
      error "aggregate sent before its completion";
    end;
    rc := s.e_rc - 1;
    n.e_rdy := s.e_rdy - 1;
    n.e_next := (s.e_next + 1) % SLOTS;
    n.e_buf := BufFree;
    undefine n.e_bslot;
    undefine n.e_bround;
    undefine n.e_bh;
    undefine n.e_bd;
  end;
  n.e_rc := rc;

  -- CREDIT JOBS
  if s.c_job = JobPresent & cpkt_taken then
    if s.c_cancel | s.c_jp = s.fanin - 1 then
      if !s.c_cancel then
        n.c_jobs := s.c_jobs - 1;
      end;
      n.c_job := JobIdle;
      n.c_cancel := false;
      undefine n.c_jp;
      undefine n.c_cepoch;
    else
      n.c_jp := s.c_jp + 1;
      n.c_job := JobRead;
      n.c_rt := 0;
      undefine n.c_cepoch;
    end;
  elsif s.c_job = JobRead then
    if s.c_rt = 1 then
      n.c_job := JobPresent;
      n.c_cepoch := s.c_epoch;
      undefine n.c_rt;
    else
      n.c_rt := 1;
    end;
  elsif s.c_job = JobIdle & s.c_jobs > 0 then
    n.c_job := JobRead;
    n.c_jp := 0;
    n.c_rt := 0;
  end;

  -- ACCUMULATOR WRITE
  x := s.alu[ACCW-1];
  if x.v then
    k := x.slot;
    if x.first & s.g_hold[k] then
      error "write into a slot whose aggregate has not reached the emit buffer";
    end;
    n.pool[k].v := true;
    n.pool[k].mask := x.mask;
    n.pool[k].round := x.round;
    n.pool[k].epoch := x.epoch;
    if x.complete then
      n.g_hold[k] := true;
      if !x.bad then
        n.e_rdy := n.e_rdy + 1;
      end;
    end;
    -- done: the contribution has left the accumulator
    n.q_fly := s.q_fly - 1;
    if x.bad then
      n.q_latched := true;
    end;
  end;
  for i : 0..ACCW-1 do
    if i = 0 then
      n.alu[0] := s.data_beat;
    else
      n.alu[i] := s.alu[i - 1];
    end;
  end;

  -- ACCUMULATOR READ
  -- A data beat reads its line, taking the value of an older beat of the same line still in the ALU.
  x := s.data_beat;
  if x.v then
    k := x.slot;
    if x.first then
      for q : prod_t do
        x.mask[q] := (q = x.pid);
      end;
    else
      base := s.pool[k];
      found := false;
      for i : 0..ACCW-1 do
        if !found & s.alu[i].v then
          if s.alu[i].slot = k then
            base.v := true;
            base.mask := s.alu[i].mask;
            base.round := s.alu[i].round;
            base.epoch := s.alu[i].epoch;
            found := true;
          end;
        end;
      end;
      if !base.v then
        error "combine into a line that holds no data";
      end;
      if base.epoch != x.epoch then
        error "old-epoch data combined after a replay";
      end;
      if base.round != x.round then
        error "contributions of different rounds combined";
      end;
      if base.mask[x.pid] then
        error "producer contribution combined twice";
      end;
      x.mask := base.mask;
      x.mask[x.pid] := true;
    end;
    if x.complete & !full(x.mask) then
      error "slot completed without every producer's contribution";
    end;
    n.alu[0] := x;
  end;

  -- HEADER BEAT AND RELEASE
  x := s.hdr_beat;
  n.data_beat := x;
  fwd_clear(n.fwd_hdr[0]);
  n.fwd_hdr[1] := s.fwd_hdr[0];
  fwd_clear(n.e_sreq);
  undefine n.e_sreq_1st;
  undefine n.e_sreq_ok;
  if x.v then
    if x.complete then
      k := x.slot;
      if s.g_hold[k] then
        error "header write into a slot whose aggregate has not reached the emit buffer";
      end;
      n.fwd_hdr[0].v := true;
      n.fwd_hdr[0].slot := k;
      n.fwd_hdr[0].round := x.round;
      -- cmpl_rel; staging is decided next cycle
      n.e_rc := rc + 1;
      n.e_sreq.v := true;
      n.e_sreq.slot := k;
      n.e_sreq.round := x.round;
      n.e_sreq_1st := (rc = 0);
      n.e_sreq_ok := !x.bad;
    end;
  end;

  -- COUNT STAGE
  x := s.cnt_st;
  acc_clear(n.hdr_beat);
  if x.v then
    x.first := (x.rd_cnt = 0);
    x.complete := (x.rd_cnt + 1 = s.fanin);
    cnt_wr := true;
    cnt_slot := x.slot;
    cnt_val := (x.complete ? 0 : x.rd_cnt + 1);
    n.cnt[x.slot] := cnt_val;
    n.hdr_beat := x;
  end;

  -- DECISION
  lk := s.look[DEC-1];
  acc_clear(n.cnt_st);
  if lk.v then
    if !s.q_active then
      -- ErrInactive
      if lk.epoch = s.q_epoch & !s.q_latched & !s.q_draining & s.fm != FmReopen then
        error "contribution of the current epoch dropped as inactive";
      end;
    elsif lk.epoch != lk.rd_epoch then
      if lk.epoch > lk.rd_epoch then
        error "contribution of a newer epoch dropped as stale";
      end;
      -- ErrStale
    else
      if lk.round != lk.rd_seq then
        error "sequence gap or repeat in a correct run";
      end;
      if (s.c_grd + SEQMOD - lk.round) % SEQMOD = 0 then
        error "contribution without credit in a correct run";
      end;
      if s.q_fly = MAXFLY then
        error "more contributions in flight than the model holds";
      end;
      n.q_fly := n.q_fly + 1;
      dec_wr := true;
      dec_pid := lk.pid;
      dec_seq := (lk.round + 1) % SEQMOD;
      dec_ptr := (lk.rd_ptr + 1) % SLOTS;
      n.ctx_seq[lk.pid] := dec_seq;
      n.ctx_ptr[lk.pid] := dec_ptr;
      -- slot count read, forwarded from the count stage's write of this cycle
      x.v := true;
      x.pid := lk.pid;
      x.epoch := lk.epoch;
      x.round := lk.round;
      x.bad := lk.bad;
      x.slot := lk.rd_ptr;
      undefine x.first;
      undefine x.complete;
      undefine x.mask;
      if cnt_wr & cnt_slot = lk.rd_ptr then
        x.rd_cnt := cnt_val;
      else
        x.rd_cnt := s.cnt[lk.rd_ptr];
      end;
      n.cnt_st := x;
    end;
  end;

  -- LOOKUP PIPELINE
  -- A later packet of the same producer takes the context that the decision writes this cycle.
  for i : 0..DEC-2 do
    lk := s.look[i];
    if lk.v & dec_wr & CTX_FWD then
      if lk.pid = dec_pid then
        lk.rd_seq := dec_seq;
        lk.rd_ptr := dec_ptr;
      end;
    end;
    n.look[i + 1] := lk;
  end;
  look_clear(n.look[0]);
  n.gap := false;
  if inc > 0 then
    p := (inc - 1) % 2;
    n.gap := true;
    n.look[0].v := true;
    n.look[0].pid := p;
    n.look[0].epoch := s.p_epoch[p];
    n.look[0].round := s.p_seq[p];
    n.look[0].bad := (inc >= 3);
    n.look[0].rd_epoch := s.q_epoch;
    if dec_wr & CTX_FWD & dec_pid = p then
      n.look[0].rd_seq := dec_seq;
      n.look[0].rd_ptr := dec_ptr;
    else
      n.look[0].rd_seq := s.ctx_seq[p];
      n.look[0].rd_ptr := s.ctx_ptr[p];
    end;
    n.p_seq[p] := (s.p_seq[p] + 1) % SEQMOD;
    n.p_cred[p] := n.p_cred[p] - 1;
    if inc >= 3 then
      n.fm_errors := 0;
    end;
  end;

  -- EMIT BUFFER
  -- Lines arriving for the aggregate in the buffer: forwarded header and data lines, or read-back responses.
  sf_now := false;
  if s.e_buf = BufStaged then
    if s.fwd_hdr[1].v then
      if s.fwd_hdr[1].slot = s.e_bslot then
        n.e_bh := true;
      end;
    end;
    x := s.alu[ACCW-1];
    if x.v then
      if x.complete & x.slot = s.e_bslot then
        n.e_bd := true;
      end;
    end;
  elsif s.e_buf = BufRead then
    if s.e_rb[1].v then
      if !s.e_rb[1].ok then
        error "read-back found the slot overwritten or incomplete";
      end;
      if s.e_rb[1].data then
        n.e_bd := true;
      else
        n.e_bh := true;
      end;
    end;
  end;
  if (s.e_buf = BufStaged | s.e_buf = BufRead) & n.e_buf = s.e_buf then
    if n.e_bh & n.e_bd & !(s.e_bh & s.e_bd) then
      sf_now := true;
      k := s.e_bslot;
      n.g_hold[k] := false;
      if s.e_bround % SLOTS != k | k != s.e_next then
        error "aggregate reached the emit buffer out of slot order";
      end;
    end;
  end;

  -- read-back requests; the response returns two cycles later
  n.e_rb[1] := s.e_rb[0];
  rb_clear(n.e_rb[0]);
  n.e_rb_d := false;
  if s.e_rb_d & s.e_buf = BufRead then
    k := s.e_bslot;
    n.e_rb[0].v := true;
    n.e_rb[0].data := true;
    n.e_rb[0].ok := s.pool[k].v & s.g_hold[k];
    if n.e_rb[0].ok then
      n.e_rb[0].ok := full(s.pool[k].mask) & s.pool[k].round = s.e_bround & s.pool[k].epoch = s.q_epoch;
    end;
  end;

  -- staging decision, one cycle after cmpl_rel
  if s.e_sreq.v then
    if s.e_buf = BufFree & s.e_sreq_1st & s.e_sreq_ok & s.q_active & s.c_pcred > 0 then
      staging := true;
      take := true;
      n.e_buf := BufStaged;
      n.e_bslot := s.e_sreq.slot;
      n.e_bround := s.e_sreq.round;
      n.e_bh := false;
      n.e_bd := false;
    end;
  end;

  -- read-back of the next ready slot in free cycles
  if !staging & s.e_buf = BufFree & s.e_rdy > 0 & s.q_active & s.c_pcred > 0 then
    take := true;
    k := s.e_next;
    n.e_buf := BufRead;
    n.e_bslot := k;
    n.e_bround := s.pool[k].round;
    n.e_bh := false;
    n.e_bd := false;
    n.e_rb[0].v := true;
    n.e_rb[0].data := false;
    n.e_rb[0].ok := s.g_hold[k];
    n.e_rb_d := true;
  end;

  -- an aggregate that has not started is dropped when its queue goes inactive
  if (s.e_buf = BufStaged | s.e_buf = BufRead) & !s.q_active then
    n.e_buf := BufFree;
    undefine n.e_bslot;
    undefine n.e_bround;
    undefine n.e_bh;
    undefine n.e_bd;
    n.e_rb_d := false;
    rb_clear(n.e_rb[0]);
    sf_now := false;
  end;

  -- slot_free pipeline
  n.e_sf[0] := sf_now;
  n.e_sf[1] := s.e_sf[0];
  n.e_sf[2] := s.e_sf[1];

  -- CREDIT: GRANTS AND PARENT CREDITS
  n.c_grd := s.c_g;
  if s.e_sf[SF_DELAY - 1] then
    if s.c_pend + 1 = BATCH then
      n.c_pend := 0;
      n.c_g := (s.c_g + BATCH) % SEQMOD;
      if n.c_jobs = MAXJOBS then
        error "credit jobs beyond slots / credit_batch";
      end;
      n.c_jobs := n.c_jobs + 1;
    else
      n.c_pend := s.c_pend + 1;
    end;
  end;
  if take then
    if s.c_pcred = 0 then
      error "parent credit taken at zero";
    end;
    n.c_pcred := s.c_pcred - 1;
  end;
  if cinc = 1 then
    -- credit of the parent's current epoch; an inactive queue drops it
    n.pa_held := n.pa_held - 1;
    if s.q_active & s.pa_epoch = s.c_epoch then
      if n.c_pcred = UPC then
        error "parent credits above up_credits";
      end;
      n.c_pcred := n.c_pcred + 1;
    end;
  elsif cinc = 2 then
    n.pa_stale := s.pa_stale - 1;
  end;

  -- QUEUE EVENT
  -- Replay: pna_credit and pna_emit discard the queue's state in the cycle of qev.
  n.qev := false;
  if s.qev then
    if take then
      error "parent credit taken in the cycle of the queue's replay";
    end;
    n.c_epoch := s.q_epoch;
    if QEV_WINS then
      n.c_g := SLOTS;
      n.c_pend := 0;
      n.c_jobs := 0;
    else
      n.c_g := (SLOTS + n.c_g + SEQMOD - s.c_g) % SEQMOD;
      n.c_pend := n.c_pend;
      n.c_jobs := n.c_jobs - s.c_jobs;
    end;
    n.c_pcred := UPC;
    if n.c_job = JobPresent then
      n.c_cancel := true;
    elsif n.c_job = JobRead then
      n.c_job := JobIdle;
      undefine n.c_jp;
      undefine n.c_rt;
    end;
    n.e_rc := 0;
    n.e_rdy := 0;
    n.e_next := 0;
    fwd_clear(n.e_sreq);
    undefine n.e_sreq_1st;
    undefine n.e_sreq_ok;
    if n.e_buf != BufFree then
      error "aggregate left in the emit buffer at replay";
    end;
    for i : slot_t do
      n.g_hold[i] := false;
      line_clear(n.pool[i]);
    end;
    n.g_out := 0;
  end;

  -- QUEUE STATE (pna_ctx)
  if s.q_hold > 0 then
    n.q_hold := s.q_hold - 1;
  end;
  if fmc = 1 then
    -- queue_replay: the parent was replayed first
    n.q_draining := true;
    n.fm := FmDrain;
    n.fm_replays := s.fm_replays + 1;
    n.pa_epoch := s.pa_epoch + 1;
    n.pa_stale := n.pa_held;
    n.pa_held := 0;
  end;
  if s.q_draining & s.q_fly = 0 & s.o_kind != OutAgg then
    -- drain done: qev next cycle, then the walk and the reopen
    n.qev := true;
    n.q_epoch := s.q_epoch + 1;
    for i : prod_t do
      n.ctx_seq[i] := 0;
      n.ctx_ptr[i] := 0;
    end;
    for i : slot_t do
      n.cnt[i] := 0;
    end;
    n.q_draining := false;
    n.q_latched := false;
    n.q_hold := HOLDOFF;
    n.fm := FmReopen;
  end;
  -- the command result is posted once the queue is active again
  if s.fm = FmReopen & s.q_active then
    n.fm := FmDone;
  end;
  if fmc >= 2 then
    p := fmc - 2;
    n.p_epoch[p] := s.q_epoch;
    n.p_seq[p] := 0;
    n.p_cred[p] := SLOTS;
    n.p_restarted[p] := true;
    if forall i : prod_t do i = p | i >= s.fanin | s.p_restarted[i] end then
      n.fm := FmIdle;
    end;
  end;
  n.q_active := !n.q_latched & !n.q_draining & n.q_hold = 0;

  s := n;
end;

-- INITIAL STATE
ruleset f : 1..MAXFANIN do startstate
begin
  undefine s;
  s.fanin := f;
  for p : prod_t do
    s.p_epoch[p] := 0;
    s.p_seq[p] := 0;
    s.p_cred[p] := SLOTS;
    s.p_restarted[p] := true;
    s.ctx_seq[p] := 0;
    s.ctx_ptr[p] := 0;
  end;
  s.gap := false;
  for i : 0..DEC-1 do
    look_clear(s.look[i]);
  end;
  for k : slot_t do
    s.cnt[k] := 0;
    line_clear(s.pool[k]);
    s.g_hold[k] := false;
  end;
  acc_clear(s.cnt_st);
  s.q_epoch := 0;
  s.q_latched := false;
  s.q_draining := false;
  s.q_hold := 0;
  s.q_active := true;
  s.q_fly := 0;
  s.qev := false;
  acc_clear(s.hdr_beat);
  acc_clear(s.data_beat);
  for i : 0..ACCW-1 do
    acc_clear(s.alu[i]);
  end;
  fwd_clear(s.fwd_hdr[0]);
  fwd_clear(s.fwd_hdr[1]);
  s.e_rc := 0;
  s.e_rdy := 0;
  s.e_next := 0;
  fwd_clear(s.e_sreq);
  s.e_buf := BufFree;
  s.e_rb_d := false;
  rb_clear(s.e_rb[0]);
  rb_clear(s.e_rb[1]);
  for i : 0..2 do
    s.e_sf[i] := false;
  end;
  s.o_kind := OutNone;
  s.c_epoch := 0;
  s.c_g := SLOTS;
  s.c_grd := SLOTS;
  s.c_pend := 0;
  s.c_jobs := 0;
  s.c_job := JobIdle;
  s.c_cancel := false;
  s.c_pcred := UPC;
  s.pa_epoch := 0;
  s.pa_held := 0;
  s.pa_stale := 0;
  s.fm := FmIdle;
  s.fm_replays := 0;
  s.fm_errors := 1;
  s.g_out := 0;
end; end;

-- ENVIRONMENT
-- inc: 0 no lookup, 1 and 2 a contribution of producer 0 or 1, 3 and 4 the same with a length error at tlast.
-- fmc: 0 nothing, 1 queue_replay, 2 and 3 restart producer 0 or 1.
-- cinc: 0 nothing, 1 a parent credit of the current epoch, 2 a stale parent credit.
ruleset inc : 0..4; fmc : 0..3; cinc : 0..2; rdy : boolean do
  rule "clock"
    (inc = 0 | ((inc - 1) % 2 < s.fanin & !s.gap & s.p_cred[(inc - 1) % 2] > 0
                & (inc < 3 | (s.fm_errors > 0 & s.fm = FmIdle & s.fm_replays < MAXREPLAY))))
    & (fmc = 0
       | (fmc = 1 & s.fm = FmIdle & s.fm_replays < MAXREPLAY)
       | (fmc >= 2 & fmc - 2 < s.fanin & s.fm = FmDone & !s.p_restarted[(fmc - 2) % 2]))
    & (cinc = 0 | (cinc = 1 & s.pa_held > 0) | (cinc = 2 & s.pa_stale > 0))
  ==>
  begin
    if fmc = 1 then
      for p : prod_t do
        s.p_restarted[p] := false;
      end;
    end;
    clock(inc, fmc, cinc, rdy);
  end;
end;

-- INVARIANTS
invariant "granted minus used equals credits held and owed, per producer"
  forall p : prod_t do
    (p < s.fanin & s.p_epoch[p] = s.c_epoch & s.p_restarted[p] & s.fm = FmIdle) ->
      s.p_cred[p] + owed(p) = (s.c_g + SEQMOD - s.p_seq[p]) % SEQMOD
  end;

invariant "parent credits are conserved within an epoch"
  (s.pa_epoch = s.c_epoch & !s.q_latched & s.fm = FmIdle) ->
    s.c_pcred + pcred_in_emit() + s.pa_held = UPC;

-- PROGRESS
liveness "queue can always return to quiet"
  s.fm = FmIdle & s.q_active & s.q_fly = 0 & s.e_rc = 0 & s.e_buf = BufFree & s.o_kind = OutNone
  & s.c_jobs = 0 & s.c_job = JobIdle & s.c_pcred = UPC & s.pa_held = 0
  & !s.cnt_st.v & !s.hdr_beat.v & !s.data_beat.v
  & (forall i : 0..DEC-1 do !s.look[i].v end)
  & (forall i : 0..ACCW-1 do !s.alu[i].v end)
  & (forall p : prod_t do p < s.fanin -> (s.p_epoch[p] = s.q_epoch & s.p_cred[p] = SLOTS) end)
  & (forall k : slot_t do s.cnt[k] = 0 end);

-- CORNER CASES
cover "slot refilled while its aggregate is on the output"
  s.alu[ACCW-1].v & s.o_kind = OutAgg & s.alu[ACCW-1].first & s.o_round % SLOTS = s.alu[ACCW-1].slot;
cover "parent credits at zero with every slot complete"
  s.c_pcred = 0 & s.e_rc >= SLOTS;
cover "replay with a producer's last credit in flight"
  s.q_draining & exists p : prod_t do p < s.fanin & s.p_cred[p] = 0 & owed(p) > 0 end;
cover "slot_free in the cycle of qev"
  s.qev & s.e_sf[SF_DELAY - 1];
cover "producer-context forwarding"
  s.look[DEC-1].v & exists i : 0..DEC-2 do s.look[i].v & s.look[i].pid = s.look[DEC-1].pid end;
cover "accumulator forwarding"
  s.data_beat.v & !s.data_beat.first
  & exists i : 0..ACCW-1 do s.alu[i].v & s.alu[i].slot = s.data_beat.slot end;
cover "cut-through staging"                                      s.e_buf = BufStaged;
cover "read-back"                                                s.e_buf = BufRead;
cover "staged or read-back aggregate dropped"
  (s.e_buf = BufStaged | s.e_buf = BufRead) & !s.q_active;
cover "queue latched"                                            s.q_latched;
cover "fan-in 1 contribution opens and completes its slot"
  s.fanin = 1 & s.hdr_beat.v & s.hdr_beat.first & s.hdr_beat.complete;
cover "fan-in 1 replay"                                          s.fanin = 1 & s.qev;
cover "credit packet presented when the job was cancelled"       s.c_cancel;
cover "released-complete count above slots"                      s.e_rc = SLOTS + 1;
