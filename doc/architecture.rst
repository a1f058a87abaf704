Architecture
============

Panaro-INA is one synchronous block on a single 600 MHz clock with one active-low asynchronous reset. It
takes every frame of the switch ingress stream, looks up frames that carry an SRH in a local-SID table,
runs the Reduce and Replicate behaviors of packet-carried collective programs (Collectives Are Network
Programs, Sections 3 and 4), returns credits to producers, and passes every other frame through untouched.
What is seen at the ports and registers is fixed by the interface specification. These notes describe how
the RTL does it, where the hazards are, and what has been measured.

The block is built from ten units. Every unit is a module ``pna_<unit>`` with its sub-modules in
``rtl/<unit>/`` and its own file list. Memories are instantiated only through the wrappers in
``rtl/common`` (``pna_ram_sp``, ``pna_ram_1r1w``), and queues of flops through ``pna_fifo`` and
``pna_skid``.

.. code-block:: text

                              +-------------+
                 +----------->| pna_sid_lpm |------------+
                 | lookup     | pna_acl     |  results   |
                 |            +-------------+            |
                 |                                       v
          +------+------+  lookup, header report   +-----------+   G    +------------+
 s_axis ->|  pna_parse  |------------------------->|  pna_ctx  |<-------| pna_credit |
          |             |<------ decision ---------|           |        +------------+
          |  ingress    |                          +-----------+          ^         |
          |  FIFO       |                                ^ done           |         | credit
          +-------------+                                |                |         | packets
            |   |   |   |  contributions           +-----------+  lines   |         v
            |   |   |   +------------------------->| pna_accum |----------+------->+----------+
            |   |   |                              |           |<---------+--------|          |
            |   |   |  credit records              +-----------+ read-back|        |          |
            |   |   +-----------------------------------------------------+        | pna_emit |--> m_axis
            |   |  Replicate frames             +-----------+  copies              |          |
            |   +------------------------------>| pna_repl  |--------------------->|          |
            |                                   |           |<-- local aggregates -|          |
            |  pass-through frames              +-----------+                      |          |
            +--------------------------------------------------------------------->|          |
                                                                                   +----------+

 s_axil --> pna_csr <--> pna_tblmgr --> SID commands, queue commands, group and child writes, versions
            counters <-- events from pna_parse, pna_ctx, pna_emit, pna_credit and pna_repl

.. list-table:: Units
   :header-rows: 1
   :widths: 16 84

   * - Unit
     - Job
   * - ``pna_parse``
     - Input register, frame classification, lookup issue, SRH checks, the ingress FIFO of raw beats,
       release of the head frame to its target once its decision is known, with the payload realigned for
       the accumulator, and the output buffer of pass-through and Replicate beats.
   * - ``pna_sid_lpm``
     - Local-SID table, a pipelined multibit trie over DA bits 127:64 with copy-on-write updates into the
       pending version and one lookup every two cycles.
   * - ``pna_acl``
     - Producer ACL of 256 rules, bit-vector tables for eleven source chunks, the qid and the pid,
       looked up beside the SID table from the same request and versioned with it.
   * - ``pna_ctx``
     - Queue descriptors, producer contexts and slot counts. Makes one decision per lookup, in lookup order,
       and runs queue_open, queue_close and queue_replay with their drain.
   * - ``pna_accum``
     - Slot-pool read-modify-write on two single-port banks, the two-stage lane ALU and the guard memory of
       the signed saturating sums.
   * - ``pna_emit``
     - Staging of aggregates (cut-through or read back from the pool), header rewrite, the packer, credit
       packet assembly and the output arbiter.
   * - ``pna_credit``
     - Grant coalescing, the granted count G per queue, parent credits, credit jobs and credit-packet intake.
   * - ``pna_repl``
     - 32 KB replica buffer, versioned group table, child SID table, copy engine.
   * - ``pna_tblmgr``
     - Command decoder and checker, dispatch to the units, table versions and the commit drain.
   * - ``pna_csr``
     - AXI4-Lite registers, command and result FIFOs, statistics counters in SRAM, interrupts, and the
       end of initialization.

Packet path
-----------

A beat is accepted on ``s_axis`` into the input register of ``pna_parse``. On beat 0 the parser classifies
the frame. A frame that is looked up issues its lookup one cycle after beat 0 was accepted, carrying DA,
the SA prefix, the SRH Tag and the table version live at that moment. The same request goes to
``pna_sid_lpm`` and to ``pna_ctx``, which starts reading the queue descriptor and the producer context at
once, using the fixed REDUCE argument layout. The header checks that need beats 1 and 2 (the segment list
against the DA, the header length) follow as a header report after the header's last beat. Every beat,
looked up or not, is written into the ingress FIFO as it arrives.

``pna_ctx`` joins the three inputs of a lookup (its own reads, the header report and the SID result), runs
the checks in the order of the specification, and returns one decision per lookup to ``pna_parse``, in
lookup order and without backpressure. The decision names the steer (accumulate, pass, replicate, credit
or drop), and for a contribution its slot, line and guard addresses, the first-arrival and completing
flags, and the queue's operation and type.

The FIFO releases its head frame once the frame's decision is known, or at once for a frame that was not
looked up:

- A contribution goes to ``pna_accum`` as header beats followed by realigned data beats, one beat per
  cycle, and never waits.
- A Replicate frame goes as raw beats into the output buffer, and from there to ``pna_repl``.
- A CREDIT frame is reduced to its 16-byte record, which goes to ``pna_credit`` at the frame's last beat.
- A pass-through frame (not looked up, or no SID match) goes raw into the output buffer, and from there to
  ``pna_emit``.
- A dropped frame is discarded.

The output buffer (32 beats in a 1R1W RAM and two output entries, 34 beats in all) keeps pass-through and
Replicate frames in release order behind one head. A frame that waits there for the output arbiter or for
replica space holds the frames behind it in the buffer, but not those behind it in the ingress FIFO while the
buffer has room. This matters at full input rate: the input then never leaves a gap in which the ingress FIFO
could drain, so without the buffer every cycle that its head waits for a target becomes an input stall sooner
or later.

The length of the frame against its IPv6 header is known only at ``tlast``. Because the verdict travels
with the last beat, a contribution can be released before its tail has arrived (cut-through) and still have
every beat past its stated length marked as not to be written.

The release can fall far behind the input while the output holds the ingress FIFO, so a late length error
cannot wait for it to latch the queue. ``pna_parse`` also joins each verdict with its frame's decision in a
second verdict queue (34 x 1) and a two-entry decision queue, which need no other order than frame order,
and latches the queue of an accepted contribution with a bad verdict as soon as both are known. A decision
is at most one frame ahead of the verdicts, because the next frame's lookup starts after this frame's last
beat. The accumulator's completion still latches the queue as well.

``pna_accum`` combines each data beat into its slot line. For a completing contribution it also forwards
the header beats and every final data line to ``pna_emit``. If the queue can send at that moment, the
emitter has already staged the aggregate at the release and builds the output frame from the forwarded
lines. Otherwise the slot stays complete in the pool, and the emitter reads it back later. ``pna_emit``
rewrites the header (SL minus one, DA set to the new active segment), packs header and payload into beats,
and arbitrates at frame boundaries among credit packets, aggregates, replicas and pass-through frames. The
aggregate of a ``local`` queue is written into the replica buffer instead of ``m_axis``.

When an aggregate's last line is in the emit buffer (and the aggregate has started), the emitter frees the
slot. ``pna_credit`` adds one pending grant per freed slot, and every credit_batch grants it raises G and
queues a credit job, which sends one credit packet to each producer of the queue through the output arbiter.

Unit pipelines
--------------

Cycle numbers below count from the event named in each table. All figures are from the RTL or from the
unit testbenches.

pna_parse
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work (cycle 0 is the ``s_axis`` handshake of a beat)
   * - 0
     - ``s_axis_tready_o`` comes from a flop
   * - 1
     - Input register. Beat 0 is classified and issues the lookup request. Every beat has its keep turned
       into a length and is written to the FIFO. Beats 1 and 2 each go through four 128-bit segment
       compares, and the last beat gets its length verdict.
   * - 2
     - Header report (registered) when the header's last beat was in the register in cycle 1. Earliest
       FIFO read of the beat.
   * - 3
     - The head beat is on the FIFO RAM's output. The release fires it when its frame is decided and the
       target can take it. A head that waits is read again in every cycle and keeps its RAM entry.
   * - 4
     - Registered outputs to the accumulator, the credit unit, the emitter and the statistics. Pass-through
       and replica beats leave through the output buffer. An empty buffer passes a beat straight to its
       two output entries, which adds no cycle. Behind a waiting beat the RAM adds two cycles.

No input port reaches a RAM enable or a wide load enable through logic. The release decision depends on
``dec_valid_i`` in the cycle a decision arrives, and ``pass_ready_i`` and ``rpl_ready_i`` arrive late, so
these signals only move pointers, valid flags and narrow registers:

* The input register loads in every cycle, and only its valid bit follows the handshake.
* The FIFO RAM reads whenever the FIFO holds a word, and the decision picks only the address. Reading a
  word just taken has no effect.
* The output buffer RAM writes every beat that may go out into the free word at its write pointer, and
  the decision only moves the pointer.
* The frame and decision registers load in every cycle between frames. The previous-beat register, the
  credit record and the credit output load only on beats after the first, whose fire comes from flops.
* The two output entries are written in turn and read in turn, and an empty entry loads in every cycle.

The segment list is never searched. Segment j of beats 1 and 2 starts at byte 16 j - 2 of its beat. The last
two bytes of the previous beat and the current beat therefore hold four whole segments, and four comparators
per beat cover segments 0 to 7. The DA match is delivered apart from the malformed flag, so that ``pna_ctx``
can skip it for REPLICATE.

Because H is 54 plus a multiple of 8, payload byte 0 sits at byte 8 m + 6 of its beat. One eight-way mux in
64-bit steps over two raw beats (120 bytes) builds every data beat at release. H is never a multiple of 64,
so a data beat always spans two raw beats. A frame whose length differs from the stated one gives one
accumulator beat per raw beat, and the final one carries ``last`` and the length error.

The input ready is registered. It is high when initialization has ended, the FIFO (with the write in progress
and one more possible beat) is below 32 words, and the frame queue holds at most 28 entries. At full rate
the head waits for its decision at most 18 cycles after its beat 0, so the FIFO holds about 20 beats. It
fills beyond that only while the release waits for room in the output buffer, because the accumulator,
credit and drop paths never wait. The input is therefore held only when the output buffer has been full,
and at most two cycles after it was last full (measured in the ``pna_parse`` ``outbuf`` test).

Before the output buffer, pass-through and Replicate beats left through a two-entry skid, and the hitless
traffic (input valid in every cycle, output 28 % busy) lost 0.4 % to 1.2 % of its input cycles. Every lost
cycle came from the FIFO head waiting for a target: a pass-through frame behind a credit packet, an
aggregate or a replica on the output, or a Replicate frame in the cycle in which ``pna_repl`` sets its
space aside or meets a copy read in the same bank. With the buffer the same traffic loses none, and the
buffer holds at most 4 beats.

pna_ctx
~~~~~~~

Cycles count from the lookup request at L. F is the cycle in which the decision stage fires for the lookup.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - L
     - Descriptor read (qid = DA[63:56]), skipped when qid is at or above ``NumQueues``
   * - L+1
     - Compares of pid with fanin, Tag with epoch, the destination and SA with the up prefix, and the
       context address ctx_base + pid
   * - L+2
     - Producer-context read, never delayed by other traffic
   * - L+3
     - Context registered
   * - L+4
     - Slot line and guard line (one 8 x 7 multiply-add), record pushed into the 12-entry record queue
   * - F-1
     - Record at the head, G of the queue and the group entry requested (``grp_rd_valid`` in the record's
       first cycle at the head)
   * - F
     - Fire. Record, header report, SID result and ACL verdict joined, context forwarded from older
       decisions, every check in order, slot-count read.
   * - F+1
     - First and complete flags from the count, slot count, context and forwarding entry written, latch
       set
   * - F+2
     - Decision and statistics event registered

F is the latest of L+6, the SID result's arrival, the header report's arrival plus one, and the previous F
plus two. With the SID result at L+15 the decision leaves at L+17, which is 18 cycles after beat 0, the
budget exactly. Decisions are at least two cycles apart.

``pna_acl`` answers every lookup in the same cycle as ``pna_sid_lpm``, 15 cycles after the request, and an
assertion holds the two together. The decision keeps one bit of the ACL result, a live match whose first
rule permits, and stores it beside the SID result in the same join queue. The verdict is checked after the
qid range and before the queue flags, so a contribution denied by the rules is counted in ErrAclDeny for its
queue even when the queue is closed. CREDIT and REPLICATE frames ignore it.

The group entry for a Replicate frame is read once per record. ``pna_repl`` answers from the cycle after
``grp_rd_valid`` and holds the entry until the next valid read, which comes two cycles later at the
earliest because a record fires only after a full cycle at the head.

The slot pointer is kept as a slot index. The slot line (line_base + slot (3 + lines)) and guard line
(guard_base + slot lines) are computed once per lookup after the context read and afterwards stepped by one
add per accepted contribution.

pna_accum
~~~~~~~~~

The accumulator is a fixed five-stage pipeline with no backpressure and no stall.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work (cycle 0 is the accumulator beat from ``pna_parse``)
   * - S1 (1)
     - Input register. A data beat that is not a first arrival reads its pool line (bank = line bit 0) and,
       for a signed saturating queue, its guard entry.
   * - S2 (2)
     - RAM word, replaced by the bank's deferred write when that holds the same address, registered as the
       operand
   * - S3 (3)
     - Operate, with one 32-bit adder per lane word (carry cut at bit 16 for 16-bit types), 16-bit
       compares, AND, OR and XOR
   * - S4 (4)
     - Saturate or select, signed carry-count update and final clamp. The result is written to its bank, or
       deferred. A final line of a completing contribution leaves for ``pna_emit`` in the same cycle.
   * - out (5)
     - Completion and done events registered

The read of a beat (S1) and its write (S4) are three cycles apart, an odd number, so a payload stream that
alternates banks uses each bank exactly once per cycle. First arrivals and header beats pass through the ALU
unchanged and write without reading. Beats past the stated length never touch either memory.

A signed saturating sum keeps the wrapped sum in the pool and a 7-bit carry count per 16-bit lane position
in the guard memory (32-bit lanes use the even positions). Every add moves the count by one on signed
overflow, and the completing contribution clamps by the sign of the count. The count spans -32 to +32, which
is the exact sum at fan-in 64 with every lane at one limit. Unsigned saturating sums saturate at each step,
which is order-free.

pna_emit
~~~~~~~~

A completing contribution is announced at its release from the FIFO (cycle t). The emitter reads the
queue's descriptor and next slot at t and decides at t+1 whether to stage the aggregate for cut-through.
It stages when the emit buffer is idle, the released slot is the queue's next slot to send, the queue is
active and not failed, its length verdict was not already bad at t, and the credit is there (a parent
credit for ``up``, lines + 3 lines of replica space for ``local``, nothing for a sink). The replica space
is reserved in that same cycle. A bad verdict that comes at t+1 or later drops the staged aggregate.

No 256-way select runs in the claim cycle. At t the emitter loads registers with the queue's own flags as they
will stand at t+1, and with its activity and parent credit as they stand at t. A queue that falls inactive at
t+1 can therefore still be staged, and its aggregate is dropped at t+3, two cycles after the claim, because
the claim sets the emit buffer's copy of the activity. This is long before the queue event that follows the
drain. The parent credit is taken one cycle after the claim from a register (``parent_credit_take_valid_o``). The next
claim comes three cycles later at the earliest, and ``parent_credit_avail`` shows the take from that claim's read
cycle on.

Forwarded lines are written into the emit buffer after the claim. The first arrives at least three cycles
after it, because forwarding takes four cycles from the first accumulator beat. Header line 0 is kept in
flops, and its bytes 55 and 57 give H, the rotation and the offset of Segment List[SL-1], whose bytes are captured
as header lines 0 to 2 go by. Beat 0 is offered when the length verdict is good and settled, the partial
header line is in the carry, and the line of beat 1 is present. For a header of two full beats (H of 134 or
more) data line 0 must also be present. Beat 0 reaches ``m_axis`` one cycle after the last line it needs is
forwarded.

Only line 0 of the aggregate is matched by queue and slot. The accumulator forwards the lines of one
contribution in order, with no other contribution's lines between them, so the lines after a matched line
0, up to the one marked last, are the aggregate's own. The offer of beat 0 therefore waits on no queue or
slot comparison. The completion repeats the length verdict, which comes before it, so its flag is
registered before it reaches the start and the drop. The completion follows the last forwarded line by one
cycle, and the last beat leaves two cycles after that line at the earliest, so a cut-through aggregate
never ends before its completion is seen. Both rules are assertions of ``pna_emit_ctl`` and are proved
against a model of the accumulator's order in the ``emit_ctl`` proof.

The packer has one 64-byte rotator and a carry register. Because H mod 64 is never 0, every aggregate ends
with a short beat and has floor(H / 64) + lines + 1 beats. A beat after the header is merged from two
lines: its high bytes come from data line k and its low bytes from line k - 1 (the partial header line,
as it stands, for data line 0).

The emit buffer's read data is valid only in the cycle after a read, so the packer never leaves a line waiting
at the RAM output. It reads the buffer in every cycle of a running aggregate, and the next line is read in the
cycle in which the line at the output is taken. A full header beat that waits for the sink reads its own line
again. A merged beat that waits reads line k - 1 instead, because the carry register takes rotated line k in
the first cycle that the line is at the output, whether or not the beat is taken. While the beat waits, the
carry therefore holds line k and the RAM returns line k - 1, and a flag (``swap_q``), set when the beat is not
taken, swaps the two inputs of the merge. The carry register holds while the flag is set, so its load enable
comes from flops only. The read enable comes from flops too, and the take reaches only the read address, the
flag and the line state. This costs one flop and a third input to the AND-OR of each merged bit. A line read
in the cycle in which it is forwarded comes from a register that takes the write data in every cycle, without
an enable. While the buffer is filled its RAM is written in every cycle, into a spare row when no line comes
(the 64-row register files have it anyway), so the forwarded line's match reaches the write address and not
the write enable. Header line 0 is loaded into its flops in every cycle until its presence bit is set.

The output arbiter grants at frame boundaries in the order credit packets, aggregates, replicas,
pass-through frames. The aggregate's valid follows the forwarded lines late in the cycle, so replicas and
pass-through frames yield only to an aggregate that has already waited one cycle, and the aggregate is the
default input of the output mux. An aggregate first offered in the cycle that a replica or pass-through
frame starts therefore goes after that frame. The ready outputs then depend only on flops and on the valids
of the credit, replica and pass-through sources. Beat 0 is never the last beat of an aggregate, so the end
of an aggregate frame is taken with the valid of its later beats, which comes from flops, and the
statistics event never waits on the forwarded lines.

The ``m_axis`` stage holds two beats in two entries, written in turn and read in turn, with the handshakes of
a skid buffer: the sources see room while the entry at the write pointer is empty, and ``m_axis_tvalid_o`` is
the flag of the entry at the read pointer. An empty entry loads the arbiter's mux output in every cycle, so
the load enable of its 522 flops is a flop, and neither the aggregate's late valid nor ``m_axis_tready_i``
reaches it. The output data passes one 2:1 mux after the flops. A beat after beat 0 of an aggregate goes out
only while the arbiter is locked to the aggregate, so the packer takes it with a ready from flops
(``agg_later_ready``), and no other source's valid reaches the packer's line state or the buffer read. For
a ``local`` aggregate that ready is ``local_aggregate_ready_i``, an input, and it reaches only the read address and a
few flops of line state, not the carry register, whose load enable never depends on a ready.

A looked-up pass-through frame and a replicated frame retire in the cycle after their last beat is taken
on ``m_axis``. The retire tag and the version ride with that beat through the ``m_axis`` stage, from
``pass_retire_i`` and ``pass_ver_i`` for a pass-through frame and from ``rpl_retire_i`` and ``rpl_ver_i``
on the last beat of a frame's last replica. One beat leaves per cycle, so ``retire_valid_o`` carries at
most one retirement per cycle, whichever source the beat came from.

The last beat of an aggregate carries a tag through the ``m_axis`` stage, as the last beat of a looked-up
pass-through frame carries its retire tag. The transmit state that a drain in ``pna_ctx`` waits on
(``agg_tx_busy``) is set at the start and cleared when the tagged beat is taken on ``m_axis``, or for a
``local`` aggregate when the replica buffer takes its last beat. It names one queue, so the next aggregate
does not start, and a ``local`` one is not offered, while the last beat of the one before is still in the
stage. This costs a cycle only after ``m_axis`` has stalled. With the output ready the last beat leaves in
the cycle after it enters, and the next aggregate cannot start before the cycle after that.

Beat 0 of a ``local`` aggregate is offered to the replica buffer one cycle after the packer has it ready,
and only if the queue is still seen active, so ``local_aggregate_valid_o`` comes from flops. The offer starts the
aggregate: from then on it is held, no longer dropped, and runs to its end. A local aggregate that is
ready but not yet offered is dropped like any staged one, counted in AggDropped, and its replica space is
returned. The extra cycle is not counted by any budget.

A slot that is not staged waits in the pool. Delayed queues are served round robin when the buffer is idle.
The emitter takes the credit at the start of the read-back, computes the slot's line address over two
cycles, requests the three header lines and the data lines in order, and starts the aggregate only when
every line is in, which keeps gaps out of output frames. A pick that loses the buffer to a cut-through
gets the next contest, and a stream of cut-throughs therefore cannot starve delayed queues.

Per-queue state is held in two 1R1W memories: the descriptor (line base, lines, slots and ``local_gid``,
written at open) and a state word with the ready count and the next slot to send. Both are read in every
cycle, so a release or a completion reaches only their read addresses. The descriptor of an open is written
one cycle after the queue event from registers (no claim reads the queue in that cycle, which is asserted).
The state word is written in every update cycle, also under a queue event of the same queue, and that word is
never used because the event clears the queue's written-since flag. Only four bits per queue are flops,
because the round robin looks at them side by side: a waiting flag (ready count above zero), the failed flag
and the destination. A fifth bit marks a state word as written since the last queue event, so a queue event
clears the state without a memory write and nothing depends on the memory's contents at reset.

The state word is updated by read-modify-write, read in one cycle and written in the next:

- a completion that was not staged adds one to the ready count;
- the start of an aggregate writes the next slot, and a read-back start also takes one from the ready count.

A release reads the state word for its claim and has the read port in its own cycle. Updates wait in a
one-entry hold per source, and starts go ahead of completions. A start always enters its hold first, so
the output handshake never reaches the memory address, and a completion waits only when it meets a release
or a start. Releases, good completions and starts are each at least three cycles apart (asserted), so every
hold is free again before its source can fire. A pick reads only in a cycle that no release and no update
uses. The write of the previous cycle is forwarded to the update and to the claim, because the memory
returns the old word when the address is written in the read cycle. A start of a queue cannot be waiting
while a claim of the same queue succeeds, because the buffer is busy for at least three cycles after a start
(asserted). The waiting flag is set by a completion as it arrives and cleared by the update that leaves the
ready count at zero, unless a completion of the queue is still waiting to be counted.

The spacing of releases holds because ``pna_parse`` announces only the completing contributions that can
still be staged. A contribution of two beats always has a length error, because its stated payload is at
least one line and its header is longer than one beat. Its verdict reaches the release at least one cycle
before its last beat can leave the ingress FIFO, so when the two beats leave in consecutive cycles the
verdict is taken with the first. A completing contribution whose verdict is bad at its first beat is not
announced, because its slot could never be staged, and its completion still marks the queue failed. Every announced release therefore spans three cycles or more
(asserted in ``pna_parse``). Completions with a length error can still come two cycles apart, but they only
set the failed flag and never wait in the hold.

The round robin's requests (the eligibility of every queue) and its pick are registered, so the 256-way
search runs from flops to flops and the take only compares flops. The activity of the queue in the buffer is registered too (set at the claim, which checked
it), so a start or a drop never waits on a 256-way select of ``q_active``. A queue that falls inactive is
therefore seen one cycle late, which is long before its queue event, because the drain outlasts it. The
packer and the start rule see only the forwarded lines of the live aggregate, because a read-back starts
once every line is in and nothing is live in a claim cycle. This keeps the claim and the read-back
response off the output handshake. A pick is taken at most every third cycle, so the pick made with the old pointer in the
cycle of a take is never used. A pick can be two cycles stale, which the claim absorbs, because it checks
the waiting flag, activity, the failed flag and the credit again.

pna_credit
~~~~~~~~~~

The per-queue grant counts live in two-port memories. Flops hold only what a scheduler or a check reads for
many queues at once: the open, fresh and batch-waiting flags, the parent-credit counts with their two
flags, and the configuration of the job in service.

.. list-table:: Per-queue state of ``pna_credit`` (full size)
   :header-rows: 1

   * - State
     - Held in
     - Written by
     - Read by
   * - pending frees, G, batches waiting (8 + 16 + 9 bits)
     - 1R1W, 256 x 33
     - update pipeline
     - update pipeline
   * - credit_batch, slots (8 + 9 bits)
     - 1R1W, 256 x 17
     - open and replay
     - update pipeline
   * - G for ``pna_ctx``
     - 1R1W, 256 x 16
     - update pipeline
     - ``g_rd``
   * - slots for ``pna_ctx``
     - 1R1W, 256 x 9
     - open and replay
     - ``g_rd``
   * - epoch, fanin, return SID base
     - SP, 256 x 34
     - open and replay
     - record check, job load
   * - parent credits (16 bits)
     - flops
     - queue event, add stage, take stage
     - add stage, take stage
   * - open, fresh, batch waiting, parent credit above zero and above one
     - flops, 5 x 256
     - queue event, update pipeline, take and add stages
     - free intake, job choice, ``parent_credit_avail``

- **Grant updates.** A slot free is registered in F0 and dropped if its queue is closed or has a queue event
  in the cycle of the free or the one before. P0 reads the count word and the static word of one queue, and P1 forwards the
  previous cycle's write, applies the update and writes the count word and the G copy. A free always takes
  P0. A batch take from the job service is granted only in a cycle with no free in F0, and it waits while
  frees come back to back, which ends because producers run out of credits. P1 also sets the batch-waiting
  flag from the count it writes. The job service takes from a queue again two cycles later at the
  earliest, when the flag is up to date, and an assertion checks this.
- **Fresh queues.** Open and replay do not write the count memory. They write the static word and the
  slots copy, which have no other writer, and set the queue's fresh flag. P1 reads a fresh queue as
  pend 0, G = slots and no batch waiting, and its first write clears the flag. A queue event therefore never
  takes a cycle from the update pipeline, whatever the rate of frees.
- **G read.** ``g_rd`` reads the G copy and the slots copy in the same cycle and returns slots for a fresh
  queue and zero for a closed one. The result is the value before any write in the cycle of the read, as a
  register would give, and a read three cycles after ``slot_free`` sees the free.
- **Parent credits.** A take and an add of different queues can meet in one cycle, which needs two
  read-modify-writes. No single-port or 1R1W memory gives that, and the 256 x 16 array would be built from
  flops in the ASAP7 build anyway, so the counts stay a register array with three write ports. Each queue
  also has an above-zero flag (``parent_credit_avail``) and an above-one flag. A take sets its queue's availability
  from the above-one flag in its own cycle, and the take stage (T1) writes the decremented count in the next
  cycle and refreshes both flags. The above-one flag is stale only while the queue's T1 is pending, and
  then a second take uses the T1 result instead.
- **Configuration port.** Epoch, fanin and return SID base share one single-port memory, written by open
  and replay and read by the record check and the job service. The record read goes first. Two-beat
  CREDIT frames bring a record every other cycle, which is also the most the intake reads, so a read that
  lost its cycle would leave its record behind for the rest of the burst. An open or replay write that meets
  a read is therefore held in a one-entry register (queue and word) and written in the next cycle, in which
  the intake does not read because the record is in its check. A held write goes before the next read,
  which then waits a cycle, but that needs queue events in consecutive cycles, and ``pna_ctx`` never sends
  them. A job read is granted only in a cycle with no write, held write or record read, so it never sees a
  stale word.
- **Parent-credit add.** A record goes from the four-entry intake FIFO through a configuration read (at most
  every other cycle) and the record check. A1 reads the count and forms the saturated sums for zero to
  three missed takes. W counts the takes of its queue that the read missed (the T1 write at the end of the
  A1 cycle, the T1 in its own cycle and its own cycle's take), writes the matching sum and both flags, and
  takes over those takes, so T1 skips them. A take is thus always counted before an add of the same cycle.
  The record check compares the record epoch with the frame's Tag, which the release compares and passes on
  as one bit, because the decision found that Tag live. A record whose queue was closed, replayed or opened
  since its decision (closed, another epoch in the configuration word, or a queue event in the cycle of its
  read or later) is still counted in CreditIn but adds nothing, because the command has replaced that
  incarnation's parent credits. The event in the read cycle is registered with the record, because its
  write is then held and the read returns the old epoch.
- **Credit jobs.** A registered round-robin choice over the queues with waiting batches is checked again,
  takes one batch and reads the queue's configuration word, and the batch size arrives from P1 in the next
  cycle. The job then requests one return SID per cycle from the child table for producers 0 to fanin - 1,
  collects the responses in order in a four-entry ring, and loads the ring head into the packet register
  towards ``pna_emit``, which holds valid and data until the packet is taken.

A queue event drops the queue's updates in every stage, because the event rewrites all their effects. It
reaches the grant pipeline and the parent credits one cycle after ``queue_event``, from a register.

pna_repl
~~~~~~~~

The replica buffer is a ring of 512 lines of 64 bytes in two single-port banks interleaved by line bit 0.
Frames are stored raw and whole, one line per beat. The writer takes one frame at a time, a Replicate frame
from the FIFO or a local aggregate from the emitter, picked at frame boundaries. When both wait, the turn
passes to the local aggregate after every Replicate frame start, so at most one Replicate frame starts
ahead of a waiting aggregate. At a frame's last beat a record (beats, last-beat length, group entry,
version tag) goes into a 32-entry record FIFO.

The copy engine loads a record, then reads the frame line by line once per child. The child SID of a copy
is read one cycle ahead of its beat 0 at the earliest: at the load for the first child, and with beat 1 of
a copy for the next child, which is always in time because every frame has two beats at least. The SID is
held until the cycle after beat 0 is read, when it replaces bytes 38 to 53, and the beat goes into a
three-entry output FIFO. The engine issues a read only when that FIFO has room, and a copy stream waits on
nothing but the output. The next record is loaded in the cycle the last read of a frame issues, which leaves
no bubble between copies or frames. A Replicate frame waits at the head of the ``pna_parse`` output buffer
until its lines fit. Its first beat is taken one cycle after it is offered, once its lines are set aside, and
a beat waits one cycle when the copy engine reads the same bank. From an
idle engine the first replica beat leaves 4 cycles after the frame's last beat went in.

Every request into the group and child tables comes from registers, in ``pna_repl`` or in the unit that
sends it (the decision read from the head of the record queue of ``pna_ctx``), so no table address is a
long function of another unit's outputs.

The group table holds two entries per group in two single-port RAMs of 256 x 18 bits, one per entry, with
three flags per group in flops (live entry, written since the last commit, switched by the last commit).
A read takes both RAMs at the group's address, and the entry of the read's version is chosen from the flags
in the same cycle and applied to the RAM outputs in the next. After reset a walk writes every entry empty in
256 cycles and holds ``init_busy_o`` high, so no valid flag per entry is needed. The engine's
initialization walk waits for it. Three requests share the address after the walk:

- a decision read from ``pna_ctx`` (``grp_rd_valid_i``, driven from its record queue) always has the
  port, because its timing is fixed. The answer is on ``grp_rd_o`` from the next cycle and is held until
  the next decision read;
- a group write from ``pna_tblmgr`` has no ready. It is held for at least one cycle in a one-entry write
  buffer with its entry already chosen, and it is written in the next cycle without a decision read. It
  therefore lands within two cycles, because decision reads are at least two cycles apart, and group
  writes come further apart than that;
- the group read of a local aggregate takes the cycles left, and waits a few cycles at most.

The group's pending flag and the entry the write goes to (the one not live) are both set in the cycle
the write enters the buffer, not when it reaches the RAM. A ``commit`` that meets the write in the buffer
therefore switches the group to that entry, and the write lands in it one cycle later at most. No read of
the new version comes that early, because a local aggregate read is not granted while the buffer holds a
write, and the first decision read of the new version comes many cycles after the commit. The assertion
``buffered_write_pending`` checks that a write still in the buffer at a commit holds the group's pending
entry.

The child table has one single-port RAM of 2,048 x 128 bits. The copy engine's request always has it,
and it comes at most every other cycle. A child write from ``pna_tblmgr`` is taken into a one-entry
buffer and written from there. Out of reset, ``child_wr_ready_o`` is high exactly while the buffer is
empty. The buffered write and the return SID reads of ``pna_credit`` take the other cycles in turns, and a
read is answered two cycles after its grant. A buffered write can land a few cycles after its handshake. The fabric manager writes only
entries that no live group version and no open queue refers to, but a commit makes the new children live,
so the last child write of a batch must land before its commit. ``pna_tblmgr`` therefore posts a
``group_set`` only once ``child_wr_ready_o`` is high again after its last child write, and a ``commit``
starts only after the previous command has posted. A commit thus never meets a child write in the buffer,
whatever the wait of the write or the path from the post to the commit pulse. The assertion
``no_commit_with_buffered_write`` checks this. The wait costs nothing when the buffered write gets the
cycle after its handshake, and a few cycles while copy reads and return SID reads take the port.

A local aggregate takes the live version in the cycle its first beat is written, and reports it on
``local_aggregate_take_valid_o`` and ``local_aggregate_take_ver_o`` in that cycle so that ``pna_tblmgr`` counts it in flight. It
then reads its group in that version from the next cycle, with the request held in flops, even if the read
is granted after the commit that replaced it, and keeps the entry in its record. Later beats wait until that
read has been granted, which costs at least one cycle after the first beat.

A frame with children retires in the emitter. The copy engine tags the last beat of its last copy with the
frame's version (``out_retire_o``, ``out_ver_o``), and the frame retires when that beat is taken on
``m_axis``. A frame whose group is empty retires through ``retire_valid_o`` when the copy engine reaches
its record, and a Replicate frame also when it is discarded at ``tlast``. These two can meet in one cycle,
so they are counted per version and sent one a cycle, version 0 first. Empty frames come out of the
32-entry record FIFO at most one a cycle and discards at most every other cycle, because every frame has
two beats at least. The two counts together therefore never exceed 34, and each is 6 bits wide.

Nothing in ``pna_repl`` sees the state of a queue. An aggregate whose first beat has been written is
therefore written whole and copied to every child of its version, whatever happens to its queue meanwhile.
The emitter holds beat 0 once it has offered it, so a replay or latch cannot cut an aggregate at this
boundary either.

pna_sid_lpm
~~~~~~~~~~~

The trie splits the 64-bit key into a 9-bit root index and eleven levels of stride 5. The root table holds
one 512-entry copy per version, each in a RAM of its own. An entry is empty, a level-1 node, or a bucket of one or two leaves. A node
gives each of its 32 branches a two-bit code (empty, bucket of one leaf, bucket of two leaves, child node)
held as two 32-bit planes, and carries a pointer to its child block, a pointer to its leaf block, the
fallback (the longest internal prefix of its parent that covers it) and two copy-on-write flags. The child
block holds the children in branch order and then the node's internal word, which keeps the prefixes that
end inside the node. The leaf block holds the buckets in branch order, and a leaf word keeps the prefix
bits below the root index, the length and the behavior. A prefix whose subtree holds at most two prefixes
stays in a bucket, so a node exists only where three or more prefixes share a subtree.

Each level has its own single-port node bank, a twelfth bank holds the internal words of level-11 nodes,
and the leaves live in two leaf banks that every level shares. Blocks are powers of two aligned to their
size. An index is merged into a block base with an OR, and a buddy allocator per bank keeps its free
lists inside the free blocks.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Work (cycle 0 is the lookup request)
   * - 0
     - Root table read at the lookup's version and key bits 63:55
   * - 1
     - Root entry gives the level-1 node address or the leaf bucket
   * - 2 to 12
     - Node of level k on its bank's read port in cycle k + 1. The child address is the popcount of the
       child plane under the level's mask, ORed into the block base, and goes straight to the next bank.
       Otherwise the internal word is addressed. The fallback is taken and the bucket's leaf counts are
       registered.
   * - 12
     - Level-11 node. The address of its internal word is registered.
   * - 13
     - Internal word of a level-11 node read from bank 12, and both words of a bucket read from the leaf
       banks, at the position added up from the registered counts
   * - 14
     - Leaf words compared with the key, internal word decoded, result selected and registered
   * - 15
     - Result out, in issue order

Each of the eleven levels gets one cycle, because two cycles a level would need 26 cycles against the
budget of 15. The one path from a bank to the next bank's address in a single cycle is therefore kept
short:

- the mask of the key's branch at each level is decoded from the key a stage ahead and registered, so
  only the node word arrives late;
- the child rank and the child count are counted side by side, and the internal word takes the count;
- the bank port is switched between lookup and update by the predicted bank use, a flop, so only the
  address itself is late;
- the bucket position (leaves before the branch, two words for a bucket of two) is added up in cycle 13,
  from counts registered at the level of the bucket, and the leaf and bank-12 reads start from
  registers. Compare and select share cycle 14 to make room for this;
- the banks take the wrappers' Compact mapping (see Memories), so a bank of several rows of macros
  adds only an AND-OR after its macros' read data, and its macros cover little area.

The lookup pipeline and the banks form one module, ``pna_sid_lpm_search``, because the path from a bank
through the lookup to the next bank's address is a single-cycle path and must be timed whole.

Banks 2 to 4 have 64 words, not the 32 that the benchmark needs. A bank of up to 64 words is one row of
64-word macros in the ASAP7 build (see Memories), so the depth is set by capacity, not by timing. A
single-child node takes a child block of two words, and with the 4-word reserve a 32-word bank 2 refuses an
insert after 30 prefixes in the worst plan. At 64 words that plan holds 62, and the bound of 49 prefixes comes
from a node whose 17-word child block takes a 32-word block that a later insert copies (interface
specification, Tables and versions).

The latency is exactly 15 cycles (assertion ``result_latency``). A lookup uses each bank at most once in
two cycles, which leaves every bank a free cycle in two. The update engine takes a bank only in a cycle in
which no lookup stage can read it, as predicted from the stage-valid flops, and never delays a lookup.

An update walks the pending version one node per level, finds duplicates, absent prefixes and the
4,096-prefix limit before any write, and builds the change bottom-up into new blocks, copying the path up to
the root. The pending version changes only when its new root entry is written. Every block taken or
replaced is noted in a journal. Replaced blocks that were written in the same batch are freed at once, and
the others wait in a deferred list until the reclaim that follows the old version's drain. The reclaim then
copies the live root table into the pending one (512 entries, about 2,000 cycles at full lookup rate). With
the deferred frees of a 64-command batch the longest reclaim in the storage test took 4,052 cycles, and the
4,096 inserts of that test took about 580 cycles each, commits included. If blocks run out, the taken blocks
are freed and the command returns TABLE_FULL without any visible change.

The update engine is split by the steps of a command. ``pna_sid_lpm_update`` is the sequencer. It
starts each step with a one-cycle start, waits for the step's done, and starts the next step in the same
cycle, so the split costs no cycle. It also holds what replaces the changed branch in the node above (empty,
a bucket of one or two prefixes, or a node) as the steps hand it upwards.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Step
   * - ``pna_sid_lpm_update``
     - Reset walk, command intake, the root entry, the release lists and the reclaim
   * - ``pna_sid_lpm_walk``
     - Walk of the pending version along the prefix, one node per level
   * - ``pna_sid_lpm_decide``
     - Bottom node registered, then the status and the route of the change
   * - ``pna_sid_lpm_bottom``
     - New internal word, new bucket or new child node in the bottom node, through the subtree builder and
       the block rebuild
   * - ``pna_sid_lpm_gather``
     - A bottom node left with two prefixes or fewer: its prefixes gathered into a bucket and its blocks
       journalled
   * - ``pna_sid_lpm_pathcopy``
     - Copy of one node above the change per call, from the bottom up. A node whose only content went
       away is journalled instead.
   * - ``pna_sid_lpm_rebuild``, ``pna_sid_lpm_mknode``, ``pna_sid_lpm_root``, ``pna_sid_lpm_release``,
       ``pna_sid_lpm_alloc``
     - Block rebuild, subtree builder, root tables, release lists and the buddy allocator, called by the
       steps

The update engine runs one command at a time, so it spends cycles to keep its paths short:

- the walk keeps a copy of the node it read last, decodes the level's branch and mask while it captures
  the node, steps from it, and registers the address of its internal word before reading it;
- the decision keeps its own copy of the bottom level, registers the bottom node of the walk, with its
  leaf, child and internal-prefix counts, in a cycle before it decides, and works out the change apart
  from the status, so only the sequencer's state and the steps' starts wait for the status;
- the steps load their registers while idle, not on their start;
- the gather registers each leaf word before it compares it, and the path copy registers each node
  before rebuilding it;
- the block rebuild counts the old and the new block sizes in a cycle after its start;
- the subtree builder keeps the bank of its writes in a register of its own instead of deriving it from its
  level register.

Every bank request of a sub-engine then comes from flops. The requests are merged with an AND-OR, because
at most one sub-engine requests at a time, so the grant, which every sequencer and the allocator's free-list
heads depend on, stays a short path.

The engine (``pna_sid_lpm_trie``) takes its geometry from parameters. The root bits plus the levels times
the stride must equal the 64 key bits, the shortest prefix (``MinLen``, 16 for the SID table) must reach
below the root index, and each bank must be a multiple of the largest block (the fan-out for node banks,
twice the fan-out for the leaf banks). An internal word is stored whole, in (2^stride - 1) x (data bits
+ 1) + 1 bits. At stride 5 that is the 94 bits of a node word, and above stride 5 it would set the bank
width.

pna_acl
~~~~~~~

The ACL applies the bit-vector scheme to every field, the source included. SA bits 127:64 are cut into
eleven chunks, ten of six bits from bit 127 down and one of four bits (67:64), and each chunk has a table of
64 rows of 256 bits. Bit r of row v is set when v agrees with the source prefix of rule r in every chunk bit
that the prefix covers. The qid table (256 rows) and the pid table (64 rows) have bit r set in the rows
that the rule's ranges hold. A lookup reads one row of each of the thirteen tables, ANDs them with the
rule-live mask of its version tag, and the lowest set bit is the first match. The four-bit chunk uses rows
0 to 15 of its table, so that every table is one fakeram7_64x256 or fakeram7_256x256 macro behind
``pna_ram_sp``.

A rule owns one bit column in every table whatever its prefix, so any 256 rules fit and the ACL never
returns TABLE_FULL.

The two live masks (one per version tag) and the 256 actions are flops, because the encoder needs all of
them at once. Only the mask of the pending tag changes, and the reclaim copies the live mask into it only
after every frame of the old version has left, so the mask of a lookup's tag holds still while the lookup
is in flight (assertion ``tag_mask_stable``).

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Work (cycle 0 is the lookup request)
   * - 0
     - Request registered: eleven chunk rows, qid, pid and version tag
   * - 1
     - All thirteen tables read. The update engine keeps off the tables in this cycle.
   * - 2
     - The thirteen rows and the tag's live mask ANDed (``pna_acl_match`` stage 1)
   * - 3
     - Each group of 16 rules gives its any flag, its first index and that rule's action (stage 2)
   * - 4
     - The first group with a hit gives the rule, its action and the match flag (stage 3)
   * - 5 to 14
     - The 10-bit result waits in a delay line
   * - 15
     - Result out, in the same cycle as the SID result

The result is ready after five cycles and is delayed to match the SID table, because the decision joins the
two in one cycle (assertion ``result_latency``). We delay the 10-bit result rather than the 81-bit request.

Updates
^^^^^^^

``pna_acl_upd`` runs one command at a time.

- ``acl_add`` of rule r is rejected with INDEX_BUSY when r is live, pending or waiting for the reclaim.
  Otherwise a row counter steps through rows 0 to 255. In each step the row of the qid table and the rows
  of three of the twelve 64-row tables are read, bit r is set inside the rule's prefix or range and cleared
  elsewhere, and the rows are written back. Counter bits 7:6 pick the group of three tables and bits 5:0
  their row, so every table sees each of its rows once. The last write puts r into the pending mask with
  its action.
- ``acl_del`` of rule r is rejected with NOT_FOUND unless r is pending. It clears r in the pending mask and
  marks r waiting. No table is touched.
- ``reclaim_i`` clears every waiting flag and copies the live mask into the pending one in one cycle, and
  ``reclaim_done_o`` follows in the next.

The bits of a rule that is in neither mask are never seen by a lookup. An add can therefore rewrite its
column under traffic, a delete leaves the tables alone, and the reclaim needs no table walk. A deleted
rule's bits stay in the rows until its index is added again, and that add rewrites every row.

The tables are single-port and have no write mask, so a bit is changed by writing the whole row. A read
takes a cycle that no lookup uses. If the next cycle is free as well, the row goes back straight from the
table output, or else it waits in a row register for the next free cycle. The qid table alone needs 256
steps, so the 64-row tables follow it three at a time and four row registers of 256 bits suffice instead of
thirteen. A step takes two cycles without lookups and four at one lookup every two cycles. The unit
testbench (test ``add_time``, 12 commands of each kind) measured these times from the accepted command to
its result:

.. list-table::
   :header-rows: 1

   * - Command
     - Without lookups
     - Lookups in half the cycles at random
     - One lookup every two cycles
   * - ``acl_add``
     - 514 cycles
     - 752 to 780 cycles
     - 1,026 cycles
   * - ``acl_del``
     - at most 2 cycles
     - at most 2 cycles
     - at most 2 cycles

After reset the same row counter writes zeros into every row of the thirteen tables in 257 cycles, with
``init_busy_o`` high. The masks alone would hide the unwritten rows, but the clear keeps unknown values out
of the AND in the gate-level run from X.

.. list-table:: ACL storage at full size
   :header-rows: 1

   * - Memory
     - Organization (words x bits)
     - Bits
   * - Source chunk tables
     - 11 x 64 x 256
     - 180,224
   * - qid and pid tables
     - 256 x 256 and 64 x 256
     - 81,920
   * - Live masks, actions and waiting flags (flops)
     - 2 x 256, 256 and 256
     - 1,024

The tables come to 262,144 bits in 13 macros, against the plan's estimate of about 240,000 bits for the
vectors and the source trie.

The 18 tests of the unit testbench (``make unit UNIT=acl``) pass, among them ``every_shape`` (all 256
rules live, then replaced in batches of 64) and ``chunk_edges`` (prefixes ending on every chunk boundary
and one bit either side).

In unit synthesis (``make synth``) no path of ``pna_acl`` has negative slack:

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
   * - ``live_ver_i`` into the mask flops, with the 500 ps port budget (worst)
     - +375
   * - Flop to flop (mask update)
     - +895
   * - Any path into a table input
     - +985
   * - Table output through the bit update straight back into the table
     - +1,141
   * - Table outputs into ``pna_acl_match``
     - +1,274

pna_tblmgr and pna_csr
~~~~~~~~~~~~~~~~~~~~~~

``pna_tblmgr`` runs one command at a time, in FIFO order, and only after initialization has ended and while
the result FIFO has room. A command goes through four phases:

1. Header. Opcode, length and tag are latched. A wrong length or an unknown opcode consumes the
   command's words and posts its status.
2. Collect. The words after the header go into a nine-word register file.
3. Check. Two pipeline stages form the placement products and then compare the sums with their limits.
4. Dispatch to the unit and post one result. ``sid_add`` and ``sid_del`` go to ``pna_sid_lpm``,
   ``acl_add`` and ``acl_del`` to ``pna_acl`` (as one ``pna_acl_cmd_t``), and the unit's status becomes the
   result.

Each command word takes one cycle, the check two cycles and the post one cycle, and group_set takes five
cycles per child.

``pna_csr`` takes an AXI4-Lite transfer one cycle after it sees its valid, which keeps every path from an
input to an output registered. One write and one read can be in flight at once. The command FIFO is 512 words
on a 1R1W memory with a three-entry flop stage at its output and delivers one word per cycle. An accepted word
is counted at once, so ``CMD_SPACE``, ``CMD_FULL`` and the SLVERR of a word that finds the FIFO full are as
before, and it is written into the RAM one cycle later from a register, so no AXI4-Lite input reaches the
RAM's write enable. The result FIFO holds 32 results in flops.

Per-queue counter events reach two memories, each with one read-modify-write per cycle, through a
four-entry FIFO per source. The sources and their highest rates are:

.. list-table::
   :header-rows: 1

   * - Source
     - Per-queue ids
     - Memory
     - Highest rate
   * - ``pna_ctx`` decision
     - ContribOk and the decision errors
     - ingress
     - one per lookup, so one every 2 cycles
   * - ``pna_parse`` release
     - ErrLength at ``tlast``
     - ingress
     - one per looked-up frame, and such a frame has at least 2 beats
   * - ``pna_credit``
     - CreditIn, ErrStale
     - ingress
     - one per credit packet (2 beats)
   * - ``pna_emit``
     - LocalAgg, AggSent, CreditSent, AggDropped
     - egress
     - one per cycle

A looked-up frame raises at most two ingress events, one at its release and one from the decision of a
contribution or from the record of a credit packet, and the input takes one beat per cycle. Ingress events therefore average at most one
per cycle, which is all the ingress memory takes, and a run of 2-beat contributions that pass their
decisions and fail at ``tlast`` keeps it at that rate for as long as the run lasts. The egress memory is
just as full while ``pna_emit`` raises an event every cycle. No FIFO depth could hold the backlog that reads
would leave if they took memory cycles from queued events, so a per-queue read is taken only in a cycle in
which its memory has no event queued. It waits out a run, and once the events stop the six FIFOs drain at
least one entry per cycle, so it is taken within 24 cycles of the last event (``queue_read_wait_bound``).
Inside a run the decision of one frame and the release of another can meet in one cycle, which leaves a
few entries queued. We have not proved that four entries always suffice, and ``event_fifo_no_overflow``
checks it in every simulation. A global read never waits, because it flushes the pending count of its id.

Reset and initialization
------------------------

``rst_ni`` is released through ``pna_rst_sync``, and every unit resets its control state. Nothing relies on
memory contents after reset. Five units clear what they need by walks that start when reset ends:

- ``pna_ctx`` writes every queue descriptor to zero (256 cycles at full size). A queue that was never
  opened then reads as closed. Producer contexts and slot counts are cleared by queue_open instead.
- ``pna_acl`` writes every row of its thirteen tables to zero (257 cycles). The rule-live masks are flops
  and reset to zero.
- ``pna_repl`` writes every group entry empty (256 cycles, both entries of a group at once).
- ``pna_sid_lpm`` clears both root tables and threads each bank's free list through its largest blocks
  (1,196 cycles).
- ``pna_csr`` writes every counter to zero, one address per cycle in each memory (NumQueues x 8 cycles,
  2,048 at full size).

``pna_csr`` raises ``init_done`` once its own walk has finished and the other four report idle. Until then
``pna_parse`` holds ``s_axis_tready_o`` low, ``pna_emit`` grants nothing, and ``pna_tblmgr`` takes no
command.

Memories
--------

The table lists every memory wrapper instance of the full build (256 queues, 4,096 pool lines, fan-in 64),
as elaborated from the RTL. In the ASAP7 build the wrappers tile each array onto the platform's single-port
(fakeram7) or 1R1W (fakeregfile) macros, choosing the macro that wastes the fewest bits. An array is built
from flops only when its flops take less area than those macros, at about 0.55 um2 per bit against 61.7 um2
for the smallest macro (fakeram7_64x21), which holds for about a hundred bits or fewer. The flow refuses flop
arrays above 4,096 bits in any case.

The banks of the SID trie set ``Compact`` on ``pna_ram_sp``, because their read data reaches the next
bank's address in the same cycle. The wrapper then takes, among the macros that cover the depth in at most
four rows, the one whose macros with their 6 um placement halos take the least area, and it registers one
read select per macro, beside that macro, in place of one row number for the whole array. The read mux is
then an AND-OR that waits only for the macros' data. For a 704 x 94 bank this gives 9 fakeram7_256x32 in
three rows instead of 44 fakeram7_64x25 in eleven, and 2,880 x 64 leaf banks take four fakeram7_2048x39
each instead of 23 fakeram7_128x64. The trie's banks come to 67 macros instead of 221.

Read data of both wrappers is valid only in the cycle after a read (``req_i`` without ``we_i`` on
``pna_ram_sp``, ``re_i`` on ``pna_ram_1r1w``) and undefined in every other cycle, including the cycle after
a write or an idle cycle, as on the platform's macros. A user that needs a word for longer keeps it in its
own flops or reads it again. The behavioral models drive scrambled data in every cycle that follows no
read (a fresh random word in Verilator, X in other simulators, a free value in the formal proofs), and the
macro models of the gate-level test do the same, so a user that relies on a held output fails its tests.

.. list-table:: Memories at full size
   :header-rows: 1
   :widths: 14 30 10 26 20

   * - Unit
     - Memory
     - Kind
     - Organization (words x bits)
     - Bits
   * - ``pna_parse``
     - ingress FIFO (beat, length, last, length error)
     - 1R1W
     - 32 x 520
     - 16,640
   * - ``pna_parse``
     - output buffer (pass-through and Replicate beats with their frame fields)
     - 1R1W
     - 32 x 565
     - 18,080
   * - ``pna_sid_lpm``
     - root table, one RAM per version
     - SP
     - 2 x 512 x 16
     - 16,384
   * - ``pna_sid_lpm``
     - node banks, one per level and one for the internal words of level 11
     - SP
     - 12 banks of 32, 64, 64, 64, 128, 704, 448, 704, 256, 128, 64, 32 words x 94
     - 252,672
   * - ``pna_sid_lpm``
     - leaf banks
     - SP
     - 2 x 2,880 x 64
     - 368,640
   * - ``pna_sid_lpm``
     - release journal and deferred release list
     - SP
     - 64 x 22, 256 x 20
     - 6,528
   * - ``pna_acl``
     - source chunk tables, one per chunk of SA bits 127:64
     - SP
     - 11 x 64 x 256
     - 180,224
   * - ``pna_acl``
     - qid and pid tables
     - SP
     - 256 x 256, 64 x 256
     - 81,920
   * - ``pna_ctx``
     - queue descriptors
     - SP
     - 256 x 194
     - 49,664
   * - ``pna_ctx``
     - producer contexts (expected seq, slot pointer)
     - SP
     - 4,096 x 24
     - 98,304
   * - ``pna_ctx``
     - slot counts, indexed by the slot's first line / 4
     - SP
     - 1,024 x 6
     - 6,144
   * - ``pna_accum``
     - slot pool, interleaved by line bit 0
     - SP
     - 2 x 2,048 x 512
     - 2,097,152
   * - ``pna_accum``
     - guard memory (32 carry counts of 7 bits)
     - SP
     - 2 x 512 x 224
     - 229,376
   * - ``pna_credit``
     - queue configuration (epoch, fanin, return SID base)
     - SP
     - 256 x 34
     - 8,704
   * - ``pna_credit``
     - grant counts (pending frees, G, batches waiting), grant configuration (credit_batch, slots)
     - 1R1W
     - 256 x 33, 256 x 17
     - 12,800
   * - ``pna_credit``
     - G and slots, read by ``pna_ctx``
     - 1R1W
     - 256 x 16, 256 x 9
     - 6,400
   * - ``pna_repl``
     - replica buffer, interleaved by line bit 0
     - SP
     - 2 x 256 x 512
     - 262,144
   * - ``pna_repl``
     - child SIDs (also the credit return SIDs)
     - SP
     - 2,048 x 128
     - 262,144
   * - ``pna_repl``
     - group table, one memory per entry
     - SP
     - 2 x 256 x 18
     - 9,216
   * - ``pna_emit``
     - queue descriptors, ready counts and next slots to send
     - 1R1W
     - 256 x 35, 256 x 17
     - 13,312
   * - ``pna_emit``
     - emit buffer (header line 0 is in flops)
     - 1R1W
     - 34 x 512
     - 17,408
   * - ``pna_csr``
     - command FIFO
     - 1R1W
     - 512 x 32
     - 16,384
   * - ``pna_csr``
     - global counters, ingress and egress counters per queue
     - 1R1W
     - 18 x 48, 2,048 x 48, 1,024 x 48
     - 148,320

Together these hold 4,178,560 bits, of which the slot pool is 50 %. The larger flop structures are:

- The parse queues (frame queue 32 x 32, decision queue 32 x 81, two verdict queues 34 x 1 and the
  two-entry decision queue of the late latch).
- The ``pna_ctx`` record, header and SID-result queues of 12 entries and its 12-entry forwarding history.
- Per-queue state in ``pna_ctx`` (3 x 256), ``pna_emit`` (5 x 256), ``pna_credit`` (256 x 21,
  with the parent credits) and ``pna_repl`` (3 x 256).
- The ``pna_repl`` record FIFO (32 x 34) and the result FIFO of ``pna_csr`` (32 x 92).
- The datapath registers of ``pna_accum`` (about 6,500 flop bits for the whole unit).

Hazards
-------

Forwarding
~~~~~~~~~~

- **Producer context.** The context read at the lookup is speculative. Every write-back also enters a
  12-entry history (address, qid, seq, slot, line, guard), and at the decision the youngest entry for the
  record's context wins over the SRAM word. Twelve entries cover every write between a read and its
  decision, and an assertion checks that no more than 12 lookups are in flight. A write-back that meets a
  speculative read is held one cycle. Lookups come at most every other cycle, so it always goes next.
- **Slot count.** It is never read speculatively. It is read at F with the resolved pointer and written at
  F+1, and the next decision fires at F+2 or later, so it always reads the new value. Two contributions in a
  row from one producer reach consecutive slots through the context history (design review, finding 1).
- **Pool lines.** Two beats that read the same line are at least three cycles apart, because every
  contribution has at least two header beats (asserted). At distance three the older write meets the
  younger read in the same cycle, so the write is deferred and S2 takes the deferred value. At four and more
  the older write is in the RAM or still in the deferred register. The only value newer than the RAM word at
  S2 is therefore the deferred write, and the forward is one address compare and a 2:1 mux per bank. An
  exhaustive search over every beat stream that ``pna_parse`` can produce showed that at most one write waits
  per bank. The assertion ``one_deferred_write`` checks this bound in every simulation. The search itself is
  not part of the repository.
- **Read-back.** A read-back is accepted only in a free bank cycle. The RAM word is then the newest except
  for a beat in S4 during the read cycle, which is forwarded. ``pna_emit`` reads a slot only after its
  completion.
- **Emit buffer.** A line written in the cycle it is read is taken from the register that holds the
  previous cycle's write data.
- **Emitter queue state.** The state word written in the previous cycle is forwarded to the next update
  and to a claim of the same queue.
- **Counters.** Each counter memory has one read-modify-write pipeline that takes the value from the add
  stage, the write stage or the previous write when the address matches. Back-to-back updates of one counter
  are therefore exact.

Drain, close and replay
~~~~~~~~~~~~~~~~~~~~~~~

``queue_close`` and ``queue_replay`` set the queue's draining flag at once, and ``q_active`` falls in the
next cycle. Three cycles later, once the decisions that sampled the old flags are counted, ``pna_ctx`` takes
the number of decided contributions still in the accumulator and counts it down with the accumulator's done
events. The drain ends when that number is zero and no aggregate of the queue is on the output, that is,
none has started whose last beat has not yet been taken on ``m_axis`` (or by the replica buffer). Then the
queue event goes to ``pna_emit`` and ``pna_credit``, the descriptor is rewritten, the forwarding entries of
the queue are invalidated, and the producer contexts and slot counts are cleared by two walks (fanin and
slots cycles, in parallel).

We keep one count of decided contributions instead of one per queue. This is exact because the accumulator
is an in-order pipeline fed in FIFO order, so done events arrive in decision order. An assertion in
``pna_ctx`` compares every done event with a queue of the decided qids, so a change that reorders the
accumulator fails in simulation. A drain may also wait for other queues' contributions decided before it,
which leave in bounded time.

A replay reads its queue's descriptor in a free cycle of the descriptor port before it takes the command.
If the new epoch equals the current one, the command is refused with BAD_PARAM in the cycle it is taken,
and the queue's flags, counts and contexts are left alone. The read delays the replay by two cycles at
least, and the draining flag still rises in the cycle after the command is taken.

After the last state write of an open or a replay, the queue stays closed until every lookup counted up to
that write has been decided, and only then is the result posted. A contribution whose reads started before
the write is therefore dropped as inactive and never combined with the new epoch (second review, case 3).

A slot free of the old epoch must not reach ``pna_credit`` after the queue event, or the new epoch would
start with one grant too many. ``pna_emit`` issues no slot free for a queue once it sees ``q_active`` low
(it drops the staged or read-back aggregate instead), and ``pna_credit`` discards a slot free that arrives in
the same cycle as the queue event. The pipeline model shows that the two can coincide but never cross with
slot free two cycles behind the buffer, and that three cycles would cross
(`Protocol models <models.rst>`__, Findings).

Versions
~~~~~~~~

Every lookup carries a one-bit version tag, stamped by ``pna_parse`` from ``live_ver`` at issue. A commit
pulses for one cycle, and ``live_ver`` toggles and the version number increments in the next. The SID root
half and the group entries switch with it. ``pna_tblmgr`` keeps a 16-bit in-flight count per tag (+1 per
issue, +1 per local aggregate that ``pna_repl`` takes in, -1 per retire from ``pna_parse``, ``pna_repl``
and ``pna_emit``, all five possibly in one cycle). After the flip it waits two cycles for a lookup or local
aggregate stamped before the flip, then until the old count is zero. It then starts the reclaim of
``pna_sid_lpm`` (replaced blocks) and of ``pna_acl`` (indices of deleted rules) in the same cycle, and posts the result once both have reported done, in either order.

A frame that is dropped, accumulated or taken in as a credit retires in ``pna_parse`` when its last beat
leaves the FIFO. A looked-up pass-through frame carries its tag on its last beat through the output buffer
and the ``m_axis`` register of ``pna_emit``, and retires in the cycle after that beat is taken on ``m_axis``.
Retiring it any earlier would let a commit post its result while a frame of the old version still waits for
a stopped output. A Replicate frame or a local aggregate carries its tag in the same way on the last beat
of its last replica, from the replica buffer through the ``m_axis`` register, and retires in the cycle
after that beat is taken on ``m_axis``. One that is discarded at ``tlast``, or whose group is empty,
retires in ``pna_repl``.

The group table keeps two entries per group and three flags per group (live entry, written since the last
commit, switched by the last commit). A read with the live tag, or of a group that the last commit did not
switch, sees the live entry. Otherwise it sees the entry that was live before the commit. A Replicate
frame keeps the entry it read until its last copy (second review, case 5).

A local aggregate takes the live tag when its first beat enters the replica buffer, is counted in flight
under it (``local_aggregate_take_valid``, ``local_aggregate_take_ver`` to ``pna_tblmgr``) and reads its group entry in that
version. A commit pulse in the cycle of that first beat leaves the aggregate in the old version, exactly as
for a lookup issued in that cycle, and the commit's drain waits for its last copy.

Staging at release
~~~~~~~~~~~~~~~~~~

The emitter is reserved, and the parent credit taken, only when the completing contribution leaves the FIFO
head for the accumulator, not at its decision. A reservation made at the decision could wait for data
behind a pass-through frame that cannot leave because the emitter is reserved (second review, case 1).

A completing slot is staged only if it is the queue's next slot to send. Slots complete and are sent in
order, and a slot cannot be released again before it is sent, so this equality replaces a count of
released but unsent slots (second review, case 2). The released-complete and ready counts can still reach
slots + 1, because a slot is freed as soon as its aggregate is in the emit buffer and can complete again
while that aggregate waits for the output.

A staged or read-back aggregate that has not started is dropped when its queue becomes inactive or gets a
queue event, and the slot stays complete and unsent until the replay or close. Its parent credit stays used,
which the replay restores by setting the count back to up_credits (design review, finding 7). A completion
with a failed length check sets a per-queue failed flag at once. Nothing of the queue is then staged or
picked until the next queue event, even before the latch reaches ``q_active``.

Cut-through
~~~~~~~~~~~

A staged aggregate may start before the completing contribution's tail has passed its length check, but not
before the verdict. Beats issued before the verdict can reach the accumulator with gaps, and only beats
issued from the verdict on are back to back. The emitter therefore starts only when the verdict is at least
five cycles old (the maximum forwarding latency less one) or every line is already in. When the verdict
comes with the release, which is the normal case, this costs nothing. Verdicts are tied to releases by
6-bit release numbers, with at most 31 pending (asserted).

A contribution longer than stated ends in beats that are not written, so none of its forwarded lines is
marked last. Its completion reports a length error, and the emitter drops the aggregate on the completion
instead of waiting for a last line.

Other cases
~~~~~~~~~~~

- **Over-long frames.** ``pna_parse`` marks every beat past the stated length as not to be written, and the
  accumulator and the replica writer never write such beats. An over-long frame cannot reach a
  neighbour's lines (design review, finding 9).
- **Slot refilled while its aggregate leaves.** The slot free can come before the last beat leaves, and a
  fan-in 1 queue can complete the same slot again. Forwarded lines match the staged aggregate only until its
  last line is in. The refill's first arrival writes a line that the previous contribution wrote three
  cycles earlier, and the deferred-write register keeps the two writes in order.
- **Replica space.** A Replicate frame waiting at its first beat takes its lines out of the space offered to
  local aggregates before it may start. A reservation and a frame never take the same lines, and there is
  no combinational path from the reservation to ``rpl_ready``. This costs one idle cycle of the replica
  writer between back-to-back Replicate frames, which the output buffer of ``pna_parse`` absorbs. A reservation is registered at the port of ``pna_repl`` and taken out
  of its space counts one cycle later, and until then the space that the Replicate start and
  ``local_aggregate_space_o`` see is less the pending lines, so the claim in the emitter never runs on into those
  counts. Returned lines (``local_aggregate_cancel``) are registered too and counted one cycle late, which can only
  understate the space for that cycle.
- **Credit cancel.** A queue event stops the job in service and marks the queue's entries in the packet ring
  dead. A packet already presented to the emitter is still sent, because the interface holds valid until
  ready. It carries the old epoch, and the producer discards it.
- **Parent credits.** A take and an add of one queue in one cycle apply the take first, then the saturating
  add.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 24 18 34 24

   * - Budget
     - Target
     - Design
     - Source of the figure
   * - clock
     - 600 MHz (1,667 ps), ASAP7 slow corner
     - README, Measured results, Synthesis and Layout
     - ``make synth``, ``make pnr``
   * - input and output
     - one beat per cycle each
     - one beat per cycle, the accumulator never stalls
     - RTL, ``pna_parse`` intake test
   * - lookup cadence
     - one per two cycles
     - one per two cycles
     - asserted in ``pna_parse`` and ``pna_sid_lpm``
   * - header report
     - 3 cycles after the header's last beat
     - 2 cycles
     - measured in the ``pna_parse`` testbench
   * - SID result
     - 15 cycles after the lookup
     - exactly 15 cycles
     - assertion ``result_latency``, and checked on every lookup in the ``pna_sid_lpm`` testbench
   * - decision
     - 18 cycles after beat 0 (17 after the lookup)
     - met while the header's beats come back to back (README, Measured results)
     - checked on every decision in the ``pna_ctx`` testbench
   * - decision to first accumulator beat
     - 1 cycle
     - 1 cycle
     - measured in the ``pna_parse`` testbench
   * - final line forwarded
     - 6 cycles after the accumulator beat
     - exactly 4 cycles
     - assertion ``fwd_latency``, and checked on every line in the ``pna_accum`` testbench
   * - release to first aggregate beat
     - 6 cycles (reviewed plan)
     - 7 cycles for H = 94 and 8 for H of 134 or more at a 4-cycle forwarding latency, 9 and 10 at 6
       cycles (header beats plus forwarding latency plus one)
     - measured in the ``pna_emit`` testbench
   * - completion
     - 24 cycles from the last beat of the completing contribution to the first aggregate beat
     - met (README, Measured results)
     - top-level ``latency`` test
   * - intake
     - 99 % of offered beats over 200,000 cycles
     - met (README, Measured results), with 25 of the 64 queues signed saturating
     - top-level ``intake`` test
   * - SID storage
     - 160 bits per prefix on the benchmark
     - met (README, Measured results), copy-on-write reserve and release lists included, of which 102.6
       bits per prefix are in use at the end
     - ``pna_sid_lpm`` ``storage`` test
   * - hitless update
     - 64-command batch, no misroute, at most 2 % of lookup slots lost
     - met (README, Measured results). Updates use only bank cycles that lookups leave free.
     - top-level ``hitless`` test
   * - pool bank use
     - about 15.4 of 20 bank accesses per 10 cycles at 512 bytes and fan-in 8 (reviewed plan), with no
       input stall
     - a payload stream uses each bank once per cycle, and read-backs take the free cycles. At 512 bytes,
       fan-in 8 and full rate they were served in about 40 % of cycles, with a longest wait of 106 cycles.
     - ``pna_accum`` ``stream`` test

The completion path of a three-beat contribution (64 bytes of payload, H = 94) adds up as follows. Beat 0 is
accepted at cycle 0 and the last beat at cycle 2. The decision leaves at cycle 18 and the first accumulator
beat at 19. Data line 0 is the third accumulator beat (cycle 21) and is forwarded four cycles later (25),
and the first aggregate beat is on ``m_axis`` one cycle after that (26), which is 24 cycles after the last
beat. The path meets the target with no cycle to spare, and any added stage between beat 0 and the first
output beat breaks it. At 512 bytes the last beat arrives later, and the same path gives 17 cycles.

To gain that cycle, ``pna_accum`` drives the forwarded line straight from its write stage instead of from a
register. The path from the ALU's select stage through the forward into the emit buffer's write port is
therefore one of the paths to watch at synthesis.

The synthesis and layout of the engine, how they are run and their figures, are given in the README under
Synthesis and Layout.

Port paths
~~~~~~~~~~

A port of a unit should drive no RAM enable and no load enable of about 100 flops or more through logic,
because in layout such a path carries the port's 30 % budget and a buffer tree. Each unit was checked
with a Yosys script, with the RAMs as black boxes. For every unit but ``pna_parse`` and ``pna_csr`` the
script ran on a netlist mapped to single-bit gates, which also finds an enable split over many cells;
those two were checked with the earlier word-level script only. Every unit follows the rule except for
the RAM enables below, which cannot be taken off the ports without a cycle of latency or a change at the
unit's ports:

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Unit
     - Input
     - Reaches
   * - ``pna_ctx``
     - ``lkup_valid_i``, ``lkup_i``, ``qcmd_valid_i``, ``qcmd_i``; ``lpm_valid_i``
     - configuration RAM request and write enable; count RAM request and write enable
   * - ``pna_repl``
     - ``rpl_valid_i``, ``rpl_i``, ``local_aggregate_valid_i``; ``grp_rd_valid_i``; ``child_rd_valid_i``
     - request and write enable of both replica buffer banks; of both group entry tables; of the child
       table

In ``pna_emit`` the local aggregate's ready (``local_aggregate_ready_i``) no longer reaches the packer's 512-flop
carry register, because the carry is loaded from registered state and a waiting beat reads the line before
its own (see ``pna_emit`` above), with no added cycle and no change at the unit's ports. The forwarded
lines and read-back responses (``fwd_valid_i``, ``fwd_i``, ``readback_rsp_valid_i``, ``readback_rsp_i``) no longer
reach the next segment register ``da_q`` (128 flops), which takes Segment List[SL-1] out of the header
lines. Each of its bytes loads the write data in every cycle until the header line it comes from is
present, and then holds, as the header line 0 register does. That line is chosen by SL from the header
line 0 register, so the two byte enables (16 and 112 flops) are decoded from flops and the ports steer
only the byte select. The register is complete before beat 0 can be offered, because a header line is
written once per aggregate and Segment List[SL-1] lies inside the header, which is present once the
partial header line is in the carry. Both are assertions of ``pna_emit_store``. No cycle is added, and
every valid, ready and valid data word at the unit's ports is unchanged. Only ``m_axis_tdata_o`` and the
beat of ``local_aggregate_o`` can carry other bytes while their valid is low, because beat 0 sits on the packer's
output when no beat is offered.

``pna_credit`` has no such path left. The job service asks for the configuration word and for a batch
of the grant memory from flops only. A queue event that meets the take of its own queue cancels the job
inside the job service, and the grant memory drops the take's update one cycle later, when the event
reaches it, so the take changes no state. The credit packet is shown straight from its ring entry in the
cycle after the head leaves the ring and is copied into a holding register in that cycle. The entry
cannot be rewritten before the copy, because a new allocation writes it only at the end of that cycle.
``credit_packet_ready_i`` and the queue event therefore steer only flags. The return SID of the next ring entry
(128 flops) is loaded in every cycle that a child table read is out, so the response valid is not on its
enable either.

In ``pna_repl`` the child table's write buffer (``wb_q``) is loaded in every cycle that it is empty. The
group flags (``sel_q``, ``pending_q``, ``changed_q``) take a commit or a group write one cycle late from
flops, and in that cycle the flag of the group being read or written is taken with the update applied.
The paths that are left in the table all end on single-port RAM enables, and none of them can be moved
to flops without a cycle of latency or a change at the unit's ports:

- A Replicate or local aggregate beat is written into its bank in the cycle it is accepted. Writing it a
  cycle later needs a 512-bit stage and would check the bank against the copy engine's read of the next
  cycle, which is not known when the ready is given. ``rpl_ready_o`` and ``local_aggregate_ready_o`` would change.
- A decision read of the group table has fixed timing and takes the port from the write buffer in its
  own cycle. Nothing registered tells which cycles the decision path leaves free, so the buffer can be
  placed around the read only by its valid. Delaying the read would add a cycle to the decision.
- A return SID read and the buffered child write take turns on the child table. Deciding the turn from
  flops alone changes when ``child_rd_ready_o`` and ``child_wr_ready_o`` are asserted.

``pna_sid_lpm``, ``pna_acl`` and ``pna_tblmgr`` had such paths as well. They now follow the rule with the
same behavior at their ports and no added cycle. The same script on a netlist mapped to single-bit gates
finds no input port of these units at a RAM enable or at the enable of more than 75 flops:

- ``pna_sid_lpm`` keeps each root table half in its own RAM. Both halves read in every cycle that may
  carry a lookup (every cycle that does not follow one), and an update's root write reaches its RAM
  whether the lookup port grants it or not. A refused write is presented again with the same word in the
  next cycle. Outside the reset clear the half written is never the half of a lookup, which the trie's
  version assertions check, so the lookup port reaches only the root address mux and the update grant.
  Each node and leaf bank grants from its own predicted use, and the engines that never use the root
  table (rebuild, subtree builder, allocator) take a grant without it, which keeps the port off the
  allocator's 1,274 enables. The reclaim copy takes the live tag from a flop.
- ``pna_acl`` loads its command register in every idle cycle and selects the masks with a registered
  live tag. The waiting rules are cleared and the live mask is copied in the cycle of the reclaim answer,
  one cycle after the request, from the flop that makes the answer. A command taken in that cycle reads
  the masks one cycle later, after the copy.
- ``pna_tblmgr`` loads the header fields in every idle cycle, and each command word and child SID word
  in every cycle that the state and word index wait for it. A word loaded without a pop is overwritten
  when the word arrives.

An earlier check also listed ``live_ver_i`` of ``pna_sid_lpm`` at the leaf banks. That came from tracing
whole words, which joins the bits of the update address, and bit by bit it reached only the root table's
address. Below the limit, ``cmd_valid_i`` and
``reclaim_i`` of ``pna_sid_lpm`` still reach the walk's key registers (72 flops) and the update engine's
command registers (75 flops).

``pna_accum`` now follows the rule, and ``pna_ctx`` follows it except for two RAMs. Their wide registers
are loaded without the port's valid, in cycles that registered state picks:

- ``s1_q`` of ``pna_accum`` and the stage 1 registers of the lookup in ``pna_ctx`` are loaded in every
  cycle.
- The decision registers of ``pna_ctx`` are loaded in every cycle that the head of the join waits only for
  its SID result, and they are read only in the cycle after the decision fires.
- The command registers of ``pna_ctx`` (about 220 flops, which the check above did not list because Yosys
  split their enable) are loaded in every idle cycle of the command sequence.

Both pool banks of ``pna_accum`` read the read-back address in every cycle that no beat uses the bank, so
the request only decides whether the word is taken a cycle later. The pool banks now read in nearly every
cycle without a beat, not only for a read-back, which costs read power. None of these changes adds a cycle
to a latency or changes the behaviour at the ports of either unit.

The two RAMs of ``pna_ctx`` keep their port paths for these reasons:

- The configuration RAM has one port. A lookup reads it in the cycle it arrives, and the command sequence
  reads and writes it only in cycles without a lookup. A write enable from registered state alone would
  need the lookup's read a cycle later, which moves every record and every free cycle of the command
  sequence by one cycle, and so changes when commands finish and which descriptor a lookup sees next to a
  write. Reading in every cycle that a lookup may come would free the request, but the write enable would
  still carry ``lkup_valid_i`` to the same macros, so we kept the reads to the cycles that use them. A
  second port would remove both paths for more macro area.
- The count RAM is read in the cycle the decision fires. When the SID result comes last, the decision fires
  in the cycle it arrives, because the decision budget has no cycle to spare. The clearing walk of a queue command writes it in the other
  cycles. A read in every cycle that the head waits for its result would take those cycles from the walk,
  and the command would finish later. The write enable carries ``lpm_valid_i`` for the same reason.

Power has not been measured. Area has been measured only at synthesis, and the README gives it under
Synthesis.

Differences from the reviewed plan
----------------------------------

The plan that went through the design review was changed in these places, each for the reason given.

- **The ingress FIFO holds raw beats.** The plan wrote the payload realigned into the FIFO. We keep every
  beat raw (data, length, last, length error) and realign only the accumulator stream at release with one
  eight-way shifter over two beats. Pass-through and Replicate frames then leave exactly as they came, and
  the FIFO needs no second format.
- **Staging at release.** The emitter is reserved and the parent credit taken when the completing
  contribution leaves the FIFO, not at its decision (second review, case 1). Staging also requires the
  released slot to be the queue's next slot to send (second review, case 2).
- **Cut-through start rule.** Besides the good verdict and the lines of the first two output beats, a header
  of two full beats also waits for data line 0, and the verdict must be five cycles old unless every line
  is in.
- **Return SIDs from a per-queue base.** The plan copied a return-SID index into every producer context at
  open. Producer p of a queue uses child table entry ret_base + p, so the context word is 24 bits (expected
  seq and slot pointer) instead of 35, and open needs no copy.
- **Slot counts of 6 bits.** A complete slot writes its count back to 0. A stored count therefore stays
  below fanin and fits log2(MaxFanin) bits.
- **One in-flight count in pna_ctx.** The per-queue in-flight counts are replaced by one count of decided
  contributions still in the accumulator, taken when a drain starts. This saves 256 x 7 flops and relies on
  done events in decision order.
- **Activation hold after open and replay.** The queue stays closed until every lookup issued before its
  last state write has been decided, and the result waits for it (second review, case 3).
- **Versioned groups.** Group entries are held per version and switched at commit, and a Replicate frame
  keeps its group until its last copy (second review, case 5). A local aggregate takes the version live when
  its first beat enters the replica buffer and is counted in flight under it like a Replicate frame. The
  decision's group read carries a valid (``grp_rd_valid``), so one single-port table serves it and the
  replica buffer's own reads.
- **Replicate length limit.** A Replicate frame that states more than the replica buffer holds is dropped
  as a length mismatch, and one whose received length differs is discarded before any copy (second review,
  case 4).
- **Slot free after the start.** ``pna_emit`` frees a slot at the later of its last line in the buffer and
  the aggregate's start, so a dropped aggregate never frees its slot and never grants credits.
- **AggDropped on a late length error.** A staged aggregate dropped because its completing contribution
  failed the length check at ``tlast`` is counted in AggDropped too.
- **Emit buffer.** 34 lines in a 1R1W memory and header line 0 in flops, together the 35 lines of the
  largest aggregate. Read-back fetches all three header lines, and an unused third one is ignored.
- **Counters.** Three counter memories instead of two. Global counters are collected in 8-bit pending
  counts per id and folded into their memory round robin. The per-queue counters are split into an ingress
  memory (8 ids) and an egress memory (4 ids), with a four-entry event FIFO per source. A per-queue read
  waits for a cycle in which its memory has no event queued instead of taking an update's cycle.
- **ACL source in chunk tables.** The plan found the source in a trie that selected one of 512 source
  vectors. A trie node holds a bounded number of prefixes and each level has a fixed bank, so some sets of
  256 rules did not fit, and a delete could be refused for good (review of the ACL, R1). Eleven chunk
  tables hold any 256 rules in 262,144 bits, and an ``acl_add`` rewrites its bit column in every row
  instead.
