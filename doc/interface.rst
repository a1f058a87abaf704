Panaro-INA interface specification
==================================

Panaro-INA sits beside a switch pipeline. It takes every frame of its ingress stream, executes the Reduce
and Replicate behaviors of packet-carried collective programs (Collectives Are Network Programs, Sections 3
and 4), returns credits to producers, and passes every other frame through untouched. The fabric manager
configures it through AXI4-Lite by writing command descriptors into a command FIFO.

This document specifies what is seen at the ports and registers. It is the reference for the testbench and
for the transaction-level model.

Ports
-----

The top level is ``pna_top``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
   * - ``NumQueues``
     - 16 to 256
     - 256
   * - ``PoolLines`` (64-byte lines, power of two)
     - 256 to 4,096
     - 4,096
   * - ``MaxFanin``
     - 2 to 64
     - 64

Regressions run three builds: small (16, 256, 2), medium (64, 1,024, 16) and full (256, 4,096, 64).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 600 MHz clock, the only clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released through a two-flop synchronizer
   * - ``s_axis_tdata_i``
     - in
     - 512
     - ingress data, byte 0 of a beat is ``tdata[7:0]``
   * - ``s_axis_tkeep_i``
     - in
     - 64
     - all ones except on the last beat, where it is a contiguous low-order mask of at least one byte
   * - ``s_axis_tlast_i``
     - in
     - 1
     - last beat of a frame
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, out
     - 1, 1
     - AXI4-Stream handshake
   * - ``m_axis_tdata_o``, ``m_axis_tkeep_o``, ``m_axis_tlast_o``
     - out
     - 512, 64, 1
     - egress, same conventions
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1, 1
     - AXI4-Stream handshake
   * - ``s_axil_awaddr_i``, ``s_axil_araddr_i``
     - in
     - 12
     - AXI4-Lite byte addresses (no protection signals)
   * - ``s_axil_wdata_i``, ``s_axil_wstrb_i``
     - in
     - 32, 4
     - write data; a write with ``wstrb`` all zero changes nothing, any other strobe writes the whole register
   * - ``s_axil_*valid``, ``s_axil_*ready``, ``s_axil_bresp_o``, ``s_axil_rdata_o``, ``s_axil_rresp_o``
     -
     -
     - AXI4-Lite write address, write data, write response, read address and read data channels
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero

Frames are Ethernet II without FCS and without VLAN tags. Aggregates, replicas and credit packets leave
without gaps: once ``m_axis_tvalid_o`` rises on the first beat of such a frame it stays high until the last
beat. Pass-through frames follow the timing of their input and may have gaps.

Reset and initialization
------------------------

There is one clock domain, so there is one reset. While ``rst_ni`` is low, ``s_axis_tready_o``,
``m_axis_tvalid_o``, every AXI4-Lite ready and valid output and ``irq_o`` are low. Reset clears every table,
queue, counter and register, and the table version number returns to 0.

After reset the engine runs its initialization walk, which clears the state held in SRAM (statistics
counters, free lists and per-queue state). During the walk ``s_axis_tready_o`` and ``m_axis_tvalid_o`` stay
low and ``STATUS.INIT_BUSY`` reads 1. AXI4-Lite takes register accesses and command words while the walk
runs, but commands are executed only after the walk ends. At the end of the walk ``IRQ_STATUS.INIT_DONE`` is
set.

``rst_ni`` is released to the engine through a two-stage synchronizer, and the AXI4-Lite ready outputs are
registered. An access presented in any of the first three cycles after ``rst_ni`` rises is therefore taken
at the fourth rising edge of ``clk_i`` after the rise. Later, an access is taken at the second rising edge
after it is presented, provided the response to the previous access on its channel has been taken.

``rst_ni`` is the ``ARESETn`` of both streams. A frame cut by reset on ``m_axis`` is incomplete and the
egress neighbour must discard it, because it has seen no ``tlast``. The ingress neighbour is reset with the
engine and presents the first beat of a new frame after reset. The engine never continues a frame that
reset has cut.

Frame classification
--------------------

A frame is looked up when all of these hold:

- EtherType (bytes 12 and 13) is 0x86DD and the IPv6 version is 6;
- the IPv6 Next Header is 43 and the routing header's type is 4 (an SRH);
- the frame is longer than 64 bytes (at least two beats).

Every other frame passes through untouched, with no lookup and no check.

.. list-table:: Header offsets (frame bytes)
   :header-rows: 1

   * - Field
     - Bytes
   * - IPv6 payload length
     - 18 to 19
   * - IPv6 next header, hop limit
     - 20, 21
   * - source address (SA)
     - 22 to 37
   * - destination address (DA)
     - 38 to 53
   * - SRH next header, Hdr Ext Len, routing type
     - 54, 55, 56
   * - Segments Left (SL), Last Entry, flags
     - 57, 58, 59
   * - Tag
     - 60 to 61
   * - Segment List[i]
     - 62 + 16 i to 77 + 16 i

The SRH is 8 (Hdr Ext Len + 1) bytes long, and TLVs after the segment list are skipped. The header length is
H = 54 + SRH length, and the payload is every byte from H onwards. The stated frame length is
54 + IPv6 payload length.

A SID is LOC:FUNC (DA bits 127:64) followed by ARG (bits 63:0). The lookup finds the longest prefix of DA
bits 127:64 in the SID table. A frame with no match is transit traffic and passes through untouched, with no
check. A frame whose longest match is a LOCATOR entry is dropped as an unmatched SID. A match on REDUCE,
REPLICATE or CREDIT runs that behavior.

.. list-table:: ARG layouts (from DA bit 63 down)
   :header-rows: 1

   * - Behavior
     - Fields
   * - REDUCE
     - qid = DA[63:56], pid = DA[55:50], seq = DA[49:34]
   * - REPLICATE
     - gid = DA[63:56]
   * - CREDIT
     - qid = DA[63:56]
   * - LOCATOR
     - none

ARG bits below the layout are ignored.

Checks and errors
-----------------

A frame that hits a local SID must have a well-formed SRH. It is malformed when any of these holds:

- Last Entry is above 7, or SL is above Last Entry;
- the SRH is shorter than 8 + 16 (Last Entry + 1) bytes;
- H is above 192 bytes, or the IPv6 payload length is below the SRH length;
- the frame is shorter than H bytes;
- for REDUCE and CREDIT, DA differs from Segment List[SL];
- for REDUCE, SL is 0.

REPLICATE skips the DA check, because a replica keeps the SL of the Replicate that made it.

Checks run in a fixed order and the first failure decides the class. Every error drops the frame and is
counted globally, and per queue where the queue is known and the class has a per-queue counter.

.. list-table:: REDUCE checks, in order
   :header-rows: 1

   * - Check
     - Class
     - Latches the queue
   * - malformed SRH
     - malformed SRH
     - no
   * - qid at or above ``NumQueues``
     - ACL deny (no queue counter)
     - no
   * - no live ACL rule matches, or the first matching rule denies
     - ACL deny
     - no
   * - queue closed
     - inactive queue
     - no
   * - pid at or above the queue's fanin
     - ACL deny
     - no
   * - queue latched or draining
     - inactive queue
     - no
   * - SRH Tag differs from the queue's epoch
     - stale epoch
     - no
   * - stated payload length (IPv6 payload length minus SRH length) differs from the queue's ``bytes``
     - length mismatch
     - yes
   * - seq differs from the producer's expected seq
     - sequence gap or repeat
     - yes
   * - (G - seq) mod 2\ :sup:`16` is 0, where G is the queue's granted count
     - contribution without credit
     - yes
   * - at ``tlast``, the received frame length differs from the stated frame length
     - length mismatch
     - yes, and the slot is never emitted

A late length error of an accepted contribution latches its queue at most 21 cycles after the frame's last
beat is accepted on ``s_axis``, even while the output holds the frame in the ingress FIFO. Every frame
decided after that point, CREDIT frames included, sees the queue latched.

.. list-table:: CREDIT checks, in order
   :header-rows: 1

   * - Check
     - Class
   * - malformed SRH
     - malformed SRH
   * - qid at or above ``NumQueues``
     - ACL deny
   * - queue closed, latched or draining
     - inactive queue
   * - the queue's destination is not ``up``
     - ACL deny
   * - SRH Tag differs from the queue's epoch
     - stale epoch
   * - SA bits 127:64 outside the queue's ``up`` prefix
     - ACL deny
   * - stated payload length is not 16
     - length mismatch
   * - at ``tlast``, received length differs from stated length
     - length mismatch
   * - record qid differs from the ARG qid, or record epoch differs from the SRH Tag
     - stale epoch

The checks down to the stated payload length are made at the frame's decision, so the record epoch is
compared with the Tag that the decision found live. A record that passes every check is accepted and counted
in CreditIn.

A CREDIT frame never latches its queue. A LOCATOR match is an unmatched SID whatever its SRH holds, because
no structure check runs for it.

.. list-table:: REPLICATE checks, in order
   :header-rows: 1

   * - Check
     - Class
   * - malformed SRH (without the DA check, SL 0 allowed)
     - malformed SRH
   * - the group is empty in the frame's table version
     - unmatched SID
   * - stated frame length above 32,768 bytes (the replica buffer)
     - length mismatch
   * - at ``tlast``, received length differs from stated length
     - length mismatch, discarded before any copy is sent

Reduction
---------

``queue_open`` fixes a queue's descriptor: fanin (1 to 64), slots (2 to 256), bytes (64 to 2,048 in steps of
64), op, type, epoch, destination, credit_batch and the placement of its lines, producer contexts, guard
entries and return SIDs. Producer p keeps an expected seq and a slot pointer, both 0 at open.

An accepted contribution lands in the slot that its producer's pointer names and is combined into it by the
queue's operation. The slot's arrival count grows by one, the pointer advances to (pointer + 1) mod slots, and
the expected seq advances to (seq + 1) mod 2\ :sup:`16`. The arrival that brings the count to fanin
completes the slot. The slot then emits one aggregate and is freed. Every producer contributes in slot
order, so the slots of one queue complete, and emit, in slot order.

The payload is ``bytes`` long. Data line k of a slot holds payload bytes 64k to 64k + 63. Lanes are
big-endian: the first byte of a lane is its most significant byte. 32-bit types have sixteen lanes per line and
16-bit types have thirty-two.

.. list-table:: Operations
   :header-rows: 1

   * - Op
     - Result per lane
   * - SUM, wrapping
     - sum of all contributions modulo 2\ :sup:`32` (or 2\ :sup:`16`)
   * - SUM, saturating
     - the exact sum of all contributions, clamped to the type's range
   * - MIN, MAX
     - minimum or maximum, signed for S32 and S16, unsigned for U32 and U16
   * - AND, OR, XOR
     - bitwise over all contributions

Every result is bit-exact in any arrival order. A saturating sum is not clamped step by step: a signed lane
that overflows and comes back gives the exact sum. Saturation is legal with SUM only.

The aggregate is the completing contribution's frame with two changes in its header: SL is decremented, and
DA is set to Segment List[SL - 1], the new active segment. Every other header byte is unchanged, and the
payload is the result. The aggregate has the same length as the contributions.

A complete slot is eligible to emit when its queue is open and not latched and:

- destination ``up``: the queue holds a parent credit, and one is used per aggregate;
- destination ``local``: the replica buffer has space for the aggregate;
- destination sink: always.

A ``local`` aggregate does not leave on ``m_axis``. It enters the replica buffer and is replicated to group
``local_gid``, as a REPLICATE frame would be.

The emitter holds one aggregate at a time. An aggregate whose slot completes while the emit buffer is busy
waits in the pool and is read back once the buffer is free, so a run of completions, of one queue or of
several, leaves at about the rate below.

.. list-table:: Cycles per aggregate at fan-in 1 and ``credit_batch`` 1, with the output always ready and parent credits held (``make test-top``, test ``agg_rate``)
   :header-rows: 1

   * - Destination
     - 64-byte payloads
     - 512-byte payloads
   * - sink or ``up``
     - 15.6
     - 29.8
   * - ``local``, one child
     - 18.3
     - 32.1

Credits
-------

Credits are receiver-driven (Collectives Are Network Programs, Section 4.2). A producer holds ``slots``
credits at open and at every replay, and sends only while it holds one. The engine tracks, per queue, G (the
credits granted to each producer, ``slots`` at open) and a pending count (0 at open).

- Every freed slot adds one to pending.
- When pending reaches credit_batch, pending drops by credit_batch, G grows by credit_batch, and the engine
  sends one credit packet to each producer p = 0 to fanin - 1, in that order, with count credit_batch, to the
  SID held in child table entry ``ret_base + p``.
- No credit packet is sent at open or replay.

A slot is freed once its aggregate has started, on ``m_axis`` or into the replica buffer, and every line of
the aggregate is in the emit buffer, so a slot's credit packet never leaves before its aggregate starts. An
aggregate that is dropped before it starts, because its queue latched, closed or replayed, never frees its
slot and grants no credit. A latch cancels no credit packet: packets that are already due are sent, and a
replay or close cancels those still waiting.

A contribution is accepted only if G minus its seq is above zero (modulo 2\ :sup:`16`). For every producer,
credits granted minus credits used equals the free slots ahead of it.

Parent credits start at ``up_credits`` at open and at replay. Each ``up`` aggregate takes one when it is
staged for output. An accepted credit packet from the parent adds its count, saturating at 65,535.

.. list-table:: Credit packet (94 bytes, two beats)
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 13
     - ``ETH_DST``, ``ETH_SRC``, EtherType 0x86DD
   * - 14 to 53
     - IPv6: version 6, traffic class 0, flow label 0, payload length 40, next header 43, hop limit
       ``HOP_LIMIT``, SA ``SRC_ADDR``, DA the return SID
   * - 54 to 77
     - SRH: next header 59, Hdr Ext Len 2, routing type 4, SL 0, Last Entry 0, flags 0, Tag the queue's epoch,
       Segment List[0] the return SID
   * - 78 to 93
     - record, big-endian: qid (16 bits), epoch (16 bits), count (32 bits), 8 zero bytes

A credit packet carries ``ETH_DST``, ``ETH_SRC``, ``SRC_ADDR`` and ``HOP_LIMIT`` as they stand when its first
beat enters the emitter's two-beat output stage.

Producer ACL
------------

The ACL classifies every REDUCE contribution by its source. It holds 256 rules, and the rule index is the
priority (rule 0 is the highest). A rule has a source prefix of 0 to 64 bits over SA bits 127:64, a qid range,
a pid range and an action, permit or deny. A rule matches a contribution when SA bits 127:64 lie in the source
prefix, the ARG qid lies in the qid range and the ARG pid lies in the pid range, both ranges inclusive. The
first matching rule that is live in the contribution's table version decides. A contribution that no live
rule matches is denied, so a block with no rules denies every contribution. The pid check against the
queue's fanin is applied as well, so a pid at or above the fanin is denied whatever the rules say.

A denied contribution is dropped and counted in ErrAclDeny, globally and for its queue. CREDIT and REPLICATE
frames are not classified by the ACL.

``acl_add`` and ``acl_del`` change the pending version, like ``sid_add`` and ``sid_del``. A rule added in a
batch is invisible to lookups until ``commit``, and a rule deleted in a batch stays live for every frame
looked up before the ``commit``. A rule index is free when it is neither live nor pending, and an index whose
rule was deleted becomes free again only when the ``commit`` that follows the delete has posted its result.
``acl_add`` to an index that is not free is rejected with INDEX_BUSY, so a rule cannot be changed in place.
A rule is moved by adding the new rule at a free index and deleting the old index in the same batch, and
every contribution then sees exactly one of the two. ``acl_del`` of an index that holds no rule in the pending
version is rejected with NOT_FOUND. A rule added and deleted in the same batch is never live.

The source prefix is matched in eleven vector tables, one for each chunk of SA bits 127:64: ten chunks of
six bits from bit 127 down, then one of four bits (67:64). In the table of a chunk, entry v has the bit of
rule r set when v agrees with the rule's source prefix in every bit of the chunk that the prefix covers.
A chunk that the prefix does not reach has the rule's bit set in all its entries, and a /0 rule has it set
everywhere. The source of a contribution matches rule r when the eleven entries that its address selects
all have bit r set. The qid table (256 entries) and the pid table (64 entries) work the same way for the
ranges.

Any 256 rules fit, whatever their source prefixes, so ``acl_add`` and ``acl_del`` are never refused for lack
of room. An ``acl_add`` writes its rule's bit into every entry of the thirteen tables, setting it inside the
rule's prefix and ranges and clearing it elsewhere, and so does not depend on what an earlier rule at that
index left behind. The tables are single-port, so each entry is read and written back in cycles that
lookups leave free. An ``acl_add`` takes 514 cycles of the ACL's update engine without lookups and 1,026
with a lookup every two cycles. ``acl_del`` changes only the pending rule-live mask and takes at most 2
cycles there. The command decode and the posting of the result add a few cycles at the ports.

Replication
-----------

The group table has 256 groups, each a child base and a count of 0 to 64, per table version. The child table
holds 2,048 SIDs. A REPLICATE frame reads its group entry in the table version that was live at its lookup, and
keeps that entry until its last copy. It is copied once per child, for i = 0 to count - 1 in order, and each
copy is the input frame with DA set to child ``base + i``. SL is not changed, because the branch continues at
the child SID.

A Replicate frame that does not fit in the 32 KB replica buffer waits at the head of the output buffer (see
Input backpressure) until space frees, and the input is back-pressured once that buffer is full.

``group_set`` writes its children in place and writes the group entry into the pending version. ``commit``
makes the entry live. The fabric manager must write new children only into entries that no live group
version and no open queue's return SIDs refer to. The entries of an old version can be reused once the commit
that replaced it has returned its result.

The aggregate of a ``local`` queue takes the group entry of the table version that is live when its first
beat is written into the replica buffer, keeps that entry until its last copy, and counts as a frame of that
version in flight from that cycle until its last copy has been sent. Every such aggregate therefore reaches
exactly the children of one version. An aggregate has started to enter the replica buffer once its first
beat is offered to it, which can be many cycles before the beat is written while a Replicate frame holds the
buffer. From then on it is always written whole and copied to every child, even if its queue is
replayed, latched or closed meanwhile, because the slot was complete, and a replay or close of its queue
waits until it is written. A ``local`` aggregate that is staged but not yet offered is dropped like a staged
``up`` aggregate (counted in AggDropped), and the replica space reserved for it is returned. An aggregate
whose group is empty in its version is counted in LocalAgg and sends no copy, and no error is counted.

Output ordering
---------------

At each frame boundary the output starts the first ready frame in priority order: credit packets,
aggregates, replicas, pass-through frames. A credit packet is ready once its job has built it. An aggregate
read back from the pool is ready once all its lines are in the emit buffer, and one that becomes ready in
the cycle in which a replica or pass-through frame starts goes after that frame, so frames of later classes
can leave ahead of a complete aggregate.

Within a class, frames leave in these orders:

- Pass-through frames keep their relative order.
- Aggregates of one queue leave in slot order.
- Credit packets to one producer leave in grant order.
- Replicas of one frame leave in child order.

The order across queues is free.

Input backpressure
------------------

After the initialization walk the input takes one beat per cycle. Neither a table update nor the state of a
queue holds it:

- A looked-up frame has at least two beats, so lookups come at most every other cycle, which is the lookup
  cadence. A frame that is not looked up takes no lookup slot.
- Table updates use only the lookup slots that frames leave idle.
- Every frame waits in the 32-beat ingress FIFO, in arrival order, until its decision. The decision is due
  at most 18 cycles after the frame's beat 0 is accepted, or 5 cycles after its header's last beat is
  accepted, whichever is later. The FIFO covers this at full rate.
- Contributions, CREDIT frames and dropped frames then leave the FIFO at one beat per cycle and never wait.

Pass-through and Replicate frames leave the ingress FIFO, in arrival order, into an output buffer. It holds at
most 34 beats: 32 in its RAM and two in the skid behind it. Frames leave the buffer in release order, one head
at a time, and a frame behind a waiting head waits too:

- A pass-through frame at the head waits for the output arbiter, which starts it only when no credit
  packet, aggregate or replica is ready (see Output ordering) and sends it as ``m_axis_tready_i`` allows.
- A Replicate frame at the head waits for the replica buffer, which takes it once it has room for the whole
  frame, has one of its 32 frame records free, and is not writing a ``local`` aggregate. When a frame and an
  aggregate both wait, they take turns. Its first beat is taken one cycle after it is offered, or later
  while a copy reads the bank that the beat goes to, and its other beats at one per cycle, each delayed by
  one cycle when a copy is read from the same bank of the replica buffer in that cycle.

While the buffer has room, a waiting frame does not hold the frames behind it in the ingress FIFO, so
contributions, CREDIT frames and dropped frames keep leaving the FIFO, and pass-through and Replicate frames
queue up behind the head.

The input is held only when the buffer's RAM is full. After the walk, ``s_axis_tready_o`` is low only in a
cycle in which, or within two cycles after which, 32 beats of pass-through and Replicate frames wait in the
RAM. At the ports this means that at least 32 beats of pass-through and Replicate frames have been accepted
and have not yet left. A pass-through beat leaves by appearing on ``m_axis``, and a Replicate frame by its
first copy or by its discard at a failed length check. The input therefore stalls only when the output, or
the replica buffer, cannot keep up with the pass-through and Replicate frames together with the credit
packets, aggregates and replicas that go ahead of them.

Commands
--------

The fabric manager writes a command as a sequence of 32-bit words to ``CMD_FIFO``. The first word is the
header.

.. list-table:: Command header
   :header-rows: 1

   * - Bits
     - Field
   * - 31:28
     - opcode
   * - 27:16
     - length in words, including the header
   * - 15:0
     - tag, returned in the result

.. list-table:: Command descriptors
   :header-rows: 1

   * - Opcode
     - Command
     - Length
     - Words after the header
   * - 1
     - ``sid_add``
     - 5
     - w1 prefix bits 127:96; w2 prefix bits 95:64; w3 [6:0] prefix length (16 to 64), [9:8] behavior
       (0 REDUCE, 1 REPLICATE, 2 CREDIT, 3 LOCATOR); w4 ARG layout, field widths from ARG bit 63 down in
       [7:0], [15:8], [23:16], [31:24], 0 for none
   * - 2
     - ``sid_del``
     - 4
     - w1, w2 prefix; w3 [6:0] prefix length
   * - 3
     - ``acl_add``
     - 5
     - w1 [7:0] rule index, [8] permit (1) or deny (0), [22:16] source prefix length (0 to 64); w2 source
       prefix bits 127:96; w3 source prefix bits 95:64; w4 [7:0] qid low, [15:8] qid high, [23:16] pid low,
       [31:24] pid high
   * - 4
     - ``acl_del``
     - 2
     - w1 [7:0] rule index
   * - 5
     - ``queue_open``
     - 10
     - w1 [7:0] qid, [14:8] fanin, [24:16] slots; w2 [5:0] bytes/64, [10:8] op (0 SUM, 1 MIN, 2 MAX, 3 AND,
       4 OR, 5 XOR), [13:12] type (0 S32, 1 U32, 2 S16, 3 U16), [14] saturate, [31:16] epoch; w3 [1:0]
       destination (0 sink, 1 up, 2 local), [15:8] credit_batch, [31:16] up_credits; w4 [11:0] line base,
       [27:16] producer context base; w5 [9:0] guard base, [26:16] return SID base; w6 [7:0] local_gid;
       w7 up prefix bits 127:96; w8 up prefix bits 95:64; w9 [6:0] up prefix length
   * - 6
     - ``queue_close``
     - 2
     - w1 [7:0] qid
   * - 7
     - ``queue_replay``
     - 2
     - w1 [7:0] qid, [31:16] new epoch
   * - 8
     - ``group_set``
     - 2 + 4 count
     - w1 [7:0] gid, [14:8] count (0 to 64), [26:16] child base; then four words per child, SID bits 127:96
       first
   * - 9
     - ``commit``
     - 1
     - none
   * - 10
     - ``stat_read``
     - 2
     - w1 [7:0] qid, [12:8] counter id, [16] global (1 reads the global counter and ignores qid)

Bits of a command word outside the fields of the two tables above are ignored.

The ARG layouts accepted by ``sid_add`` are REDUCE (8, 6, 16, 0), REPLICATE (8, 0, 0, 0), CREDIT (8, 0, 0, 0)
and LOCATOR (0, 0, 0, 0).

The queue's lines are placed by the fabric manager, contiguous from the line base: each slot has three
header lines and then bytes/64 data lines. The engine checks the bounds of every placement but not overlap
between queues. A signed saturating queue takes one guard entry per data line from its guard base. Producer
p of the queue uses context ``ctx base + p`` and return SID ``return SID base + p``.

Every command posts exactly one result, in command order. A command takes exactly as many words from the FIFO
as its length field gives, header included, whatever its status, and a length of 0 takes the header alone.
After a command with a wrong length, the next word taken is therefore read as a header. A rejected command
changes no state and sets ``IRQ_STATUS.REJECT``. A command that fails several checks gets the first of
BAD_OPCODE, BAD_LENGTH, BAD_PARAM and BAD_ARG, and only then a status of the table or queue it acts on
(DUPLICATE before TABLE_FULL for ``sid_add``). Commands run one at a time, so a queue command written after a
batch of ``acl_add`` waits for the whole batch (1,026 cycles for each add under full lookup load). The fabric
manager should write urgent queue commands first.

.. list-table:: Result status
   :header-rows: 1

   * - Code
     - Status
     - Given when
   * - 0
     - OK
     -
   * - 1
     - BAD_OPCODE
     - unknown opcode
   * - 2
     - BAD_LENGTH
     - the length field differs from the opcode's length
   * - 3
     - BAD_PARAM
     - a field out of range (below)
   * - 4
     - TABLE_FULL
     - ``sid_add`` with 4,096 prefixes present or no free node; ``sid_add`` or ``sid_del`` when the list of
       nodes waiting for reclaim is full or the copy-on-write path finds no free node (nothing is changed, and
       the command can be retried after a ``commit``)
   * - 5
     - DUPLICATE
     - ``sid_add`` of a prefix and length present in the pending version
   * - 6
     - NOT_FOUND
     - ``sid_del`` of a prefix not present in the pending version; ``acl_del`` of an index with no rule in the
       pending version
   * - 7
     - BAD_ARG
     - ``sid_add`` with an ARG layout other than its behavior's
   * - 8
     - QUEUE_BUSY
     - ``queue_open`` of a queue that is open, latched or draining included
   * - 9
     - QUEUE_CLOSED
     - ``queue_close`` or ``queue_replay`` of a closed queue
   * - 10
     - INDEX_BUSY
     - ``acl_add`` to a rule index that is not free

BAD_PARAM covers these fields:

- ``sid_add``, ``sid_del``: prefix length outside 16 to 64, or prefix bits below the length not zero;
- ``queue_open``: qid at or above ``NumQueues``; fanin outside 1 to ``MaxFanin``; slots outside 2 to 256;
  bytes/64 outside 1 to 32; op above 5; saturate with an op other than SUM; destination above 2;
  credit_batch outside 1 to slots/2; line base not a multiple of 4; line base + slots (3 + bytes/64) above
  ``PoolLines``; producer context base + fanin above 4,096; return SID base + fanin above 2,048; for signed
  saturating types, guard base + slots (bytes/64) above 1,024; up prefix length above 64 (bits of the up
  prefix below its length are ignored);
- ``acl_add``: source prefix length above 64, source prefix bits below the length not zero, qid low above
  qid high, pid low above pid high, or pid high above 63;
- ``queue_close``, ``queue_replay``: qid at or above ``NumQueues``;
- ``queue_replay``: the new epoch equals the queue's current epoch (checked only for an open queue, so a
  closed queue still gives QUEUE_CLOSED);
- ``group_set``: child base + count above 2,048, or count above 64;
- ``stat_read``: counter id above 17, a per-queue read of an id with no per-queue counter, or qid at or above
  ``NumQueues``.

The result data is the new version number for an accepted ``commit`` and the counter value for an accepted
``stat_read``. It is 0 for every other result, rejected commands included. A result for an unknown opcode
carries the opcode as written.

Tables and versions
-------------------

``sid_add``, ``sid_del``, ``acl_add``, ``acl_del`` and ``group_set`` change the pending version of the tables.
Lookups use the live version until ``commit``. Every looked-up frame is tagged with the version live when its
lookup is issued, and its SID result, ACL result and group entry come from that version only.

``commit`` makes the pending version live in one cycle for every lookup issued after it. It then waits until
every frame looked up under the previous version, and every ``local`` aggregate that took the previous
version's group entry, has left the engine (dropped, consumed into a slot, passed through, taken in as a
credit, or its last replica sent). A pass-through frame has passed through, and a replica has been sent,
once its last beat has been taken on ``m_axis``, so a commit waits as long as such a frame waits for the
output. The commit then reclaims the old version's nodes and source prefixes, frees the indices of the rules
deleted in the batch, and posts its result with the new version number. The version number is 0 after reset,
and each commit returns the previous number plus one, modulo 2\ :sup:`32`. ``VERSION`` gives the live
number, so it takes the new number when the commit makes the pending version live, before the drain. A
``VERSION`` read taken after a ``STATUS`` read that showed ``COMMIT_BUSY`` for the commit returns the new
number. ``COMMIT_BUSY`` is set from the cycle in which the commit makes the pending version live until its
result is posted, and a commit that still waits behind earlier commands does not set it. Commands after a
commit wait until its result is posted, so at most two versions are live.

Queue commands are not versioned: they take effect in command order.

The SID table holds at most 4,096 prefixes. Each level of its trie has a node bank of fixed depth, so a SID
plan can meet TABLE_FULL with fewer prefixes present. Any set of up to 49 prefixes from /40 to /64 is held
when it is built by inserts into an empty table, whatever its locators, the order of the inserts and the
size of the batches. The bound is set by the 64-word node banks of levels 2, 3, 4 and 11:

- the children of a node sit in one block whose size is a power of two, and inserts leave 8 words of a
  64-word bank for deletes;
- a child node exists only where one branch of its parent holds three prefixes, because a branch keeps up
  to two prefixes as leaves, so a child block of 17 words (16 children and the parent's internal word)
  takes 49 prefixes and occupies a 32-word block;
- an insert below that node in a later batch copies the block, which takes 32 more words until the commit
  has drained the old version, and only 24 remain above the reserve.

The 50th insert can therefore be refused. The bank of level-11 internal words gives the next bound. It has
32 words, inserts leave 4 of them for deletes, and a word is needed only by a level-11 node that holds a
prefix of /59 to /63. An insert that changes the internal word of a node built in an earlier batch takes one
more word until the commit has drained the old version, so 15 new nodes (45 prefixes) followed, in the next
batch, by one insert into each of 14 of them can have the 59th insert refused. We measured these plans under
256 random /40 locators in one /24 block, committed every 64 commands:

.. list-table::
   :header-rows: 1

   * - Plan
     - Prefixes held at the first TABLE_FULL
     - Bank that ran out
   * - 4,096 random prefixes of /40 to /64 (the storage benchmark)
     - 4,096, none refused
     -
   * - 4,096 random /64 prefixes
     - 3,644
     - leaf banks (5,684 of 5,760 words at the peak)
   * - the 256 locators, then random /40 prefixes anywhere in the /24 block
     - 1,913
     - level-6 nodes (652 of 704 words at the peak)
   * - level-11 nodes, each of a /60 and two /64 under one level-10 branch
     - 86
     - level-11 internal words
   * - 15 such nodes, then one /61 into each of them in the next batch
     - 58
     - level-11 internal words
   * - a level-10 node with 16 children of three /64 each and a /56, then one /64 below it in the next batch
     - 49
     - level-11 nodes
   * - a level-1 node with 17 children of three /40 each, then one /40 below it in the next batch
     - 51
     - level-2 nodes

Close, replay and open
----------------------

``queue_close`` and ``queue_replay`` make the queue inactive at once: contributions decided after that point
are dropped as inactive. The engine then waits until every contribution of the queue that was decided before
that point has left the accumulator, and until no aggregate of the queue is on ``m_axis``. An aggregate is on
``m_axis`` from its first beat until its last beat has been taken, and a ``local`` aggregate until the
replica buffer has taken its last beat. An aggregate that is staged but has not started is dropped. While
the engine waits, the queue is draining, not closed, so the checks of a REDUCE frame take a pid at or above
the fan-in as ACL deny (REDUCE checks above). Then:

- ``queue_replay`` discards the queue's complete but unsent slots, cancels its pending credit packets, clears
  its slot counts and producer contexts, sets G to slots, pending to 0, the parent credits to up_credits and
  the epoch to the new value, and reopens the queue;
- ``queue_close`` does the same clearing and leaves the queue closed.

The result is posted after the drain. After a replay or an open, a contribution whose lookup was issued
before the queue's state was written is dropped as inactive or stale, never combined.

A CREDIT frame decided before the command is accepted, even when its record reaches the parent credits
after the command has taken effect. Its count goes to the incarnation that the command ended, so the
parent credits of the new epoch still start at ``up_credits``. A CREDIT frame decided after that point is
dropped as inactive or stale.

``queue_open`` initializes every per-queue structure that it uses: slot counts, producer contexts, emission
and credit state. It is rejected while the queue is open.

One epoch number is used by a whole reduction tree. The fabric manager replays top-down: the root first, then
its children, then the producers restart at seq 0 with ``slots`` credits at the new epoch. The protocol
models (``make model``) fixed three rules for the fabric manager and the producers:

- a replay must use an epoch that differs from the queue's current one, because a contribution of the old
  epoch still in flight would otherwise be taken as the new epoch's; the engine rejects such a replay with
  BAD_PARAM and changes nothing;
- producers restart only after the result of the last ``queue_replay`` of the tree has been read, because a
  contribution that arrives while its queue drains is dropped as inactive or stale;
- a producer discards a credit packet whose epoch (Tag and record) differs from its current epoch, because
  credit packets of a cancelled job that were already on their way are still sent and carry the old epoch.

The engine compares a replay's epoch with the current one only. Two more rules for the fabric manager follow
from the same hazard, because the engine cannot see frames still on the fabric:

- a ``queue_open`` after a ``queue_close`` must use an epoch that the closed queue's frames do not carry,
  because a contribution or a parent credit of the closed incarnation that arrives after the reopen would
  otherwise pass the epoch check;
- an epoch must not be used again for a queue while frames of its earlier use may still be in flight (a
  replay from epoch 1 to 2 and back to 1, for example).

The engine discards a ``slot_free`` of a queue in the cycle its replay or close takes effect, and issues no
credit packet of the new epoch before the first new-epoch slot is freed.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - [31:8] 0x504E41 ("PNA"), [7:4] release major, [3:0] release minor. Release 1.0 reads 0x504E4110
   * - 0x004
     - ``PARAM``
     - RO
     - [8:0] NumQueues, [12:9] log2(PoolLines), [19:13] MaxFanin
   * - 0x008
     - ``STATUS``
     - RO
     - [0] INIT_BUSY, [1] COMMIT_BUSY, [2] RESULT_VALID, [3] CMD_FULL
   * - 0x00C
     - ``CMD_FIFO``
     - WO
     - push one command word into the 512-word FIFO
   * - 0x010
     - ``CMD_SPACE``
     - RO
     - free words in the command FIFO
   * - 0x014
     - ``RES_HDR``
     - RO, pops
     - [31] valid, [27:24] opcode, [23:16] status, [15:0] tag; a read pops the oldest result and latches its
       data into ``RES_DATA0`` and ``RES_DATA1``; an empty FIFO reads as 0
   * - 0x018
     - ``RES_DATA0``
     - RO
     - data bits 31:0 of the last popped result
   * - 0x01C
     - ``RES_DATA1``
     - RO
     - data bits 63:32
   * - 0x020
     - ``RES_COUNT``
     - RO
     - results waiting (the FIFO holds 32)
   * - 0x024
     - ``IRQ_STATUS``
     - RW1C
     - [0] RESULT, [1] REJECT, [2] CMD_OVERFLOW, [3] LATCH, [4] INIT_DONE
   * - 0x028
     - ``IRQ_ENABLE``
     - RW
     - same bits, reset 0
   * - 0x02C
     - ``VERSION``
     - RO
     - live table version number
   * - 0x030 to 0x03C
     - ``SRC_ADDR0`` to ``SRC_ADDR3``
     - RW
     - engine source address for credit packets, 0x030 holds bits 127:96
   * - 0x040, 0x044
     - ``ETH_DST_HI``, ``ETH_DST_LO``
     - RW
     - destination MAC bits 47:16 and 15:0
   * - 0x048, 0x04C
     - ``ETH_SRC_HI``, ``ETH_SRC_LO``
     - RW
     - source MAC bits 47:16 and 15:0
   * - 0x050
     - ``HOP_LIMIT``
     - RW
     - [7:0], reset 64
   * - 0x054
     - ``SCRATCH``
     - RW
     - reset 0

Every access is to a whole 32-bit word. Address bits 1:0 are ignored, so an address that is not a multiple of
4 reaches the register at the word that contains it. Bits that a register does not define read as 0 and ignore
writes. Unmapped addresses read as 0 and ignore writes. A write to a read-only register (``RES_HDR`` included)
changes nothing, and a read of ``CMD_FIFO`` returns 0 and changes nothing. Every access gets an OKAY response
except a ``CMD_FIFO`` write with a strobe set that finds the FIFO full, which is dropped with SLVERR. DECERR
is never given. When the result FIFO is full, commands stop executing until software pops a result.

A bit of ``IRQ_STATUS`` is set by its event and cleared by a write of 1, and a write of 0 leaves it
unchanged.

.. list-table:: Interrupt events
   :header-rows: 1

   * - Bit
     - Set in the cycle that
   * - RESULT
     - a result enters the result FIFO
   * - REJECT
     - a result with a status other than OK enters the result FIFO
   * - CMD_OVERFLOW
     - a ``CMD_FIFO`` word is dropped because the FIFO is full
   * - LATCH
     - a queue latches
   * - INIT_DONE
     - the initialization walk ends (once after each reset)

RESULT marks each posted result and is not the level of ``STATUS.RESULT_VALID``, so results still waiting
when it is cleared do not set it again. Software therefore clears RESULT before it reads ``RES_HDR`` until
valid is 0.

Counters
--------

Counters are 48 bits wide, cleared by reset only (not by ``queue_open`` or ``queue_replay``), and read with
``stat_read``, which returns the count in result data bits 47:0 with bits 63:48 zero. A counter wraps to 0
after 2\ :sup:`48` - 1 and never saturates. Every id has a global counter, and the ids marked Q also have one
counter per queue. A contribution that passes its decision and then fails the length check at ``tlast`` counts
in both ContribOk and ErrLength. A Replicate frame counts in ReplFrames when it enters the replica buffer, and
also in ErrLength if it is then discarded at ``tlast``. ReplicaSent counts every copy on ``m_axis``, including
the copies of ``local`` aggregates. The counters of frames sent (PassThrough, AggSent, ReplicaSent and
CreditSent) count a frame when its last beat enters the emitter's two-beat output stage, so a read can include
up to two frames whose last beat has not yet been taken on ``m_axis``.

No event is ever lost. A per-queue ``stat_read`` therefore waits while per-queue events of its direction
(ingress ids or egress ids, see the table) are still being counted. The counters take one such event per
cycle in each direction, and the engine can raise them that fast for as long as the traffic lasts, for
example with a run of 2-beat contributions that pass their decisions and fail the length check at
``tlast``. During such a run the read, and every command behind it, waits until the run ends. A global
``stat_read`` never waits. The egress ids are LocalAgg, AggSent, CreditSent and AggDropped, and the other
ids marked Q are ingress ids.

ContribOk and the errors found at the decision count at the frame's decision. A length error found at
``tlast`` counts when the frame's last beat leaves the ingress FIFO, and CreditIn and a credit record's
ErrStale count once the record has been checked, a few cycles after that. While the output holds the FIFO,
these counts can come long after the queue has latched.

.. list-table::
   :header-rows: 1

   * - Id
     - Counter
     - Q
     - Counts
   * - 0
     - FramesIn
     -
     - every frame, at its first beat
   * - 1
     - LocalAgg
     - Q
     - aggregates written into the replica buffer
   * - 2
     - PassThrough
     -
     - pass-through frames sent
   * - 3
     - ContribOk
     - Q
     - accepted contributions
   * - 4
     - AggSent
     - Q
     - aggregates sent on ``m_axis``
   * - 5
     - ReplicaSent
     -
     - replicas sent
   * - 6
     - CreditSent
     - Q
     - credit packets sent
   * - 7
     - CreditIn
     - Q
     - accepted credit records
   * - 8
     - ErrMalformed
     -
     - malformed SRH
   * - 9
     - ErrUnmatched
     -
     - unmatched SID
   * - 10
     - ErrAclDeny
     - Q
     - ACL deny
   * - 11
     - ErrInactive
     - Q
     - inactive queue
   * - 12
     - ErrStale
     - Q
     - stale epoch
   * - 13
     - ErrLength
     - Q
     - length mismatch, at the decision or at ``tlast``
   * - 14
     - ErrSeq
     - Q
     - sequence gap or repeat
   * - 15
     - ErrNoCredit
     - Q
     - contribution without credit
   * - 16
     - ReplFrames
     -
     - Replicate frames accepted into the replica buffer
   * - 17
     - AggDropped
     - Q
     - staged aggregates dropped because their queue latched, closed or replayed, or because the completing
       contribution failed its length check at ``tlast``

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two contributions to one slot in consecutive cycles
     - both are combined, exactly once each, in either order; the result does not depend on the order
   * - two contributions of one producer back to back
     - they land in consecutive slots in seq order
   * - a slot completes while the previous slot of its queue waits for a credit
     - the aggregates leave in slot order
   * - a contribution refills a slot in the cycle its aggregate is read out
     - impossible: the producer has no credit for the slot until the slot is freed
   * - ``commit`` against lookups in flight
     - a lookup issued before the commit uses the old version, one issued after uses the new version
   * - ``queue_close`` or ``queue_replay`` against contributions in flight
     - contributions decided before the command are combined (or latch the queue), later ones are dropped as
       inactive; an aggregate on ``m_axis`` finishes, a staged one is dropped
   * - ``queue_close`` or ``queue_replay`` against CREDIT frames in flight
     - frames decided before the command are counted in CreditIn and add nothing to the parent credits of
       the new epoch; later ones are dropped as inactive or stale
   * - ``acl_add`` to an index deleted earlier in the same batch
     - INDEX_BUSY; the index is free once the next ``commit`` has posted its result
   * - a ``local`` aggregate's copies against ``queue_replay``, ``queue_close`` or a latch of its queue
     - an aggregate that has started to enter the replica buffer is copied to every child of its version
   * - ``group_set`` and ``commit`` against a ``local`` queue's aggregates
     - each aggregate reaches exactly the children of the version live when its first beat is written into
       the replica buffer
   * - a read and a write of one register taken in the same cycle
     - the read returns the value from before the write (for ``IRQ_STATUS``, from before the clear)
   * - an event and a write of 1 to its ``IRQ_STATUS`` bit in the same cycle
     - the bit stays set
   * - a ``RES_HDR`` read in the cycle a result is posted
     - the read sees the FIFO as it was before the post, so with the FIFO empty it returns valid 0, pops
       nothing and leaves the result for the next read
   * - a ``CMD_FIFO`` write in the cycle a word leaves the full FIFO
     - the FIFO counts as full, so the word is dropped with SLVERR
   * - a command written during the initialization walk
     - accepted into the FIFO, executed after the walk
   * - a command behind a draining ``commit``
     - waits for the commit's result
   * - a credit packet and an aggregate of one queue in one cycle
     - the credit is added first if it arrived earlier; the order between them is otherwise free, so a count
       at the 65,535 limit can end at 65,534 or 65,535
