Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked from the
requirements and the plan only. They worked concrete cases through it and reported faults they could show.
A second review of the plan added six cases. The table keeps each failing case, its severity, the fix (or
the reason for none) and the test or run that covers it.

Test names are ``unit:<unit>/<test>`` for a unit testbench (``make unit UNIT=<unit>``), ``top:<test>`` for
the top-level suite and ``model:<model>`` for a protocol model (``make model``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Producer 0 sends seq 0 and seq 1 ten cycles apart. The second one's speculative reads see the old
       slot pointer, fetch slot 0's count and write it into slot 1, which then completes early or never.
     - serious
     - The slot count is read and written only after the pointer is resolved, in packet order, with
       forwarding from the previous packet.
     - ``unit:ctx/b2b`` (fan-in 1, 2 and 3 with one producer ahead), ``top:back_to_back``
   * - 2
     - A replica keeps the SL of the Replicate that made it, so a second engine's Replicate failed the
       check that DA equals Segment List[SL] and dropped it.
     - serious
     - REPLICATE skips the DA check. REDUCE and CREDIT keep it.
     - ``top:repl_two_level``
   * - 3
     - A root that reduces and then replicates looped its aggregate out through the switch. The aggregate
       and its replicas compete for the output, the replica buffer fills and the input stops.
     - serious
     - A ``local`` destination writes the aggregate straight into the replica buffer, gated by reserved
       space.
     - ``top:root_local`` (8 producers, 8 children, full rate)
   * - 4
     - An ACL rule replaced at the same priority in one batch is visible to packets of the old version, and
       the cleanup after the drain erases the new rule.
     - serious
     - ``acl_add`` needs a free index. A change is an add at a free index and a delete in the same batch.
     - ``top:acl_move``, ``unit:acl/move``, ``unit:acl/busy``
   * - 5
     - Signed saturating carries did not fit the pool banks: they are produced during the payload, and the
       bank budget overflows for packed 16-bit lanes at 512 bytes or 32-bit lanes at 2,048 bytes.
     - serious
     - A separate two-bank guard memory is read and written with each data line, placed per queue by a
       guard base, 1,024 data lines in all.
     - ``unit:accum/order``, ``unit:accum/stream`` (signed saturating types at full rate), ``top:intake``
       (25 signed saturating queues), ``top:intake_wide`` (2,048-byte contributions at full rate in 32-bit
       and packed 16-bit lanes, all 1,024 guard entries)
   * - 6
     - Sixty-four producers sending 0x7FFFFFFF give a carry count of +32, which 6 bits read as -32, so the
       result saturates the wrong way.
     - serious
     - 7-bit carry counts.
     - ``unit:accum/order`` (fan-in 64, every lane at the maximum and at the minimum), ``top:ops_all`` (full build, fan-in 64)
   * - 7
     - The staged aggregate's queue latches, nothing frees the single emit buffer, every other queue's
       emission stops and the replay waits for ever.
     - serious
     - Stage only for an eligible queue, take the parent credit at staging, drop a staged but unstarted
       aggregate when its queue latches or closes. The replay's drain does not wait for it.
     - ``unit:emit/latch_staged``, ``unit:emit/close_staged``, ``top:latch_staged``
   * - 8
     - ``queue_close`` drained nothing, and a reopen inherited old contributions, credit jobs and slot counts.
       The first open after reset saw random counts.
     - serious
     - Close drains like replay. Open initializes every per-queue structure it uses and is rejected while
       the queue drains.
     - ``unit:ctx/queue_cmds`` (includes the first open after reset from a random initial state), ``top:close_reopen``
   * - 9
     - A frame longer than its stated length wrote past its slot into a neighbouring queue.
     - serious
     - The parser marks every beat past the stated length, and the accumulator never writes outside the
       granted lines.
     - ``unit:accum/overlong``, ``unit:parse/length``, ``top:err_overlong``
   * - 10
     - The completion path had no slack: waiting for the whole aggregate came to about 26 cycles against 24,
       and the decision took 17 cycles against 16.
     - serious
     - Cut-through emission of a staged aggregate once its last beat is validated. The decision budget is 18
       cycles and the lookup result is due 15 cycles after issue.
     - ``top:latency``: 24 cycles at 64 bytes and 17 at 512 bytes; ``unit:emit/latency``
   * - 11
     - Meeting 13 cycles and 160 bits per prefix together needed one-cycle levels of stride 5 and 6.
     - serious
     - The lookup budget is 15 cycles. The strides and node format are chosen below with their storage
       computation, and a make target measures storage on the benchmark.
     - ``unit:sid_lpm/storage`` (155.1 bits per prefix); every lookup of every ``sid_lpm`` test is checked at 15 cycles
   * - 12
     - An ``acl_add`` executed during the initialization walk is wiped by the walk.
     - minor
     - Commands are accepted but not executed until the walk ends.
     - ``unit:tblmgr/init``, ``unit:csr/init``, ``top:init_cmds`` (a queue's whole set-up written from
       the first cycle after reset)
   * - 13
     - Ingress and egress counter updates need two read-modify-writes a cycle in one single-port memory.
     - minor
     - Separate ingress and egress counter memories (1R1W).
     - ``unit:csr/counters`` (random events on every port at full rate)
   * - 14
     - The slot-count memory was four times too large.
     - minor
     - Index it by the slot's first line divided by four (1,024 entries).
     - ``unit:ctx/random`` (slot counts of 24 queues of random shape)
   * - 15
     - The ACL source vectors had no copy-on-write reserve.
     - minor
     - 512 vector entries.
     - No longer applies. The chunk vector tables that replaced the source trie (R1 below) have no per-prefix
       entries to reserve, and a new rule's bits stay hidden by the live mask until ``commit``.
       ``unit:acl/move``, ``unit:acl/churn``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The emitter reserved at the decision of a completing contribution waits for data that sits behind a
       pass-through frame, which cannot leave because the emitter is reserved. The input hangs.
     - serious
     - The emitter is reserved, and the parent credit taken, only when the completing contribution leaves
       the FIFO head for the accumulator.
     - ``unit:emit/pass_deadlock``, ``top:sr_pass_ahead``
   * - S2
     - A slot decided while the emitter is busy goes to the pool, and the next slot of its queue, decided
       when the emitter is idle, is staged and leaves first. The parent sees a sequence gap.
     - serious
     - The emitter counts completing slots from their release, and stages for cut-through only when the
       queue has no older released slot unsent.
     - ``unit:emit/slot_order``, ``top:sr_order``
   * - S3
     - A contribution of the old epoch whose reads started before a replay's writes is decided after the
       reopen with the old epoch it read, and is combined into the new epoch.
     - serious
     - After the last state write of replay or open, the queue stays inactive until every packet whose
       reads started before that write has been decided.
     - ``unit:ctx/replay_race``, ``top:sr_old_epoch``
   * - S4
     - A Replicate frame whose IPv6 length states more than the replica buffer never fits and blocks the
       input for ever.
     - serious
     - A REPLICATE frame whose stated size exceeds the buffer is dropped as a length mismatch. The actual
       length is checked at ``tlast`` before any copy, and a failing frame's space is released.
     - ``unit:repl/len_err``, ``top:sr_repl_len``
   * - S5
     - ``group_set`` wrote group entries in place, so a frame part-way through its copies switched to the new
       children.
     - serious
     - Group entries are versioned and switched at commit. Each frame keeps its group entry until its last
       copy. Children are written only to unused entries.
     - ``unit:repl/version``, ``unit:repl/local_aggregate_version``, ``top:sr_group_commit``
   * - S6
     - A reset in mid-frame left the egress with a cut frame to which the next frame was appended, and the
       parser took a mid-frame beat as a first beat.
     - serious
     - ``rst_ni`` is the streams' ``ARESETn``. Both neighbours discard cut frames and resume at a first
       beat, and the engine never continues a cut frame.
     - ``top:reset_mid`` (frames cut on both streams), ``unit:parse/reset``, ``unit:emit/reset_mid``

Review of the ACL and the versioned local aggregates
----------------------------------------------------

The producer ACL, the versioned ``local`` aggregates, the shared group table and the per-queue state moved
into SRAM changed the architecture, so they went through the same kind of review. The reviewer had no part
in them and worked from the requirements, the original plan, the interface specification and these
architecture notes, without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The ACL source trie (10-bit root, nine levels of stride 6) cannot hold 256 rules of every shape. Ten
       /56 source prefixes under one /52 need ten internal prefixes in one level-8 node, which holds nine,
       so the tenth ``acl_add`` is refused. Thirty-three /58 racks with three /64 hosts each under one /52
       need 33 child nodes under one node, a 64-word block, which is the whole level-9 bank, so adds are
       refused early and a copy-on-write of that block (a delete included) can never find room.
     - serious
     - Fixed by leaving the trie. A trie that holds every set needs a compacting rebuild and about twice the
       memory, so the source is matched in eleven chunk vector tables (six bits each, four in the last),
       ANDed like the qid and pid vectors. Any 256 rules fit, and a delete only clears a mask bit. The
       requirement names a source-prefix trie, so the README lists the departure.
     - ``unit:acl/dense_node``, ``unit:acl/wide_node``, ``unit:acl/every_shape``, ``top:acl_shapes``
   * - R2
     - The plan's 512 source-vector entries can never be more than half used. An entry is held by a pending
       rule or by a live rule deleted in the batch, and a rule index cannot be reused inside a batch, so the
       two versions together never refer to more than 256 prefixes.
     - minor
     - 256 entries, shared between the versions. The fix of R1 later removed the source-vector table, and
       with it this finding.
     - No longer applies. ``unit:acl/all_rules`` and ``unit:acl/every_shape`` hold 256 rules of distinct
       prefixes
   * - R3
     - ``queue_close`` followed by ``queue_open`` with the same epoch lets a contribution or a parent credit
       of the closed incarnation pass the epoch check of the new one.
     - serious
     - The engine cannot see frames on the fabric. The specification gives the fabric manager the rule
       (a reopen and any later epoch must differ from every epoch whose frames may still be in flight), and
       the engine rejects a replay to the current epoch.
     - ``top:replay_same_epoch``, ``unit:ctx/replay_epoch``; the reopen rule is a rule of use with no test
   * - R4
     - A revived ACL entry (its prefix deleted and added again in one batch) could lose the bits of live
       rules if its vector were rewritten, or miss a covering rule added in between if the add walk skipped
       it.
     - minor
     - The fix of R1 removed the entries. An ``acl_add`` now rewrites its own rule's bit in every row and
       touches no other rule's bit, so nothing is shared between rules to lose.
     - ``unit:acl/revive``, ``unit:acl/churn``
   * - R5
     - A ``pna_emit`` queue-state update of the old epoch could land after the queue event that clears the
       queue's word, and a pick could read a next slot that a write in the same cycle changes.
     - serious
     - Every stage of the update pipeline compares its queue with the queue event and drops the update.
       Picks and releases share the claim stage and its forward of the previous cycle's write.
     - ``unit:emit/queue_event_update``, assertion ``claim_sees_start``
   * - R6
     - It was not stated when a ``local`` aggregate has started, whether a dropped one returns its replica
       space, or what an aggregate to an empty group counts.
     - minor
     - The specification states all three. An aggregate has started once its first beat is offered to the
       replica buffer, a dropped one returns its reservation, and one to an empty group counts in LocalAgg
       only.
     - ``top:local_inbuf``, ``top:local_replay``, ``top:local_empty`` (a ``local`` queue whose group is
       empty), ``unit:repl/local_aggregate_version``
   * - R7
     - A take and a parent-credit add of the same queue in one cycle, and the configuration memory shared by
       the credit intake and the credit jobs, had no stated order.
     - minor
     - The add stage takes over a take of its queue in the same cycle and writes the flags last. The intake
       has priority over a job's read, and only a queue event's write goes before it.
     - ``unit:credit/forward``

Review of the chunk-table ACL and the registered replica tables
-----------------------------------------------------------------

The chunk vector tables of the ACL, the registered requests into the group and child tables of
``pna_repl`` and the parent-credit take from a register in ``pna_emit`` were reviewed in the same way, from
the documents alone. No serious fault was found. The cases tried without a fault include a rule move with
a lookup issued in the commit cycle, an add and a delete of one index in a batch, an add under every lookup
rate, a commit, reclaim or reset against an add in progress, a group write against a decision read, a local
aggregate's group read against a commit one cycle before, in and after its first beat, and a parent credit
against a drop, a queue event and an add in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The README still described the source trie, its failures and its figures, and did not list the
       departure from the requirement that R1 refers to.
     - minor
     - README updated.
     - reading
   * - S2
     - A ``local`` aggregate offered while a long Replicate frame holds the replica buffer, with a
       ``commit`` before its first beat is written: the specification gave it the version live at the
       offer, the design the one live at the write.
     - minor
     - The specification now states the design's rule, the version live when the first beat is written.
       Holding and dropping still turn on the offer.
     - ``top:local_group_commit`` (the model accepts either version until the first beat is written, so
       the exact cycle is not checked)
   * - S3
     - A child write still in ``pna_repl``'s one-entry buffer when a ``commit`` makes its group live was
       safe only by a few cycles of margin between the last child write and the commit, which nothing
       stated or checked.
     - minor
     - ``pna_tblmgr`` posts a ``group_set`` result only after its last child write has left the buffer, and
       a ``commit`` starts only after the previous command has posted, so a commit never meets a buffered
       child write.
     - assertion ``no_commit_with_buffered_write`` in every test, ``unit:repl``, ``top:hitless`` and the
       group tests
   * - S4
     - A group write waiting in its buffer when a ``commit`` pulses lands in the new version only if the
       group's pending flag is set when the write enters the buffer. The notes did not say so, and listed
       the per-group flags differently in two places.
     - minor
     - The flag and the entry were already set when the write enters the buffer. The notes now say so and
       list the same three flags in both places.
     - assertion ``buffered_write_pending``, reached by ``unit:repl`` (a commit in the cycle after a group
       write)
   * - S5
     - A command that fails two checks (``acl_add`` to a busy index with a reversed qid range) had no stated
       status.
     - minor
     - The specification gives the order: BAD_OPCODE, BAD_LENGTH, BAD_PARAM, BAD_ARG, then the unit's
       status, DUPLICATE before TABLE_FULL.
     - ``unit:tblmgr`` decode tests, ``top:status_order`` (commands with two faults each, under
       traffic)
   * - S6
     - The chunk width was chosen to fit a macro, without an area comparison.
     - minor
     - Compared below. Six-bit chunks take the least area.
     - reading
   * - S7
     - A queue command written after 64 ``acl_add`` commands waits about 66,000 cycles, which the
       specification did not say.
     - minor
     - Stated in the specification, with the advice to write urgent queue commands first.
     - ``unit:acl/add_time`` (1,026 cycles an add under full lookup load)

For the chunk width we estimated area from the ASAP7 library and the macro outlines: a fakeram7_64x256 covers
1,556 um2, and a 4,096-bit array of flops (the wrapper's limit for flops) about 2,000 um2 (0.29 um2 a flop)
with its write enables and read multiplexer. Eleven 6-bit chunks in 64 x 256 macros come to 17,116 um2.
Sixteen 4-bit chunks in flops would take about 32,000 um2, thirteen 5-bit chunks would each fill half a 64 x
256 macro (20,228 um2), and 7-bit chunks need two macros each (31,120 um2). The last chunk has only four bits,
and its 16 rows in flops would still take more than the macro.

Code review before release
--------------------------

A review of the landed RTL and its figures, before the release, found three faults.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - ``pna_sid_lpm_update`` held about 790 lines of logic in one 27-state sequencer, past the limit of
       about 600 lines for a module.
     - minor
     - Split into a sequencer and the decide, bottom, gather and path-copy steps, each a module, with the
       same cycle behavior (every bank access, request and result compared cycle by cycle on all unit
       tests).
     - ``unit:sid_lpm`` (all tests), planted faults M22 to M24
   * - C2
     - With no table update, 64-byte contributions and Replicate frames at the full input rate stalled the
       input in 0.4 % to 1.2 % of cycles while the output was 28 % busy. A pass-through or Replicate frame
       at the head of the ingress FIFO waited for its target (behind a credit packet, an aggregate or a
       replica on the output, or for the replica writer's space check), and with the input valid in every
       cycle the FIFO never drained, so every such wait cost an input cycle.
     - serious
     - A 32-beat output buffer behind the release takes pass-through and Replicate beats, so the head
       leaves the ingress FIFO while its target is busy. The input is now held only when that buffer is
       full. The ingress FIFO went from 64 to 32 beats, which still covers the decision latency.
     - ``top:input_stall`` (phases a to e, stalls judged against the specification's rule),
       ``unit:parse/outbuf``, ``top:hitless``
   * - C3
     - The hitless figure counted every input stall in the batch window, so it mixed the cost of the batch
       with the stalls of C2.
     - minor
     - ``hitless`` reports the batch window, the same traffic without a batch over a window of the same
       length, and their difference. The 2 % limit is checked on the batch window's total.
     - ``top:hitless``

Review of the release changes
-----------------------------

The output buffer of ``pna_parse``, the retimed lookup of ``pna_sid_lpm`` with its 64-word banks and the
wrappers' area rule were reviewed from the documents alone, by a reviewer who had no part in them. The
cases tried without a fault include the decision, completion, ingress FIFO and hitless budgets recomputed
with the buffer, a table write against a wrongly predicted bank use, a lookup between trie levels during a
``commit``, a delete that collapses a node under full lookup load, a deadlock through the buffer with a
Replicate frame waiting for space, and reset in mid-traffic.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A transit frame looked up under version 5 is held in the output buffer (``m_axis_tready`` low) after
       its last beat entered it. Counted as left at that point, it let ``commit`` post version 6 before the
       frame left the engine. The same gap, shorter, existed through the old two-entry skid.
     - serious
     - A looked-up pass-through frame is counted as left at its last beat on ``m_axis``, reported by
       ``pna_emit`` with its version.
     - ``top:commit_passthrough``
   * - F2
     - The interface said that frames in the output buffer wait for their own targets while those behind
       them move on, and the architecture that they leave in release order.
     - minor
     - The specification states release order with one head, and the buffer's capacity.
     - ``top:input_stall``, ``unit:parse/outbuf``
   * - F3
     - The memory table and the storage figures still gave 32-word banks 2 to 4 and 155.1 bits per prefix.
     - minor
     - Tables and README brought to 64-word banks and 157.3 bits per prefix.
     - ``unit:sid_lpm/storage``
   * - F4
     - The notes stated the old wrapper rule (flops up to 4,096 bits), and gave timing as the reason for the
       64-word banks, which no longer holds once every bank is a macro.
     - minor
     - One rule stated everywhere. The 64-word banks are kept for capacity: at 32 words, bank 2 refuses an
       insert after 30 prefixes in the worst plan, below the 58-prefix guarantee.
     - ``unit:sid_lpm/capacity``
   * - F5
     - The synthesis table came from revisions before the output buffer, the retimed lookup and the
       wrappers' area rule.
     - minor
     - ``make synth`` run again on the release RTL.
     - ``make synth``
   * - F6
     - The README still gave a 64-beat ingress FIFO and the old hitless and stall figures, and the
       architecture an idle input cycle between Replicate frames.
     - minor
     - Updated.
     - reading

Review of the memory read contract and the port paths
------------------------------------------------------

A code review of the release RTL, and the first layouts, found the faults below. The fixes changed the
RAM wrappers' contract, the read side of three buffers and the port paths of ``pna_parse``, ``pna_emit``
and ``pna_csr``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A pass-through frame's head beat waits in the ingress FIFO of ``pna_parse`` while ``m_axis`` is
       stopped. The FIFO had read the word once and relied on the register file holding it, but the
       platform's macros define no output in a cycle that follows no read, so the beat sent when the
       output resumes is undefined. The head of the output buffer and the line store of ``pna_emit`` did
       the same.
     - serious
     - The wrappers' read data is valid only in the cycle after a read. Their behavioral models and the
       gate-level macro models drive noise (Verilator) or X (Icarus) in every other cycle. A waiting head
       is read again in every cycle, and the emitter's packer reads a waiting line again until it is
       taken.
     - ``unit:parse/stall_*``, ``unit:emit/stall_*``, ``top:stall_out``, ``top:stall_hold``, and every
       other test on the noise models
   * - G2
     - The proofs took the RAM models' undriven read data as a free value, but ``read_slang`` drives an
       undriven net with x, which the optimizer folds to constants, so a proof saw one fixed word after an
       idle cycle and one fixed word for the table-version proof's unwatched bits.
     - minor
     - Every proof that reads the RAM models turns x into free values (``setundef -anyseq``) before
       ``prep``.
     - ``make formal``
   * - G3
     - The AXI4-Lite write valid reached the command FIFO's RAM write enable through the handshake logic,
       and failed setup at WC in layout by 67 ps.
     - minor
     - The accepted word is written into the RAM one cycle later from a register. It is counted at
       acceptance, so space, full and overflow are unchanged.
     - ``unit:csr``, ``top:regs``, ``make pnr``
   * - G4
     - The emitter's line count reached the load enable of its 600-flop output skid through the packer's
       ready, and failed setup at WC by 63.5 ps after global routing.
     - minor
     - Two output entries written and read in turn, each loading in every cycle while empty. The same
       stage replaced the output skid of ``pna_parse``, whose input register, frame registers and RAM
       enables were also taken off its input ports.
     - ``top:latency`` (24 cycles, unchanged), ``top:intake``, ``make pnr``
   * - G5
     - The counters of frames sent count a frame when its last beat enters the emitter's output stage, up
       to two frames before ``m_axis`` takes it. The specification did not say when they count.
     - minor
     - Specified.
     - ``top:stall_hold``
   * - G6
     - The ports of a unit were timed in layout against 200 ps of clock latency, while the built tree is
       about 600 ps deep at WC. Nearly every input failed hold after clock tree synthesis, and the hold
       buffers crowded the macro edges until detailed placement failed.
     - minor
     - After clock tree synthesis the port delays are referred to a flop of the built tree, and the
       macros get wider halos.
     - ``make pnr``

Review of the scheduler, the drain, the counters and the port paths
-------------------------------------------------------------------

A second code review read the common blocks, ``pna_parse``, ``pna_emit``, ``pna_csr`` and the top level
against the specification, and showed each fault on a testbench of its own. Tests written from the
specification alone then drove each case at the ports. Further tests written from the specification
found the gaps and faults in H4 to H6, the port-path checks of the units found H7, and a layout found
H8.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Two truncated completing contributions (a stated 64-byte payload in a 94-byte frame) leave the
       FIFO two cycles apart while the output is stopped. The emitter's scheduler keeps one completion in
       a hold while a release and a start use its port, and the second completion arrives while the hold
       is full and is dropped. The queue's last aggregate is then never sent.
     - serious
     - A completing contribution whose length verdict is bad at its first beat is not announced as a
       release, since its slot can never be staged. Every announced release then spans three cycles or
       more, which an assertion checks.
     - ``top:trunc_hold``, ``top:trunc_mix``, ``unit:parse``
   * - H2
     - A ``queue_replay`` or ``queue_close`` while the queue's aggregate is stopped on ``m_axis`` posts its
       result once the last beat has entered the two-beat output stage, before the beat has left.
     - serious
     - The last beat of an aggregate carries a tag through the output stage, and the queue's transmit state
       ends when that beat is taken. The next aggregate starts once it has left.
     - ``top:drain_on_output``, ``unit:emit/replay_on_output``
   * - H3
     - Per-queue error events at the full rate fill the counter unit's per-queue event FIFOs, and a
       per-queue ``stat_read`` during the burst takes a read-modify-write cycle, so events overflow the
       FIFOs and counts are lost.
     - serious
     - A per-queue ``stat_read`` is taken only in a cycle in which its memory has no event queued, so it
       waits while a burst lasts and at most 24 cycles after it. The data path gets no backpressure.
     - ``top:cnt_burst``, ``unit:csr/queue_burst``
   * - H4
     - ``queue_open`` of a sink or ``local`` queue took an up prefix length above 64, which the
       specification refuses with BAD_PARAM for every destination.
     - minor
     - Checked for every destination.
     - ``top:open_up_plen``, ``unit:tblmgr``
   * - H5
     - The specification left open the response to writes of read-only registers and reads of CMD_FIFO,
       unaligned addresses, unused bits, the meaning of IRQ_STATUS.RESULT, the version read during a
       drain, the words a command of bad length takes, counter wrap, result data of a rejected command,
       and the outcome of a read and a write of one register, an event and its clear, a RES_HDR read
       against a post, and a CMD_FIFO write against a word leaving the full FIFO in one cycle.
     - minor
     - Specified. Addresses are decoded on whole words.
     - ``top:reg_rules``, ``top:reg_same_cycle``, ``top:irq_meet``, ``unit:csr/meet``
   * - H6
     - Parent credit records under dense random traffic with replays and late length errors: one record
       of the live epoch counted as stale, and records to a queue latched by a late length error counted
       as taken.
     - serious
     - Both came from a frame's checks being split between its decision and its release, which can be
       hundreds of cycles apart while the output is held. A credit record is now checked against its own
       frame's Tag, found live at the decision, and adds credits only if the queue is unchanged since then.
       A late length error latches its queue as soon as the verdict and the decision of its frame are both
       known, at most 21 cycles after the last beat, which the specification now states.
     - ``top:corner_stress``, ``top:credit_pair``, ``top:late_latch_credit``, ``top:latch_bound``,
       ``top:credit_decided``
   * - H7
     - A check of the port paths on a netlist of single-bit gates found paths that the word-level check
       had missed, among them the SID lookup valid at 1,274 enables of the allocator, the queue command
       port at the command registers of ``pna_ctx``, and the live version at the ACL's 512 mask flops.
     - minor
     - Each unit except the RAM enables listed in the architecture notes now takes its input ports to
       data inputs only, with no added cycle and no change at its ports.
     - unit and top-level suites, ``make pnr``
   * - H8
     - The macro placer could not fit the cells of ``pna_csr`` among its 42 register files, whose 6 um
       halos took more room than 40 % utilization leaves.
     - minor
     - The core is sized from the macros with their halos as well as from the cells.
     - ``make pnr``
   * - H9
     - A review of the port-path changes found two wrong assertions. The check that a take cancelled by a
       queue event starts no job could never fire, and the ACL's check that no waiting rule is pending
       fired on a legal command taken in the cycle of a reclaim answer.
     - minor
     - The first checks that no job runs for a queue with a queue event in its take or load cycle, the
       second the masks where the command reads them. Four assertions that could never fire or repeated
       another were made real or removed.
     - ``unit:acl/reclaim_cmd``, ``unit:credit``

Review of the SID table capacity and the units behind the decision
--------------------------------------------------------------------

A third code review read ``pna_sid_lpm`` with ``pna_tblmgr``, ``pna_ctx``, ``pna_credit``, ``pna_accum``,
``pna_repl`` and ``pna_acl``, and turned each suspected fault into a failing test before it was reported.
Tests written from the specification found the gaps in J7, and the layouts of the remaining blocks found
J2, J8 and J9. A check of the port constraints found J10. J6 is an assertion that could never fail, and no test can show it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J1
     - The specification guaranteed 58 prefixes of any plan, derived from the bank of level-11 internal
       words alone. A level-10 node with 16 children of three /64 each and a /56 has a 17-word child block,
       which takes a 32-word block in the 64-word bank 11. An insert below it in the next batch copies the
       block and needs 32 more words above the 8-word reserve, so the 50th prefix is refused. Banks 2 to 4
       behave the same (the 52nd prefix of a level-1 node with 17 children).
     - minor
     - The specification now guarantees 49 prefixes and gives the reason. Deeper banks would pass the
       160-bit storage limit (96 words for banks 2 to 4 and 11 come to about 160.2 bits per prefix).
     - ``unit:sid_lpm/wide_level10``, ``unit:sid_lpm/wide_level1``
   * - J2
     - The ``release`` block of ``pna_sid_lpm`` (471 cells, five macros) found no macro tiling in a core
       sized at 13.8 % from its area alone, and the bank block (221 macros, few cells) found none at 1.27
       times its macros with their halos.
     - minor
     - A block of at most eight macros gets a core of at least three times its macros with their halos,
       and a block whose cells are under a tenth of its macro area gets twice.
     - ``make pnr``
   * - J3
     - While the output is stopped, 32 local aggregates of an empty group fill the record FIFO of
       ``pna_repl`` behind a frame of 64 children, and two-beat Replicate frames that fail their length
       check wait behind them. When the output resumes, the empty frames retire one a cycle and the
       discards add one about every third cycle, while the retirement port sends one a cycle and takes
       version 0 first. The three-bit count of a version passes 7, eight retirements are lost, and a
       commit waiting for them never drains.
     - serious
     - The counts are sized from the depth of the record FIFO. Empty frames leave it at most one a cycle
       and discards come at most every other cycle, so the two counts together stay within 34. They are
       6 bits wide, and an assertion checks the bound beside the overflow check.
     - ``unit:repl/retire_burst``
   * - J4
     - A two-beat Replicate frame to a group of one child is looked up while ``m_axis`` is stopped, and a
       ``group_set`` that gives the group a new child is committed. The replica buffer retired the frame
       when the last beat of its last replica was handed to the emitter, so the commit posted its result
       while the replica still waited in the emitter's two-beat output stage, and the replica then left
       with the child of the old version.
     - serious
     - The last beat of a frame's last replica carries the frame's version through the output stage, as
       the last beat of a looked-up pass-through frame does, and the frame retires when that beat is
       taken on ``m_axis``. Frames without children and discarded frames still retire in ``pna_repl``.
       One beat leaves per cycle, so the emitter never has two retirements in one cycle, and no latency
       changes.
     - ``top:commit_replica``, ``unit:repl``, ``unit:emit``
   * - J5
     - Two-beat CREDIT frames arrive back to back, one record every other cycle, while other queues are
       opened or replayed. The configuration write of each open or replay took the single-port
       configuration memory of ``pna_credit`` ahead of the record read, which comes at most every other
       cycle, so every write that met a read left one more record in the four-entry intake FIFO for the
       rest of the burst. The seventh overflowed it (assertion ``fifo_has_room``), a record was lost, and
       CreditIn of the queue ended at 1,198 of 1,200 with its parent credits short by the lost count.
     - serious
     - The record read goes first. A write that meets it is held in a one-entry register and written in
       the next cycle, in which the record is in its check and nothing is read. A held write goes before a
       read, which then waits a cycle, but only after queue events in consecutive cycles, which
       ``pna_ctx`` never sends. A record read in the cycle of its own queue's event adds nothing, as one
       checked after the event does. No latency and no port of the unit changes. Assertions check that a
       held write is written in the next cycle and never overwritten.
     - ``unit:credit/intake_queue_event``, ``top:credit_flood``
   * - J6
     - The assertion ``add_not_negative`` of ``pna_credit_parent`` checked the sign of the sum without
       missed takes, which is never negative. The sum that the add writes has up to three takes taken off,
       and a negative one would be saturated to 65,535 parent credits without any assertion failing.
     - minor
     - The sign of each of the four sums is registered beside it, and the assertion checks the one that
       the add writes.
     - ``unit:credit``, ``make test-top``
   * - J7
     - Tests written from the specification, section by section, found rules it left open: when a slot
       is freed (and so when its credit packet is due), whether a latch cancels credit packets, whether a
       replay's dropped aggregate counts in AggDropped, whether a closing queue is closed or draining
       for the REDUCE checks, when ``COMMIT_BUSY`` is set, the wrap of the version number, the ``up``
       prefix bits below its length, what the ACL update figures count, and every condition a Replicate
       frame waits for at the replica buffer.
     - minor
     - Each is specified as the RTL behaves, which the tests checked.
     - ``top:out_priority``, ``top:agg_dropped``, ``top:drain_order``, ``top:res_full_hold``,
       ``top:cmd_reject``, ``top:hdr_matrix``, ``top:hold_repl``
   * - J8
     - Laid out alone, the ``lookup`` block of ``pna_sid_lpm`` failed setup at WC by 233 ps from a bank's
       read data to the next bank's address, because both are block ports with 30 % of the period given
       to the other side, where the unit has a macro pin (218 ps clock-to-output, 50 ps setup) behind a
       bank mux. The ``update`` block failed the same way by 142 ps, from the walk's results to the
       rebuild's command, where the unit has the walk's flops and the flops that the rebuild loads.
     - minor
     - The ports between ``lookup`` and the bank block leave 20 % of the period to the macro side and 80 %
       to the logic side, and those of ``update`` to the walk and the rebuild leave 15 %.
     - ``make pnr``
   * - J9
     - The ``update`` block of ``pna_sid_lpm`` (2,939 ports) stopped at pin placement, because its core,
       sized from its cells, had an edge for 2,580 pins.
     - minor
     - The core is sized for its pins as well, at about ten pins per um of edge with a quarter more.
     - ``make pnr``
   * - J10
     - Every unit layout gave its inputs and its outputs the same minimum delay of 83 ps. The input figure
       lets the receiving unit count on data that changes no earlier than 83 ps after the clock, while the
       output figure asks nothing of the driving unit, so the two sides of a boundary assumed 166 ps
       that nothing supplied. Each unit met hold alone while a path between two of them could fail. On
       the routed ``pna_tblmgr`` at BC, 413 outputs changed earlier than the 83 ps that its neighbours
       counted on, the worst by 19.9 ps.
     - serious
     - The two sides share one hold budget of 25 ps: an input takes ``-min 25`` and an output
       ``-min -25``, in the SDC and again when the ports are referred to the built tree. 25 ps is below a
       fast-corner flop's clock to output, so a flop that drives a port needs no added delay, and the
       receiving unit repairs its own late flops. Every unit and block is laid out again.
     - ``make pnr``

Layout of every block at 600 MHz
--------------------------------

``make pnr`` failed on ``pna_repl``, on ``pna_emit`` at the small build and on the bank block of
``pna_sid_lpm``. Reading the three runs and the block split found K1 to K5.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - ``pna_sid_lpm`` was laid out with its lookup and its banks as two blocks, and their ports gave 20 %
       of the period to the macro side. A level's path runs from its bank's clock through the read mux and
       the lookup logic to the next bank's address in one cycle, so the split timed neither half of the
       real path. The bank block alone failed setup at WC by about 1,000 ps on its read-data ports. Laid
       out as one block, with the banks on the macros of least area with their halos (105 macros, the
       leaf banks in 23 rows), the path missed by 352 ps after placement. About 500 ps of it was the
       buffer tree from a bank's row-select flop to the 94 bits of its read mux.
     - serious
     - The lookup and the banks are one module, ``pna_sid_lpm_search``, laid out as one block. The banks
       set ``Compact`` on ``pna_ram_sp``: the macro kind with the least area with its halos among those of
       at most four rows, and a read select flop at each macro, so the read mux is an AND-OR after the
       macros' data. The banks take 67 macros instead of 221. The macros go around the core in lookup
       order (K2). The port budgets of J8 between the lookup and the banks are gone with the split.
     - ``make pnr`` (``sid_lpm_search``, still failing, see K2), every ``sid_lpm`` unit test and ``make
       formal`` (``sid_version``)
   * - K2
     - In a core of twice its macros with their halos (J2), 438 um wide, the clock tree of the search
       block put its macros 433 ps apart, and the block failed setup at WC by 169 ps after global routing.
       In a core sized like every other block's (354 um), the macro placer left a level's bank up to
       376 um from the next level's, and the block failed by 81 ps, from bank 8 to the address of bank 9.
     - minor
     - The rule of J2 for a block of nearly all macros is gone, since no block of more than 128 macros is
       laid out alone. A script places the banks of the search block around its core in lookup order
       (``syn/macros_sid_lpm_search.tcl``). The block then met setup and hold after global routing, with
       +0.6 ps of setup slack at WC. Its detailed route still fails: the leaf banks stand 12 um apart
       with their pins facing each other, the router found no path to some of those pins, and it ran
       the machine out of memory. Not fixed.
     - ``make pnr`` (``sid_lpm_search``), failing
   * - K3
     - ``pna_emit`` at the small build failed setup at WC by 2 ps after global routing, on
       ``local_aggregate_o``: the store's bypass select drives the 512 bits of the mux in front of the
       packer from one flop, through a buffer tree of about 260 ps.
     - minor
     - The select has a flop for each 64 bits, kept apart in synthesis.
     - ``make pnr`` (``emit``), every ``emit`` unit test
   * - K4
     - The detailed route of ``pna_repl`` (55,917 instances) had reached 20.1 GB at 30 % of its first pass
       when it was ended beside another route, and no route of the unit had finished on the 24 GB
       machine. The 32 small macros of the child table, their halos and their eight-way read mux took
       much of its core.
     - minor
     - The child table sets ``Compact`` and takes four fakeram7_2048x39 in one row without a read mux.
       The unit then had 43,821 instances and routed alone with a peak of 22.3 GB on four threads.
     - ``make pnr`` (``repl``), every ``repl`` unit test
   * - K5
     - Routed, ``pna_repl`` failed hold at BC by 14 ps (TNS 99 ps) on the write data of the child table,
       straight from flops whose clock leads the macros' by up to 31 ps, against the macros' 50 ps hold
       time. The repair before routing had left those paths at zero slack.
     - minor
     - The hold repair of ``pna_repl`` keeps a margin of 20 ps (``HOLD_SLACK_MARGIN``). After global
       routing every hold path had +20 ps, but routed the unit still fails hold at BC by 2 ps. Not fixed.
     - ``make pnr`` (``repl``), failing

SID trie strides and storage
----------------------------

Finding 11 left the strides and the node format to the design, against two budgets: the lookup result 15
cycles after issue, and at most 160 bits of node memory per prefix, counting every bank and the
copy-on-write reserve, on the benchmark of 4,096 distinct random prefixes from /40 to /64 (uniform
lengths) under 256 random /40 locators inside one /24 SID block.

We chose a 9-bit root index (one root table per version), then 11 levels of stride 5, one cycle per level,
then one shared two-way leaf bank. A node holds a 2-bit code per branch (64 bits of planes), a child block
pointer, a leaf pointer and a fallback. A subtree that holds at most two prefixes is kept as a bucket of
leaves, and prefixes that end inside a node go to an internal word stored after its children.

- Stride 5 keeps one level per cycle, because the child address is a 32-bit masked popcount and an OR.
  Stride 4 needs 14 levels, which with the leaf stages is over 15 cycles. Stride 6 needs a 64-bit popcount
  in the cycle and doubles the planes.
- Buckets of two halve the node words of the benchmark (2,345 node words with single leaves, 1,200 with
  buckets), and move the bulk into the leaf banks, which every level shares.
- A leaf keeps its 6-bit length explicitly. This costs 28,800 bits against a stop-bit code and removes a
  55-bit prefix OR from the compare stage.

.. list-table:: Storage on the benchmark (``make unit UNIT=sid_lpm``, test ``storage``)
   :header-rows: 1

   * - Bank
     - Words x width
     - Bits
     - Used at the end / peak words
   * - root tables (two versions)
     - 1,024 x 16
     - 16,384
     - 512 entries
   * - node levels 1 to 5
     - 4 x 32 + 128, x 94
     - 24,064
     - up to 32 / 64
   * - node level 6
     - 704 x 94
     - 66,176
     - 308 / 598
   * - node level 7
     - 448 x 94
     - 42,112
     - 259 / 337
   * - node level 8
     - 704 x 94
     - 66,176
     - 519 / 557
   * - node level 9
     - 256 x 94
     - 24,064
     - 154 / 154
   * - node levels 10, 11 and level-11 internal words
     - 128 + 64 + 32, x 94
     - 21,056
     - 0
   * - leaf banks
     - 5,760 x 64
     - 368,640
     - 4,439 / 5,207
   * - update journal and deferred-free list
     - 64 x 22, 256 x 20
     - 6,528
     -
   * - total
     -
     - 635,200
     - 155.1 bits per prefix

The words in use at the end of the benchmark come to 102.6 bits per prefix. The rest is the copy-on-write
reserve and level headroom: a 64-command batch copies most blocks of level 6, so that bank peaks at about
twice its use, and the leaf banks peak 768 words above their use. The bank depths suit SID plans like the
benchmark (locators of /32 to /48). A plan that puts its nodes at other depths meets TABLE_FULL earlier,
and the table stays consistent when it does.
