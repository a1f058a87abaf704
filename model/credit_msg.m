-- SIZES
const
  NPROD      : 2;   -- producers, and the reducer's fan-in
  SLOTS      : 2;   -- reducer slots
  BATCH      : 1;   -- credit_batch
  UP_CREDITS : 2;   -- reducer up_credits, equal to the parent's slots
  SEQMOD     : 4;   -- sequence numbers and G are compared modulo this (more than SLOTS + 1)
  NEPOCH     : 3;   -- epochs 0 to 2
  MAXREPLAY  : 2;
  CAP        : 3;   -- messages in flight per channel
  MAXJOBS    : 2;   -- SLOTS / BATCH

  -- Protocol options; the defaults are the specified protocol. The other settings reproduce the
  -- counterexamples described in Protocol models.
  TOP_DOWN         : true;  -- replay the parent before the reducer
  PROD_EPOCH_CHECK : true;  -- producers drop credit packets of another epoch
  RESTART_AFTER    : true;  -- producers restart only after the reducer's replay has completed
  EPOCH_STEP       : 1;     -- a replay moves to a new epoch (0 reuses the current one)

type
  prod_t  : 0..NPROD-1;
  slot_t  : 0..SLOTS-1;
  seq_t   : 0..SEQMOD-1;
  epoch_t : 0..NEPOCH-1;
  cap_t   : 0..CAP;
  idx_t   : 0..CAP-1;

  contrib_t : record
    epoch : epoch_t;
    seq   : seq_t;
    bad   : boolean;   -- stated length differs from the queue's bytes
  end;

  agg_t : record
    epoch : epoch_t;
    seq   : seq_t;     -- round of the slot, which is also the parent's sequence number
    whole : boolean;   -- every producer's contribution combined exactly once
  end;

  credit_t : record
    epoch : epoch_t;
    count : 0..BATCH;
  end;

  contrib_chan_t : record n : cap_t; m : array[idx_t] of contrib_t; end;
  agg_chan_t     : record n : cap_t; m : array[idx_t] of agg_t; end;
  credit_chan_t  : record n : cap_t; m : array[idx_t] of credit_t; end;

  -- Reducer slot; round and epoch are undefined while the slot is empty
  slot_state_t : record
    cnt   : 0..NPROD;
    mask  : array[prod_t] of boolean;
    round : seq_t;
    epoch : epoch_t;
  end;

  fm_phase_t : enum { FmIdle, FmFirstDone, FmSecondDone };

var
  -- producers
  p_epoch   : array[prod_t] of epoch_t;
  p_seq     : array[prod_t] of seq_t;
  p_cred    : array[prod_t] of 0..SLOTS+BATCH;
  p_bad     : array[prod_t] of boolean;    -- sent a bad contribution in its epoch

  -- reducer queue
  r_epoch   : epoch_t;
  r_latched : boolean;
  r_seq     : array[prod_t] of seq_t;      -- producer context: expected seq
  r_ptr     : array[prod_t] of slot_t;     -- producer context: slot pointer
  r_slot    : array[slot_t] of slot_state_t;
  r_next    : slot_t;                      -- next slot to emit
  r_g       : seq_t;                       -- G, granted per producer
  r_pend    : 0..BATCH-1;
  r_jobs    : 0..MAXJOBS;                  -- credit batches not yet sent to every producer
  r_jp      : prod_t;                      -- next producer of the job in service
  r_pcred   : 0..UP_CREDITS;

  -- parent queue, fan-in 1, a sink root
  pa_epoch  : epoch_t;
  pa_seq    : seq_t;
  pa_occ    : 0..UP_CREDITS;               -- slots holding an aggregate

  -- channels, in order per source and destination
  ch_contrib : array[prod_t] of contrib_chan_t;
  ch_credit  : array[prod_t] of credit_chan_t;
  ch_agg     : agg_chan_t;
  ch_pcredit : credit_chan_t;

  -- fabric manager
  fm_phase     : fm_phase_t;
  fm_epoch     : epoch_t;                  -- epoch of the replay in progress, or the current one
  fm_replays   : 0..MAXREPLAY;
  fm_restarted : array[prod_t] of boolean;
  fm_errors    : 0..1;                     -- bad contributions still allowed

-- CHANNELS
procedure contrib_push(var c : contrib_chan_t; e : epoch_t; s : seq_t; b : boolean);
begin
  assert c.n < CAP "contribution channel overflow";
  c.m[c.n].epoch := e;
  c.m[c.n].seq := s;
  c.m[c.n].bad := b;
  c.n := c.n + 1;
end;

procedure contrib_pop(var c : contrib_chan_t);
begin
  for i : idx_t do
    if i + 1 < c.n then
      c.m[i] := c.m[i + 1];
    end;
  end;
  c.n := c.n - 1;
  undefine c.m[c.n];
end;

procedure agg_push(var c : agg_chan_t; e : epoch_t; s : seq_t; w : boolean);
begin
  assert c.n < CAP "aggregate channel overflow";
  c.m[c.n].epoch := e;
  c.m[c.n].seq := s;
  c.m[c.n].whole := w;
  c.n := c.n + 1;
end;

procedure agg_pop(var c : agg_chan_t);
begin
  for i : idx_t do
    if i + 1 < c.n then
      c.m[i] := c.m[i + 1];
    end;
  end;
  c.n := c.n - 1;
  undefine c.m[c.n];
end;

procedure credit_push(var c : credit_chan_t; e : epoch_t; k : 0..BATCH);
begin
  assert c.n < CAP "credit channel overflow";
  c.m[c.n].epoch := e;
  c.m[c.n].count := k;
  c.n := c.n + 1;
end;

procedure credit_pop(var c : credit_chan_t);
begin
  for i : idx_t do
    if i + 1 < c.n then
      c.m[i] := c.m[i + 1];
    end;
  end;
  c.n := c.n - 1;
  undefine c.m[c.n];
end;

-- REDUCER HELPERS
procedure slot_clear(var s : slot_state_t);
begin
  s.cnt := 0;
  for p : prod_t do
    s.mask[p] := false;
  end;
  undefine s.round;
  undefine s.epoch;
end;

-- Slots that can still take producer p's next contributions
function free_for(p : prod_t) : 0..SLOTS;
var n : 0..SLOTS;
begin
  n := 0;
  for k : slot_t do
    if r_slot[k].cnt < NPROD & !r_slot[k].mask[p] then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Credits granted to p and not yet in its hands
function credits_owed(p : prod_t) : 0..SLOTS+BATCH*MAXJOBS+CAP*BATCH;
var n : 0..SLOTS+BATCH*MAXJOBS+CAP*BATCH;
begin
  n := r_jobs * BATCH;
  if r_jobs > 0 & r_jp > p then
    n := n - BATCH;
  end;
  for i : idx_t do
    if i < ch_credit[p].n then
      if ch_credit[p].m[i].epoch = r_epoch then
        n := n + ch_credit[p].m[i].count;
      end;
    end;
  end;
  return n;
end;

function pcred_in_flight() : 0..2*CAP;
var n : 0..2*CAP;
begin
  n := 0;
  for i : idx_t do
    if i < ch_agg.n then
      if ch_agg.m[i].epoch = r_epoch then
        n := n + 1;
      end;
    end;
    if i < ch_pcredit.n then
      if ch_pcredit.m[i].epoch = r_epoch then
        n := n + ch_pcredit.m[i].count;
      end;
    end;
  end;
  return n;
end;

procedure reducer_replay(e : epoch_t);
begin
  r_epoch := e;
  r_latched := false;
  for p : prod_t do
    r_seq[p] := 0;
    r_ptr[p] := 0;
  end;
  for k : slot_t do
    slot_clear(r_slot[k]);
  end;
  r_next := 0;
  r_g := SLOTS;
  r_pend := 0;
  r_jobs := 0;
  r_jp := 0;
  r_pcred := UP_CREDITS;
end;

procedure parent_replay(e : epoch_t);
begin
  pa_epoch := e;
  pa_seq := 0;
  pa_occ := 0;
end;

procedure producer_restart(p : prod_t; e : epoch_t);
begin
  p_epoch[p] := e;
  p_seq[p] := 0;
  p_cred[p] := SLOTS;
  p_bad[p] := false;
end;

procedure fm_first_step();
begin
  fm_epoch := fm_epoch + EPOCH_STEP;
  fm_replays := fm_replays + 1;
  if TOP_DOWN then
    parent_replay(fm_epoch);
  else
    reducer_replay(fm_epoch);
  end;
  fm_phase := FmFirstDone;
  for p : prod_t do
    fm_restarted[p] := false;
  end;
end;

procedure fm_second_step();
begin
  if TOP_DOWN then
    reducer_replay(fm_epoch);
  else
    parent_replay(fm_epoch);
  end;
  fm_phase := FmSecondDone;
end;

-- INITIAL STATE
startstate
begin
  for p : prod_t do
    producer_restart(p, 0);
    undefine ch_contrib[p];
    ch_contrib[p].n := 0;
    undefine ch_credit[p];
    ch_credit[p].n := 0;
    fm_restarted[p] := true;
  end;
  reducer_replay(0);
  parent_replay(0);
  undefine ch_agg;
  ch_agg.n := 0;
  undefine ch_pcredit;
  ch_pcredit.n := 0;
  fm_phase := FmIdle;
  fm_epoch := 0;
  fm_replays := 0;
  fm_errors := 1;
end;

-- PRODUCERS
ruleset p : prod_t do

  rule "producer sends a contribution"
    p_cred[p] > 0 & ch_contrib[p].n < CAP
  ==>
  begin
    contrib_push(ch_contrib[p], p_epoch[p], p_seq[p], false);
    p_seq[p] := (p_seq[p] + 1) % SEQMOD;
    p_cred[p] := p_cred[p] - 1;
  end;

  -- One contribution with a false length, which latches the queue
  rule "producer sends a bad contribution"
    p_cred[p] > 0 & ch_contrib[p].n < CAP & fm_errors > 0 & fm_phase = FmIdle & fm_replays < MAXREPLAY
  ==>
  begin
    contrib_push(ch_contrib[p], p_epoch[p], p_seq[p], true);
    p_seq[p] := (p_seq[p] + 1) % SEQMOD;
    p_cred[p] := p_cred[p] - 1;
    p_bad[p] := true;
    fm_errors := 0;
  end;

  rule "producer takes a credit packet"
    ch_credit[p].n > 0
  ==>
  var c : credit_t;
  begin
    c := ch_credit[p].m[0];
    credit_pop(ch_credit[p]);
    if c.epoch = p_epoch[p] | !PROD_EPOCH_CHECK then
      if p_cred[p] + c.count > SLOTS then
        error "producer credit overrun: more credits than slots";
      end;
      p_cred[p] := p_cred[p] + c.count;
    end;
  end;

end;

-- REDUCER
ruleset p : prod_t do

  rule "reducer decides a contribution"
    ch_contrib[p].n > 0
  ==>
  var c : contrib_t;
      k : slot_t;
  begin
    c := ch_contrib[p].m[0];
    contrib_pop(ch_contrib[p]);
    if r_latched then
      -- ErrInactive
    elsif c.epoch != r_epoch then
      if c.epoch > r_epoch then
        error "contribution of a newer epoch dropped as stale";
      end;
      -- ErrStale
    elsif c.bad then
      r_latched := true;  -- ErrLength
    else
      if c.seq != r_seq[p] then
        error "sequence gap or repeat in a correct run";
      end;
      if (r_g + SEQMOD - c.seq) % SEQMOD = 0 then
        error "contribution without credit in a correct run";
      end;
      k := r_ptr[p];
      if r_slot[k].cnt = NPROD then
        error "contribution into a complete slot that has not emitted";
      end;
      if r_slot[k].cnt = 0 then
        r_slot[k].round := c.seq;
        r_slot[k].epoch := c.epoch;
      else
        if r_slot[k].epoch != r_epoch then
          error "old-epoch data combined after a replay";
        end;
        if r_slot[k].round != c.seq then
          error "contributions of different rounds combined";
        end;
      end;
      if r_slot[k].mask[p] then
        error "producer contribution combined twice";
      end;
      r_slot[k].mask[p] := true;
      r_slot[k].cnt := r_slot[k].cnt + 1;
      -- slots complete in slot order
      if r_slot[k].cnt = NPROD then
        for i : slot_t do
          if (i + SLOTS - r_next) % SLOTS < (k + SLOTS - r_next) % SLOTS then
            if r_slot[i].cnt != NPROD then
              error "slot completed out of slot order";
            end;
          end;
        end;
      end;
      r_ptr[p] := (k + 1) % SLOTS;
      r_seq[p] := (c.seq + 1) % SEQMOD;
    end;
  end;

end;

rule "reducer emits an aggregate"
  !r_latched & r_slot[r_next].cnt = NPROD & r_pcred > 0 & ch_agg.n < CAP
==>
var w : boolean;
begin
  if r_slot[r_next].epoch != r_epoch then
    error "aggregate of old-epoch data";
  end;
  w := true;
  for p : prod_t do
    w := w & r_slot[r_next].mask[p];
  end;
  agg_push(ch_agg, r_epoch, r_slot[r_next].round, w);
  r_pcred := r_pcred - 1;
  slot_clear(r_slot[r_next]);
  r_next := (r_next + 1) % SLOTS;

  -- the freed slot is one more grant for every producer
  if r_pend + 1 = BATCH then
    r_pend := 0;
    r_g := (r_g + BATCH) % SEQMOD;
    if r_jobs = MAXJOBS then
      error "credit jobs beyond slots / credit_batch";
    end;
    r_jobs := r_jobs + 1;
  else
    r_pend := r_pend + 1;
  end;
end;

rule "reducer sends a credit packet"
  r_jobs > 0 & ch_credit[r_jp].n < CAP
==>
begin
  credit_push(ch_credit[r_jp], r_epoch, BATCH);
  if r_jp = NPROD - 1 then
    r_jp := 0;
    r_jobs := r_jobs - 1;
  else
    r_jp := r_jp + 1;
  end;
end;

rule "reducer takes a parent credit"
  ch_pcredit.n > 0
==>
var c : credit_t;
begin
  c := ch_pcredit.m[0];
  credit_pop(ch_pcredit);
  if r_latched then
    -- ErrInactive
  elsif c.epoch != r_epoch then
    if c.epoch > r_epoch then
      error "parent credit of a newer epoch dropped as stale";
    end;
    -- ErrStale
  else
    if r_pcred + c.count > UP_CREDITS then
      error "parent credits above up_credits";
    end;
    r_pcred := r_pcred + c.count;
  end;
end;

-- PARENT
rule "parent decides an aggregate"
  ch_agg.n > 0
==>
var a : agg_t;
begin
  a := ch_agg.m[0];
  agg_pop(ch_agg);
  if a.epoch != pa_epoch then
    if a.epoch > pa_epoch then
      error "aggregate of a newer epoch dropped as stale at the parent";
    end;
    -- ErrStale
  else
    if !a.whole then
      error "aggregate without every producer's contribution";
    end;
    if a.seq != pa_seq then
      error "aggregate sequence gap or repeat at the parent";
    end;
    if pa_occ = UP_CREDITS then
      error "aggregate without parent credit";
    end;
    pa_occ := pa_occ + 1;
    pa_seq := (pa_seq + 1) % SEQMOD;
  end;
end;

-- The parent emits and frees a slot, and returns one credit
rule "parent frees a slot"
  pa_occ > 0 & ch_pcredit.n < CAP
==>
begin
  pa_occ := pa_occ - 1;
  credit_push(ch_pcredit, pa_epoch, 1);
end;

-- FABRIC MANAGER
rule "fabric manager starts a replay"
  fm_phase = FmIdle & fm_replays < MAXREPLAY
==>
begin
  fm_first_step();
end;

rule "fabric manager replays the second queue"
  fm_phase = FmFirstDone
==>
begin
  fm_second_step();
  if forall q : prod_t do fm_restarted[q] end then
    fm_phase := FmIdle;
  end;
end;

ruleset p : prod_t do
  rule "fabric manager restarts a producer"
    (fm_phase = FmSecondDone | (!RESTART_AFTER & fm_phase = FmFirstDone)) & !fm_restarted[p]
  ==>
  begin
    producer_restart(p, fm_epoch);
    fm_restarted[p] := true;
    if fm_phase = FmSecondDone & forall q : prod_t do fm_restarted[q] end then
      fm_phase := FmIdle;
    end;
  end;
end;

-- INVARIANTS
invariant "parent credits never above up_credits"
  r_pcred <= UP_CREDITS;

invariant "granted minus used equals the free slots ahead of each producer"
  forall p : prod_t do
    (r_g + SEQMOD - r_seq[p]) % SEQMOD + r_pend = free_for(p)
    & forall i : slot_t do
        i < free_for(p) ->
          (r_slot[(r_ptr[p] + i) % SLOTS].cnt < NPROD & !r_slot[(r_ptr[p] + i) % SLOTS].mask[p])
      end
  end;

invariant "producer credits agree with the reducer's grants"
  forall p : prod_t do
    p_epoch[p] = r_epoch & fm_restarted[p] ->
      p_cred[p] + credits_owed(p) = (r_g + SEQMOD - p_seq[p]) % SEQMOD
  end;

invariant "parent credits are conserved within an epoch"
  (r_epoch = pa_epoch & !r_latched) ->
    r_pcred + pa_occ + pcred_in_flight() = UP_CREDITS;

invariant "credit jobs bounded"
  r_jobs <= MAXJOBS;

-- PROGRESS
-- From every state the tree can drain to a quiet state with every credit back at its owner.
liveness "tree can always return to quiet"
  fm_phase = FmIdle & !r_latched & r_epoch = pa_epoch
  & r_jobs = 0 & r_pcred = UP_CREDITS & pa_occ = 0 & ch_agg.n = 0 & ch_pcredit.n = 0
  & forall p : prod_t do
      p_epoch[p] = r_epoch & p_cred[p] = SLOTS & ch_contrib[p].n = 0 & ch_credit[p].n = 0
    end
  & forall k : slot_t do r_slot[k].cnt = 0 end;

-- CORNER CASES
cover "replay of the reducer while a producer's last credit is in flight"
  fm_phase = FmSecondDone & exists p : prod_t do
    p_cred[p] = 0 & ch_credit[p].n > 0 & !fm_restarted[p]
  end;

cover "parent credits at zero with every slot full"
  r_pcred = 0 & forall k : slot_t do r_slot[k].cnt = NPROD end;

cover "stale contribution in flight to a replayed reducer"
  exists p : prod_t do
    ch_contrib[p].n > 0 & ch_contrib[p].m[0].epoch < r_epoch
  end;

cover "stale credit packet in flight to a restarted producer"
  exists p : prod_t do
    ch_credit[p].n > 0 & ch_credit[p].m[0].epoch < p_epoch[p]
  end;

cover "stale aggregate in flight to a replayed parent"
  ch_agg.n > 0 & ch_agg.m[0].epoch < pa_epoch;

cover "stale parent credit in flight to a replayed reducer"
  ch_pcredit.n > 0 & ch_pcredit.m[0].epoch < r_epoch;

cover "queue latched"
  r_latched;

cover "second replay"
  fm_replays = MAXREPLAY & fm_phase = FmIdle;
