Protocol models
===============

We model-checked the credit and epoch-replay protocol with rumur before pna_credit was written. There are
two Murphi models, each at the smallest size at which requests collide: two producers, one reducer queue of
two slots with a credit_batch of 1, and its parent. The message model checks the protocol between the
nodes of a reduction tree. The pipeline model checks, cycle by cycle, the path inside the reducer that reads
the protocol's state and writes it back later.

Both models follow the same conventions:

* A message or event that the receiving state does not expect is an error, not a silent drop. Stale
  messages are expected and are dropped by their epoch check.
* Sequence numbers, G and slot rounds are kept modulo 4. G minus the expected sequence number is at most
  the slot count (2), so an overrun is seen before the counters alias.
* Idle fields are undefined (empty channel entries, empty pipeline stages, fields of a free slot).
* Each protocol rule under test is a constant at the top of the model. The defaults are the specified
  protocol. The other settings reproduce the counterexamples listed under Findings.

Message model
-------------

``model/credit_msg.m`` contains two producers, the reducer queue (fan-in 2, 2 slots, credit_batch 1,
up_credits 2), its parent (a sink root of fan-in 1 with 2 slots, so the parent also covers the fan-in 1
case), and the fabric manager. The nodes are joined by channels that keep order per source and
destination, as the fabric does:

========================  ======================  =========================================
channel                   messages                fields
========================  ======================  =========================================
producer to reducer       contributions           epoch, seq, length error
reducer to producer       credit packets          epoch, count
reducer to parent         aggregates              epoch, seq (round), whole
parent to reducer         parent credits          epoch, count
========================  ======================  =========================================

The reducer decides a contribution in the order of the specification's checks (inactive, stale epoch,
length, sequence, credit), combines it into the slot of the producer's pointer, emits the slot in slot
order when it is complete and a parent credit is held, frees it, grants one credit per producer and sends
the credit packets in producer order. The parent decides aggregates as contributions of fan-in 1 and
returns one credit for each slot it frees. The fabric manager runs the replay procedure: parent first,
then the reducer, then each producer restarts at sequence 0 with ``slots`` credits at the new epoch. It can
start a replay at any time, up to two in a run, and one producer may send one contribution with a false
length, which latches the queue until the next replay.

The model checks:

* each slot emits once per epoch, with each producer's contribution exactly once and all of one round
* the parent receives the aggregates of an epoch in sequence and never without a credit
* credits granted minus credits used equals the free slots ahead of each producer, and those free slots
  are the ones at and after the producer's pointer
* a producer's credits plus the grants owed to it equal G minus its sequence number
* parent credits never go negative or above up_credits, and are conserved while the queue is open
* no data of an old epoch is combined after a replay, and no message of a newer epoch is dropped as stale
* credit jobs never exceed slots / credit_batch
* from every state the tree can return to a quiet state with every credit back with its owner (liveness),
  which is the deadlock check.

It leaves out the reducer's internal timing (every step is atomic here), close, the open of a fresh
queue, sibling reducers under the same parent, and the source-prefix check of credit frames. A channel
holds at most three messages. A sender waits when its channel is full, which prunes only runs in which
stale messages of two old epochs are still in flight together.

Pipeline model
--------------

``model/credit_pipe.m`` models one reducer queue, cycle by cycle, as the plan and the team contract lay it
out. One rule advances every stage by one cycle. Its parameters choose the environment for that cycle: a
lookup of either producer (at most one every two cycles, optionally with a length error found at tlast),
the fabric manager's replay or a producer restart, a parent credit of the current or of an old epoch, and
the output's ready. The queue runs at fan-in 2 or 1, chosen by the start state, so one run covers both.

=================================  =========================================================================
cycle (from lookup)                step
=================================  =========================================================================
0                                  speculative reads: descriptor epoch, producer context
1, 2                               in flight, a decision of the same producer forwards its new context
3                                  decision (active, epoch, sequence, G one cycle old), pointer resolved
4                                  slot count returns (forwarded from the previous write), first and complete
5                                  header beat, cmpl_rel for a completing contribution
6                                  data beat reads its line (forwarded from older beats in the ALU)
9                                  data line written, done to pna_ctx, completion to pna_emit
=================================  =========================================================================

The emitter decides staging one cycle after cmpl_rel: it stages only when its buffer is free, the queue
had no older released-unsent slot, the queue is active and a parent credit is available, and it takes the
credit then. Otherwise the slot is read back later (two cycles per line request) with the credit taken at
the start of the read-back. The buffer holds one aggregate until its last beat has left. An aggregate that
has not started is dropped when the queue goes inactive. slot_free reaches pna_credit two cycles after the
last line is in the buffer. pna_credit turns a free into a grant and a job, serves the job one producer at
a time through a two-cycle child-table read, and presents each packet until the output takes it. Credit
packets go first at frame boundaries. A replay drains as the contract says (inactive at once, then wait
until nothing of the queue is in the accumulator or on the output), resets the producer contexts and slot
counts, raises qev, keeps the queue inactive for three more cycles after the reopen write, and only then
posts its result.

The tables in the model are the producer contexts, the slot counts, the pool lines, G, pending frees, the
job count, the parent credits, the emitter's released-complete and ready counts and its next slot. The
model checks:

* ownership: no line of a slot is written while the slot's previous aggregate has not reached the emit
  buffer, and a read-back finds the whole aggregate of the expected round
* data: each producer's contribution is combined exactly once, into a line of its own round and epoch
* order: aggregates reach the buffer and the output in slot order
* the credit rules of the message model (grants against credits held and owed, parent-credit
  conservation, no take at zero credits, no overrun at a producer)
* deadlock, as the same liveness property.

It leaves out other queues (the emitter's arbitration between queues and the shared emit buffer), the
lengths of real frames (a contribution here is one header beat and one data line), backpressure of the
child table, credit_batch above 1, and the 17-cycle decision latency, which is shortened to 3 cycles with
the same forwarding rule.

Running the models
------------------

``make model`` runs both. Each verifier is built single-threaded and exits with a non-zero status on any
error, including a cover property that is never hit.

.. code-block:: sh

   rumur --threads 1 --pack-state off model/credit_msg.m -o build/model/credit_msg.c
   cc -O2 -mcx16 -o build/model/credit_msg build/model/credit_msg.c -lpthread
   build/model/credit_msg

   rumur --threads 1 --pack-state off model/credit_pipe.m -o build/model/credit_pipe.c
   cc -O2 -mcx16 -o build/model/credit_pipe build/model/credit_pipe.c -lpthread
   build/model/credit_pipe

=====================  ==========  ===========  ===========  =============
model                  states      state bits   rules fired  run time
=====================  ==========  ===========  ===========  =============
credit_msg             1,990,016   204          10,565,064   100 to 103 s
credit_pipe            1,027,712   385          5,113,058    204 to 264 s
=====================  ==========  ===========  ===========  =============

Run times were measured on one core of a shared eight-core machine under load, the longest with every
core busy. Both models finish inside five minutes, the pipeline model with only about 36 s to spare. A first version of the pipeline model kept sticky flags for its cover points. They
multiplied the state space, and it did not finish in 15 minutes. The cover points are now plain state
predicates.

Findings
--------

Each finding below is either a counterexample that rumur returned or a rule that the models needed. The
counterexamples are reproduced by the option named in the table.

=========================  =========================  ===========================================================
option                     setting                    result
=========================  =========================  ===========================================================
(defaults)                                            no error, every cover point hit
TOP_DOWN                   false                      no error
PROD_EPOCH_CHECK           false                      producer credit overrun
RESTART_AFTER              false                      contribution of a newer epoch dropped as stale
EPOCH_STEP                 0                          sequence error after a replay
HOLDOFF                    0                          sequence error after a replay (old contribution accepted)
QEV_WINS                   false                      producer credit overrun after a replay
SF_DELAY                   3                          producer credit overrun after a replay
CTX_FWD                    false                      sequence error on back-to-back contributions
=========================  =========================  ===========================================================

* **Producers must discard credit packets of another epoch.** P0 and P1 fill slot 0, it emits, and the
  credit packet for P0 is still in flight when the replay restarts P0 with two credits. If P0 accepts the
  old packet it holds three credits for two slots, and its third contribution is dropped as a contribution
  without credit, which latches the queue. The credit packet carries the epoch in its Tag and its record,
  so the producer can tell.
* **Producers restart only after the reducer's replay has returned its result.** Otherwise a contribution
  of the new epoch reaches a queue still at the old one and is dropped as stale, and that producer is one
  sequence number ahead for the rest of the epoch.
* **The order of the queue replays does not matter, provided every producer restarts after the last of
  them.** The model finds no error with the reducer replayed before its parent. We keep the specified
  top-down order.
* **A replay must move to an epoch that no message in flight carries.** With the same epoch, a
  contribution sent before the replay (seq 1) meets the reset context (expected seq 0) and latches the
  queue. The engine therefore compares them and rejects a replay to the queue's current epoch with
  BAD_PARAM, changing nothing.
* **The emitter's released-complete count reaches slots + 1.** A slot is freed once its aggregate is in
  the emit buffer, so with the output stalled the slot is granted again, refilled and completed while the
  old aggregate is still waiting to leave. The count (and the ready count) must hold slots + 1, and an
  assertion that it never exceeds slots would be wrong.
* **A slot_free in the cycle of its queue's qev is discarded, and none may arrive later.** With the drain
  as planned, the last slot_free of a staged aggregate can meet the qev in one cycle (the cover point is
  hit with slot_free two cycles behind the buffer). If pna_credit counted it, or if slot_free arrived one
  cycle later still, the new epoch would start with one grant too many and a producer would overrun.
* **The queue stays inactive after the reopen write for at least the decision latency.** With no hold, a
  contribution whose descriptor was read before the replay passes the epoch check and is combined into the
  reopened queue. This is the second review's case 3, reproduced.
* **Producer-context forwarding is needed.** Without it, a second contribution of the same producer
  decided within the read latency reads the old pointer and sequence number (the design review's first
  finding, reproduced).
* **A credit packet that is already presented when its job is cancelled is still sent.** The interface
  holds valid until ready, and the packet carries the old epoch, so the producer discards it. Packets not
  yet presented are cancelled.
* **Parent credits are conserved only while the queue is open.** A latched queue drops the parent's
  credit frames as inactive, and a staged aggregate dropped on the latch has used its credit. The replay
  sets the count back to up_credits, so nothing is lost across epochs.
* **Credit jobs are bounded.** A queue never holds more than slots / credit_batch batches waiting, plus
  the one in service.

Top-level tests
---------------

Each counterexample is also a top-level test (see the verification plan, section Top-level suite), run
against the engine and the transaction-level model:

=====================  =========================================================================
option                 top-level test
=====================  =========================================================================
PROD_EPOCH_CHECK       replay_inflight (a credit packet of the old epoch reaches a restarted producer)
RESTART_AFTER          replay_early (new-epoch contributions while the replay drains)
EPOCH_STEP             replay_same_epoch (the replay to the current epoch is rejected)
HOLDOFF                sr_old_epoch, reopen_first
QEV_WINS, SF_DELAY     replay_race
CTX_FWD                back_to_back
released-complete      refill_waiting (slots + 1 complete slots behind a stopped output)
=====================  =========================================================================
