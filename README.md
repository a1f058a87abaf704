# Panaro-INA

Panaro-INA is an SRv6 in-network aggregation engine for a data-center switch, delivered as a SystemVerilog IP
block. It sits beside the switch pipeline on 512-bit AXI4-Stream ports, executes the Reduce and Replicate
behaviors of packet-carried collective programs (Collectives Are Network Programs, Sections 3 and 4), returns
receiver-driven credits to producers, and passes every other frame through untouched. The fabric manager
configures it over AXI4-Lite through a command FIFO.

```
 s_axis ──► pna_parse ──lookup─┬► pna_sid_lpm ───┐
              │  ▲            └► pna_acl ────────┤
              │  │                               ├──► pna_ctx (decision) ──┐
              │  └────────── decisions ◄─────────┴───────────────────────┘
              │ ingress FIFO, released per frame
              ├──► pna_accum (REDUCE) ──lines, completions──► pna_emit ──► m_axis
              ├──► pna_repl (REPLICATE) ──copies────────────► pna_emit
              ├──► pna_credit (CREDIT intake) ──credit packets► pna_emit
              └──► pass-through ────────────────────────────► pna_emit
 s_axil ──► pna_csr ◄──► pna_tblmgr ──► table and queue commands to every unit
```

## Features

- Ethernet II, IPv6 and SRH parsing (up to 8 segments, TLVs skipped) with the malformed-SRH and length checks
  of the specification, payload realignment to lanes, and a 64-beat ingress FIFO that steers every frame.
- Local-SID table: a pipelined multibit trie over address bits 127:64 with copy-on-write updates, one lookup
  every two cycles, and table writes in the cycles that lookups leave idle.
- Producer ACL: 256 rules by priority, each a source prefix, a qid range, a pid range and permit or deny,
  classified beside the SID lookup by ANDing rule vectors from eleven source-chunk tables (six bits of the
  source prefix each) and the qid and pid tables with the version's rule-live mask. Any 256 rules fit.
- Table versions: `commit` flips the SID root, the ACL's live mask and the group tables in one cycle, counts
  frames in flight per version, and reclaims old nodes and frees deleted rule indices after the old version
  drains.
- Reduction: 256 queues, 4,096 producer contexts, a shared slot pool in two single-port banks, per-producer
  slot pointers, arrival counts, and every check of the specification in order, with forwarding for
  back-to-back contributions.
- Lane ALU: SUM (wrapping and saturating), MIN, MAX, AND, OR and XOR on signed and unsigned 32-bit lanes and
  packed 16-bit lanes. Signed saturating sums are exact in any order through a carry guard memory.
- Emission with cut-through staging at release, parent credits taken at staging, delayed aggregates read back
  from the pool, header rewrite, and frame-boundary arbitration (credits, aggregates, replicas, pass-through).
- Credits: grants coalesced in batches of credit_batch, credit jobs held per queue, parent credit counters and
  credit-packet intake with epoch and source checks.
- Replication: a 32 KB replica buffer, versioned group entries and a 2,048-entry child table, reduce then
  replicate at a root (`local` destination), with each local aggregate held to the group version live when
  it enters the replica buffer.
- Queue open, close and replay with drain, statistics counters held in SRAM, and interrupts.
- C register header: `include/pna_regs.h`.

## Building and testing

```
make ci        # lint, elab, unit and top-level tests, and planted faults: what CI runs
make lint      # Verilator -Wall and slang on the small, medium and full builds
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net
make test      # unit testbenches and the top-level suite
make mutants   # planted faults against the unit testbenches
make model     # rumur protocol models (outside CI)
make synth     # ASAP7 synthesis and timing of the full build with the OpenROAD flow (outside CI)
```

The tools are Verilator 5.052, slang, Yosys with read_slang, Python with Scapy, tshark and rumur. `.ci/run`
installs the Debian and PyPI packages and runs `make ci`.

## Measured results

Figures from the full build (256 queues, 4,096 pool lines, fan-in 64) unless a line says otherwise.

| Target (requirement) | Result | Measured by |
|---|---|---|
| Completion: at most 24 cycles, last beat in to first aggregate beat out | 24 cycles at 64-byte contributions, 17 at 512 bytes | `make test-top`, test `latency` |
| Intake: at least 99% of offered beats accepted over 200,000 cycles, 64 queues, fan-in 8, 512 bytes | 100.00% | `make test-top`, test `intake` |
| Lookup storage: at most 160 bits per prefix on the benchmark | 155.1 bits per prefix | `make unit UNIT=sid_lpm`, test `storage` |
| Hitless update: 64-command batch under full-rate traffic, no misroute, at most 2% of lookup slots lost | 0 misrouted, 1.06% lost (0.20% for the same traffic without a batch), with traffic at about half the output's rate, not full rate (known issues) | `make test-top`, test `hitless` |
| SID and ACL lookup result at most 15 cycles after issue | 15 cycles | assertions in `pna_sid_lpm` and `pna_acl`, every `sid_lpm` and `acl` unit test |
| Decision at most 18 cycles after beat 0 | 18 cycles (17 after the lookup issue) | assertion in the `ctx` unit testbench |
| 600 MHz at the ASAP7 slow corner | not met: see the synthesis table and the known issues | `make synth` |

The hitless test loads the storage benchmark's table less the room the batch needs (4,077 SID prefixes) and
248 live ACL rules. Its 64-command batch mixes `sid_add`, `sid_del`, `acl_add`, `acl_del` and `group_set`,
moves one SID from REDUCE to REPLICATE and one back, and replaces 8 ACL rules at free indices. A frame whose
lookup falls inside the commit window may take either version, and the scoreboard requires that no frame
uses the old version after any frame has used the new one.

Synthesis by `make synth` (stock OpenROAD flow, ASAP7, slow corner, before placement, no wire load, data
pins only, unit ports given 30% of the period outside the unit):

| Unit | Cells | Flops | Worst slack (ps) | Total negative slack (ps) |
|---|---:|---:|---:|---:|
| `pna_accum` | 60,482 | 5,985 | +356 | 0 |
| `pna_acl` | 173,974 | 14,645 | -830 | -4,488,482 |
| `pna_credit` | 97,591 | 13,540 | +314 | 0 |
| `pna_csr` | 34,051 | 5,688 | +570 | 0 |
| `pna_ctx` | 33,562 | 4,701 | +445 | 0 |
| `pna_emit` | 39,327 | 4,190 | -107 | -107 |
| `pna_parse` | 41,193 | 7,033 | +310 | 0 |
| `pna_repl` | 25,833 | 3,856 | +67 | 0 |
| `pna_sid_lpm` | 156,417 | 23,376 | -688 | -11,653,161 |
| `pna_tblmgr` | 4,618 | 681 | +525 | 0 |
| whole engine | 667,053 | 83,697 | see below | |

The whole engine has 85,461 um2 of cells and 742 macros (202,798 um2). Its fan-out repair does not finish
in reasonable time, so `make synth` times the joined netlist without it, and its worst slack (about
-3.5 ns, inside the trie banks' unbuffered fan-outs) is not a real figure. Paths between units are listed in
the architecture notes. The per-queue state of `pna_credit` moved into memories took its flops from 16,942 to
13,540.

## Known issues

Each line is a missing feature, a failing test or a weakness, with its reason.

- Timing at 600 MHz is not met (`make synth`, the first attempt at fixing it). The trie update engine shared
  by `pna_sid_lpm` and `pna_acl` misses by up to 840 ps (walk result into the allocator's free-list heads),
  and `pna_emit` alone by 107 ps (read-back response valid to `lagg_valid_o`; a later revision of the unit
  closes at +85 ps alone but has not been through the whole-engine run). Between units, four paths into the
  group and child table addresses of `pna_repl` fail by up to 393 ps (from `pna_emit`, `pna_accum`,
  `pna_parse` and `pna_repl` itself), and two more from `pna_emit` and `pna_ctx` into the group table were
  seen without fan-out repair. The whole engine is not timed with fan-out repair, and `make pnr` does not
  exist.
- The ACL source trie cannot hold every set of 256 rules. A node holds at most nine prefixes that end inside
  it, and a node with many child nodes runs out of room in its 64-word level bank. An `acl_del` in such a
  subtree can be refused for good. The unit tests `acl/dense_node` and `acl/wide_node` fail for this reason
  and are listed in `dv/unit/known_failures.txt`.
- The ACL takes about 405,000 bits of memory (source trie about 200,000), well above the plan's figure of
  about 240,000.
- The hitless test offers traffic at about half the output's rate. At the full input rate the output is
  saturated and the same traffic loses 9.2% of lookup slots without any batch, which hides the batch's own
  loss.
- `pna_credit` keeps its 256 parent-credit counters and a copy of G and the slot counts for the decision's
  read in flop arrays (the wrappers build arrays of 4,096 bits or less from flops). A take and a
  parent-credit add of two queues can meet in one cycle, which no single-port or 1R1W memory can serve.
- The SID table guarantees 58 prefixes of any plan from /40 to /64. Measured before TABLE_FULL: all 4,096 of
  the benchmark, 3,644 of 4,096 random /64 prefixes, and 1,913 /40 prefixes spread over the /24 block
  (`make unit UNIT=sid_lpm`, test `capacity`).
- Planted fault M03 survives and is listed as open in `dv/mutants/survivors.txt`: eqy cannot decide it on the
  guard memory, and no test can show a difference.
- Coverage and formal targets are not in CI yet.
- The engine rejects a replay to the queue's current epoch, but a reopen after a close, or a later reuse of an
  epoch, is checked by nobody but the fabric manager (a rule of the specification).

## Documents

The documents are in `doc/`: the interface specification (ports, frame formats, commands, registers and
counters), the architecture notes, the design review, the verification plan and the protocol models.
