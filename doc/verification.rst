Verification
============

Every test runs in a self-checking SystemVerilog testbench in Verilator 5.052 with assertions enabled.
Expected values come from reference models written from the interface specification, never from the RTL,
and each run prints a final line ``PASS <test>`` or ``FAIL <test>: <reason>`` and stops with ``$fatal`` on
failure. Every run has a cycle watchdog that fails it. Simulations start from a random initial state
(``--x-assign unique``, ``--x-initial unique`` and ``+verilator+rand+reset+2``), so nothing can rely on
initial values, and every random test runs on a fixed seed named in its test list.

We verify at two levels. Every unit has its own testbench, with models of its neighbours at the ports,
written alongside the unit. The top-level suite drives ``pna_top`` through its four ports against one
transaction-level model of the whole engine. That model and its tests were written from the interface
specification and the port list of ``pna_top`` alone, without the RTL bodies. The credit and replay
protocol is also model-checked in rumur.

Running the checks
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Command
     - What it runs
     - Where
   * - ``make lint``
     - ``verilator --lint-only -Wall`` and ``slang`` on ``pna_top`` at the small, medium and full builds
     - CI
   * - ``make elab``
     - Yosys reads the whole design at each build and fails on a latch, a combinational loop, a multiply
       driven net or an undriven connection
     - CI
   * - ``make coverage``
     - every unit test line and every top-level line once, on builds instrumented for coverage, with the
       line, branch and cover-point check against 90 % (see Coverage below)
     - CI
   * - ``make mutants``
     - every row of the planted-fault table against its unit's tests
     - CI
   * - ``make formal``
     - every SymbiYosys proof in ``dv/formal`` and the same properties in Verilator (``tb_formal``)
     - CI
   * - ``make test``
     - the same lines as ``make coverage`` on plain builds, with no coverage check
     - by hand
   * - ``make unit UNIT=<unit>``
     - ``dv/scripts/run_unit.sh``, which builds ``tb_<unit>`` from the unit's file list and runs every line
       of ``dv/unit/<unit>/tests.txt`` in turn, stopping at the first failure
     - by hand, and for each planted fault
   * - ``make test-units``
     - ``make unit`` for every testbench in ``dv/unit``
     - by hand
   * - ``make test-top``
     - ``dv/scripts/run_top.sh``, which builds the top-level testbench at each build named in
       ``dv/top/tests.txt``, runs the lines in turn, and runs the pcap checker on lines with a stimulus file
     - by hand
   * - ``make model``
     - both protocol models, each with a five-minute limit
     - outside CI
   * - ``make gls``
     - the whole engine synthesized flat at the small build, ``reduce_basic`` on the netlist in Verilator,
       and the reset from X in Icarus (see Gate-level test)
     - outside CI
   * - ``make synth``, ``make pnr``
     - ASAP7 synthesis and timing of the full build, and the unit layouts (see the README)
     - outside CI

A test line passes only with exit status 0 and a ``PASS`` line. ``make test`` and ``make coverage`` make
every line of both test lists a target of its own. They build the three top-level builds and the ten unit
testbenches first, ``PAR`` at a time, and then run the lines ``PAR`` at a time, the longest first, so that
the units and the top level share the cores. Every line runs even after a failure, each prints its result
and seconds, and the target closes with the counts of passed and failed lines.

``make ci`` runs ``lint``, ``elab``, ``coverage``, ``mutants`` and ``formal`` in that order. The unit and
top-level tests therefore run once, on the instrumented builds. Every stage runs even when an earlier one
failed, each prints its result and its time, and ``make ci`` fails if any stage failed. CI sets ``PAR`` for
the coverage and planted-fault runs, and the number of proofs at once, to the number of cores. ``BUILD``
names the output folder (default ``build``), ``JOBS`` the Verilator build threads (default 2) and ``PAR``
the simulations at once (default half the cores). The CI entry point installs rumur, tshark and Scapy
first.

A top-level test that is listed in ``dv/top/known_failures.txt`` (name, build and reason) is still run and
reported, but its failure does not fail the suite. A known failure that passes is reported too, and its
entry can then be removed. Unit tests listed in ``dv/unit/known_failures.txt`` (unit, test and reason) are
treated the same way. A failing run stops at ``$fatal``, and Verilator then writes no coverage data. A
listed known failure therefore adds nothing to the coverage figures, and the coverage check names it and
does not count its missing data file as an error.

Unit testbenches
----------------

Each table lists the lines of the unit's ``tests.txt``. Several lines can run one test with other seeds or
knobs. In the last CI run all 155 lines of the unit test lists passed, and no unit test is a listed known
failure.

pna_parse
~~~~~~~~~

The model (``parse_tb_pkg``) works on bytes. It classifies each frame, applies the header checks of the
specification, computes the stated length and extracts the payload from byte H. Every test checks all
ports: lookup fields and timing (one cycle after beat 0), lookup spacing, header report fields and its
three-cycle deadline, accumulator beats byte for byte with line, guard, write enable and index,
completion announcements before or with the first accumulator beat, length verdicts in order, pass-through
and replica frames byte for byte, the credit record, retire versions, length-error events and FramesIn.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Expected values
   * - malformed
     - each malformed condition alone (Last Entry above 7 paired, because it cannot fail alone), frames that
       end in beat 1 or 2 before H or exactly at H, the DA against every SL 0 to 7 with a one-byte
       difference in each of its 16 bytes
     - byte model
   * - length
     - accumulator, credit and replicate frames 1, 63, 64 and 100 bytes longer and 1, 63, 64 and 200 bytes
       shorter than stated, a 20-line tail, a stated length over 65,535. Every beat past the stated length
       is not written (design review, finding 9)
     - byte model
   * - long
     - a contribution with a 140-line tail past its stated length, and a pass-through frame and a
       Replicate frame of more than 2,048 beats, so that the saturating beat and data-line indices reach
       their limits. Past the slot's lines a beat is not written, and its data-line index is not checked
     - byte model
   * - passthru, passthru_full
     - SRH frames of 1 to 64 bytes and non-SRH frames of 1 to 400 bytes (EtherType, version, next header,
       routing type). The second line at full rate with the output always ready
     - byte model
   * - hdrbeats
     - headers of one beat (H = 62), two and three beats with TLVs, every Hdr Ext Len
     - byte model
   * - realign
     - every H from 78 to 190 with 1, 2, 3, 7 and 32 payload lines
     - byte model
   * - credit
     - credit records at every H, including records that straddle two beats, and the 94-byte credit packet
     - byte model
   * - steer, steer_b, steer_full, steer_slow_out, stall_random
     - 1,500 random frames, random steers and decision delays of 1 to 17 cycles, input gaps, random
       readiness (full rate, and 10 % ready), version toggling. ``stall_random`` offers a beat in every
       cycle with both targets ready in half of the cycles at random, so the heads of the ingress FIFO and
       the output buffer wait often, and each waiting head is read again from its RAM
     - byte model, decisions from the testbench
   * - backpressure
     - pass-through blocked until the FIFO fills and ``tready`` falls, replica output blocked, both at 30 %
       ready. Nothing lost or reordered, contributions wait in order behind a blocked frame (second
       review, case 1)
     - byte model
   * - spacing
     - 200 two- and three-beat looked-up frames back to back at full rate
     - lookup spacing rule
   * - reset
     - six resets in mid-frame. The first beat is presented before initialization ends and accepted in
       the first ready cycle
     - byte model
   * - slowdec
     - decision delays of 20 to 60 cycles, beyond the budget, at full input rate
     - byte model
   * - intake
     - 512-byte contributions at full rate with decisions at the limit, and no backpressure allowed
     - no stall allowed
   * - stall_long, stall_bubble, stall_alternate, stall_boundary, stall_beat1, stall_mix, stall_mix_full,
       stall_long_full
     - 2,000 frames of every kind (every steer and header size, 1 to 32 payload lines, non-SRH frames up to
       1,600 bytes, cut, padded and malformed frames) with the pass-through and replica targets stalled in
       one pattern each: stalls of 10 to 100 cycles, one-cycle bubbles, ready in every other cycle, every
       first beat held 1 to 24 cycles, every second beat held, or all of these in turn. Decisions follow
       the pattern (some 30 to 100 cycles late, one cycle late, or alternately at the earliest and at the
       budget), so the ingress FIFO head waits too. The ``_full`` lines offer a beat in every cycle. Each
       line must see stalls at the beats its pattern aims at on both targets. In every test, a beat on
       offer at either target must stay unchanged until it is taken
     - byte model

pna_sid_lpm
~~~~~~~~~~~

The reference (``sid_lpm_ref``) keeps a plain list of prefixes per version and finds the longest match by
trying every length from the longest down. Lookups go out every other cycle while enabled (with
``+jitter``, after one to three idle cycles at random), and each result is checked against the version that was live at its issue and against the 15-cycle limit. Command statuses
are checked against the reference. After every reclaim a conservation check walks the live trie in copies
of the banks and follows every free list. Every block must be either reachable or free, never both, used
plus free words must equal the depth of every bank, the allocator's counters must match the lists, the
pending root table must equal the live one, and the prefix count must match the reference.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Expected values
   * - basic
     - duplicate and absent prefixes, a root bucket of two, a new node, an internal prefix, a deep chain,
       deletes, commits
     - reference
   * - random
     - 1,500 random inserts, deletes and commits around clustered prefixes of /16 to /64, up to 300
       prefixes, then every prefix deleted and no block left behind
     - reference, conservation check
   * - dense
     - the same with at most 60 prefixes, so that deletes and collapses back into buckets dominate
     - reference, conservation check
   * - commit_mid
     - a lookup issued 0 to 16 cycles before a commit that changes the deep prefixes sees the old version at
       every level
     - reference per version
   * - storage
     - the storage benchmark (4,096 prefixes of /40 to /64 under 256 random /40 locators in one /24 block,
       committed in batches of 64), the 4,097th refused as full. Prints bits per prefix over every bank,
       reserve and release list, and fails above 160 or on any refused insert
     - reference, 160-bit limit
   * - capacity
     - one SID plan per run (``+plan=``), inserted until the first TABLE_FULL, committed every 64 commands:
       4,096 /64 under the locators (``all64``), the 256 locators and then /40 prefixes anywhere in the /24
       block (``all40``), level-11 nodes of a /60 and two /64 each (``deep_nodes``), and 15 such nodes with a
       /61 added to each in the next batch (``deep_copies``). Prints the prefixes held and the words used per
       bank, and fails if fewer prefixes are held than the specification guarantees
     - reference, guaranteed count
   * - exhaust
     - prefixes over the whole key space run the small upper banks out of blocks, and one long batch of
       deletes fills the deferred list. A refused command changes nothing, and everything is deleted at the
       end
     - reference, conservation check
   * - reset
     - reset in the middle of an update and of lookups, then a command and a lookup in the first cycle after
       the walk
     - reference
   * - random_jitter, dense_jitter
     - random and dense with lookups at random gaps, so that the predicted bank use of every stage meets
       the update engine at every phase
     - reference, conservation check
   * - wide_node
     - one node whose child block holds 17 words (a 32-word block) in a 64-word bank, committed, then one
       insert below it that copies the block. ``wide_level10`` builds a level-10 node with 16 level-11
       children of three /64 each and a /56 (49 prefixes, bank 11), ``wide_level1`` a level-1 node with 17
       level-2 children of three /40 each (51 prefixes, bank 2). No insert may be refused while fewer
       prefixes than the specification's guaranteed count are present
     - guaranteed count

The ``wide_node`` plans refuse the insert that copies the 32-word block (the 50th prefix in
``wide_level10``, the 52nd in ``wide_level1``), because the bank then has 32 free words and the allocator
keeps 8 of them for deletes. They failed against the earlier guarantee of 58 prefixes, which was derived
from the bank of level-11 internal words only, and the specification now gives 49 (design review J1).

The trie engine serves the SID table only, because the ACL no longer has a source trie. The test ``short``,
which ran a second instance in the ACL geometry (prefixes from /0, stride 6, nine data bits), was removed
with the short-prefix table and the slot format of the internal words that only the ACL needed.

pna_acl
~~~~~~~

The model (``tb_acl_pkg``) keeps two plain rule lists, one for the live and one for the pending version,
written from the specification, and finds the first matching rule by index. The testbench plays
``pna_tblmgr``: it sends commands one at a time, pulses the commit, flips the version tag, waits until no
lookup of the old version is outstanding, and then pulses the reclaim. Lookups go out every other cycle
through every command and reclaim, and every result is checked against the rule list of its request's
version and for its latency of exactly 15 cycles. Any 256 rules fit, so the model refuses an ``acl_add``
only for a busy index, and a TABLE_FULL from the unit fails the test.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Expected values
   * - basic, prio, all_rules
     - single rules, rule 0 against rule 255, all 256 rules live
     - rule lists
   * - overlap
     - nested and sibling source prefixes from /0 to /64
     - rule lists
   * - ranges
     - qid ranges over all queues, pid ranges at 0, 63 and a fan-in edge
     - rule lists
   * - busy, move, revive
     - INDEX_BUSY and NOT_FOUND, a rule moved in one batch with lookups across the commit, a prefix deleted
       and added again in one batch
     - rule lists, statuses
   * - commit_mid
     - one lookup with the commit 0 to 16 cycles behind it, so that the commit meets it at every pipeline
       stage
     - rule list of the lookup's version
   * - random, random_dense
     - 1,500 random commands with commits over all rules and 48 prefixes, and 800 over 24 indices and 10
       prefixes
     - rule lists, statuses
   * - reset
     - reset in the middle of a command, then a lookup in the first cycles after the walk
     - rule lists
   * - dense_node, wide_node
     - twelve prefixes ending within six bits of each other under one base at every depth, and sixteen /56
       under one /52 (dense_node). Three /64 hosts in each of 33 /58 racks under one /52, with deletes
       afterwards (wide_node)
     - rule lists, statuses
   * - every_shape
     - 256 live rules at shuffled indices: a /52 with ten /56 under it, 28 /58 racks with three /64 hosts
       each, a chain from /0 to /64 and 68 /64 hosts over the whole space. Four batches then delete 64 rules
       each and add them again at the freed indices, shuffled. No add or delete may be refused
     - rule lists, statuses
   * - churn
     - 40 batches of three to eight commands (adds at free indices, deletes, moves of a rule to a free
       index, adds at an index deleted in the same batch), each committed and reclaimed, and at least 2,000
       lookups checked
     - rule lists, statuses
   * - add_time
     - 12 adds each with lookups at full cadence, with none, and with lookups in half the allowed cycles at
       random, each timed from the accepted command to its result, and the time of a delete
     - at most 2,200 cycles an add
   * - chunk_edges
     - prefixes of /0, /5 to /7, /11 to /13 and so on up to /59 to /61, and /62 to /64. On a random base
       with the longest prefix first, on a base of all ones with every prefix and its sibling in a queue of
       its own, and on a base of all zeros with the shortest first. Keys hit each prefix exactly, with ones
       past it, and with its last bit inverted
     - rule lists
   * - reclaim_cmd
     - an ``acl_add`` and an ``acl_del`` taken in the cycle of ``reclaim_done_o``, after a commit whose
       batch deleted a rule, in three rounds
     - rule lists, statuses

The add-time limit is twice the specification's figure under full lookup load. The test fails only past
it, because the specification gives the update engine's cycles and leaves the few cycles of decode and
posting open. In the last run add_time measured these
figures:

.. list-table::
   :header-rows: 1
   :widths: 50 25

   * - Command
     - Cycles
   * - ``acl_add``, lookups at full cadence
     - 1,026
   * - ``acl_add``, no lookups
     - 514
   * - ``acl_add``, lookups in half the cycles at random
     - 752 to 780
   * - ``acl_del``
     - 2

In the last run ``make unit UNIT=acl`` took 3 minutes 18 seconds, build included, on a machine that had
more jobs than cores. The longest lines are random, every_shape and all_rules (30 to 40 seconds each).

We removed ``full_table``, ``full_dropped`` and ``random_small`` when the source trie and its table of
source vectors gave way to the chunk vector tables. They ran a second instance with 16 source-vector entries
and checked that one prefix too many was refused with TABLE_FULL and left no trace. The unit no longer has a
table of source prefixes that can fill up, and the specification states that any 256 rules fit, so the
feature they tested is gone and the unit has no parameter left to make a small instance. The one refusal
that remains for ``acl_add``, INDEX_BUSY, is covered by busy and churn, and every_shape checks that no
command is refused for room.

Besides the listed seeds, we ran random, random_dense, churn and commit_mid on seeds 101 to 104 by hand,
all passing. CI does not repeat them.

pna_ctx
~~~~~~~

The model (``tb_ctx_pkg::ctx_model``) is written from the checks, reduction, credit and queue-command rules
of the specification, with one arrival count per queue and slot and no forwarding or pipeline. Every
decision is checked for its fields and for a latency of at most 17 cycles after the lookup (or after a
late input). The group entry is answered only after ``grp_rd_valid``, and every test checks one group read
per lookup.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Expected values
   * - checks
     - every REDUCE, CREDIT and REPLICATE check alone and in adjacent pairs (the first wins), the ACL
       verdict (no match, denying match) against the qid range, malformed, closed queue and later checks,
       CREDIT and REPLICATE frames with a denying verdict, LOCATOR and no-match frames, latch and latch
       event per latching class, the late length latch, a replay after each latch, the statistics event of
       every decision
     - model
   * - b2b
     - one producer at full lookup rate ahead of the others, fan-in 1, 2 and 3, 2 to 8 slots, SID latency of
       15 and 4 cycles. At least 20 back-to-back forwards required (design review, finding 1)
     - model
   * - queue_cmds
     - first open after reset (fan-in 64, 256 slots), QUEUE_BUSY and QUEUE_CLOSED, a close held by the
       accumulator and by the queue's own aggregate but not another queue's, inactive during the drain,
       reopen with another shape, replay with contributions in flight, reuse of a closed queue's resources
       (design review, finding 8)
     - model
   * - replay_race
     - contributions of the old and new epoch whose reads started before the last write of a replay or a
       first open are dropped, and the result waits for them, with held SID results and with full-rate
       lookups right after the queue event (second review, case 3)
     - model
   * - replay_epoch
     - a replay to the current epoch is refused with BAD_PARAM within 20 cycles while contributions of
       that epoch sit in the accumulator and before their decision. They are then accepted, the queue stays
       active (or latched, when it was), and a replay to a new epoch works. A closed queue gives
       QUEUE_CLOSED for any epoch
     - model
   * - random, random_seed7, random_seed8
     - 24 queues of random shape, 6 rounds of 3,000 packets with noise of every class, latching errors, and
       replay, close and reopen between rounds. ``q_active`` and the latch event checked at every quiet
       point
     - model
   * - reset
     - asynchronous reset during traffic and during a held drain. Outputs quiet in reset. A queue_open in
       the first cycle after reset waits for the initialization walk. Queues are closed after reset
     - model

pna_accum
~~~~~~~~~

The model (``tb_accum_pkg``) reads lanes byte by byte from the stream, keeps exact sums as 64-bit integers
and clamps only at completion, so it does not share the carry-count scheme of the RTL. Every test checks the
forwarded lines (data, index, last, queue, slot) and their latency of exactly 4 cycles, the completion and
done events, read-back data and its 2-cycle response. The bank assertions (one access per bank per cycle,
no lost write, read spacing, at most one deferred write) run in every test.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Expected values
   * - order, order_gaps
     - all 28 op, type and saturation combinations at fan-in 64, three slots per queue each taking the same
       64 contributions in its own random order. Lanes all at the maximum, all at the minimum, extremes that
       cross the range mid-sum, and random. Read-back of every final line (design review, findings 5 and
       6). The second line adds 15 % idle cycles
     - model, identical results in every order
   * - same_line
     - every combination with 1, 2 and 3 data lines and no gaps, so a line is read 3, 4 and 5 cycles after
       its last write. Fan-in 1 and 2 slots refilled at once. Read-back while the completing beat is in the
       operate stage. Pool, guard and read-back forwards must occur
     - model
   * - stream
     - 16 queues at 512 bytes and fan-in 8, signed and unsigned saturating among them, full-rate beats, a
       read-back requested every cycle and served within 400 cycles
     - model, service bound
   * - overlong
     - over-long contributions into the last slot of a signed saturating queue whose neighbour holds a
       complete slot and a half-filled one. The neighbour reads back unchanged and completes correctly. A
       short completing contribution reports a length error (design review, finding 9)
     - model
   * - random, random_gaps
     - 12 random queues (fan-in 1 to 64, 1 to 32 lines), random gaps, short, long and wrongly stated
       lengths, refills with and without read-back
     - model
   * - reset
     - reset for 5 cycles in random traffic with beats and read-backs offered during it (none taken), then a
       beat and a read-back in the first cycle after it
     - model

pna_emit
~~~~~~~~

The testbench models ``pna_ctx``, ``pna_accum``, ``pna_credit`` and ``pna_repl`` at the ports. A completing
contribution is planned as timed events (release, length verdict, forwarded lines, completion), with
accumulator beats every cycle once the verdict is in and every other cycle before it. Expected frames come
from ``emit_tb_pkg``: the aggregate as the specification defines it (SL minus one, DA set to Segment List[SL
- 1], the result as payload) and the credit packet from the job and the registers. The scoreboard checks
every frame, the order within each class, the priority at frame boundaries, the absence of gaps in
generated frames, one statistics event per frame, one slot free per aggregate that left, and that every
parent credit taken was used by an aggregate that left or was dropped before it started. Pass-through
frames and replicas are offered with and without a retire tag, and each tagged frame must retire with its
version in the cycle after its last beat is taken on ``m_axis``, with no other retirement. In every cycle in
which an aggregate beat is on ``m_axis``, the transmit state (``agg_tx_busy_o``, ``agg_tx_qid_o``) must name
the aggregate's queue, because the drain of ``pna_ctx`` waits on it.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Expected values
   * - pack_cut
     - every legal header length (94 to 190 bytes) with 1 to 32 data lines, cut through. Every SL with the
       longest segment list
     - frame builder
   * - pack_readback
     - the same frames read back from the pool, the parent credits arriving after the slots completed
     - frame builder
   * - mix_a, mix_b, mix_c
     - five queues (sink, up, local, 1 to 32 lines) with pass-through, replica and credit traffic, random
       readiness of the output, read-back, replica buffer and verdicts
     - frame builder, scoreboard
   * - priority
     - with every class waiting, frames start in the order credit, aggregate, replica, pass-through. Then
       interleaved classes at 40 % output ready. In every test, a replica or pass-through frame may start
       over an aggregate only in the aggregate's first offered cycle
     - fixed order
   * - backpressure
     - 30 % and 5 % output ready with long aggregates in flight. A stall inside an aggregate must occur
     - frame builder
   * - slot_order
     - slot s waits for a parent credit, slot s + 1 is released 0 to 15 cycles after the credit and must not
       overtake it. Back-to-back releases of one queue (second review, case 2)
     - slot order
   * - pass_deadlock
     - an aggregate released while a slow pass-through frame holds the output, and a slow pass-through frame
       starting while the aggregate fills (second review, case 1)
     - frame builder
   * - latch_staged, close_staged
     - a staged aggregate behind a long credit burst is dropped when its queue latches or closes, counted
       once in AggDropped, other queues go on, and the queue emits again after replay or reopen (design
       review, finding 7)
     - frame builder, counters
   * - zero_credit
     - every slot of a queue complete with no parent credit while another queue emits. Each credit then
       releases exactly one aggregate, in slot order
     - slot order
   * - refill
     - a slot refilled as soon as it is freed while its previous aggregate leaves at 10 % output ready
     - frame builder
   * - state_updates
     - two slots of one queue wait for credit, the credit comes and a third slot is released at an offset
       swept over 20 cycles, then 48 back-to-back slots of one queue. Completions, read-back starts and
       releases of the queue meet in one cycle or in consecutive cycles. The test fails unless the state
       write of one cycle reached the next update and a claim, and unless a start and a completion both
       waited in their holds
     - frame builder, slot order
   * - latency, latency_slow
     - first aggregate beat one cycle after the last line it needs. Prints release-to-first-beat cycles for
       forwarding latencies of 4 and 6 cycles. Late verdicts hold the start
     - timing rule
   * - local
     - local aggregates into the replica buffer, including a nearly full buffer that holds them
     - frame builder
   * - len_error
     - a completing contribution failing its length check at ``tlast``, cut through and waiting in the pool.
       Its slot never leaves, replay follows
     - frame builder
   * - replay_on_output
     - ``m_axis`` stops after beat 0 of an aggregate of three or four beats, and a replay of its queue
       starts. The queue event must wait until the last beat has been taken, four rounds on two queues
     - frame builder, scoreboard
   * - reset_mid
     - reset in random traffic with a frame on the output. A pass-through beat offered in the first cycle
       after reset waits for the end of initialization
     - frame builder
   * - stall_long, stall_bubble, stall_alternate, stall_boundary, stall_beat1, stall_mix, stall_mix_b
     - the five queues of mix with every class flowing, ``m_axis`` and the local aggregate port stalled in
       one pattern (as for ``pna_parse``). A heavy phase, in which most aggregates are read back, is followed
       by a light one, in which half the completions wait for an idle emit buffer and cut through. Each
       line must see stalls at the beats its pattern aims at in every class, and at least ten aggregates
       cut through and ten read back. In every test, a beat on ``m_axis`` or the local aggregate port must
       stay unchanged until it is taken
     - frame builder, scoreboard

pna_credit
~~~~~~~~~~

The model (``credit_model_pkg``) is written from the grant, parent-credit and intake rules of the
specification: G and pending per queue, one packet per producer per batch in producer order, parent
credits with saturation, the record checks, and queue events that initialize, clear and cancel.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Expected values
   * - grants
     - grants coalesced into batches for every producer (fan-in 1 to 64, batch 1 to slots / 2), stalls of
       the child table and of the packet output, queue 255
     - model
   * - g_readback
     - G read back for all 256 queues under bursts of slot frees
     - model
   * - parent
     - takes and adds with saturation, three takes in consecutive cycles, takes on different queues in
       consecutive cycles, ``parent_credit_avail`` exact in every cycle, counts of 0, 65,535 and above, bad records
     - model
   * - stall
     - jobs of 64 queues behind a packet output held low for 5,000 cycles. Nothing lost, order kept per queue
     - model
   * - replay
     - replay and close in the middle of a job at random times (60 rounds), a slot free in the queue-event
       cycle, the presented packet still sent, the new epoch afterwards
     - model
   * - intake
     - each record check alone, a closed queue, a length error, a replay between record and check,
       back-to-back records
     - model
   * - random
     - everything mixed with random open, replay and close
     - model
   * - burst
     - back-to-back frees of one queue (batch 1 to 4, fan-in 1 and 2) and records of one queue every other
       cycle under takes in every cycle, which exercises every forwarding path of the G, pending and
       parent-credit pipelines
     - model
   * - forward
     - one queue updated in consecutive cycles from every source (slot free, batch take, parent-credit take
       and add, open, replay and close), alone and alternating with a neighbour queue, with a free in the
       cycle of a replay and in the cycle after any queue event, 120 rounds
     - model
   * - intake_queue_event
     - parent credit records of one queue in every other cycle, as back-to-back two-beat CREDIT frames
       bring them, for 240 cycles, with an open of another queue every nine cycles, so that the queue
       events meet the record reads in both cycle phases. No record may be lost
     - model

pna_repl
~~~~~~~~

The model (``tb_repl_pkg``) holds the group table per version as the specification states it (a pending
version written by group_set, made live by commit, the previous version kept for frames looked up before the
commit) and computes every copy of a frame. A frame leaves the engine with its last replica, so the
testbench, standing in for the emitter, requires the retire tag and the frame's version on the last beat of
its last copy and on no other beat. ``retire_valid_o`` may retire only frames without children and
discarded frames, and every frame must retire exactly once.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Expected values
   * - copies
     - copies and DA rewrite for frames of 65 bytes to 40 lines, 64 children, empty groups
     - model
   * - wrap
     - the ring wrapping more than three times, frames of the whole buffer
     - model
   * - full
     - exact backpressure with and without a reservation, the largest frame waiting for an empty buffer
     - model, space rule
   * - local_aggregate
     - local aggregates into reserved space interleaved with ingress frames, partial and whole cancels
       (design review, finding 3)
     - model
   * - version
     - a group rewritten and committed while a frame is part way through its copies. Later frames use the new
       entry, the old entry stays readable until its frames leave (second review, case 5)
     - model per version
   * - len_err
     - a failing frame is discarded before any copy and its space released, including beats past the
       allocation (second review, case 4)
     - model
   * - long
     - a frame of 2,100 beats whose stated length is 128 bytes, between two whole frames. Its beat count
       saturates, it is discarded at its last beat and its space is released
     - model
   * - child_rd
     - return SID reads every cycle under copy traffic and child writes. Values, the 2-cycle response, no
       starvation
     - model
   * - throughput
     - the copy stream never idles while a written frame waits
     - rate rule
   * - random_a, random_b
     - everything mixed on two seeds
     - model
   * - reset
     - reset in mid-traffic, no frame continued after it, accesses in the first cycle after it
     - model
   * - local_aggregate_turn
     - Replicate frames back to back and local aggregates waiting, with the buffer near full. At most one
       Replicate frame starts while an aggregate waits, and no aggregate waits more than 128 cycles
     - arbitration rule
   * - grp_share
     - decision reads every other cycle against group reads of local aggregates starting back to back, group
       writes that meet a decision read, a commit in the cycle after a write. Each decision answer is held
       until the next read
     - model per version
   * - local_aggregate_version
     - group changes and commits while local aggregates and Replicate frames wait in the buffer, with commits
       in the cycle a local aggregate starts and in the cycle after. Each frame reaches exactly the children
       of its version, the take pulse carries the live version, and a commit drains only after the last copy
       of every aggregate taken before it
     - model per version
   * - retire_burst
     - 32 local aggregates of an empty group fill the record FIFO behind a frame of 64 children while the
       output is stopped, and 24 two-beat Replicate frames that fail their length check wait behind them.
       When the output resumes, the empty frames retire one a cycle beside the discards. Every frame taken
       in must retire exactly once
     - model

``retire_burst`` failed when it was written (design review J3). The burst raised the retirement count of
one version to eight, which the three-bit count of ``pna_repl`` could not hold, so the assertion
``retire_no_overflow`` fired. Run with the assertion failure allowed to continue
(``+verilator+error+limit+100``), the test ended with 49 frames of version 0 retired against 57 taken in,
so eight retirements were lost and a ``commit`` waiting for them would never drain. The counts are now 6
bits wide, and the line passes with at most 33 frames taken in and not yet retired. All 16 lines of the
unit pass, and the line takes under a second of simulation. On this revision we also ran ``random``,
``local_aggregate``, ``local_aggregate_version`` and ``grp_share`` on seeds 301 to 306 and
``retire_burst`` on seeds 301 to 308 by hand, all passing, and CI does not repeat them.

pna_tblmgr
~~~~~~~~~~

The testbench (medium build) models ``pna_sid_lpm``, ``pna_ctx``, ``pna_repl`` and ``pna_csr`` at the ports
and packs every command twice, with its own encoder and through the C register header
(``include/pna_regs.h``, called by DPI-C). The two must agree bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Expected values
   * - decode
     - every command with valid fields. The dispatched fields, child writes in order, group write, counter
       read, and the result's opcode, tag, status and data
     - command model, C header
   * - reject
     - unknown opcodes with 0 to 7 words, wrong lengths of every opcode, each queue_open check alone and at
       its limit, SID length, host bits and ARG layouts, each acl_add check alone and at its limit, group
       limits, counter ids, and the unit statuses (INDEX_BUSY and NOT_FOUND from the ACL model). A rejected
       command sends nothing to any unit, and every status occurs
     - command model
   * - init
     - commands written during a 400-cycle initialization are not taken before it ends (design review,
       finding 12)
     - command model
   * - commit
     - 36 commits at a 70 % lookup rate and a 10 % rate of local aggregates, with long-lived frames. The
       flip one cycle after the pulse, version counts, both reclaims started together only after the old
       version drained, no SID or ACL command between commit and reclaim, the result only after both
       reclaims, an issue and two retires on one version in one cycle
     - version model
   * - acl_a, acl_b
     - 24 batches of one to six acl_add and acl_del commands over 16 rule indices, each followed by a
       commit, under lookups and local aggregates. Dispatched rule fields, unit statuses, and the SID and
       ACL reclaims finishing in either order with delays of up to 36 cycles (both orders required)
     - command and version models
   * - resfull
     - a full result FIFO with slow software pops stops execution before a command starts
     - command model
   * - random_a, random_b
     - 400 random commands each, including bad opcodes and lengths, commits and traffic
     - command model

pna_csr
~~~~~~~

Each test runs on a full build and a small build at once. An AXI4-Lite master checks every transfer
against its expected outcome. ``IRQ_STATUS``, the command FIFO and every counter are followed by models fed
from the events the testbench drives.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Test
     - Checks
     - Expected values
   * - regs
     - reset value of every register, every RW bit both ways, RO registers ignore writes, zero-strobe
       writes, unmapped reads and writes, VERSION and COMMIT_BUSY
     - register map
   * - cmdfifo
     - 512 words fill, CMD_SPACE and CMD_FULL, the 513th word gets SLVERR and CMD_OVERFLOW and is dropped,
       order under a random consumer, one word per cycle out
     - FIFO model
   * - results
     - RES_HDR fields and pop, RES_DATA0 and RES_DATA1, RES_COUNT, empty reads, a full FIFO, RESULT_VALID
     - FIFO model
   * - irq
     - every source alone, write one to clear, a latch event in the cycle of the clearing write, ``irq_o``
       in every cycle
     - interrupt model
   * - counters
     - the clearing walk from random contents, event streams on all six sources at full rate, reads under
       traffic within bounds, 1,500 cycles with every source active every cycle, exact reads of every
       global and per-queue counter (design review, finding 13)
     - counter model
   * - queue_burst
     - 48 runs of 20 to 200 cycles at the highest per-queue rate (a 2-beat contribution that passes its
       decision and fails at ``tlast`` every 2 cycles, so ContribOk and ErrLength, and a per-queue egress
       event every cycle) with a per-queue or global read always offered. A per-queue read must be taken
       within 30 cycles of the last per-queue event, and every counter is then read exactly
     - counter model
   * - init
     - STATUS.INIT_BUSY, counter reads held during the walk, command words accepted and offered,
       registers usable, INIT_DONE when the last unit finishes, init_done sticky
     - register map
   * - reset
     - a write and a read presented during reset and in the first cycle after it, reset between clock edges
       with a write waiting for its response. Outputs low in reset and every register and counter back to
       its reset value
     - register map
   * - meet
     - byte offsets 1 to 3 on both channels, including a CMD_FIFO push, an IRQ_STATUS clear and a RES_HDR
       pop. A read and a write of SCRATCH, and of IRQ_STATUS with a clearing write, taken in one cycle. A
       RES_HDR read of the empty FIFO in the cycle a result is posted
     - register map, FIFO model

Top-level suite
---------------

The top-level testbench (``dv/top``) puts ``pna_top`` between an AXI4-Stream driver with random gaps, an
egress monitor with random backpressure, an AXI4-Lite master, producer models, a parent reducer model and
the reference model. The build is chosen at compile time (``PNA_BUILD_SMALL``, ``PNA_BUILD_MEDIUM``, or the
full build by default). Each line of ``dv/top/tests.txt`` names a test, a build, a seed and optional
plusargs. ``run_top.sh`` runs every line with ``+pcap_out``, which writes every output frame to a capture
file as well, and requires exit status 0 and ``PASS <test>``. The watchdog is ``+max_cycles`` (400,000
cycles unless the line says otherwise).

Commands are written as one line of text each (``queue_open qid=17 fanin=8 ...``) and encoded into
descriptor words by the testbench. Producers send only with a credit they have learned from a credit
packet, discard credit packets of another epoch, and can be limited, paused, restarted at a new epoch and
given value patterns (random, extremes, all maximum, all minimum, small, ramp). The parent reducer returns
one parent credit per aggregate after a random delay.

.. list-table::
   :header-rows: 1
   :widths: 18 12 48 22

   * - Test
     - Builds
     - Checks
     - Expected values
   * - model_check
     - small, medium
     - the reference model alone on the Scapy stimulus, its expected output written to a capture and checked
       by the Python checker
     - Python recomputation
   * - pcap_case
     - small, medium
     - the engine on the Scapy stimulus (reduce_mix, ops_mix). The output checked by the scoreboard, the
       Python checker and tshark
     - model, Python recomputation
   * - smoke_pass
     - small
     - pass-through only (IPv4, short IPv6, SRv6 transit, non-SRH), input gaps, 70 % output ready
     - model
   * - regs
     - small
     - every register's reset value and access, zero strobes, unmapped addresses, the interrupt, every
       rejection status, commit data, command FIFO overflow with one BAD_OPCODE result per accepted word
     - model
   * - reduce_basic
     - small
     - one queue at fan-in 2
     - model
   * - rand_mix
     - small, medium, full
     - random queues (fan-in, slots, bytes, op, type, saturation, sink or up, credit batch, epoch, value
       pattern), random segment counts, SL and TLV padding, pass-through and Replicate background, gaps and
       backpressure. Up to 128 queues at the full build
     - model
   * - backpressure
     - small, medium
     - 25 % output ready, 30 % input gaps, producer bursts
     - model
   * - ops_all
     - medium, full
     - every op and type with values at the lane limits in random order. At the full build every queue has
       fan-in 64 and 64-byte contributions, and in the four saturating sum queues (one of each lane type)
       every producer sets every lane to the maximum in even slots and to the minimum in odd slots, so the
       signed queues reach carries of +64 and -64 (design review, finding 6)
     - model
   * - err_nonlatch
     - small
     - eight malformed variants, unmatched SID, stale epoch, inactive queue, pid above fanin, qid above
       ``NumQueues``, eight faulty CREDIT frames, Replicate to an empty group and with SL above Last Entry,
       all between good traffic
     - model
   * - err_latch
     - small, medium
     - in turn: sequence gap, no credit with G known exactly, length at the decision, late length error
       longer and shorter, late length error on the completing contribution (slot never emitted).
       IRQ_STATUS.LATCH, replay after each
     - model
   * - err_overlong
     - small
     - an over-long contribution into the last slot of a queue beside an active queue (design review,
       finding 9)
     - model
   * - reset_mid
     - small
     - reset while frames are cut on both streams, a commit executes and register accesses are in flight.
       Outputs low in reset. A frame, a command word and a STATUS read in the first cycle after reset.
       INIT_BUSY, INIT_DONE, version back to 0. A second reset during the walk (design review, finding 12,
       second review, case 6)
     - model
   * - init_cmds
     - small, full
     - a reset, then every command that sets up one queue (its REDUCE, CREDIT and LOCATOR SIDs, the only
       ACL rule that permits its producers, a commit, the return SIDs and ``queue_open``) written from the
       first cycle after reset, with STATUS.INIT_BUSY still 1 after the last word. Contributions with
       pass-through background follow, and they are combined only if the walk wiped none of the commands
       (design review, finding 12)
     - model
   * - latency
     - full
     - completion latency at 64 and 512 bytes with a parent credit held and the output idle. Prints
       ``LATENCY``. Fails above 24 cycles
     - 24-cycle target
   * - intake
     - full
     - 512-byte contributions to 64 queues at fan-in 8 over 200,000 cycles, 25 of the queues signed
       saturating (design review, finding 5). Only contributions come in, so the stall rule (below) allows
       no stall. Prints ``INTAKE`` and ``INPUT_STALL``. Fails below 99 % or on a stall outside the rule
     - 99 % target, model
   * - intake_wide
     - full
     - 2,048-byte contributions at fan-in 8 to eight signed saturating sum queues of four slots, four with
       32-bit and four with packed 16-bit lanes, which take all 1,024 guard entries. A beat is offered in
       every cycle for 20,000 cycles and the output is always ready. No stall is allowed (design review,
       finding 5). Prints ``INPUT_STALL``
     - stall rule, model
   * - input_stall
     - medium, full
     - input stalls at the full input rate with no table update, in six phases of 15,000 cycles after
       1,000 cycles each to settle: (a) frames that are never looked up, of one to three beats, (b) 64-byte
       contributions at fan-in 8 to up to 64 queues with parent credits always held, (c) those mixed with
       512-byte contributions to sink queues and transit SRv6 frames, (d) two-beat transit frames, one
       lookup every two cycles, (e) 64-byte contributions and two-beat Replicate frames to groups of one
       and two children, and (f) the mix of (c) with Replicate frames added. The output is always ready in
       phases a to e and ready in half of the cycles in phase f, where the output buffer fills. Every stall
       of every phase, and of the whole record with the phase changes and the drain, must fall within the
       stall rule. Prints ``INPUT_STALL`` for each phase and for the whole record
     - stall rule, model
   * - hitless
     - full
     - the storage benchmark's table less the batch's room (4,077 SID prefixes with the engine's own) and
       248 live ACL rules, then a 64-command batch under traffic at the full input rate: 19 prefixes
       deleted and 19 added, one SID moved from REDUCE to REPLICATE and one back, eight ACL rules replaced
       by rules of the opposite action at free indices, five groups rewritten, and the commit. Half of the
       frames are 64-byte contributions to 16 queues at fan-in 8 (about three fifths of the input beats).
       The other half are two-beat frames aimed at the batch's prefixes and the rest of the table,
       contributions of the eight producers whose ACL result flips and of the moved SIDs, Replicate frames
       to the rewritten groups and transit frames. ``s_axis_tvalid`` is never low and the output always
       ready, and the output carries about 28 % of a beat per cycle. Before the batch the same traffic
       runs for 40,000 cycles without one. One version per packet across SID, ACL and group results, and
       the order of the flip. Prints ``HITLESS``, ``HITLESS_LOAD`` (the loss over the 40,000 cycles, and
       the input, lookup and output loads), ``HITLESS_DETAIL`` (the stalls charged to each command kind),
       ``HITLESS_BATCH`` (offered and stalled cycles of the batch window), ``HITLESS_BASE`` (the same
       counts over as many cycles from the start of the 40,000), ``HITLESS_BATCH_SHARE`` (their
       difference, which is the batch's own share) and ``INPUT_STALL`` for both windows. Fails on a
       misroute, above 2 % of lookup slots lost (below) or on a stall outside the stall rule in either
       window
     - model per version
   * - table_full
     - small
     - the storage benchmark's prefixes plus the engine's own SIDs (4,096), TABLE_FULL on the next, and
       DUPLICATE, BAD_ARG and BAD_PARAM rather than TABLE_FULL for commands that also fail those checks,
       then 600 lookups into nested prefixes of two behaviors
     - model
   * - root_local
     - medium
     - reduce then replicate at the root: 200 contributions of 256 bytes from each of 8 producers into a
       ``local`` queue whose group has 8 children, so the copies take about as many output beats as the
       contributions bring in. Only contributions come in, so no stall is allowed. Prints ``ROOT`` and
       ``INPUT_STALL`` (design review, finding 3)
     - stall rule, model
   * - repl_two_level
     - small
     - Replicate frames, a 64-child group, and a replica fed back to a second Replicate SID (design review,
       finding 2)
     - model
   * - latch_staged
     - medium
     - a sequence error latches a queue while its 2,048-byte aggregate is staged behind a credit burst. Other
       queues keep emitting. Replay. AggDropped must be above zero (design review, finding 7)
     - model
   * - parent_zero
     - small
     - a queue with no parent credit fills its four slots while contributions to a second queue and
       pass-through frames keep coming. For 3,000 cycles four slots are complete and none is sent. Then
       a parent credit record of 4 arrives and the aggregates leave. Stalls are judged by the stall rule
       over the 3,000 cycles and over the whole run. Prints ``INPUT_STALL`` for both
     - stall rule, model
   * - fanin1
     - small
     - fan-in 1 to a sink and to a parent
     - model
   * - agg_rate
     - full
     - fan-in-1 queues fed back to back at 64 and 512 bytes, to a sink, to a parent and to ``local``, then
       four sink queues interleaved. Prints ``AGG_RATE``, the cycles per aggregate once a backlog has
       formed and the worst completion to first beat
     - model
   * - replay_inflight
     - medium
     - a replay while a credit packet is on its way to a producer, which discards it afterwards
     - model
   * - back_to_back
     - medium
     - one producer's contributions back to back at fan-in 2 and 3 while the others lag (design review,
       finding 1)
     - model
   * - close_reopen
     - medium
     - close with contributions in flight, reopen on the same resources, QUEUE_BUSY and QUEUE_CLOSED (design
       review, finding 8)
     - model
   * - sr_pass_ahead
     - small
     - older pass-through frames ahead of completing contributions with a slow output (second review, case 1)
     - model
   * - sr_order
     - small
     - a parent credit arriving as the next slot completes. Slot order kept (second review, case 2)
     - model
   * - sr_old_epoch
     - small
     - old-epoch contributions around and after a replay are never combined (second review, case 3)
     - model
   * - sr_repl_len
     - small
     - Replicate frames stating more than 32,768 bytes, or a length other than the received one (second
       review, case 4)
     - model
   * - sr_group_commit
     - small
     - group_set and commit under Replicate traffic, one group version per frame and the order of the flip.
       Prints ``GROUP_COMMIT`` (second review, case 5)
     - model per version
   * - acl_move
     - small
     - an ACL rule moved to a free index in four batches under traffic, an add to a busy index, a deny rule
       (design review, finding 4)
     - model
   * - acl_random
     - small
     - every rule status (BAD_PARAM for each field, NOT_FOUND, INDEX_BUSY for a live index and for one
       deleted in the same batch, an index free again after the commit), contributions while no rule
       exists, then three rounds of random permit and deny rules (/0 to /64 over 128 sources, random qid
       and pid ranges) over 12 queues with denied sources, closed queues and pids at the fan-in mixed into
       the traffic. Every free index filled at the end without TABLE_FULL. ErrAclDeny of every queue read
       with stat_read and compared exactly
     - model
   * - acl_shapes
     - full
     - 256 rules whose source prefixes no trie node could hold: a /52 with ten /56 under it, a /52 with 33 /58
       racks of three /64 hosts each (design review, R1), a chain of every length from /0 to /64 along one
       address, and /64 hosts anywhere, with permit and deny and qid and pid ranges at random. The rules are
       added in four batches of 64 at random priorities, then four rounds delete 40 live rules each and add
       the rules deleted in the round before at the freed indices in another order, and a last batch adds the
       remaining ones, nine commits in all. Contributions to 8 fan-in 1 and 4 fan-in 4 queues come from
       sources inside, at, beside and just outside every prefix throughout, with pids at the fan-in mixed in.
       No command may be refused. Prints ``ACL_SHAPES``. ``+hosts_only=1`` makes every rule a host, to tell a
       testbench fault from a design one
     - model per version
   * - local_group_commit
     - medium
     - group_set and commit under a local queue's aggregates and Replicate frames. Each aggregate goes to
       exactly the old or the new children, and within a queue never to the old after the new. Prints
       ``LOCAL_COMMIT``
     - model per version
   * - replay_same_epoch
     - small
     - queue_replay to the current epoch with contributions of that epoch in flight, before and after a
       good replay: BAD_PARAM, IRQ_STATUS.REJECT, and the contributions combined as if nothing happened.
       QUEUE_CLOSED for a closed queue at its old epoch (protocol models, epoch step)
     - model
   * - status_order
     - small
     - commands that fail two checks at once, under traffic: ``acl_add`` to a live index with qid low above
       qid high, with pid high above 63 or with a bad source prefix, and to an index deleted in the same
       batch. ``sid_add`` with a bad prefix length and a wrong ARG layout, and with the right length but a
       wrong layout for a prefix already present. ``queue_open`` of an open queue with a bad field,
       ``queue_replay`` and ``queue_close`` of a queue above ``NumQueues``, ``group_set`` with a count
       above 64 and a length that does not follow it, and wrong lengths and opcodes on every kind. The
       rejected ``acl_add``, ``group_set`` and ``queue_open`` aim at state in use (a live deny rule, the
       children of a group under Replicate traffic, the return SIDs of an open queue), and the queues,
       the Replicate frames and contributions from the denied sources must then behave as the model says
     - model
   * - replay_early
     - small
     - contributions of the new epoch sent while the replay drains, held by an aggregate of the queue
       stopped on the output. ErrInactive plus ErrStale grows by exactly their number, and producers that
       restart at seq 0 after the result see no gap (protocol models, restart after the result)
     - model, counters
   * - local_inbuf
     - medium
     - a local aggregate whose first copy has started, with the output stopped, while its queue is replayed,
       latched or closed. Every copy leaves
     - model
   * - local_empty
     - medium
     - a ``local`` queue whose group is empty, beside a ``local`` queue with two children, both with
       pass-through background. Each of the 40 aggregates of the first queue counts in LocalAgg, sends no
       copy and counts no error, and its freed slots grant credits, so that its producers send all 40
       contributions (design review, R6)
     - model, counters
   * - refill_waiting
     - small
     - fan-in 1 and 2 slots with the output stopped. Slot 0's aggregate is presented for 1,000 cycles, so
       it is whole in the emit buffer and its slot is free and granted again, although the credit packet
       cannot leave. Slot 1 completes, and slot 0 is refilled and completes behind it (slots + 1 complete
       slots). Four rounds. Every aggregate leaves once, in slot order. Prints ``REFILL`` (protocol models,
       released-complete count)
     - model
   * - big_frames
     - full
     - 2,048-byte contributions (35-line aggregates) to a parent, to a local group and to a sink
     - model
   * - slots256
     - medium
     - 256 slots over the whole pool, credit batch 128, pointers that wrap
     - model
   * - credit_big
     - small
     - parent credit records of 0, 65,536 and 2\ :sup:`32` - 1. The count saturates instead of wrapping
     - model
   * - seq_wrap
     - small
     - 66,000 contributions of one producer, so seq and G wrap
     - model
   * - chaos
     - small, medium, full
     - up to 32 random queues with every destination, pass-through and Replicate background, and 40 random
       events (replays, sequence errors, stale and malformed frames, SID table batches, group changes,
       output speed changes), latched queues replayed at the end
     - model
   * - replay_race
     - medium
     - 16 replays at random moments while aggregates wait for an output that is ready 25 % of the time. A
       slot freed around the replay must not grant a credit in the new epoch (protocol models, slot free
       against the queue event).
     - model
   * - reopen_first
     - small
     - a credit record and both contributions of a slot sent in the first cycles after an open or replay
       result are accepted in the new state (protocol models, activation hold)
     - model
   * - stall_out
     - small, medium, full
     - one kind of traffic (``+traffic``) under one stall pattern of ``m_axis`` (``+stall``) for 30,000
       cycles. The kinds are pass-through frames of 14 to 4,200 bytes (around beat boundaries, and longer
       than the output buffer), contributions of 64 to 512 bytes to random queues, Replicate frames to
       groups of 2, 3, 8 and 16 children, credit traffic (credit batch 1 and one parent credit per
       aggregate) and their mix with a ``local`` queue. The patterns are stalls of 30 to 1,500 cycles,
       one-cycle bubbles, ready in every other cycle, ready low for 1 to 6 cycles (now and then 40 to 300)
       while beat 0 or beat 1 of each frame is presented, and each of these in turn. SCRATCH, ID and a
       ``stat_read`` between bursts, each counter read no lower than the one before. The input offers a
       beat in every cycle, or has gaps (``+in_gap``) on two lines. Prints ``STALL_OUT`` and fails unless
       every class of frame that the traffic makes met a stall
     - model
   * - stall_hold
     - small, medium, full
     - six rounds in which ``m_axis`` stops at once, at a frame boundary or after beat 0 until the input is
       held. While it is held: SCRATCH, ID and VERSION, every global counter and the counters of every
       queue compared with the model, and a ``sid_add`` and ``commit``. A counter may lack the frames still
       in the ingress FIFO and the output buffer, and a counter of frames sent may include up to two
       frames whose last beat has not been taken on ``m_axis``, as the specification allows. The output is
       then released by
       another pattern, the input must be taken again, and the commit's result follows. Prints
       ``STALL_HOLD``
     - model, counters
   * - reset_stalled
     - small, full
     - reset while ``m_axis`` is stopped (at once, at a frame boundary or after beat 0), the input is held
       and a commit waits for the output. ``m_axis_tready`` stays low through reset and the walk. A command
       word, a STATUS read and a frame in the first cycle after reset, then the frame leaves once the
       output is released. Mixed traffic and stalls to finish
     - model
   * - reg_access
     - small
     - the reset value of every RW register and of RES_DATA. Writes whose strobes miss the field still
       write the whole register, and zero strobes change neither SCRATCH, IRQ_STATUS nor the command FIFO.
       Writes to every RO register and a read of ``CMD_FIFO`` change nothing and pop nothing. Unmapped
       addresses, among them the images of ``CMD_FIFO``, ``RES_HDR``, ``IRQ_STATUS`` and ``SCRATCH`` under
       each of address bits 7 to 11, read 0 and ignore writes with OKAY. RES_DATA after a commit, an empty
       pop and a table command. A full result FIFO holds eight commands back, and their results keep
       command order. The RESULT and REJECT interrupts one at a time, enabled before and after the event
     - model
   * - reset_regs
     - small
     - reset in mid-traffic with the registers programmed, a result unread and four words of a
       ``queue_open`` in the command FIFO. A commit header and a SCRATCH read in the first cycle after
       reset: SCRATCH reads 0 and the commit posts the only result. INIT_DONE, enabled right after reset,
       raises ``irq_o`` at the end of the walk and not before. Every register back at its reset value, then
       credit packets built from the reset values of the address registers and HOP_LIMIT, and from new
       values
     - model
   * - check_order
     - small
     - REDUCE, CREDIT and REPLICATE frames that fail two or more checks at once are counted by the first in
       the order of the specification, also on a latched queue, and a sequence gap that also finds G - seq
       at 0 is a gap. Frames to local SIDs that miss one classification condition (IPv6 version, next
       header, routing type, EtherType, longer than 64 bytes) pass untouched. A LOCATOR match with a bad or
       cut SRH is unmatched, and a Replicate with SL 0 or a DA other than Segment List[SL] is copied. ARG
       bits below the layout are set at random in CREDIT frames and contributions. The LATCH interrupt.
       Every counter is read twice
     - model, counters
   * - param_edges
     - small, medium
     - the first value outside each range of ``queue_open`` that no other test tries (slots 257, bytes 0
       and 2,112, ops 6 and 7, saturating MAX, destination 3, credit batch 0, fan-in 127, the context and
       guard ranges, up prefix length 65 on an ``up`` queue), per-queue ``stat_read`` of ids without a
       queue counter, id 18 and qid ``NumQueues``, ``sid_add`` at /65 and with a bit below /16, a wrong
       CREDIT layout. Then the last values inside: a global ``stat_read`` with qid 255, a /16 prefix, a
       64-child group, and three queues at the ends of the pool, context, return SID and guard ranges,
       with epochs 0 and 65,535, credit batch slots/2 and 2,048-byte contributions, run with traffic. A
       ``queue_open`` of an open queue leaves its descriptor, and refused opens leave their queue closed
     - model
   * - commit_hold
     - small
     - three commits held by transit frames on a stopped output, each with a ``stat_read``, a ``sid_add``
       and a second commit behind it. For 1,300 cycles or more STATUS.COMMIT_BUSY reads 1, no result is
       posted and IRQ_STATUS.RESULT stays 0. VERSION, read after each STATUS read, gives the new number
       while the commit drains. Then the results in command order with both version numbers
     - model
   * - open_up_plen
     - small
     - ``queue_open`` of a sink or ``local`` queue with an up prefix length of 65 or 127 is refused with
       BAD_PARAM, and a contribution to it is counted as inactive
     - model
   * - trunc_hold
     - small
     - with ``m_axis_tready`` low, back to back: a 256-byte pass-through frame, three good contributions
       that complete slots of a fan-in 1 sink queue, a one-beat pass-through frame, and two truncated
       contributions (64 payload bytes stated, the frame ends at its 94-byte header) that complete a slot
       of two other fan-in 1 queues. The output is released while the engine works through them, 30 cycles
       after the frames are handed to the driver in the first of twelve rounds and 16 to 46 cycles in the
       others. After each round the output drains and no aggregate of the first queue may still be due,
       because a complete slot of a sink queue is eligible at once. The other two queues latch without an
       aggregate and are replayed for the next round
     - model, counters
   * - trunc_mix
     - small
     - rounds of one burst each: good contributions of four sink queues at fan-in 1 and 2, truncated
       two-beat contributions that complete a slot (now and then, open one) of up to eight other queues,
       and pass-through frames, back to back. The frames are grouped in units, the good ones of a queue or
       the truncated ones of one to three queues, and the units are sent in random order. In about half
       of the rounds the output is stopped and released 10 to 60 cycles after the burst starts, and the
       units are sent whole. These rounds begin as ``trunc_hold`` does: a pass-through frame, the good
       contributions of a fan-in 1 queue, a one-beat frame in half of them, and a run of truncated ones. In
       the others the output runs a random, bubble, alternating, boundary or beat-1 stall pattern, and the
       units are sent whole or interleaved frame by frame. After each round the output drains and no
       aggregate of the good queues may still be due. The latched queues are replayed between rounds
     - model, counters
   * - drain_on_output
     - small
     - a ``queue_replay`` (rounds 0 and 2) or ``queue_close`` (rounds 1 and 3) of a fan-in 1 queue while its
       three-beat aggregate is on ``m_axis`` and the output has stopped after beat 0, with a second slot
       staged behind it from round 2. No result may be read for 800 cycles or more while the output is
       stopped, and once it is released the result may be read only by a request after the aggregate's
       last beat. The aggregate must finish and no other frame of the queue may appear
     - model
   * - cnt_burst
     - medium
     - two rounds of a burst of 63 truncated contributions, one per queue at fan-in 2 and back to back, so
       that each queue gets a ContribOk and an ErrLength event two cycles after the one before. Forty
       per-queue ``stat_read`` commands (ContribOk, ErrLength, ErrInactive, AggSent of random queues) are
       written from just before the burst on, and each must read between the model's counts before and
       after the burst. Every queue is replayed between rounds, and every global and per-queue counter is
       read at the end
     - model, counters
   * - reg_rules
     - small
     - whole-word reads of every RO register, and all-ones writes to the RW registers with undefined bits,
       read back with those bits 0. Every register at address offsets 1 to 3 of its word, also pushes to
       ``CMD_FIFO``, pops of ``RES_HDR`` and clears of ``IRQ_STATUS``. A read of ``CMD_FIFO`` returns 0 at
       every offset. RESULT cleared while two results wait is not set again by them. ``stat_read`` data
       against the model's count with bits 63:32 zero. Result data 0 for each rejected status, for
       opcodes 0 and 11 to 15 (which come back as written) and for accepted table and queue commands,
       each read right after a ``stat_read`` with data. Length 0, short and long lengths, with command
       headers inside the words a command takes. On a full command FIFO a write with zero strobes is OKAY
       and drops nothing, and one strobe gets SLVERR and CMD_OVERFLOW
     - specification, model
   * - reg_same_cycle
     - small
     - a write and a read of one register taken in one cycle (SCRATCH, SRC_ADDR0, ETH_SRC_HI, HOP_LIMIT,
       IRQ_ENABLE, ``IRQ_STATUS`` with its clear, ``CMD_FIFO`` and ``RES_HDR``): the read gives the old
       value and the write takes effect. Three sweeps, one cycle at a time across an event: an
       ``IRQ_STATUS`` clear taken with an ``IRQ_STATUS`` read across the posting of a rejected result, a
       ``RES_HDR`` read across the posting of a result, and a ``CMD_FIFO`` write taken with a ``STATUS``
       read across the first word leaving the full FIFO behind a held commit (bisected, 13 rounds)
     - specification
   * - irq_meet
     - small
     - a write of 1 to INIT_DONE taken with an ``IRQ_STATUS`` read, swept across the end of the walk
       (bisected, with a reset per round), and a write of 1 to LATCH swept one cycle at a time across the
       decision of a contribution whose sequence gap latches its queue (replayed between rounds). The bit
       stays set when the event and the write meet, and INIT_DONE does not come back once cleared
     - specification, model
   * - corner_stress
     - small, medium
     - the requirement's corner cases at random moments under traffic at up to the full input rate, in six
       rounds of eight events. Queue 0 has fan-in 1 and two slots, and its producer sends as soon as a
       credit packet arrives (to a sink, a parent that always has credits or a ``local`` group, by seed).
       Queue 1 starts with one parent credit, queue 3 with none, and their parents are held and released
       at random, so every slot fills while no parent credit is left. Credit packets reach the producers
       of queue 2 60 to 400 cycles late, and queue 2 is replayed while one of its producers has used every
       credit it holds and a credit packet is on its way to it, half of the time with the output stopped
       so that credit packets of freed slots also wait in the engine. The other events are table batches
       committed under traffic (locator prefixes from /32 to /64 nested in one small cluster added and
       deleted, two ACL probe rules moved to the opposite action, a Replicate group rewritten, and two
       SIDs swapped between REDUCE and REPLICATE), latching errors (sequence gap and repeat, stated
       length, late length), replays with contributions of the old epoch behind them, a close and reopen
       at a new epoch, parent credit records of another epoch or from outside the up prefix, and changes
       of the output's stall pattern. Fan-in, slots and credit batches are drawn per seed. Every round
       ends drained with the model's end checks, the credit invariant of every producer and every counter
       of every queue. Prints ``CORNER`` with what was reached, and fails unless a commit, a frame whose
       result differs between the versions, a replay with a credit in flight, a latch and a full queue at
       zero parent credits were all reached
     - model per version, counters
   * - credit_pair
     - small
     - parent credit records to two queues back to back, in every order and right after a replay of
       either, under pass-through frames at the full input rate and an output ready half of the time.
       CreditIn and every error counter compared after every fourth pair
     - model, counters
   * - late_latch_credit
     - small
     - a late length error latches a parent queue that has a complete slot waiting for a parent credit,
       then parent credit records 100 to 3,000 cycles later must be dropped as inactive, and a record
       after the replay accepted
     - model, counters
   * - latch_bound
     - small
     - a contribution that fails its length check at ``tlast`` latches its queue, then a contribution of
       the other producer or a parent credit record to the same queue follows at each distance of 1 to 30
       cycles after the last beat (beat 0 of the probe against the last beat of the contribution, both
       taken on ``s_axis``), with a replay between probes. Three lines: the output ready, the output
       stopped behind four transit frames of four beats, and the output stopped behind twelve, so that
       more beats are accepted than the output buffer and the emitter's output stage hold and the
       contribution and its probe wait in the ingress FIFO. A probe at 21 cycles or more must be dropped
       as inactive, and one at less may go either way. ContribOk, CreditIn, ErrInactive, ErrStale,
       ErrLength and AggSent of the queue are read after every probe and compared with the model by
       their change since the previous read. Prints how many early probes saw the latch
     - model, counters
   * - credit_decided
     - small
     - a parent credit record held in the ingress FIFO behind twelve transit frames and a stopped output,
       with a ``queue_replay`` (or a ``queue_close`` and a ``queue_open`` at a new epoch) written 50 cycles
       after its last beat is taken and returning while the record is still held. The output is then
       released. The record must be counted in CreditIn, and the new epoch, opened with one parent
       credit, must send exactly one aggregate of two complete slots until the parent returns a credit,
       and then the second. Four rounds per line, with records of 5 to 8 credits
     - specification, model, counters
   * - commit_replica
     - small
     - a two-beat Replicate frame to a group of one child, looked up while ``m_axis`` is stopped, then a
       ``group_set`` that gives the group a new child and a ``commit``. No commit result may be read
       while the replica waits for the output, and none before its last beat has been taken once the
       output is released. Four rounds
     - specification
   * - credit_flood
     - small
     - parent credit records of queue 1 in 1,200 back-to-back two-beat CREDIT frames per round, while
       queues 2 and 3 are closed and opened again in turn, with a random cycle before each open. Each round
       first stops the output behind twelve transit frames and then leaves 0 to 3 idle input cycles, so
       that the records leave the ingress FIFO at a different distance behind their arrival. Four rounds,
       CreditIn and every error counter compared after each
     - model, counters
   * - out_priority
     - small, medium
     - ten rounds in which the copy of a Replicate frame stops on ``m_axis`` after its first beat. Behind it
       wait the credit packets of ten ``local`` queues at fan-in 2 (small) or 8 (medium), one with 16
       slots, one with a credit batch of 2 and eight with two slots, together with a sink aggregate, the
       copies of the local aggregates and of a Replicate frame, and up to three pass-through frames, in
       random mixes. After 1,400 cycles the output is released, and the frames must leave by class
       (credit packets, aggregates, replicas, pass-through) in the numbers the model gives. A round is
       judged only when LocalAgg, read before the release, shows every local aggregate in the replica
       buffer. In the first round every slot of every local queue completes (40 aggregates, more than
       the replica buffer's 32 frame records), so only the counts are checked there. Prints
       ``PRIORITY``
     - specification, model
   * - parent_sat
     - small
     - parent credit records at the 65,535 limit: a record of 1 and of 2\ :sup:`32` - 1 to a queue opened
       with 65,535, records of 65,536 and of 65,539 to queues opened with none, and 65,535 then 1. Each
       queue must then send all eight aggregates. A queue opened with 3 must send exactly 3, then exactly
       5 after a record of 2, and exactly 3 again after a replay that finds 10 credits left
     - model
   * - repl_max
     - small
     - Replicate frames of 32,768 bytes (headers of 94 and 190 bytes, two back to back), 32,767 and 20,000
       bytes copied to two children, and one of 32,769 bytes dropped as a length mismatch, with
       pass-through frames between them and a ``local`` queue's aggregates competing for the replica
       buffer. Mixed output stalls in the second half. Fails if a frame is still due 150,000 cycles later
     - model
   * - agg_big_hdr
     - small
     - 2,048-byte contributions to a parent, a ``local`` group and a sink at fan-in 2, with headers of 94 to
       190 bytes (half of them 190) that differ between the producers of a slot, and random traffic
       class, hop limit, SRH flags and TLV bytes, so that most aggregates have 35 beats and every kept
       header byte must come from the completing contribution. Mixed output stalls
     - model
   * - agg_dropped
     - small
     - a sink queue at fan-in 1 completes one to three slots, in six of eight rounds behind a pass-through
       frame stopped on ``m_axis``, and latches on a sequence gap. The growth of its AggDropped must be at
       least the slots whose credit packet left without their aggregate, and at most the complete slots
       that were not sent. Replay between rounds. Prints ``DROPPED``
     - model, counters
   * - hdr_matrix
     - small, medium
     - every SRH and length fault on REDUCE, REPLICATE, CREDIT, LOCATOR and transit frames: Last Entry
       above 7 and SL above Last Entry with values whose low bits look valid (9, 15, 16, 255), a short
       SRH, headers of 198 bytes and of Hdr Ext Len 24 to 255, an IPv6 length below the SRH, a frame that
       ends before H, a DA other than Segment List[SL], SL 0, no payload, and 1 to 130 bytes more or
       fewer than stated. Also the well-formed edges (eight segments, TLVs), frames that are not looked up
       although their DA is local (a VLAN tag, UDP with a wrong length, IPv6 version 4, 64 bytes, a
       next header 0, routing type 3), a 65-byte contribution, and qid ``NumQueues`` - 1 and
       ``NumQueues`` in contributions and CREDIT frames. The ACL first has no rule and then permits only
       the producers, so CREDIT and REPLICATE frames would be lost if it classified them. Replicate frames
       of exactly 32,768 bytes with 94- and 190-byte headers are copied, and ones of 32,769 bytes are
       refused. Three rounds under random, boundary and alternating output stalls, back to back or with
       gaps, between contributions, with every counter read after each. ``acl_add`` and ``acl_del`` timed
       with no lookups. Prints ``ACL_ADD``
     - model, counters
   * - hold_below
     - small, medium
     - rounds in which the output stops with nothing in flight, then 31 beats of pass-through frames (and
       in every other round Replicate frames, counted with their payload realigned) spread through about
       750 frames at the full input rate that must never wait: contributions while their credits last,
       CREDIT frames, and frames dropped by each non-latching check. In the third round only two-beat
       frames come, a lookup every two cycles, under a timed ``acl_add``, a ``sid_add`` and a commit that
       waits for the output. No stall is allowed (stall rule below). Prints ``HOLD_BELOW``, ``ACL_ADD``
       and ``INPUT_STALL``
     - stall rule, model
   * - hold_repl
     - small
     - a Replicate frame of 32 KB, or one or two lines less, has started its first copy when the output
       stops. Fifteen two-beat Replicate frames follow, 30 beats held, and the input must take them all.
       Then, with the output stopped again, a five-beat pass-through frame and thirty two-beat Replicate
       frames one byte longer or shorter than stated, which leave at their discard, so the input must take
       them all too. Prints ``HOLD_REPL`` and ``INPUT_STALL``
     - stall rule, model
   * - reset_access
     - small
     - two resets in mid-traffic, the second low across a single rising edge. A STATUS read and a SCRATCH
       write presented in the first cycle after reset are taken at the fourth rising edge, and every later
       access at the second, during the walk, under traffic and with the response channels ready half of
       the time. VERSION reads 0 during the walk, and no result is posted while INIT_BUSY reads 1, although
       a commit is written. After the walk the group table, the queues and the ACL are empty: Replicate
       frames to a group set before the reset are unmatched, and contributions to a queue opened before it
       are inactive, or denied when no rule has been added again
     - specification, model, counters
   * - drain_order
     - small
     - a replay held by its queue's 1,024-byte aggregate, stopped on ``m_axis`` after beat 0. Frames decided
       meanwhile count by their first failing check: a pid at the fan-in (at the old and the new epoch)
       and a denied source as ACL deny, a malformed SRH as such, and contributions with a stale tag, a
       gap, a repeat or a wrong stated length, and four CREDIT frames with and without faults, as
       inactive. None latches the queue. The counter changes are compared exactly, in three rounds
     - specification, counters
   * - commit_copies
     - small
     - six rounds in which the copies of a Replicate frame (even rounds) or of a ``local`` queue's
       aggregate (odd rounds) wait on a stopped output while a ``group_set`` moves the group to new child
       entries and a ``commit`` is written. The commit must post no result for about 1,000 cycles, and
       once the output is released (random, bubble, beat-1 or alternating stalls) the result may be read
       only by a request taken after the last copy's last beat. The old child entries are then written
       again for another group, so a copy made from them later would carry a wrong DA. Prints
       ``COMMIT_COPIES`` with the local aggregates that took the new group
     - specification, model
   * - cmd_reject
     - small
     - under contributions and pass-through frames, commands that are refused and must change nothing: a
       ``sid_del`` with a bit below its length, ``sid_add`` of a present prefix with another behavior,
       with a bit below the length, with a wrong layout and one word too long, ``group_set`` aimed at a
       live group with a length one word above and below its count, ``acl_del`` of a live deny rule and
       ``acl_add`` one word too long, ``queue_open`` one word too long and a ``commit`` of two words with
       adds pending. Replicate frames, transit frames, denied sources and the closed queue then show the
       old state, and the refused adds succeed afterwards. Fields that the BAD_PARAM list does not name
       are taken: a guard base past the guard memory on an unsigned saturating queue, credit_batch 2 with
       five slots (3 is refused), and an ``up`` prefix with bits set below its length of 48, whose parent
       records from inside the /48 are accepted and from outside denied
     - model
   * - queue_cmd_order
     - small
     - a ``queue_replay``, ``queue_close`` and ``queue_open`` inside an uncommitted batch take effect at
       their results. Then a ``queue_close``, a ``queue_replay`` and a ``queue_open`` written behind a
       ``commit`` that transit frames hold on a stopped output: contributions decided meanwhile are
       combined (their aggregates leave ahead of the transit frames), a new-epoch one is stale and one to
       the queue being opened is inactive. ContribOk, AggSent, ErrStale and ErrInactive are compared
       exactly. Two rounds
     - specification, model, counters
   * - replay_clear
     - small
     - a parent queue (credit batch 2, one parent credit) with one slot sent, two complete slots waiting
       for a parent credit and one slot filled by one producer, under 30 % to 80 % output readiness, is
       replayed (or closed and opened on the same resources). Of four complete slots of the new epoch
       exactly one leaves before the parent returns a credit (AggSent compared exactly), none of the old
       slots leaves, no credit packet comes before the second free, and the half-filled slot starts empty.
       Four rounds
     - model, counters
   * - cmd_behind_drain
     - small
     - a ``queue_replay`` or ``queue_close`` held by its queue's aggregate on a stopped ``m_axis``, with a
       ``sid_add``, a ``group_set``, a ``commit`` and a ``stat_read`` behind it. While it drains,
       COMMIT_BUSY reads 0, no result is posted and VERSION does not change. A contribution of the queue
       is inactive, contributions of another queue are combined, transit frames to the pending prefix
       pass through and Replicate frames go to the old children, all compared exactly by counters. Four
       rounds
     - specification, counters
   * - stat_global
     - medium
     - PARAM at the medium build, then runs of 63 truncated contributions back to back, which raise
       per-queue ingress events at one per cycle. A global ``stat_read`` written during a run must post
       its result before the run ends, within the latency of a quiet read plus 8 cycles, and its count
       must lie between the counts before and after the run. A per-queue read in the same place may wait.
       Prints ``STAT_GLOBAL`` with the three latencies
     - specification, model
   * - res_full_hold
     - small
     - behind 32 unread results, a ``queue_close`` (or ``queue_replay``), a ``sid_add`` and a ``commit``
       take no effect: VERSION stays, COMMIT_BUSY reads 0, contributions of the queue are combined and
       sent, and transit frames to the pending prefix pass through, all compared exactly. Then a queue
       latched by a sequence gap gets QUEUE_BUSY for ``queue_open`` and opens after a close. Three rounds
     - specification, counters
   * - cmd_storm
     - small, medium
     - 160 commands (200 at the medium build) of every kind at random, taken and refused (fields, layouts, lengths, unknown opcodes,
       duplicates, missing prefixes and rules, busy indices, busy and closed queues, epochs), written
       without waiting for results, with replays, closes and reopens of three queues under
       contributions, pass-through and Replicate traffic and mixed output stalls. LOCATOR prefixes of /44
       to /64 change under transit frames aimed at them, groups change under Replicate frames, and ACL
       rules cover only sources that no producer uses. Prints ``CMD_STORM`` with the statuses seen
     - model
   * - cmd_long_len
     - small
     - commands whose length field is longer than the 512-word command FIFO: an unknown opcode of 700
       words, a ``sid_add`` of 4,095 words and a ``group_set`` whose count needs 258 of 4,095, each
       followed by a ``commit``. The words behind each header hold command headers, which must be taken
       as data. Every word is taken with OKAY, and each command posts one result, in order
     - specification, model

In an early run of the suite at every build, with Scapy and tshark, all 69 lines of that time passed. ``hitless`` took 47 seconds, ``table_full`` 21, ``seq_wrap`` and ``acl_shapes`` 14
each, and every other line 8 seconds or less.

The six tests from ``reg_access`` to ``open_up_plen`` (seven lines) were written later from the interface
specification, for its rules that no earlier line checked at the ports. We ran these seven lines, and
``regs``, ``status_order``, ``reduce_basic``, ``err_nonlatch``, ``reset_mid``, ``acl_random`` and
``init_cmds`` at the small build after the model change below, but not the rest of the suite. Six of the
seven passed, and also on seeds 201 to 208 by hand for the five tests at the small build. Together the
seven lines take about 4 seconds of simulation on one core. ``open_up_plen`` failed at first: the engine
opened a sink or ``local`` queue whose up prefix length is above 64, which the BAD_PARAM list of
``queue_open`` refuses whatever the destination. The model used to check that length for ``up`` queues
only, and now checks it for every queue, as the specification reads. The decoder now checks it for every
queue too, and ``open_up_plen`` passes.

After that fix and the register changes that followed (address bits 1:0 ignored, and the ``VERSION`` check of
``commit_hold`` made exact), we ran the unit tests of ``pna_csr`` and ``pna_tblmgr``, and the lines
``reg_access``, ``reset_regs``, ``check_order``, ``param_edges`` (small and medium), ``commit_hold``,
``open_up_plen``, ``regs``, ``status_order`` and ``reduce_basic``. All passed. The rest of the suite has not
been run on this revision.

The four tests from ``trunc_hold`` to ``cnt_burst`` (six lines) were written from the interface
specification for three faults that an RTL review found, and drive them at the ports only. All six lines
failed before the fixes of design review H1 to H3 and were listed known failures, and they pass since. To
see what the ports showed past the engine's own assertions, we also ran them on builds made with
Verilator's ``--no-assert``, which are not part of the suite:

- ``trunc_hold`` and the three ``trunc_mix`` lines stop at the engine's assertion
  ``releases_spaced_two`` in their first round, because two truncated completing contributions (two beats
  each) are released two cycles apart. Without assertions, ``trunc_hold`` loses the completion of slot 2 of
  its first queue in the first round (release 30 cycles after the frames are handed over), so that
  aggregate is sent only when a later slot completes, and the last one is never sent. ``trunc_mix`` at
  seeds 110 and 113 shows the same in rounds 15 and 14, and seed 109 shows nothing in 30 rounds. Earlier
  forms of ``trunc_mix`` without the head of the stopped rounds (see the table) lost an aggregate in one
  of twelve runs of 100 to 150 rounds, so the head is kept.
- ``drain_on_output``, with or without assertions, reads the ``queue_replay`` or ``queue_close`` result
  while the aggregate still has two beats on the stopped ``m_axis``, in every round. When the output is
  released, the rest of the aggregate arrives after the model has applied the command and is reported as
  an unexpected frame. The specification (Close, replay and open) posts the result only once no aggregate
  of the queue is on ``m_axis``.
- ``cnt_burst`` stops at the engine's assertion ``event_fifo_no_overflow`` in the first burst. Without
  assertions, every read during the bursts lies within its bounds, but eight per-queue counts
  (ContribOk or ErrLength of eight queues) end one short of the model's, where the specification counts
  every such event per queue (Checks and errors, Counters).

Together the six lines take about 3 seconds of simulation on one core today, because five of them stop
at an assertion, and about 4 seconds run to their end on the builds without assertions. The rest of the
suite was not run for this change, which adds only tests.

The lines ``reg_rules``, ``reg_same_cycle`` and ``irq_meet`` check the register access rules of Registers,
Commands and Requests that meet in the interface specification that no earlier line checked. All three
pass, also on seeds 201 to 203 by hand, and together they take about 6 seconds of simulation on one core.
For the rules on requests that meet, the AXI4-Lite master can delay each channel by a chosen number of
cycles and records the cycle in which each request is taken, and a test retries a pair that the engine
takes in two cycles. An event inside the engine is not seen at the ports, so each sweep infers its cycle
from a read taken in the same cycle as the write:

- a clear whose ``IRQ_STATUS`` read still showed the bit at 0 must leave it set, and one whose read showed
  it set must clear it (RESULT and REJECT, which must always agree for a rejected command, INIT_DONE and
  LATCH);
- a ``RES_HDR`` read gives either the result, and the next read 0, or exactly 0, and the next read the
  result;
- a ``CMD_FIFO`` write must get SLVERR and set CMD_OVERFLOW when the ``STATUS`` read taken with it shows
  CMD_FULL, and OKAY when it shows room.

The last check assumes that ``STATUS`` shows the FIFO as it is at the start of the cycle in which the read
is taken. The sweeps saw both outcomes in every case, at offsets one cycle apart. In the small build the
walk ended about 1,200 cycles after reset and the latch about 17 cycles after the frame was offered. The
first word left the full FIFO about 1,550 cycles after the output was released, although the held frame
left within four cycles, because the commit still read COMMIT_BUSY until then.

Not checked: the wrap of a 48-bit counter (it needs 2\ :sup:`48` events), ``stat_read`` data above bit 31,
and CMD_OVERFLOW against its clear (the event is itself a write, and the master has one write channel).
Every AXI4-Lite response in every test is now also checked not to be DECERR.

``corner_stress``, ``credit_pair`` and ``late_latch_credit`` were added after that run. Their seven
lines take about 35 seconds on one core. The two ``corner_stress`` lines of the small build failed at
first (cases below) and pass since the fixes of design review H6, and the other five passed. The model gained a check and two
alternatives for these tests (see Reference model and Scoreboard invariants), so we ran every other line of
the three builds again on this revision. All of them passed, but Scapy was not installed for that run,
so the four lines with a capture (``model_check`` and ``pcap_case``) passed their simulation and their
capture check did not run. Besides the listed seeds we ran
``corner_stress`` on seeds 101 to 124 at the small build and 201 to 212 at the medium build with this
revision of the testbench. Four small seeds failed (102 and 106 as in case 1, 114 and 120 as in case 2),
and every medium seed passed. Each run reached every corner it checks for: about 10 to 20 commits with 500
to 8,000 frames whose SID, ACL or group result differed between the two versions, 1 to 13 replays of queue
2 with a credit on its way, and hundreds of samples of a parent queue full at zero parent credits.
``refill_early`` counts queue 0 contributions sent while the last aggregate of their slot was still
waiting to leave. It was above zero only when queue 0 sends to a sink, because a credit packet can then
overtake an aggregate that waits behind another frame.

``latch_bound`` (three lines) and ``credit_decided`` (two lines) check the bound on a late latch in the
REDUCE checks of Checks and errors, and the rule for CREDIT frames decided before a queue command in Close,
replay and open and in Requests that meet. All five lines pass, also on seeds 201 to 203 by hand, and
together they take about 7 seconds of simulation on one core. The rest of the suite was not run for this
change, which adds only tests. A frame's decision needs its SRH, so it comes at least one cycle after its
beat 0 is taken. A probe whose beat 0 is taken 21 cycles after the contribution's last beat is therefore
decided after the latest latch, and the model (``late_window``) requires the latch from that distance on.
In every line the engine showed the latch from a distance of 2 cycles, and only the back-to-back probes
(distance 1) were taken. To confirm that the comparison by change can fail, we built the testbench once
with ``late_window`` set to 1, outside the suite, and all three ``latch_bound`` lines failed at distance
1. At the ports we cannot see where a held frame is, so the held lines rely on the output buffer and
output stage holding at most 36 beats (Input backpressure, Counters). The input took every beat at once
in these lines, so every distance from 1 to 30 was reached with the output stopped.

``commit_replica`` checks the rule of Tables and versions in the interface specification that a commit
waits until the last replica of every frame looked up under the old version has been sent, in the same way
as ``commit_passthrough`` does for pass-through frames. It failed in all four rounds when it was written
(design review J4). In each round the commit result was read 1,500 to 1,700 cycles after the commit was
written, while the replica still waited for ``m_axis``, and the replica then left with the child of the old
version. The replica buffer counted the frame as gone when its last beat was handed to the emitter, whose
two-beat output stage then held the whole replica. The last beat of a frame's last replica now carries the
frame's retire tag through that stage, and the line passes. It takes about a second of simulation. After
that fix and the wider retirement counts of ``pna_repl`` (J3) we ran the whole top-level suite once, with
Scapy and tshark for the capture checks. Of its 146 lines in the three builds, 145 passed, and
``credit_flood``, a listed known failure, failed at the intake FIFO of ``pna_credit`` as listed. The
completion latency stayed at 24 cycles (``latency``, full build).

``credit_flood`` and the unit test ``intake_queue_event`` of ``pna_credit`` check that no parent credit record is
lost when two-beat CREDIT frames arrive back to back, which Input backpressure allows without a stall.
Both failed at first and were listed known failures. The record check of ``pna_credit`` read the queue's
configuration at most every other cycle, which is exactly the rate of such frames, and the configuration
write of an open or a replay took the read port first. Every write that met a read therefore left one
more record waiting for the rest of the run, and the four-entry intake FIFO overflowed at the seventh. In
our top-level runs the writes of replays and of reopens came in a fixed phase against the records, and
after the first write that met a read the later ones missed it. The test therefore reopens queues and
delays each open by a random cycle. In ``credit_flood`` seed 126 the seventh write that met a read came in
the first round, about 1,250 cycles after the first, and the assertion ``fifo_has_room`` of the intake
stopped the run. With the assertion stop lifted (``+verilator+error+limit``) the round ended with CreditIn
of queue 1 at 1,198 against 1,200 records sent and accepted by the model. ``intake_queue_event`` stopped at the same
assertion within its first 80 cycles. The two lines take about 2 seconds of simulation on one core. The
rest of the suite was not run for this change, which adds only tests. In a copy of the RTL, outside the
suite, we gave the record read priority over the configuration write, held the write for the next cycle
and passed a held write's epoch to a read of its queue. Both lines then passed, with every other unit test
of ``pna_credit`` and the top-level lines ``credit_pair``, ``credit_decided``, ``late_latch_credit``,
``credit_big`` and ``corner_stress``.

Both lines pass since the fix of design review J5, in which the record read takes the port first and a
write that meets it is held for one cycle. A record read in the cycle of its own queue's event is now
treated as one checked after the event. The unit's random tests read records in such cycles
(cover point ``event_at_read``), and ``random_b`` fails without that rule, with a parent credit added to
the new incarnation of the queue. They also reach the held write after queue events in consecutive cycles,
when a read waits a cycle (``read_waits_for_held_write``, once in each of the three seeds). On this
revision we ran lint, elab, the unit tests of ``pna_credit`` and ``pna_ctx``, the proofs that read
``pna_credit`` modules (``credit_grant``, ``credit_rr`` and ``ctx_credit``, every task) and the whole
top-level suite at the three builds. All passed, except the listed known failure ``commit_replica``.

The two ``corner_stress`` cases, fixed since (design review H6), were, from the ports:

- Case 1, ``corner_stress`` small seed 102 (also 106). Stimulus: queue 1 (fan-in 2, four slots, ``up``,
  one parent credit at open) gets parent credit records from the testbench's parent, every one with the
  queue's live epoch in Tag and record and none sent while a queue command of queue 1 was in flight.
  At the end of the round one record to queue 1 and one to queue 3 are sent back to back, and the
  record to queue 1 arrives 7 cycles after a replay result of queue 3 (seed 102) or 6 cycles after a
  replay result of queue 1 itself (seed 106). Expected: every record accepted and counted in CreditIn
  (the CREDIT checks of Checks and errors, and Close, replay and open). Observed at the end of the round:
  CreditIn of queue 1 one lower and ErrStale of queue 1 one higher than the model (87 and 1 against 88
  and 0 at seed 102). Which record was dropped is not visible at the ports, and the record right after
  the replay result is our best candidate. ``credit_pair`` sends such pairs right after replays, with and
  without traffic, and does not reproduce it.
- Case 2, ``corner_stress`` small seed 114 (also 120). Stimulus: a contribution of queue 1 that is 64
  bytes longer than it states, at the producer's expected seq and with a credit, latches the queue at
  ``tlast`` (ContribOk and ErrLength both count it, as the model expects). The producers stop. 430
  cycles later (200 and 290 at seed 120) four parent credit records for queue 1 arrive with its epoch.
  Expected: all four dropped as inactive queue, because a latched queue takes no credit record (CREDIT
  checks of Checks and errors). Observed: CreditIn of queue 1 three above the model (148 against 144 to
  145) and ErrInactive of queue 1 three below (1 against 4 to 8). ``late_latch_credit`` does the same
  without other traffic and passes, so the case needs the traffic of ``corner_stress``.

Seeds outside the test lists were run once by hand, all without a failure. In the unit testbenches these
were 61 seeds of the ``pna_parse`` random tests and, for ``pna_sid_lpm``, random, dense and exhaust on seeds
101 to 108, storage on seeds 4 to 6 (155.1 bits per prefix each) and commit_mid, reset and the since removed
short on seeds 41 to 43. At the top level they were rand_mix (30 small, 20 medium with 40 queues, 3 full with 256 queues),
err_latch (15), backpressure (25), err_nonlatch (10), latch_staged (10), replay_inflight (10),
close_reopen (10), chaos (34 over the three builds), the earlier hitless test on a table of about 330 prefixes with four batches (twice), and rand_mix at 5 %
and 8 % output readiness. CI does not repeat them.

Reduction, credits, replication and output order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We walked the Reduction, Credits, Replication and Output ordering sections of the interface specification
rule by rule against the lines above and the model. Most of their rules are checked on every output frame
by the model and at the end of every test. The table lists only the rules that no line checked, or checked
weakly, and the lines that check them now.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Rule (section)
     - Before
     - Now
   * - The output arbitrates at frame boundaries in the order credit packets, aggregates, replicas,
       pass-through frames (Output ordering)
     - not checked. The model matches each class on its own and allows any order across classes
     - ``out_priority``
   * - A freed slot's grant is never lost, whatever the output backlog (Credits)
     - at most a few credit jobs were held at once (``refill_waiting``, ``corner_stress``)
     - ``out_priority``, with up to 18 jobs of eight queues (small) and 18 jobs of nine queues (medium)
       held while the output is stopped
   * - A parent credit record adds its count, saturating at 65,535 (Credits)
     - ``credit_big`` sends records of 0, 65,536 and 2\ :sup:`32` - 1 and then 20 aggregates, which an
       engine that keeps the low 16 bits of a record also passes, and no queue started near the limit
     - ``parent_sat``
   * - Parent credits start at up_credits at open and at replay, and each ``up`` aggregate takes one
       (Credits)
     - the model bounds the aggregates from above. Exact counts were checked only with one credit
       (``credit_decided``, ``corner_stress``)
     - ``parent_sat``, exact at 3 credits, after a record of 2, and after a replay that finds credits
       left
   * - A Replicate frame stating up to 32,768 bytes is copied, and one stating more is a length mismatch
       (REPLICATE checks in Checks and errors, Replication)
     - the largest Replicate frame sent had 4,200 bytes (``stall_out``), and the only statements above
       32,768 bytes were above 40,000
     - ``repl_max``
   * - The aggregate is the completing contribution's frame with SL and DA changed, and every other header
       byte unchanged (Reduction)
     - the producers' headers differed in SA, flow label, segments and TLV length, but TLV bytes, SRH
       flags, traffic class and hop limit were the same in every frame. No 2,048-byte contribution had
       a header above 94 bytes, so no aggregate had 35 beats
     - ``agg_big_hdr``
   * - A staged aggregate that is dropped because its queue latches is counted in AggDropped (Counters,
       Close, replay and open)
     - compared only as at least 0, and above 0 once in ``latch_staged``
     - ``agg_dropped``, bounded by the credit packets and aggregates seen

The model needed no new rule for these tests. The testbench gained three knobs: a producer can send a
190-byte header in a chosen share of its frames and randomize its traffic class, hop limit, SRH flags and
TLV bytes, and the port record keeps each output frame's DA, so that a test can tell credit packets apart
by producer. The producer knobs are off in the other tests, which therefore send the same frames as
before.

The six new lines (``out_priority`` at the small and medium builds, and ``parent_sat``, ``repl_max``,
``agg_big_hdr`` and ``agg_dropped`` at the small build) pass, and together they take about 7 seconds of
simulation on one core. They also passed on seeds 201 to 206 at the small build and 201 to 203 at the
medium build, run by hand. After the testbench change we ran every line of the small and medium builds
again. Of the 110 lines, all passed except ``commit_replica``, a listed known failure. ``out_priority``
was changed after that run, and only its own lines and seeds were run again. The full build was not
rebuilt or run for this change, and Scapy's capture check did not run on these reruns.

Two things the ports showed, which the specification does not fix:

- In ``out_priority`` the credit packet of the sink slot leaves after its aggregate and after two or three
  replicas behind it, although the slot had been complete for 1,400 cycles. The slot thus appears to be
  freed only when its aggregate is taken for output, and its credit job to come several cycles later. The
  specification says neither when a slot is freed nor how soon a credit job counts as due, so this credit
  packet is left out of the order check. The credit jobs of the local queues, whose aggregates were all in
  the replica buffer before the release, always left first.
- In ``agg_dropped`` AggDropped grew by exactly one in every round with the output stopped, and no credit
  packet left for the dropped aggregate's slot, which stays complete and unsent until the replay. The
  lower bound was therefore 0 in every round, and only the upper bound, and the exact 0 of the rounds with
  a free output, constrain the count.

Frame path rules
~~~~~~~~~~~~~~~~

We walked the sections Ports, Reset and initialization, Frame classification, Checks and errors, Producer
ACL and Input backpressure of the interface specification rule by rule against the suite. Most rules
already had a line that checks them at the ports. These had none, or one that tried the rule in one
place only:

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Rule (section)
     - Checked before
     - Checked now by
   * - transit frames and frames that are not looked up pass untouched whatever their SRH and lengths
       (Frame classification)
     - well-formed transit frames of the stated length only
     - ``hdr_matrix``
   * - a frame with a VLAN tag is not looked up (Ports, Frame classification)
     - never sent
     - ``hdr_matrix``
   * - every malformed condition on CREDIT and REPLICATE frames (Checks and errors)
     - SL above Last Entry, and Last Entry 8 on REPLICATE
     - ``hdr_matrix``
   * - Last Entry, SL and H compared in full (Checks and errors)
     - Last Entry 8 and a 206-byte header
     - ``hdr_matrix``
   * - length faults of a few bytes on CREDIT and REPLICATE frames (Checks and errors)
     - one byte on CREDIT, 64 on REPLICATE
     - ``hdr_matrix``
   * - a Replicate frame of exactly 32,768 bytes is copied (Checks and errors)
     - 40,000 bytes over only
     - ``hdr_matrix``
   * - qid ``NumQueues`` is ACL deny with no queue counter (Checks and errors)
     - ``NumQueues`` + 3 and higher
     - ``hdr_matrix``
   * - CREDIT and REPLICATE frames are not classified by the ACL (Producer ACL)
     - CREDIT frames in ``acl_random`` only, Replicate frames always under a permit rule
     - ``hdr_matrix``
   * - ``acl_add`` takes 514 cycles, or 1,026 with a lookup every two cycles, and ``acl_del`` 2 (Producer ACL)
     - the unit testbench only
     - ``hdr_matrix``, ``hold_below``
   * - on a draining queue, the pid check comes first, and draining comes before tag, length, seq and,
       for CREDIT, destination and source (Checks and errors)
     - ``replay_early`` checks that contributions are dropped as inactive or stale
     - ``drain_order``
   * - the input never stalls with fewer than 32 beats of pass-through and Replicate frames held, also
       with the output stopped and a table batch running (Input backpressure)
     - judged only with the output ready always or half of the time
     - ``hold_below``, ``hold_repl``
   * - an AXI4-Lite access is taken at the fourth edge after reset, and later at the second (Reset and
       initialization)
     - the first accesses start in the first cycle, their timing unchecked
     - ``reset_access``
   * - commands do not execute during the walk (Reset and initialization)
     - through the state that results (``init_cmds``)
     - ``reset_access``
   * - reset clears the group table and the ACL (Reset and initialization)
     - SID table, ACL indices, queues and counters only
     - ``reset_access``

The model counted a contribution with a pid at or above the fan-in to a queue whose drain a test holds
as inactive or stale. Checks and errors puts the pid check ahead of a draining queue, so the model now
counts it as an ACL deny. Only ``replay_early`` holds a drain besides ``drain_order``, and it sends no
such pid.

The seven lines pass on this revision. The five small lines take about 5 seconds of simulation on one core
together and the two medium lines about 5.5 seconds. By hand, the five tests passed on seeds 201 to 208 at
the small build, ``hdr_matrix`` and ``hold_below`` on seeds 211 to 213 at the medium build, and
``hdr_matrix`` with 20 rounds and ``hold_below`` with 8 rounds of 3,000 frames on two more seeds. The rest
of the suite was not run in full for this change, which adds tests and changes the model only for held
drains. Every line of the small build was run once and passed, ``replay_early`` (the other test that
holds a drain) among them.

``acl_add`` took 524 cycles from its last word to the result with no lookups and 1,016 under two-beat
frames, and ``acl_del`` took 12, each including the decode and the STATUS reads that see the result.
Both tests allow 64 cycles over the specification's figures. To see that ``hold_below`` stops the output
as intended, we ran it once with 80 beats held instead of 31, and the input was then held in the first
round until the watchdog. ``hold_repl`` with 40 two-beat frames instead of 15 held the input after 33 or
34 of them, so the engine takes more than the rule asks while the replica buffer is full.

Not checked: a reset pulse that does not span a rising edge, and the edge at which a write is taken when
its address and data are presented in different cycles, because the specification states neither.

Commands, versions and queue state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We walked the interface specification's sections Commands, Tables and versions, Close, replay and open,
Registers, Counters and Requests that meet rule by rule against the tests above. Most rules already had a
line that checks them at the ports. The table lists the ones that no line checked, or checked only through
a range of the model, and the line that now checks each.

.. list-table::
   :header-rows: 1
   :widths: 58 42

   * - Rule
     - Checked by
   * - a commit waits for the last copy of every Replicate frame and ``local`` aggregate of the old
       version, so the old child entries can be written again once its result is read
     - ``commit_copies``
   * - a rejected command changes no state: ``sid_del`` with a bit below its length, ``sid_add`` that is a
       duplicate of another behavior, has a bit below its length or a wrong length, and ``group_set``,
       ``acl_add``, ``acl_del``, ``queue_open`` and ``commit`` of a wrong length
     - ``cmd_reject``
   * - BAD_PARAM covers only the fields listed: the guard base is not checked for a queue that is not
       signed saturating, credit_batch is checked against slots/2 rounded down, and the ``up`` prefix may
       have bits set below its length
     - ``cmd_reject``
   * - queue commands are not versioned, and they run after a commit that is draining
     - ``queue_cmd_order``
   * - commands run one at a time: table commands and a commit behind a draining ``queue_replay`` or
       ``queue_close`` take no effect, and COMMIT_BUSY stays 0
     - ``cmd_behind_drain``
   * - a full result FIFO stops the execution of commands, not only the posting of results
     - ``res_full_hold``
   * - a queue becomes inactive at once when a replay or close starts (counted exactly, not as a range)
     - ``cmd_behind_drain``, ``queue_cmd_order``
   * - a replay or close clears the slot counts, the pending grants and the complete unsent slots, and
       sets the parent credits to up_credits (one aggregate of four complete slots, counted exactly)
     - ``replay_clear``
   * - ``queue_open`` of a latched queue is QUEUE_BUSY
     - ``res_full_hold``
   * - a global ``stat_read`` never waits
     - ``stat_global``
   * - PARAM at a build other than the small one
     - ``stat_global`` (medium)
   * - one result per command in command order, and every status in the order of the specification, with
       commands of every kind mixed at random under traffic (earlier lines wrote them in fixed lists)
     - ``cmd_storm``
   * - a command takes the words of its length field also when that is longer than the command FIFO
     - ``cmd_long_len``

The nine tests (ten lines) pass, also by hand on seeds 201 to 204 for the tests at the small build
(201 to 206 for ``cmd_storm``), and on two more seeds for each medium line. We also ran ``cmd_storm`` with
300 commands on seeds 300 to 329, and every other new small test on seeds 300 to 311, all without a
failure. Together the ten lines take about 18 seconds of simulation on one core. The change adds only tests and three keys to the measurement
lines that ``run_top.sh`` prints. Of the rest of the suite we ran only ``regs``, ``reset_regs``,
``status_order``, ``param_edges`` (both lines), ``commit_hold``, ``drain_on_output`` and ``cnt_burst``,
which pass. In ``stat_global``, counted from the last command word to the first ``RES_COUNT`` read that
shows the result, a global read took 16 cycles both in a run and when quiet, and a per-queue read in the
same place took 120 to 124 cycles. In ``commit_copies`` every ``local`` aggregate was
in the replica buffer before the flip, so every commit waited for its copies. To confirm that
``commit_copies`` can fail, we built it once outside the suite with the old child entries written before
the commit instead of after its result: the copies made after that write carried the new DA and were
reported as unexpected frames.

These rules of the same sections are still not checked at the ports:

- the wrap of a 48-bit counter and ``stat_read`` data above bit 31 (see ``reg_same_cycle``);
- TABLE_FULL for a full list of nodes waiting for reclaim, and the retry after a commit. Only the limit of
  4,096 prefixes is reached (``table_full``), and the guaranteed 58 prefixes are checked in the
  ``pna_sid_lpm`` unit (``capacity``);
- the duration of ``acl_add`` (514 and 1,026 cycles), measured in the ``pna_acl`` unit only;
- ``queue_open`` of a draining queue, which the ports cannot reach, because a close posts its result only
  after its drain and commands run one at a time;
- the parent credit count at 65,535 against an aggregate in the same cycle (Requests that meet);
- PARAM at the full build, and AggDropped as an exact count, which the model keeps as a range.

Input stalls
~~~~~~~~~~~~

The tests that judge input stalls (``input_stall``, ``intake``, ``intake_wide``, ``hitless``,
``root_local`` and ``parent_zero``) apply the specification's input backpressure rule as it reads at the
ports. A port record keeps, for every cycle, the input frame whose beat was taken and the output frame whose
beat was taken. It starts before the traffic and runs until the traffic has drained. Each input frame is
then classed by what left for it: a pass-through frame, or a Replicate frame whose first copy was seen.
For each cycle we count the beats of those frames that were accepted before it and had not left before it.
A pass-through beat leaves with its own output beat, and a Replicate frame with the first beat of its first
copy. A stall is allowed only when the count is at least 32 in the cycle of the stall or in one of the two
cycles before it. Any other stall fails the test.

- A Replicate frame discarded at a failed length check is taken to leave with its last input beat, because
  the ports do not show the discard. None of these tests sends one, and ``INPUT_STALL`` prints their number
  (``repl_discarded``).
- The count at the ports also holds beats that wait in the ingress FIFO for their decision, beats between
  the output buffer and ``m_axis``, and Replicate frames in the replica buffer before their first copy. It
  can therefore be above what waits in the output buffer, and the rule allows more at the ports than inside
  the engine.

Each judged window prints an ``INPUT_STALL`` line with the offered and stalled cycles, the output beats by
class, the peak count held, the cycles held at 32 or more, the lowest count held in and two cycles before
a stall (``held_low_at_stall``), and the stalls inside and outside the rule. We checked the check itself by
raising its limit from 32 to 60 for one run: ``input_stall`` on the medium build then failed in phase f
with 3,477 of its 4,131 stalls outside the rule.

In the last run no judged window had a stall outside the rule. Only phase f of ``input_stall`` stalled,
in 27.5 % of its cycles at the medium build and 31.3 % at the full build, never with fewer than 38 beats
held. ``hitless`` stalled in none of the 40,000 cycles without a batch and none of the 33,868 cycles of
the batch window, and ``intake`` in none of its 200,000 cycles.

Lost lookup slots
~~~~~~~~~~~~~~~~~

The requirement allows a 64-command batch committed under full-rate traffic to lose at most 2 % of lookup
slots. The engine has one lookup slot every two cycles, and every frame of the ``hitless`` traffic needs
one. A slot that the batch takes from a waiting frame holds that frame, which shows at the ports as an
input stall. From the first command word of the batch until the commit's result has been read, we count
the cycles in which ``s_axis_tvalid`` is high and ``s_axis_tready`` is low, and divide them by the cycles
in which ``s_axis_tvalid`` is high. A beat is offered in every cycle, so the ratio is the share of slots
lost. The count differs from the requirement's wording in two ways:

- Stalls with another cause are counted too, such as a full output buffer. The same traffic is therefore
  measured for 40,000 cycles without a batch before it. ``HITLESS_BASE`` counts the first cycles of that
  run, as many as the batch window has, and ``HITLESS_BATCH_SHARE`` is the batch window's count less that
  one. The stalls in cycles in which the output sends nothing are printed apart.
- A slot that the batch takes while no frame waits for it costs the traffic nothing and is not seen. The
  traffic needs about 78 % of the slots, because the contributions are three beats long.

Reference model
~~~~~~~~~~~~~~~

The model (``tb_model.svh``) is written from the interface specification. It classifies every input frame
when its last beat is accepted, in input order, which is also the order in which the engine decides. It
holds a sequential, unversioned SID table (a map from prefix and length to behavior, searched from /64 down),
the group and child tables, an ACL rule list with first-match semantics in which no match denies, and one
slot model per queue. The ACL model refuses ``acl_add`` only for a bad field or a busy index and
``acl_del`` only for an empty index, never for room, whatever the source prefixes. A slot keeps its lanes
as 64-bit integers combined by the queue's operation and clamps only at completion, which gives the exact
saturating result in any order. Per queue the model keeps the epoch, every producer's
expected seq, slot pointer and count of accepted contributions, the slots completed and freed in the epoch,
and the parent credits available.

From this state the model builds the expected output: one ordered queue of pass-through frames, one queue
of aggregates in slot order for every reduction queue that sends on ``m_axis``, the copies of every
replicated frame or local aggregate in child order, and the credit packets in the format of the
specification. Output frames are matched by
content against the heads of these queues. Anything else is an error, printed with the nearest candidate
and its first differing byte. Commands get their expected status when they are written and take effect in
the model when their result is read.

Where the ports cannot tell the model when something happened, it keeps the alternatives explicitly instead
of skipping the check:

- Inside a commit, a frame whose SID result differs between the two versions may use either, but every
  frame that used the new version must follow every frame that used the old one.
- While a queue command is in flight, a contribution may be decided before or after it, so its aggregates
  become optional and its counters become ranges.
- After a late length error, later contributions and credit records of the queue may or may not see the
  latch while their beat 0 comes less than 21 cycles after the erroneous frame's last beat, the
  specification's bound.
- A CREDIT frame that arrives before a queue command is counted in CreditIn, however late its record
  reaches the parent credits, and the command's reset of the parent credits covers its count.
- After a close and an open, a credit packet of the closed incarnation may still leave, as after a replay,
  until the first credit packet of the new epoch to the same producer.
- After a latch or a close, unsent aggregates become optional, and AggDropped is checked only as a range.

The expected status of a command follows the order of the specification. The opcode is checked first,
then the length field, then the fields, then the ARG layout, and only then the table or queue that the
command acts on (DUPLICATE before TABLE_FULL). The length of a ``group_set`` follows its count field, so a
count that disagrees with the words written is a length error even when it is above 64.

Counters are kept as a lower and an upper bound per id, global and per queue, and every test ends by reading
all global counters and the per-queue counters of its queues with stat_read.

Across a commit the model covers SID changes between pass-through and unmatched, group changes seen by
Replicate frames and by local aggregates, and contributions that one version combines and the other does
not, because their ACL result differs or their SID moves between REDUCE and REPLICATE. Such a contribution
is a probe. The model combines it as if accepted, with an optional aggregate, builds the replicas of the
other version, and blocks its producer. Once the output has drained after the commit, the probe is settled
by what left: its aggregate, its replicas, or nothing (denied). A rejected probe is undone in the queue
and in the producer, which sends the same seq again. Probes are modelled only for valid contributions to
fan-in 1 queues, so that one contribution decides one aggregate. Any other frame whose behavior changes
between REDUCE, REPLICATE or CREDIT inside a commit, or a Replicate frame to a group that fills or empties
inside a commit, is reported as a testbench error, so tests avoid them.

A local aggregate takes the group of the version live when it starts to enter the replica buffer. One that
has not started when a commit is written may therefore go to the old or to the new children. The model
treats a local aggregate as in the replica buffer once the first beat of its first copy is seen on the
output, and from then on every copy is required, whatever happens to its queue.

Scoreboard invariants
~~~~~~~~~~~~~~~~~~~~~

Besides matching every output frame, the scoreboard checks these rules in every top-level test:

- **One table version per packet.** Within a commit window, a packet that used the old tables after one
  that used the new tables, in input order, is a misroute. SID results, ACL results, moved SIDs and group
  entries of Replicate frames are checked together. Local aggregates are checked per queue.
- **Each slot emits once per epoch, with each producer's contribution exactly once.** Aggregates are
  computed from the contributions the model accepted and must leave in slot order. A missing, extra or
  wrong aggregate fails.
- **Credits granted minus credits used equals the free slots ahead of each producer.** The granted count
  must lie between slots + credit_batch x (jobs seen) and slots + credit_batch x (completed slots /
  credit_batch). A contribution at or above the upper end must be dropped as a contribution without credit,
  and the testbench never sends one inside the window. Credit packets to one queue must go in producer
  order, never exceed completed slots / credit_batch per producer, and at the end equal freed slots /
  credit_batch for every producer.
- **Parent credits.** An ``up`` aggregate beyond up_credits plus the credit records accepted is an error.
  An ``up`` slot is freed only after its aggregate took a parent credit, so credit packet k to a producer
  of an ``up`` queue is an error while k x credit_batch is above up_credits plus the credit records
  accepted in the epoch.
- **Streams.** ``tvalid`` is held and the beat stable while stalled, ``tkeep`` is a contiguous low mask and
  partial only on the last beat, no beat is empty, and aggregates, replicas and credit packets have no
  gaps. AXI4-Lite responses come only for requests, and none is DECERR.
- **Reset.** Every ready, valid and ``irq_o`` output is low from the first edge of a reset, and neither
  ``s_axis_tready`` nor ``m_axis_tvalid`` is high while STATUS.INIT_BUSY reads 1.

Scapy and tshark
~~~~~~~~~~~~~~~~

``dv/scripts/gen_cases.py`` writes the stimulus in ``dv/cases`` with Scapy. Each case is a capture of input
frames with, beside it, the commands that set up the engine, one line of text each. The two cases are
``reduce_mix`` (one signed saturating queue among pass-through frames, a malformed contribution, a stale
epoch, an unmatched LOCATOR frame and a 64-byte frame that is not looked up) and ``ops_mix`` (every op and
lane type, two slots each, producers randomly interleaved). The generated files are committed with their
generator and are regenerated, never edited.

``dv/scripts/check_pcap.py`` reads the stimulus and the output capture with Scapy and recomputes every
expected pass-through frame, aggregate and credit packet in Python, independently of the SystemVerilog
model. It then has tshark decode the output and compares every frame's destination and Segments Left with
Scapy's reading. A missing tshark is a failure. The ``model_check`` lines run the SystemVerilog model alone
on the stimulus and check its output with the same script, which compares the model itself with an
independent implementation. The ``pcap_case`` lines do the same for the engine's output.

Planted faults
--------------

The planted-fault table ``dv/mutants/mutants.tsv`` holds one row per fault: an id, the unit, the file and
line, the kind (control or data), the old text, the new text and the test that must catch it
(``unit:<unit>``, the unit's whole test list). The faults are deliberate bugs in a copy of the tree, used
only to measure the tests. They are never switches or options in the product.

``dv/mutants/mutants.py draw`` takes candidate lines from a unit's file list (code lines that are not
comments, declarations or assertions) and picks for each line the first operator of a fixed list that
applies (``==`` to ``!=``, ``&&`` to ``||``, ``>=`` to ``>``, ``1'b1`` to ``1'b0``, ``+`` to ``-``, ``&`` to
``|``, dropping ``!`` or ``~``, and so on). A line is a control line when it names a valid, ready, state,
count, pointer, credit or similar signal, and a data line otherwise. Half of a unit's share is drawn from
each kind with ``shuf`` and a fixed random source. Rows are only appended, and a line already in the table
is not drawn again.

``make mutants`` runs every row. It copies ``rtl``, ``dv``, ``include`` and the Makefile into the build
folder, checks that the line still reads the old text, applies the new text, and runs the row's unit tests.
A row is judged as follows:

- A test that fails, including a run stopped by the testbench's cycle watchdog, kills the mutant.
- A run in which every test passes is a survivor, which needs a new test or a proof of equivalence.
- A mutant that does not build, or whose line is gone, is not a kill. It is reported as not run and fails
  the target.
- A wall-clock time-out (30 minutes a row, build included) is not a kill either.

A survivor is listed in ``dv/mutants/survivors.txt`` as ``waived`` (equivalent, with its reason, at most
two), as ``proved`` (the runner then checks the mutated module against the original with eqy, or, for
``proved sby:<harness>``, runs the SymbiYosys miter in ``dv/formal/<harness>``), or as ``open`` (a known
issue that still needs a test or a proof). The target fails on any survivor that is not listed, on a
proof that does not pass, and on any row that did not run.

The table has 34 rows: four each for ``pna_accum``, ``pna_acl``, ``pna_ctx``, ``pna_parse`` and
``pna_emit``, three each for ``pna_tblmgr``, ``pna_csr``, ``pna_repl`` and ``pna_sid_lpm``, and two for
``pna_credit``. M28 and M29 left the table when the next segment register of ``pna_emit_store`` was
rewritten and their lines were gone, and M42 and M43 were drawn for ``pna_emit`` in their place. In the
last run of all rows, in CI, 29 were killed and 5 survived:

- M08 (``pna_ctx``, a loop bound one past the forwarding history) and M12 (``pna_parse``, the reset value of
  a flag that is written before it is read) are waived as equivalent;
- M30 (``pna_emit``, a loop bound one past a local array) is proved equivalent by eqy;
- M43 (``pna_emit``, the reset value of a flag of ``pna_emit_sched`` that every release writes before it is
  read) is proved equivalent by eqy;
- M03 (``pna_accum``, the unused read-back input of the guard banks tied high) is proved equivalent by a
  SymbiYosys miter (below).

With M03 tied high, each guard bank reads its word 0 in every cycle that has no beat read and no write.
The read data of a guard bank is used only by a beat that read that bank in the cycle before, so we
expected the mutant to be equivalent, but eqy could not decide it: its sat strategy skips partitions that
hold a memory, and its sby partitions give the two designs separate memories with unrelated contents.

The miter ``dv/formal/accum_miter`` instantiates ``pna_accum`` and the mutated copy, renamed
``pna_accum_mutant``, at 16 pool lines, with one input stream. ``pna_ram_sp_shared.sv`` stands in for the
RAM wrapper in that proof only: it holds no words, and every bank of both copies reads, in each cycle, one
free value that the two copies of that bank share. The miter proves that both copies write the same word
in the same cycle and read the same address whenever both read. A common memory with any contents would
therefore give both copies the same data whenever both read, and a read by one copy alone gets a value
that the other copy never sees, so the shared free value stands for any memory contents. It then proves
that every valid and ready output is equal in every cycle and that the data beside a valid is equal while
the valid is high, the only time pna_emit and pna_ctx read it. The registers that reset does not clear
start equal in both copies, as in one chip. The proof is 2-step induction in ``smtbmc`` with bitwuzla,
helped by invariants that the held state (valid bits, deferred writes, the pool side and the lane ALU) is
equal in both copies and that the carry counts read from the guard banks are equal for every beat that
read them.

``survivors.txt`` lists M03 as ``proved sby:accum_miter``. For such a row ``make mutants`` copies the
harness into the mutant's build folder, writes the mutated file with its module renamed, and runs the
proof. ``python3 dv/mutants/mutants.py run --only M03`` ran the row alone: M03 survives the
``pna_accum`` unit tests, and the miter proved it equivalent in 40 seconds. On two faults that are not
equivalent, the reset value of ``s4_valid_q`` (M02) and the guard write data inverted, the miter did not
pass: it found a counterexample for the first and failed its induction for the second.

M19 left the table when the rewrite of the group table removed its line, and M31 was drawn in its place.
M21 (``pna_repl``, the writer's turn flag) and M31 (``pna_repl``, the group table's port request) were run
after that draw and are killed by the ``pna_repl`` unit tests, M21 by ``local_aggregate_turn`` and ``local_aggregate_version``.

M25 (``pna_credit``, the batch-waiting flag) left the table when the grant counts moved into memories,
because its line is gone, and M32 (``pna_credit``, the take match of the parent-credit stages) was drawn in
its place. M26 and M32 were then run alone, and both were killed.

M33 to M36 (``pna_acl``) left the table when the chunk vector tables replaced the source trie, because
their lines in the old update engine are gone. M37 to M40 were drawn in their place over the new
``pna_acl`` files, two control and two data lines, all four in ``pna_acl_upd``. The draw ran while the old
rows were still in the table, so line 286 of the new file, which one of them named, was not a candidate.
The four were run alone and are killed by the ``pna_acl`` unit tests, each already by basic. M37 (the
state compare of the init walk) and M40 (the pending-mask set of an add) give a wrong result or status, M38
(the reclaim handshake) leaves a reclaim that never ends, and M39 (a table write enable held high) trips the
unit's write_after_read assertion.

M31 (``pna_repl``, the group table's port request) left the table when the group table was split into one
memory per entry, because its line is gone, and M41 (``pna_repl``, the reset value of the retirement valid)
was drawn in its place. M20, M21 and M41 were then run alone, and all three were killed.

Protocol models
---------------

The credit and epoch-replay protocol was model-checked in rumur before ``pna_credit`` was written, with one
model of the messages between producers, reducer and parent and one cycle-by-cycle model of the reducer's
pipeline. ``make model`` runs both. What they check, what they leave out, their run times and the
counterexamples they returned are in `Protocol models <models.rst>`__.

Formal proofs
-------------

SymbiYosys proves at small sizes the properties that random simulation reaches least reliably: order,
nothing lost or duplicated, exact counts and bounded waits. Each harness in ``dv/formal/<name>`` instantiates
one unit or a few sub-modules, constrains its inputs with assumptions that follow the rules of use of the
specification and of the neighbouring unit, and compares the unit with a small reference (a queue, a
memory or a count) written from the specification. Properties are single-expression ``PNA_ASSERT`` and
``PNA_ASSUME`` lines, the only form that the Yosys formal flow reads. The proofs read the RTL with
``SYNTHESIS`` defined, so the units' own multi-cycle assertions are not part of them.

``make formal`` runs every proof task with ``sby``, and ``tb_formal`` beside them, ``JOBS`` at a time (two
by default, and every core in CI), those with the longest limit first. It prints one line per task with its
mode, depth, result, seconds and limit. Any result but PASS fails the target, including FAIL, UNKNOWN,
TIMEOUT, an error and a missing status.

Each task runs under its own limit, the ``timeout`` option of its ``.sby``, which ``sby`` enforces and
reports as TIMEOUT. The script adds 30 seconds to it as an outer limit, in case ``sby`` does not stop, and
that too counts as TIMEOUT. A task whose ``.sby`` gives no limit fails. Each limit is at least four times
the task's time with every proof running at once on eight cores (see Proof times below), so that a slow
machine does not fail a proof that passes. The Verilator build and run of ``tb_formal`` each have a limit
of 1,260 seconds, set the same way. Unbounded proofs use
``abc pdr``, which needs no induction depth, or k-induction with ``smtbmc`` and the bitwuzla solver, shown
as ``k=<steps>``. A k-induction proof passes only when no run of k steps from reset fails and every k
steps in which all assertions hold are followed by a step in which they hold again, so it covers every
depth. Bounded proofs use ``abc bmc3`` and give their depth in steps from the first cycle, which is in
reset.

The three harnesses that join a unit's pipelines with a per-producer or per-queue model (``ctx_slot``,
``ctx_credit`` and ``emit_order``) prove their properties by k-induction. ``abc pdr`` did not finish on
``ctx_slot`` within five minutes or on ``emit_order`` within twelve, and a bounded run of ``ctx_slot``
reached about 20 steps in five minutes. ``ctx_credit`` covers the same grant memory as ``credit_grant``,
on which ``abc pdr`` did not finish either.

Each k-induction harness also asserts the invariants that make the induction close: how every pipeline
register, forwarding entry and memory word of the unit relates to the model. They are proved like the
properties, and a planted fault usually fails one of them first.

The k-induction harnesses read the RTL with ``--no-implicit-memories``, so that their invariants can
name memory words, because a hierarchical reference to an inferred memory reads as an undriven wire in
the Yosys front end.

The same properties then run in Verilator as concurrent assertions. ``dv/formal/tb_formal.sv`` drives every
harness with random inputs that keep the harness assumptions and the units' own assertions, for two runs of
40,000 cycles with a reset between them. It fails if any harness never reaches the states that its
properties are about: a full FIFO, a held deferred write, a completed commit, a settled grant check with a
job waiting, a serve after a wait in each round robin, a settled claim read back from the pool, a
completion of a queue's last slot, a decision that takes a producer context from a forwarding entry, a
held context write-back, a queue cleared by a command, a decision without credit, a batch of grants, an
aggregate started by cut-through and one read back, a staged aggregate dropped, a claim of a queue that
stops in the claim cycle, a replica frame freed after two copies or more, a discarded Replicate frame, a
write to the ring's last line, a Replicate start held for space, a recorded local aggregate, a lookup
with the old tag while the two versions differ on the watched ACL rule, a commit, an add or delete
of the watched rule, a trie command that succeeds, a write of the watched trie word, a block freed in a
trie reclaim, and a trie lookup with the old tag. The trie harness runs there with the real allocator and
RAM wrappers.

.. list-table::
   :header-rows: 1
   :widths: 12 37 12 10 6 23

   * - Proof
     - Property
     - Size
     - Mode, depth
     - Result
     - Left out
   * - ``fifo`` (``pna_fifo``)
     - Against a reference queue, across flush and reset: ready exactly when not full, valid exactly when
       not empty, ``count_o`` exact, and the head is the oldest entry not yet taken, so no entry is lost,
       duplicated or reordered. The write pointer equals the read pointer plus the count, modulo Depth.
     - Depth 3 and 4, 2-bit data
     - prove, unbounded
     - PASS
     - Other depths and widths. The rule that a stalled entry is held is not assumed, so the proof
       covers more than the rule of use.
   * - ``skid`` (``pna_skid``)
     - Against a reference queue: ready exactly when fewer than two entries are held, so the buffer costs
       no cycle while the output takes every beat, valid exactly when one is held, and entries leave in
       order. The entry to be read is full whenever the other one is, and the pointers agree with the
       flags.
     - 2-bit data
     - prove, unbounded
     - PASS
     - Other widths.
   * - ``accum_bank`` (``pna_accum_bank``)
     - Against a reference memory: the word returned after a beat read or a granted read-back is the
       newest one written to its address, a write in the read's own cycle included, so no write is lost.
       A deferred write goes out in the first cycle without a beat read. Assumes the bank's rule of use:
       no write meets a beat read while a write is deferred.
     - 4 words of 2 bits
     - prove, unbounded
     - PASS
     - Whether the accumulator's streams keep that rule (the one-deferred-write bound), which only
       simulation checks. Words not written since the last reset are not compared, because a reset drops
       a deferred write.
   * - ``tblmgr_ver`` (``pna_tblmgr_ver``)
     - The frames in flight per version equal a model count of lookups and local aggregates in, minus
       retires out, also when all four meet in one cycle. No reclaim starts, and no commit completes, while
       a frame of the old version is in flight. The live tag and the version number change exactly once
       per commit. Once the guard has passed and the old version has drained, the commit ends within
       ReclaimBound + 3 = 6 cycles, and 5 is too few. Assumes a commit only when idle, the old tag only
       within FlipGuard cycles after the flip, retires only of frames in flight, and a reclaim answer from
       each table once, within 3 cycles.
     - 4-bit counts, FlipGuard 2
     - prove, unbounded
     - PASS
     - The 16-bit counts of the build. Whether pna_parse, pna_repl and pna_emit retire every frame
       exactly once, which the top-level suite checks.
   * - ``credit_grant`` (``pna_credit_grant``)
     - Against a per-queue grant model: after 4 cycles without an update, G read for each queue equals
       slots + credit_batch x (batches completed since the last open or replay), the job flag is set
       exactly when batches are granted and not yet taken, and the open flags match. The batch size follows
       every take. Invariants tie the count, configuration and G memories, the update and forwarding
       stages and the G read port to the model in every cycle. Assumes that the slots freed and not yet
       granted back never exceed the queue's slots, and a take only when offered and not for the same
       queue twice running.
     - 2 queues with slots 4 and credit_batch 2, slots 6 and 3, slots 3 and 1, and 4 queues with slots
       256 and credit_batch 128
     - prove, 3-step induction
     - PASS
     - Other shapes. The requirement's invariant (G minus the credits a producer used) needs the sequence
       numbers in pna_ctx and is checked only by the top-level scoreboard.
   * - ``repl_ring`` (``pna_repl_wr``, a record FIFO, ``pna_repl_copy``)
     - Against a model of the frames recorded and not yet freed, whose tail moves when a frame's lines
       return: every line is free, reserved for a local aggregate or allocated to a frame, so all the
       space returns once the frames are copied and the reservations used or returned. No ring write
       lands in a recorded frame. Each frame is written in consecutive lines right after the recorded
       ones, and its record names exactly the lines written. Copies read only the oldest frame, or the
       next one in the cycle the oldest is freed. A frame's lines return, exactly, only after every copy
       has read the watched line, and no line is read more often than the frame has copies. The watched
       offset is any constant, so this holds for every line. Assumes the rules of use of pna_parse and
       pna_emit: beats held while stalled, Replicate frames of two beats or more that fit the buffer and
       end with a length error unless their beats match the stated length, local aggregates of 2 to 35
       beats written into reservations made in an earlier cycle, reservations within
       ``local_aggregate_space_o``, and returns only of lines still reserved.
     - 16 lines, a record FIFO of 2, group counts up to 4
     - prove, 2-step induction
     - PASS
     - The 512 lines, the record FIFO of 32 and the 64 copies of pna_repl, which are not proved in CI
       (``tb_formal`` simulates the harness at 512 lines). The ring's data, the group and child tables
       and the retirement counts of pna_repl.
   * - ``tbl_version`` (``pna_tblmgr_ver``, ``pna_acl``)
     - Lookups of one key and rule commands on any index, against a model of one watched rule (any
       index) in each version tag, built from the command results, the commits and the reclaims. A
       lookup reaches the ACL's match stage with its own tag, and its hit on the watched rule is that
       rule in the version its tag names, matched over the whole source prefix and both ranges. The
       version of a tag changes only when no frame of it is in flight. A commit returns, and the tables
       are reclaimed, only when no frame of the old version is in flight or in the ACL pipeline, and the
       in-flight counts are exact. Each ACL table keeps only the watched rule's bit of the word that the
       key reads (``pna_ram_sp_watch.sv`` stands in for the RAM wrapper). Assumes lookups tagged with the
       live version, or with the old one for FlipGuard cycles after the flip, at most every other cycle
       and not during the reset walk, retires only after the ACL result, one rule command at a time and
       none during a commit, a commit only when no command is open, and a SID reclaim answered within 3
       cycles.
     - 4-bit counts, FlipGuard 2, 256 rules and the tables as built
     - prove, 3-step induction
     - PASS
     - The SID trie, whose root halves and copy-on-write nodes carry its versions, which ``sid_version``
       proves. Whether pna_parse tags its lookups as assumed, which the top-level suite checks. The
       retires of ``pna_emit`` are tied off here (``tblmgr_ver`` proves the counts with all three
       sources).
   * - ``sid_version`` (``pna_sid_lpm_trie``, ``pna_tblmgr_ver``)
     - Ownership of the trie's words, against a shadow of one watched word (any word of any node or leaf
       bank), which is pending when the allocator has handed it out since the last commit, shared when it
       was handed out before that commit, and free otherwise. Every write of the update engine (block
       rebuild, subtree builder and root entry) into a node or leaf bank lands in a pending word and
       inside its bank, so no word handed out before the last commit is written. That lookups reach only
       such words is checked in simulation (``lookup_reads_shared``). A root entry is written only in
       the half that is not live, and only while no frame of that half's tag is in flight, in the
       lookup pipeline or inside the flip window. Blocks leave the deferred list only in a
       reclaim, and the reclaim runs only while the old version has no frame in flight and no lookup in
       the pipeline. A lookup reads the root half of its tag, and no entry of that half has been written
       since the commit that made its version live, whatever commits while the lookup is between levels.
       The in-flight counts are exact. Assumes lookups at most every other cycle after the reset walk,
       tagged with the live version or with the old one for FlipGuard cycles after the flip, retires only
       after the trie's result, commands one at a time after the reset walk and never during a commit,
       each of 3 to 9 bits with the bits past its length clear, and a commit only while no command is
       open. The RAM wrappers return a free value in every cycle (``pna_ram_sp_free.sv``), so the proof
       holds for any table contents, and the allocator (``pna_sid_lpm_alloc_free.sv``) answers with a
       free value, assumed aligned to its class, inside its bank and free in the shadow.
     - 9-bit keys, 3 root bits, 3 levels of stride 2, node banks of 8, 8, 8 and 4 words, 8 leaf words,
       16 deferred entries, 4-bit counts, FlipGuard 2
     - prove, k=4
     - PASS
     - The buddy lists, which the proof replaces by its assumption, and the private flags of the nodes,
       which decide whether a replaced block is freed at once or deferred to the reclaim. Both are checked
       in every simulation by the shadow in ``pna_sid_lpm_trie`` (below). The default geometry, which
       only simulation checks.
   * - ``emit_ctl`` (``pna_emit_ctl``, ``pna_emit_store``, ``pna_emit_pack``)
     - With an accumulator model that sends each completion one cycle after its last forwarded line, a
       cut-through aggregate's last beat never leaves before its completion (``cmpl_before_cut_done``),
       no read-back aggregate is dropped in its address multiply cycle (``ctl_no_drop_in_multiply``),
       no queue event comes while a claimed queue is still active, and the transmit state follows an
       aggregate on ``m_axis`` until its last beat has left the output stage (``ctl_tail_tracked``, with
       the output stage taking that beat in any later cycle). The proof replaces the cover point
       ``cover_cut_done_before_cmpl``, which no test could reach. ``emit_ctl_reach`` covers the
       neighbouring states, so the proof is not vacuous.
     - 2 queues, 2 slots, 1 and 2 data lines
     - prove, unbounded, and cover, 20 steps
     - PASS
     - The accumulator and the scheduler are models. With the completion three cycles after the last line
       the proof fails, so the accumulator's timing is the whole reason.
   * - ``emit_rr`` (``pna_emit_rr``)
     - A request held high is served after at most Width - 1 takes of other requests, and Width - 2 is too
       few. Every pick was requested in the previous cycle and is in range. Assumes a take only of a valid
       pick and never in two cycles running.
     - Width 4 and 5
     - prove, unbounded
     - PASS
     - 256 requests.
   * - ``credit_rr`` (``pna_credit_rr``)
     - A queue that keeps a batch waiting is served after at most Width - 1 takes of other queues, and
       Width - 2 is too few. Every choice has a batch waiting and is in range. Assumes the use in
       ``pna_credit_jobs``: the choice is registered in a cycle without a take, and a take serves the
       registered choice while its queue still has a batch waiting.
     - Width 4 and 5
     - prove, unbounded
     - PASS
     - The rest of ``pna_credit_jobs``, and 256 queues.
   * - ``emit_sched`` (``pna_emit_sched``)
     - Against a per-queue model of ready slots and next slot: a completion that passed its checks and was
       not staged adds a ready slot, a start read back from the pool takes one, and a queue event empties
       the queue. After 3 cycles without an update, and 2 are too few, every waiting flag is set exactly
       when the model has a ready slot. A claim read back from the pool is made only for a queue with a ready slot and, once
       settled, names its next slot. The one-entry holds of the update port are always free again in time,
       a claim never reads a queue whose start is still held, claims come at least three cycles apart, and
       no count wraps. Assumes releases, good completions and starts each at least three cycles apart,
       completions with a length error at least two cycles after any completion, no
       release of a queue in the cycle after its open (the descriptor is written then), and the
       emit buffer as ``pna_emit_ctl`` uses it: one start per claim, for the claimed queue, none after a
       queue event, and the buffer idle again no sooner than two cycles after the claim and three cycles
       after the start.
     - 2 queues, at most 2 ready slots
     - prove, unbounded
     - PASS
     - Deeper queues. Cut-through claims are not checked against the model, and the claim's credit and
       replica-space checks are not checked at all.
   * - ``ctx_slot`` (``pna_ctx_lookup`` and ``pna_ctx_decide``)
     - Against a model that keeps, per queue, the slots completed and the next slot to complete, and per
       producer its lead (its contributions to slots not yet complete): an accepted contribution uses
       the producer's own expected sequence (its credits used) and slot pointer, as forwarded from every
       write-back before it, and the pointer names the slot's first line. The producer has not yet
       contributed to the slot's present round, so it is counted exactly once, the slot's arrival count
       gives first and complete exactly, and a queue's slots complete in slot order, once per round. The
       decision carries the same slot and flags. Assumes lookups at most every other cycle and at most 4
       between issue and decision, header checks and SID results in lookup order, G read as slots plus
       the slots freed, at most one per completed slot, and queue commands as ``pna_ctx_queue`` runs
       them. The descriptor and context memories are behavioural models in the harness.
     - 2 queues, fan-in 2 with 2 slots and fan-in 3 with 3 slots, one data line per slot
     - prove, k-induction, k=2
     - PASS
     - Larger fan-in and more producers per queue. Queue commands wait until no lookup of the queue is in
       flight and reopen it at once, so the activation wait of ``pna_ctx_queue`` (reads issued during
       the clear) is not covered. Qid and pid out of range are not driven. Fan-in 2 gives a one-bit
       arrival count, so only the fan-in 3 task shows a count that does not wrap at completion. The
       tasks at fan-in 2 with 3 and 4 slots passed and were then dropped, so that the formal stage fits
       two cores. The fan-in 3 task keeps a ring of 3 slots.
   * - ``ctx_credit`` (``pna_credit_grant``)
     - Against a per-queue grant model and the decision's credit rule (a contribution is taken only while
       G minus the producer's expected sequence is above zero, as ``ctx_slot`` proves for
       ``pna_ctx``): G read for the decision equals slots plus credit_batch for every credit_batch slots
       freed, four cycles after the free, and zero once closed. At every decision, credits granted minus
       credits used equals the slots ahead of the producer that are free (counting the frees that G has
       taken in), less the grants still pending (fewer than credit_batch). It is never negative and never
       above slots, and no producer holds more slots than are free. The open and job flags and the batch taken follow the model.
       Assumes frees only of completed slots, queue events at any time with no decision of the queue
       for two cycles after, takes only when offered and not of the same queue twice running, and
       producers that send only with a credit they have been sent, or once without one.
     - 2 queues, 2 producers, slots 2 with credit_batch 1, and slots 6 with credit_batch 3
     - prove, k-induction, k=2
     - PASS
     - The rest of ``pna_credit`` (credit packets, parent credits, intake) and its one-cycle queue-event
       register. The decision stage itself is abstracted by its credit rule, which ``ctx_slot`` proves
       with G as a free input limited to slots plus the slots freed. The task with slots 4 and
       credit_batch 2 passed and was then dropped, so that the formal stage fits two cores.
   * - ``emit_order`` (``pna_emit_sched`` and ``pna_emit_ctl``)
     - Against a per-queue model of completions released (with their length verdicts), aggregates started
       and slots freed: a queue's aggregates start in slot order, cut through or read back, the next
       slot after each start is the one after it, each start sends a completed slot that passed its
       length checks and has not been sent, and a slot is freed once, after its aggregate has started.
       An aggregate starts only if its queue was active in the cycle before, so one claimed in the
       cycle its queue stops is dropped. The emit buffer is also used as the assertions of
       ``pna_emit_ctl`` require: a queue event never meets a staged aggregate that has not yet seen its
       queue inactive, no read-back is dropped in its multiply cycle, and no cut-through aggregate ends
       before its completion.
       Assumes each queue's completions in slot order (``ctx_slot``), at most two being forwarded, in
       release order, releases three or more cycles apart and none in the cycle after its queue's open, verdicts in release order, lines 0 to 3
       forwarded in order from four cycles after the release and the last one after the verdict, the
       completion one cycle after the last line, read-back answers two cycles after they are taken,
       the emit buffer's present lines as ``pna_emit_store`` keeps them, a packer that offers beat 0
       only while ``go_o`` is high and the last beat only once the last line is in, errors that stop a
       queue in any cycle, the claim cycle included, and queue events only after the queue has been
       inactive for six cycles (the drain of ``pna_ctx_queue`` takes at least seven), with no completion
       being forwarded and no aggregate on the output, where an aggregate's last beat stays in the
       output stage until the output is ready.
     - 2 queues, 2 and 3 slots, one data line per slot
     - prove, k-induction, k=4
     - PASS
     - Local (replica-buffer) destinations, the packer and store themselves, headers of two beats, and
       more than one data line.

Each proof was run once against at least one planted fault in a scratch copy of its unit (a missing
pointer wrap, a missing forward of the skid entry, of the deferred write, of the grant word or of the
scheduler's last state write, a scheduler hold that drops its completion, a drain test on the live version
instead of the old one, a round-robin pointer that does not move), and every fault failed the proof.
``tb_formal`` also failed on the missing grant forward. The k-induction proofs were run the same way, and
each fault left the proof short of PASS: ``credit_grant`` without the grant word's forward,
``repl_ring`` with a discard that does not rewind the head, a copy engine that frees a frame after its
first copy, and a Replicate start that takes no space, and ``tbl_version`` with the match reading the live
mask instead of the tag's, a drain test on the live version, and an add that ignores the pending mask.
``abc pdr`` did not finish ``credit_grant`` or ``repl_ring`` within five minutes, even with the invariants,
nor ``repl_ring`` at 32 lines within 400 seconds.

``repl_ring`` proves the ring at 16 lines. ``pna_repl_wr`` and ``pna_repl_copy`` take the width of a line
index as a parameter (``RingLineW``, 9 as built, 4 in the proof), and nothing else about them changes with
it. Their pointers are one line index wide and wrap by overflow, and their space counts are one bit wider,
so the small ring runs the same pointer, wrap, full and empty logic as the 512-line ring. The record FIFO
(2 records) and the copies of a frame (up to 4) are cut to match. The proof at 512 lines took up to 275
seconds alone and reached its 300-second limit with every proof running at once, and at 32 lines it took
about twice as long as at 16. The 512-line proof is dropped: it is neither a task nor run outside CI. On
the ring at 16 lines, a discard that does not rewind the head and a copy engine that frees a frame after
its first copy each leave the proof short of PASS.

``sid_version`` was run against six planted faults in scratch copies: a block rebuild that writes each
copied word back into the old block, a command that takes the live root half as pending, a reclaim that
starts before the drain, a reclaim copy into the live root half, a leaf block written one word past each
leaf, and an internal word written one word past the children. Each left the proof short of PASS, four
on ``ver_write_pending`` or ``ver_root_write_pending`` and two on the invariants that tie the trie's
sequencer to the commit sequence.

The three k-induction harnesses were each run against planted faults in scratch copies, and every fault
failed the proof: in ``pna_ctx_decide`` no context forwarding, the oldest instead of the youngest
forwarding entry, no invalidation of a cleared queue's entries, a lost held write-back, a slot pointer
that wraps one slot late, no credit check, and a slot count not cleared at completion (which only the
fan-in 3 task catches, since a one-bit count wraps to zero anyway). In ``pna_credit_grant`` no write
forwarding, a batch completed one free late, the G copy written with the old count, and a fresh queue
read from memory. In the emit units
a next slot that does not wrap, a cut-through claim without the next-slot check, a claim that misses
the previous state write, and a slot freed before its aggregate starts. Most of these fail an invariant
of the induction first. Bounded runs from reset found a reachable failure for two of them, the
cut-through fault at step 9 (``emit_order``) and the missing write forward at step 12 (``ctx_credit``).

Every property of ``repl_ring`` and ``tbl_version`` is also an assertion of the RTL, so every unit and
top-level test checks it: ``pna_repl`` checks the space, and with its own count of the recorded lines the
writes and reads against them, ``pna_repl_copy`` that a frame is freed only after lines x copies reads,
``pna_tblmgr`` that no table command meets a commit, that a commit returns drained and that no lookup or
local aggregate takes the old version after it, ``pna_acl`` that the live mask is never written and that
a lookup's mask holds still up to its match stage, and ``pna_acl_upd`` that an add rewrites only a free
rule and only that rule's bit. ``pna_credit_grant`` checks the job flags and G reads of every queue that
has had no update for three cycles against a per-queue model at its ports.

The properties of ``sid_version`` are assertions of ``pna_sid_lpm_trie`` too, over a shadow that a
simulation-only block keeps of every word of every bank (the commit count at which the allocator handed
it out, or free), so every ``sid_lpm`` unit test and every top-level test checks them at the full size
with the real buddy lists:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Checks
   * - ``alloc_takes_free``, ``alloc_writes_free``
     - The allocator hands out only free words and writes its lists only into free words.
   * - ``update_writes_pending``
     - Every write of the update engine lands in a word handed out since the last commit.
   * - ``free_once``, ``free_shared_in_reclaim``
     - A word is given back only while it is handed out, and a word handed out before the last commit
       only during a reclaim, which ``reclaim_after_drain`` of ``pna_tblmgr_ver`` allows only once the
       old version has drained.
   * - ``lookup_reads_shared``
     - Every node and leaf word a lookup reads was handed out before the last commit and not given back.
   * - ``lookup_root_clean``, ``root_write_pending_half``, ``root_write_not_in_use``
     - A lookup reads a root half not written since the commit that made it live, and the root entries
       are written only in the pending half and never while a lookup of that half is in the pipeline.

Running the harness in ``tb_formal`` at small geometries found two that the trie's parameters allowed
but that cannot work: a leaf word narrower than a free-list word, which ``alloc_writes_free`` caught once
a truncated list word sent the allocator into a word in use, and a largest block that fills the bank's
whole address range, whose size wraps to zero in the allocator, so the reset walk never ends. Elaboration
checks in ``pna_sid_lpm_trie`` and ``pna_sid_lpm_alloc`` now refuse both. The default geometry has
neither.

``sid_version`` took 11 to 40 seconds in ``make formal`` on the loaded machine, against its limit of
240 seconds (see Proof times).

The six properties of ``emit_sched`` on the holds, the claims and the counts are also assertions of
``pna_emit_sched`` itself, so every unit and top-level test checks them. Two invariants that the harnesses
prove on internal state are not yet assertions of the units, so those tests do not check them: the ring
invariant of ``pna_fifo`` and the empty old count during reclaim in ``pna_tblmgr_ver``. The two invariants
of ``pna_skid`` are assertions of the unit too. The other properties against reference models (``fifo``,
``skid``, ``accum_bank``, the round robins and the model checks of ``emit_sched``) run in Verilator only in
``tb_formal``.

The requirement's two reduction invariants and the slot order of a queue's aggregates are also written as
concurrent assertions at the end of the units, each over a shadow that a simulation-only block keeps from
the unit's own events, so every unit and top-level test with ``--assert`` checks them:

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Unit
     - Assertion
     - Checks, at every accepted contribution, G read, start or free
   * - ``pna_ctx``
     - ``producer_pointer_exact``
     - The contribution uses its producer's expected sequence and slot pointer as kept since the
       context was cleared.
   * - ``pna_ctx``
     - ``producer_once_per_round``
     - The producer is not among the contributors to the slot's present round.
   * - ``pna_ctx``
     - ``slot_count_exact``
     - First and complete match the contributors to the slot's present round and the fan-in.
   * - ``pna_ctx``
     - ``slots_complete_in_order``
     - A completing contribution completes the queue's next slot in slot order.
   * - ``pna_ctx``
     - ``credits_within_free_slots``
     - G minus the producer's credits used is above zero and at most the slots not held by its own
       contributions to incomplete slots.
   * - ``pna_credit``
     - ``granted_tracks_freed``
     - G read for the decision is slots plus credit_batch for every credit_batch slots freed since the
       queue's last open or replay, four cycles after the free.
   * - ``pna_emit``
     - ``aggregates_start_in_slot_order``
     - A queue's aggregate starts with the next slot since its last queue event.
   * - ``pna_emit``
     - ``aggregate_starts_released_slot``
     - The slot started is the oldest completing contribution released and not yet sent.
   * - ``pna_emit``
     - ``slot_freed_once_after_start``
     - A slot is freed only after its aggregate has started, once.

The accumulator has no assertion of its own for slot order: it finishes contributions in decision
order, which ``pna_ctx`` asserts (``done_in_decision_order``), and its unit testbench sends to slots in
any order.

One candidate was not proved. The replica buffer of ``pna_repl`` is a ring of whole frames with a count
of free lines, not a line free list, and its accounting is checked only by simulation.

Proof times
~~~~~~~~~~~

We timed ``make formal`` on the shared eight-core machine while two layouts and other builds and
simulations ran, with load averages of 12 to 26, so the times are well above those of an idle machine and
vary by up to three times from run to run. The first two columns are two runs with every task at once
(``make formal JOBS=8``, load near 25 in the first and 12 to 17 in the second, which also had the
``accum_miter`` proof running beside it). The next two are ``make formal JOBS=2``, alone and pinned to two
cores with ``taskset -c 0,1``. Each limit is at least four times the task's longer time with every task at
once, rounded up to a minute, and never below 120 seconds. Every task passed in all four runs.
``sid_version`` came after these runs. In a later ``make formal JOBS=4`` on the same loaded machine it
took 11.0 seconds, and by itself 13 to 40 seconds, against its limit of 240.

.. list-table::
   :header-rows: 1
   :widths: 30 8 16 9 9 9 9 10

   * - Task
     - Mode
     - Depth
     - JOBS=8, first (s)
     - JOBS=8, second (s)
     - JOBS=2 (s)
     - Pinned (s)
     - Limit (s)
   * - ``accum_bank``
     - prove
     - unbounded
     - 5.4
     - 6.4
     - 1.7
     - 1.0
     - 120
   * - ``credit_grant_queues4_slots256_batch128``
     - prove
     - k-induction, k=3
     - 61.0
     - 44.4
     - 13.0
     - 8.3
     - 300
   * - ``credit_grant_slots3_batch1``
     - prove
     - k-induction, k=3
     - 28.4
     - 18.6
     - 7.3
     - 3.8
     - 300
   * - ``credit_grant_slots4_batch2``
     - prove
     - k-induction, k=3
     - 28.0
     - 21.7
     - 6.0
     - 4.8
     - 300
   * - ``credit_grant_slots6_batch3``
     - prove
     - k-induction, k=3
     - 29.8
     - 23.5
     - 7.7
     - 5.8
     - 300
   * - ``credit_rr_width4``
     - prove
     - unbounded
     - 5.6
     - 6.1
     - 1.8
     - 1.4
     - 120
   * - ``credit_rr_width5``
     - prove
     - unbounded
     - 6.7
     - 5.7
     - 1.7
     - 1.1
     - 120
   * - ``ctx_credit_slots2_batch1``
     - prove
     - k-induction, k=2
     - 246.3
     - 110.0
     - 35.7
     - 30.5
     - 1,500
   * - ``ctx_credit_slots6_batch3``
     - prove
     - k-induction, k=2
     - 371.1
     - 147.4
     - 52.0
     - 38.7
     - 1,500
   * - ``ctx_slot_fanin3_slots3``
     - prove
     - k-induction, k=2
     - 604.2
     - 304.5
     - 193.5
     - 113.2
     - 2,460
   * - ``ctx_slot_slots2``
     - prove
     - k-induction, k=2
     - 382.3
     - 161.8
     - 71.5
     - 36.3
     - 2,460
   * - ``emit_ctl``
     - prove
     - unbounded
     - 482.3
     - 213.0
     - 84.0
     - 82.2
     - 1,980
   * - ``emit_ctl_reach``
     - cover
     - 20
     - 236.1
     - 109.4
     - 34.9
     - 30.1
     - 960
   * - ``emit_order_slots2``
     - prove
     - k-induction, k=4
     - 211.3
     - 87.2
     - 35.2
     - 40.7
     - 900
   * - ``emit_order_slots3``
     - prove
     - k-induction, k=4
     - 198.7
     - 100.3
     - 32.7
     - 23.0
     - 900
   * - ``emit_rr_width4``
     - prove
     - unbounded
     - 8.3
     - 4.2
     - 1.7
     - 1.3
     - 120
   * - ``emit_rr_width5``
     - prove
     - unbounded
     - 13.1
     - 7.0
     - 1.9
     - 1.4
     - 120
   * - ``emit_sched``
     - prove
     - unbounded
     - 391.8
     - 339.1
     - 191.6
     - 167.9
     - 1,620
   * - ``fifo_depth3``
     - prove
     - unbounded
     - 14.5
     - 7.2
     - 1.8
     - 2.0
     - 120
   * - ``fifo_depth4``
     - prove
     - unbounded
     - 22.0
     - 9.1
     - 3.3
     - 2.5
     - 120
   * - ``repl_ring``
     - prove
     - k-induction, k=2
     - 213.4
     - 120.1
     - 43.9
     - 24.8
     - 900
   * - ``sid_version``
     - prove
     - k-induction, k=4
     - not run
     - not run
     - not run
     - not run
     - 240
   * - ``skid``
     - prove
     - unbounded
     - 13.2
     - 4.2
     - 1.5
     - 1.2
     - 120
   * - ``tbl_version``
     - prove
     - k-induction, k=3
     - 230.7
     - 164.1
     - 71.6
     - 65.3
     - 960
   * - ``tblmgr_ver``
     - prove
     - unbounded
     - 40.1
     - 23.2
     - 5.2
     - 4.9
     - 180
   * - ``tb_formal``
     - Verilator
     - 2 x 40,000 cycles
     - 307.6
     - 138.9
     - 109.8
     - 74.5
     - 1,260

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ``make formal``
     - JOBS=8
     - JOBS=2
     - JOBS=2, pinned to two cores
   * - whole target (s)
     - 670 and 342
     - 511
     - 387

The pinned run is the formal stage as CI runs it on two cores. Before the ring proof was cut to 16 lines and
the middle sizes of ``ctx_slot`` and ``ctx_credit`` were dropped, ``make formal JOBS=2`` took 606 seconds
at a load near 20. A third run with every task at once (load 10 to 17, again with ``accum_miter`` beside
it) took 288 seconds, and no task in it took more than a quarter of its limit.

``accum_miter`` runs in ``make mutants``, not here. It took 117 seconds alone, 299 seconds beside the third
run above, and more than its former limit of 300 seconds beside the second, so its limit is now 1,500
seconds.

Coverage
--------

``make coverage`` runs the tests of CI and measures line and branch coverage of the RTL and the test plan's
cover points. It builds every unit testbench, and the top-level testbench at each of its three builds,
with Verilator's ``--coverage-line`` and ``--coverage-user``, and runs every line of the unit test lists and
of ``dv/top/tests.txt`` once (see Running the checks), each run writing its own data file. The files are
merged with ``verilator_coverage``, the sources are annotated into ``build/coverage/annotated``, and
``dv/coverage/cov_report.py`` prints the figures per unit and for the whole RTL, writes every unhit line
and branch to ``build/coverage/gaps.txt`` and prints the hit count of every cover point and covergroup bin.
The testbench sources are not instrumented (``dv/coverage/coverage.vlt``).

We count as follows:

- A line is a source line in a procedural block or in an arm of an ``if``, a ``case`` or a conditional
  operator, as Verilator instruments them. A continuous assignment without a conditional operator has no
  line of its own.
- A branch is one arm of an ``if`` (the implied ``else`` included) or of a conditional operator. Case
  items count as lines.
- Every instance of a module, in every build and testbench, is merged, so a line or branch is hit when
  any instance hits it in any run.
- A unit is ``rtl/pna_<unit>.sv`` with ``rtl/<unit>/``. ``rtl/common`` is counted on its own, and
  ``pna_top.sv`` and ``pna_pkg.sv`` hold no instrumented line.

The target fails when a test fails, when a unit or the whole RTL is below 90 % of its lines or of its
branches after the exclusions, when a test line leaves no data file, when an exclusion cannot be parsed,
has no reason or matches nothing, and when a cover point or covergroup bin is never hit. A listed known
failure is still run, but its run writes no data (see Running the checks).

Build flags
~~~~~~~~~~~

Verilator's C++ is compiled at ``-O1`` where a model's runs are long, and at ``-O0`` elsewhere. The
constructors and initial blocks (``OPT_SLOW``) stay at ``-O0`` in every build, because they run once and
take minutes to optimize. We measured each choice on two pinned cores of the shared machine, which
was loaded by other jobs, so the wall times are only a guide and we compared CPU seconds where we could.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Builds
     - Flags
     - Measured
   * - top level (three builds)
     - ``OPT_FAST=-O1``, ``OPT_GLOBAL=-O1``
     - instrumented full build in 28 s at ``-O0`` and 45 s at ``-O1``, and ``intake`` in 58 s against 10 s.
       ``OPT_SLOW=-O1`` took the build to 394 s. ``OPT_GLOBAL=-O1`` adds about 23 CPU seconds to a build
       and takes 15 to 20 % off ``intake``. The plain full build at ``-O1`` took 67 CPU seconds against
       83 at Verilator's default ``-Os``, and ran ``intake`` slightly faster
   * - unit, ``pna_acl`` and ``pna_sid_lpm``
     - ``OPT_FAST=-O1``
     - builds 17 to 20 s longer. ``sid_lpm`` ``storage`` in 15.8 CPU seconds against 70.3, ``acl``
       ``random`` in 3.7 against 15.6
   * - other units
     - ``-O0``
     - ``-O1`` builds took 10 to 90 s longer (``parse`` 117 s against 27 s) for test lists of a few CPU
       seconds to about 15 (``accum``, ``credit``)

The top-level builds use these flags in ``make test-top`` and ``make test`` too, and the unit builds in
``make unit``, so the planted-fault runs of ``pna_acl`` and ``pna_sid_lpm`` use them as well.

Results
~~~~~~~

The last run was the coverage stage of a run of ``.ci/run`` on a clean clone of this revision (see Run
time). All 155 unit lines and all 147 top-level lines passed on the instrumented builds, and each left its
data file.

.. list-table::
   :header-rows: 1
   :widths: 16 24 24 18 18

   * - Unit
     - Lines hit
     - Branches hit
     - Lines excluded
     - Branches excluded
   * - pna_accum
     - 180 / 180 (100.0 %)
     - 76 / 76 (100.0 %)
     - 0
     - 0
   * - pna_acl
     - 223 / 223 (100.0 %)
     - 70 / 70 (100.0 %)
     - 1
     - 0
   * - common
     - 64 / 64 (100.0 %)
     - 30 / 30 (100.0 %)
     - 4
     - 6
   * - pna_credit
     - 370 / 370 (100.0 %)
     - 138 / 138 (100.0 %)
     - 0
     - 0
   * - pna_csr
     - 266 / 266 (100.0 %)
     - 68 / 68 (100.0 %)
     - 12
     - 0
   * - pna_ctx
     - 577 / 577 (100.0 %)
     - 148 / 148 (100.0 %)
     - 0
     - 0
   * - pna_emit
     - 615 / 623 (98.7 %)
     - 201 / 206 (97.6 %)
     - 0
     - 0
   * - pna_parse
     - 359 / 359 (100.0 %)
     - 134 / 134 (100.0 %)
     - 0
     - 0
   * - pna_repl
     - 341 / 341 (100.0 %)
     - 138 / 138 (100.0 %)
     - 0
     - 2
   * - pna_sid_lpm
     - 1,794 / 1,796 (99.9 %)
     - 503 / 504 (99.8 %)
     - 8
     - 2
   * - pna_tblmgr
     - 328 / 328 (100.0 %)
     - 126 / 126 (100.0 %)
     - 1
     - 0
   * - pna_top
     - 3 / 3 (100.0 %)
     - 2 / 2 (100.0 %)
     - 0
     - 0
   * - whole RTL
     - 5,120 / 5,130 (99.8 %)
     - 1,634 / 1,640 (99.6 %)
     - 26
     - 10

Every unit is above 90 % of its lines and branches, every cover point of the test plan is hit, and the
target passes.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one line per excluded region, with the file, the lines, the kind
(line, branch or all) and the reason. The lines are given by number, or by a quoted text that must be
found on exactly one line of the file (the file may then be a glob), so that the entry follows its line when
the code around it moves. The report fails on an entry whose text is on no line or on several. It has
these kinds of entry:

- The flush of ``pna_fifo``, which every instance ties low.
- Arms of functions that end in ``return``. Verilator 5.052 records no hit for such an arm even when it
  runs, which we confirmed on a small example. This covers the case items of ``ingress_slot`` and
  ``egress_slot`` in ``pna_csr_cnt``, whose callers run and whose counters read back exactly.
- ``deepest`` in ``pna_sid_lpm_trie``, a constant function that sizes a localparam and is evaluated only
  at elaboration.
- Default arms that synthesis keeps for a full case but no reset register can reach: the state cases of
  ``pna_acl_upd`` (eight states in three bits) and ``pna_sid_lpm_rebuild`` (sixteen states in four bits),
  and the opcode case of ``pna_tblmgr``'s check state, which only known opcodes other than commit reach.
- The discard of a Replicate frame on its first beat in ``pna_repl_wr``. ``pna_parse`` looks up no frame
  shorter than its header, and a well-formed SRH with one segment already makes the header 78 bytes, so a
  Replicate frame has at least two beats.
- The zero-state guard of the noise generator in the RAM models (simulation only), which is taken only if
  the simulator's random initial value is all zeros.

No line is excluded only because no test reaches it.

Cover points
~~~~~~~~~~~~

``dv/coverage/pna_cov_top.sv`` is bound into ``pna_top`` for the top-level builds. Its cover points and
covergroups take the corner cases of the specification and of the test plan. The counts are from the last
run, over all 63 top-level lines.

.. list-table::
   :header-rows: 1
   :widths: 30 56 14

   * - Cover point
     - Condition
     - Hits
   * - ``commit_any_lookup_in_flight``
     - a commit while a lookup is between issue and result
     - 59
   * - ``commit_at_lookup_age_1`` to ``_14``
     - the same, with a lookup issued 1 to 14 cycles earlier (each trie stage)
     - 6 to 14 each
   * - ``commit_under_replicas``
     - a commit while Replicate copies go out
     - 30
   * - ``replay_credit_presented``
     - a replay while a credit packet of the queue waits at the emitter
     - 12
   * - ``replay_credit_in_flight``
     - a replay within 256 cycles of a credit packet of the queue leaving the emitter
     - 22
   * - ``refill_while_emitting``
     - a first-arrival beat written into a slot whose aggregate is still on the output
     - 12
   * - ``refill_on_free``
     - a first arrival to a queue decided in the cycle one of its slots is freed
     - 10,703
   * - ``parent_zero_all_full``
     - the completion that fills the last slot of an ``up`` queue with no parent credit
     - 168
   * - ``all_slots_full``
     - the completion that fills the last slot of any queue
     - 4,300
   * - ``fanin_one``
     - a contribution that is both first and completing
     - 81,819
   * - ``largest_slot``, ``last_of_256_slots``, ``group_of_64``
     - a completion of 32 data lines, a contribution to slot 255, a Replicate to 64 children
     - 32, 4, 6
   * - ``credit_intake``
     - a credit record taken in
     - 6,908
   * - ``input_stalled``, ``output_stalled``
     - backpressure on ``s_axis`` and on ``m_axis``
     - 121,730, 170,565
   * - ``replica_buffer_full``, ``local_aggregate_held``
     - a Replicate frame or a local aggregate held for replica buffer space
     - 127,303, 13,591
   * - ``cg_completion``
     - completing contributions of every op, lane type and op by lane type (6, 4 and 24 bins)
     - 134 to 75,973 per bin
   * - ``cg_saturating``
     - saturating completions of each lane type (4 bins)
     - 209 to 1,721
   * - ``cg_drop``
     - a drop of every error class (8 bins)
     - 2 (no credit) to 49,054 (ACL deny)
   * - ``cg_queue_event``
     - open, replay and close events
     - 685, 199, 67

The report also prints the cover points written into the RTL (``PNA_COVER``), which count over the unit and
top-level runs together. Every one is hit in the last run.

Gaps
~~~~

Every unhit line and branch after the exclusions in the last run, with the line numbers of this revision:

- ``pna_emit``: the bodies of the next-value functions of the scheduler's per-queue flags
  (``pna_emit_sched`` lines 226 to 252). They are called for every queue, and Verilator counts the lines of
  a function inlined into such a loop against none of its calls. One branch of the slot-order shadow in
  ``pna_emit.sv`` (line 473), a simulation-only block, is unhit too.
- ``pna_sid_lpm``: the default arm of the gather's state machine (``pna_sid_lpm_gather`` line 223), and one
  branch of the version shadow of ``pna_sid_lpm_trie`` (lines 788 and 789), a simulation-only block.

The gaps of the earlier run in ``pna_parse`` (the beat index of the intake and the data-line index of the
release reaching their saturation value) and the saturating beat count of ``pna_repl_wr`` are hit by the
``long`` tests of both units. The default arms of ``pna_acl_upd``, ``pna_sid_lpm_rebuild`` and ``pna_tblmgr``
and the first-beat discard of ``pna_repl_wr`` are excluded (see Exclusions). The cover point
``cover_cut_done_before_cmpl`` of ``pna_emit_ctl`` is gone: the ``emit_ctl`` proof shows the case cannot
happen, and the assertion ``cmpl_before_cut_done`` stands in its place. The read-back aggregate dropped in
its address multiply cycle is gone with the drop check that the add cycle makes redundant, and
``ctl_no_drop_in_multiply`` is proved and asserted. None of the gaps takes a unit below 90 %.

Run time
~~~~~~~~

We ran the whole of ``.ci/run`` on a clean clone of this revision, with an empty ``HOME`` and ``taskset -c
0,1``, while a detailed route ran on the other six cores of the shared eight-core machine. It passed in
53.1 minutes (3,187 seconds), with every stage running two jobs at a time. The run before, on the
previous revision with two layouts beside it, took 42.9 minutes. The revision before
this one's fixes and tests passed in 44.1 minutes the same way, with 149 unit and 116 top-level lines.

.. list-table::
   :header-rows: 1
   :widths: 14 62 12 12

   * - Stage
     - What it ran
     - Result
     - Seconds, 2 cores
   * - ``lint``
     - Verilator and slang at the three builds
     - PASS
     - 27
   * - ``elab``
     - Yosys at the three builds
     - PASS
     - 45
   * - ``coverage``
     - 13 instrumented builds, 155 unit lines and 147 top-level lines (no known failure), merge and
       report
     - PASS
     - 1,458
   * - ``mutants``
     - the 34 rows of the planted-fault table: 29 killed, M03 proved by the ``accum_miter`` proof, M08 and
       M12 waived, M30 and M43 proved by eqy
     - PASS
     - 1,391
   * - ``formal``
     - 25 SymbiYosys tasks, two at a time, and ``tb_formal`` (seed 1)
     - PASS
     - 237

The rest is the Python environment for Scapy. Nothing had to leave CI to fit in 120 minutes. Only
documents and the run list of ``make pnr`` changed after the copy of this run. The per-unit coverage
figures below the results heading are those of the run before and were not read again.

Gate-level test
---------------

``make gls`` (outside CI) synthesizes the whole engine at the small build, flat, in the same OpenROAD flow
as ``make synth``, and checks the netlist twice. ``dv/gls/gates.tcl`` turns the ASAP7 cells into Yosys
primitives built from their Liberty functions (the platform's own cell models use UDPs, which Verilator
does not take), and ``dv/gls/pna_gls_macros.v`` holds our behavioral models of the memory macros, because
the platform's macro models write by OR, drive X when idle or do not compile.

- Verilator runs ``reduce_basic`` (small build, seed 3) on the netlist, under the unchanged class-based
  testbench and scoreboard, from random initial values and again from zeros. It reduces, emits and
  returns credit packets.
- Icarus starts every register, memory and input at X, holds reset, and checks on every cycle from the
  second cycle of reset that the control outputs are known: ``s_axis_tready``, ``m_axis_tvalid``, the
  AXI4-Lite ready and valid signals and ``irq_o``, all low in reset. After the release it reads ID and
  STATUS, waits for the initialization walk, and checks PARAM and the interrupt through ``IRQ_ENABLE`` and
  ``IRQ_STATUS``.

The script fails on a missing tool or file, on a failing step and on a missing count. In the last run, on
the release RTL, the netlist had 289,313 cells (450 memory macros, 39,852 flops). ``reduce_basic`` passed
from both initial states in 7,037 cycles (32 contributions, 16 aggregates, 32 credit packets), and the reset
test passed with no error over 2,237 checked cycles. The initialization walk took 1,205 cycles at the small
build, set by ``pna_sid_lpm``'s clear of its root table and banks. Synthesis took 27 minutes, the Verilator
build 6 minutes and the Icarus build 2 minutes, and no step used more than 4 GB.

Two facts that the netlist showed:

- The release RTL relied on the 1R1W register files holding their read data between reads (the ingress
  FIFO and the output buffer of ``pna_parse`` and the store of ``pna_emit``), and our macro models then
  held it. With models that change the output on cycles without a read, ``reduce_basic`` failed on an
  RTL-level netlist of the small build. The macro models now drive noise in Verilator and X in Icarus
  after every cycle without a read, as the wrappers' behavioral models do, and the run above predates
  that change. The noise comes from a generator in each model, so the test's random stimulus does not
  depend on what the RAMs do.
- The flow replaces undefined values with zeros during synthesis, and the netlist has no fan-out repair.

Not yet done
------------

- The layout of every unit (``make pnr``) has not passed. The README gives each run's figures and the runs
  that did not pass or did not run.
- ``make gls`` runs one top-level test on the netlist, at the small build only.
- The one-deferred-write bound of the accumulator is not proved. The SID trie's version proof
  (``sid_version``) assumes that the allocator hands out only free blocks and leaves out the nodes'
  private flags, which decide whether a replaced block waits for the reclaim. Both are checked only by
  the shadow assertions of ``pna_sid_lpm_trie`` in simulation.
- The slot, credit and slot-order proofs (``ctx_slot``, ``ctx_credit``, ``emit_order``) each prove one
  or two units, with their neighbours abstracted by the assumptions listed in their rows, and they are
  joined by argument, not by one proof of the whole path. They leave out larger fan-in, local
  destinations and the activation wait of a reopened queue.
- The coverage gaps listed above have neither a test nor an exclusion.
