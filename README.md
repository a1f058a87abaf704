# Panaro-INA

Panaro-INA is an SRv6 in-network aggregation engine for a data-center switch, delivered as a SystemVerilog IP
block. It sits beside the switch pipeline on 512-bit AXI4-Stream ports, executes the Reduce and Replicate
behaviors of packet-carried collective programs (Collectives Are Network Programs, Sections 3 and 4), returns
receiver-driven credits to producers, and passes every other frame through untouched. The fabric manager
configures it over AXI4-Lite through a command FIFO.

This is release 1.0 of the RTL, and the ID register reads 0x504E4110. The release is held, for the reasons in
Release status below.

```
 s_axis ──► pna_parse ──lookup─┬► pna_sid_lpm ───┐
              │  ▲            └► pna_acl ────────┤
              │  │                               ├──► pna_ctx (decision) ──┐
              │  └────────── decisions ◄─────────┴───────────────────────┘
              │ ingress FIFO, released per frame
              ├──► pna_accum (REDUCE) ──lines, completions──► pna_emit ──► m_axis
              ├──► pna_credit (CREDIT intake) ──credit packets► pna_emit
              └──► output buffer ─┬─► pass-through ─────────► pna_emit
                                  └─► pna_repl (REPLICATE) ──copies──► pna_emit
 s_axil ──► pna_csr ◄──► pna_tblmgr ──► table and queue commands to every unit
                             ▲
                             └── frames retired per table version (pna_parse, pna_repl, pna_emit)
```

## Features

- Ethernet II, IPv6 and SRH parsing (up to 8 segments, TLVs skipped) with the malformed-SRH and length checks
  of the specification, payload realignment to lanes, a 32-beat ingress FIFO that steers every frame, and a
  32-beat output buffer for pass-through and Replicate frames, so that the input is held only when that
  buffer is full.
- Local-SID table: a pipelined multibit trie over address bits 127:64 with copy-on-write updates, one lookup
  every two cycles, and table writes in the cycles that lookups leave idle.
- Producer ACL: 256 rules by priority, each a source prefix, a qid range, a pid range and permit or deny,
  classified beside the SID lookup by ANDing rule vectors from eleven source-chunk tables (six bits of the
  source prefix each) and the qid and pid tables with the version's rule-live mask. Any 256 rules fit.
- Table versions: `commit` flips the SID root, the ACL's live mask and the group tables in one cycle, counts
  frames in flight per version until each has left the engine (a pass-through frame at its last beat on
  `m_axis`), and reclaims old nodes and frees deleted rule indices after the old version drains.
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
- C register header: `include/pna_regs.h`, with the release in the ID register.

## Building and testing

```
make ci        # lint, elab, coverage, planted faults and formal proofs: what CI runs
make lint      # Verilator -Wall and slang on the small, medium and full builds
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net
make coverage  # every unit and top-level test once, on instrumented builds, and the coverage check
make test      # the same tests on plain builds, with no coverage check
make unit UNIT=<unit>  # one unit testbench
make mutants   # planted faults against the unit testbenches
make formal    # SymbiYosys proofs at small sizes, and the same properties in Verilator
make model     # rumur protocol models (outside CI)
make synth     # ASAP7 synthesis and timing of the full build with the OpenROAD flow (outside CI)
make pnr       # ASAP7 layout of every unit through detailed route, with a checked report (outside CI)
make gls       # the synthesized small build in Verilator and from X in Icarus (outside CI)
```

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with the bitwuzla solver, Python with
Scapy, tshark and rumur. `.ci/run` installs the Debian and PyPI packages and runs `make ci`, which runs the
unit and top-level tests once, on the coverage builds, and fails on a failing test, on less than 90 % of
lines or branches in any unit or overall, and on any cover point that no test hits. `PAR` sets the
simulations run at once (CI uses every core).

## Measured results

Figures from the full build (256 queues, 4,096 pool lines, fan-in 64) unless a line says otherwise.

| Target (requirement) | Result | Measured by |
|---|---|---|
| Completion: at most 24 cycles, last beat in to first aggregate beat out | 24 cycles at 64-byte contributions, 17 at 512 bytes, for an aggregate with no other aggregate ahead of it | `make test-top`, test `latency` |
| Intake: at least 99% of offered beats accepted over 200,000 cycles, 64 queues, fan-in 8, 512 bytes | 100.00% | `make test-top`, test `intake` |
| Lookup storage: at most 160 bits per prefix on the benchmark | 157.3 bits per prefix | `make unit UNIT=sid_lpm`, test `storage` |
| Hitless update: 64-command batch under full-rate traffic, no misroute, at most 2% of lookup slots lost | 0 misrouted, 0.00% lost in the batch window, 0.00% for the same traffic without a batch, so the batch's own share is 0.00% | `make test-top`, test `hitless` |
| SID and ACL lookup result at most 15 cycles after issue | 15 cycles | assertions in `pna_sid_lpm` and `pna_acl`, every `sid_lpm` and `acl` unit test |
| Decision at most 18 cycles after beat 0, or 5 cycles after the header's last beat where that is later | 18 cycles (17 after the lookup issue), and 5 after the header's last beat | `make unit UNIT=parse` (header report) and `make unit UNIT=ctx` (decision), checked on every frame |
| The input never stalls on one queue's state | no stall outside the specification's rule (input held only while 32 beats of pass-through and Replicate frames wait) in any phase | `make test-top`, test `input_stall` |
| 600 MHz at the ASAP7 slow corner | met before placement, worst slack +296 ps in the whole engine; not met in layout (see Layout) | `make synth`, `make pnr` |
| Gate-level: the synthesized netlist passes one top-level test and leaves reset from X with every control output known | passed at the small build (289,313 cells) on the release RTL before this revision's changes: `reduce_basic` in Verilator, and the reset from X in Icarus with every control output known from the second cycle of reset; not run on this revision | `make gls` |

The hitless test loads the storage benchmark's table less the room the batch needs (4,077 SID prefixes) and
248 live ACL rules. Its 64-command batch mixes `sid_add`, `sid_del`, `acl_add`, `acl_del` and `group_set`,
moves one SID from REDUCE to REPLICATE and one back, and replaces 8 ACL rules at free indices. A frame whose
lookup falls inside the commit window may take either version, and the scoreboard requires that no frame
uses the old version after any frame has used the new one. The input offers a beat in every cycle, about
three fifths of them 64-byte contributions, so the lookups use about 79% of their slots and the output is
about 27% busy. A lost slot is a cycle in which the input offers a beat that is not taken. The test counts
them over the batch window (from the batch's first command word to its commit result, 33,756 cycles) and,
for the same traffic without a batch, over a window of the same length, and reports the difference as the
batch's own share. The 2% limit applies to the batch window's total.

### Synthesis

Synthesis by `make synth` (stock OpenROAD flow, ASAP7, slow corner, before placement, no wire load, data
pins only). `pna_parse`, `pna_emit` and `pna_csr` were synthesized on the revision before this one, and the
other units and the whole engine on the release RTL. Every unit has changed since, in its port paths
(architecture notes), in the fixes of the design review's H1 to H6 and in the macros of K1 and K4. A plain
`make synth` of the previous revision passed in 26 minutes on an eight-core machine, as that run reported,
and `make synth` has not been run on this revision. The layouts below synthesize each unit again in the
same flow. Each unit is synthesized and fan-out repaired alone, with 30% of the period given
to the outside of its ports, and the whole engine is timed on the repaired unit netlists joined by the top
level's own nets, which are point to point. Cells, area and flops are counted after the repair.

| Unit | Cells | Flops | Cell area (um2) | Macros | Worst slack (ps) | Total negative slack (ps) |
|---|---:|---:|---:|---:|---:|---:|
| `pna_accum` | 65,697 | 5,985 | 8,546 | 60 | +356 | 0 |
| `pna_acl` | 26,216 | 2,737 | 3,297 | 13 | +375 | 0 |
| `pna_credit` | 63,667 | 7,118 | 8,460 | 33 | +314 | 0 |
| `pna_csr` | 31,967 | 4,809 | 4,564 | 42 | +567 | 0 |
| `pna_ctx` | 35,173 | 4,701 | 4,815 | 108 | +445 | 0 |
| `pna_emit` | 43,687 | 4,527 | 5,579 | 24 | +276 | 0 |
| `pna_parse` | 41,814 | 7,026 | 6,011 | 25 | +496 | 0 |
| `pna_repl` | 30,118 | 4,160 | 3,983 | 44 | +265 | 0 |
| `pna_sid_lpm` | 73,507 | 6,868 | 9,575 | 226 | +296 | 0 |
| `pna_tblmgr` | 5,575 | 682 | 715 | 0 | +501 | 0 |
| whole engine | 420,248 | 48,548 | 55,755 | 575 | +296 | 0 |

The whole engine's 575 macros cover 201,589 um2. Its worst path is inside `pna_sid_lpm`, from one level's
node bank to the next level's bank address, and the worst path between units (`pna_emit` to `pna_repl`)
has +414 ps. Against the revision before the retimed lookup and the wrappers' area rule, the engine lost
111,000 cells and 23,800 flops, and its worst slack went from +28 to +296 ps.

### Layout

`make pnr` takes each unit through the stock OpenROAD flow (ASAP7, 600 MHz, one config in `syn/config.mk`
and one SDC in `syn/constraints.sdc`) to detailed route, extracts the routed parasitics, and times setup and
hold at the slow (WC) and fast (BC) corners. A run passes with every net routed, no router DRC violation and
no negative setup or hold slack at either corner. `syn/pnr_summary.py` reads each run's reports and fails on
a missing report, section or line, and `make pnr` fails when any run fails. The runs go one after another,
each on `PNR_CORES` threads (4 by default), and each under a wall-clock limit of `PNR_TIMEOUT` (4 hours).

A unit's ports are timed against the flops of its neighbours, which sit at the leaves of the same clock
tree. Each port leaves 30 % of the period to the logic on the other side, for setup. For hold, the two
sides of a boundary share one budget of 25 ps (`syn/config.mk`, PORT BUDGETS): an input counts on its data
changing no earlier than 25 ps after the clock at the unit's reference flop, and an output must keep its
data that long. The figure is below the 32 ps fast-corner clock to output of the library's fastest flop.
The SDC gives the port delays a virtual clock with 200 ps of latency until the tree is built, and then
`syn/cts_ports.tcl` refers them, with the same budgets, to the clock pin of the flop whose latency is
nearest the unit's mean, so that the ports follow the tree at both corners. The macros get 6 um halos and
a 6 um placement blockage, and the cells are placed at a density of 0.50 with two sites of padding in
global placement and one in detailed placement, which leaves the hold buffers room at the macro pins.

The core of each run is sized from its cells and from its macros with their halos
(`syn/floorplan_area.tcl`), at 40 % utilization or less. A block of at most eight macros gets at least
three times its macros with their halos, and a core is sized for its pins as well.

Units past about 40,000 cells may be laid out at reduced sizes or block by block:

- `pna_credit`, `pna_emit` and `pna_accum` run at the small build (16 queues, 256 pool lines, fan-in 2).
  `pna_accum` has 46,066 instances even there, because its lane ALU does not scale with the sizes.
- `pna_parse` (41,814 cells) runs whole, its ingress FIFO and top level included.
- `pna_sid_lpm` (73,507 cells) runs block by block, each block with the sizes that the unit passes it
  (`syn/config.mk`): the lookup pipeline with its banks (`search`), and the update engine's `update`
  (with the steps below it), `root`, `walk`, `rebuild`, `mknode`, `release` and `alloc`. The ports
  between `update` and the walk and the rebuild leave 15 % of the period (design review J8). The
  update engines' request merges in `pna_sid_lpm_trie` and the command key mask and status code of
  `pna_sid_lpm`, combinational logic between those blocks' ports, are not laid out.

The lookup reads a level's bank and addresses the next level's bank in the same cycle, so the banks and
the lookup are one block. A script places its banks around the core in lookup order
(`syn/macros_sid_lpm_search.tcl`), and the banks use the RAM wrapper's `Compact` mapping (architecture
notes, Memories). `pna_repl` writes its child table straight from flops into macros whose clock lags
them at BC, so its hold repair keeps a margin of 20 ps (`syn/config.mk`, HOLD MARGIN).

The detailed router's peak memory was 14.3 GB for `pna_emit` at the small build (36,985 instances),
19.9 GB for `pna_parse` (49,170), 22.3 GB for `pna_repl` (43,821) and 22.6 GB for `pna_acl`, each on four
threads. Two routes at once do not fit in 24 GB, so the runs go one at a time.

The table gives every run of `make pnr`. TNS is the total negative slack of setup and hold at both corners,
and every run used the 25 ps hold budget. "This revision" runs used the settings above on this revision's
RTL. "Previous revision" runs were made on the revision before, whose RTL of that unit or block differs from
this one only in the names inside the RAM wrapper, and with the settings above. The `pna_accum` row is the
figure of a plain `make pnr` of the previous revision on an eight-core machine with 24 GB, as that run
reported it.

| Unit | Size | Setup WNS WC (ps) | Hold WNS WC (ps) | Setup WNS BC (ps) | Hold WNS BC (ps) | TNS | DRC | Unrouted | Cells | Utilization | Macros | Run | Result |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---|
| `pna_tblmgr` | full | +494 | +20 | +587 | +19 | 0 | 0 | 0 | 5,127 | 44.1 % | 0 | previous revision | pass |
| `pna_acl` | full | | | | | | | | | | 13 | not run with the 25 ps budget here | no figure |
| `pna_repl` | full | +112 | +56 | +417 | -2 | -2 | 0 | 0 | 31,563 | 40.7 % | 16 | this revision | fail |
| `pna_credit` | small | +346 | +39 | +793 | +2 | 0 | 0 | 0 | 12,573 | 31.0 % | 5 | previous revision | pass |
| `pna_emit` | small | +22 | +18 | +457 | +16 | 0 | 0 | 0 | 32,890 | 33.0 % | 10 | this revision | pass |
| `pna_ctx` | full | | | | | | | | | | 108 | not run with the 25 ps budget here | no figure |
| `pna_csr` | full | +111 | +43 | +484 | +20 | 0 | 0 | 0 | 31,415 | 26.2 % | 42 | previous revision | pass |
| `pna_accum` | small | +24 | +6 | +534 | +8 | 0 | 0 | 0 | 54,722 | 36.6 % | 36 | previous revision, reported | pass |
| `pna_parse` | full | +44 | +4 | +598 | +10 | 0 | 0 | 0 | 42,534 | 28.4 % | 25 | this revision | pass |
| `pna_sid_lpm_search` | block | | | | | | | | | 35.0 % | 67 | this revision | fail (detailed route) |
| `pna_sid_lpm_update` | block | +36 | +12 | +483 | +6 | 0 | 0 | 0 | 14,898 | 19.8 % | 0 | previous revision | pass |
| `pna_sid_lpm_root` | block | +380 | +19 | +531 | +20 | 0 | 0 | 0 | 1,800 | 45.5 % | 0 | previous revision | pass |
| `pna_sid_lpm_walk` | block | +521 | +44 | +908 | +28 | 0 | 0 | 0 | 7,546 | 45.5 % | 0 | previous revision | pass |
| `pna_sid_lpm_rebuild` | block | +160 | +40 | +592 | +24 | 0 | 0 | 0 | 6,894 | 43.5 % | 0 | previous revision | pass |
| `pna_sid_lpm_mknode` | block | +40 | +27 | +541 | +24 | 0 | 0 | 0 | 3,592 | 43.4 % | 0 | previous revision | pass |
| `pna_sid_lpm_release` | block | +637 | +32 | +826 | +6 | 0 | 0 | 0 | 575 | 6.2 % | 5 | previous revision | pass |
| `pna_sid_lpm_alloc` | block | +136 | +13 | +683 | +18 | 0 | 0 | 0 | 10,866 | 43.1 % | 0 | previous revision | pass |

`pna_ctx` at the small build (28,076 cells, 71 macros) passed on the previous revision with +88 / +12 /
+520 / +14 ps, outside the list of `make pnr`.

Before its hold margin, `pna_repl` failed hold at BC by 14 ps (TNS 99 ps) on the write data of the child
table's macros, straight from flops. With the margin of 20 ps it fails by 2 ps (TNS 2 ps).

`pna_sid_lpm_search`, with its banks in lookup order, had no setup or hold violation left after the repair
that follows global routing (worst setup slack +0.6 ps at WC). Its detailed route found no path to pins of
the leaf banks, whose 166 um tall macros stand 12 um apart with their pins on the edge that faces the next
one, and it was ended four minutes in by the machine running out of memory at 24.4 GB. With the banks where the macro
placer put them, the block failed setup at WC by 81 ps after global routing, from bank 8 to the address of
bank 9, and it was not routed (design review K1, K2).

## Release status

Release 1.0 is held, because `make pnr` does not pass (Layout above). 13 of its 17 runs passed on this
revision or, with the same RTL, on the previous one. `pna_sid_lpm_search` fails in detailed routing,
`pna_repl` fails hold at BC by 2 ps, and `pna_acl` and `pna_ctx` at the full size
have no layout with the 25 ps hold budget here. `make ci` passes on this revision (lint, elab, the tests once
on coverage builds with the coverage check, the planted faults and the formal proofs). `make synth` passed
on the previous revision and has not been run on this one, whose RTL changes the macros of the SID trie's
banks and of the child table of `pna_repl`. `make gls` passed on the release RTL before the RAM models
stopped holding their read data and before the port-path and fault fixes since, and has not been run on
this revision.

## Known issues

Each line is a missing feature, a failing check or a weakness, with its reason.

- `make pnr` does not pass, so the release is held (Layout above). The search block of `pna_sid_lpm` (the
  lookup with its banks, 67 macros) fails in detailed routing: with its banks in lookup order it met setup
  and hold after global routing, with +0.6 ps of setup slack at WC, but the router found no path to pins of
  the leaf banks, which stand 12 um apart with their pins facing each other, and it ran the 24 GB machine
  out of memory within four minutes. With the macro placer's own placement the block failed setup at WC by
  81 ps after global routing. `pna_repl` fails hold at BC by 2 ps (TNS 2 ps) on the write data of its
  child table, with a hold margin of 20 ps in its repair (14 ps without it). `pna_acl` and `pna_ctx` at the full size have
  no layout with the 25 ps hold budget on this machine, and `pna_accum` at the small build has only the
  figure that a run of the previous revision reported. The update engines' request merges in
  `pna_sid_lpm_trie` and the command key mask and status code of `pna_sid_lpm` are not laid out.
- The ACL matches the source prefix in eleven chunk vector tables, not in the source-prefix trie that the
  requirement names. A trie with fixed level banks cannot hold every set of 256 rules without a compacting
  rebuild and about twice the memory, and the earlier trie refused even deletes in dense subtrees
  (design review R1). The chunk tables hold any 256 rules in 262,144 bits.
- `pna_credit` keeps its 256 parent-credit counters and a copy of G and the slot counts for the decision's
  read in flop arrays. A take and a parent-credit add of two queues can meet in one cycle, which no
  single-port or 1R1W memory can serve.
- The SID table guarantees 49 prefixes of any plan from /40 to /64. Measured before TABLE_FULL: all 4,096 of
  the benchmark, 3,644 of 4,096 random /64 prefixes, and 1,913 /40 prefixes spread over the /24 block
  (`make unit UNIT=sid_lpm`, test `capacity`).
- Input ports of two units still reach RAM enables through combinational logic, because every way to
  remove them adds a cycle or changes the unit's ports: in `pna_ctx` the request and write enable of the
  configuration RAM and of the count RAM, and in `pna_repl` those of the replica buffer banks, the group
  entry tables and the child table (architecture notes, Port paths). Every other unit takes its input
  ports to data inputs only.
- A stream of two-beat Replicate frames to one child at the full input rate is limited to about two thirds
  of the input rate, because the replica writer spends one cycle at each frame's first beat setting its
  space aside. The input is then held once the output buffer is full, as the specification allows.
- The SID trie's version proof (`sid_version`) takes the buddy allocator and the nodes' private flags as
  assumptions, which only the shadow assertions of `pna_sid_lpm_trie` check, in simulation. The proofs of
  the slot and credit invariants and of the slot order of a queue's aggregates each cover one or two units
  at small sizes, with the neighbours abstracted by stated assumptions, and they leave out larger fan-in
  and local destinations.
- Ten lines and six branches of `pna_emit` and `pna_sid_lpm` are unhit by the tests and not excluded
  (listed in the verification notes). Every unit is above 97 % of lines and branches.
- The engine rejects a replay to the queue's current epoch, but a reopen after a close, or a later reuse of an
  epoch, is checked by nobody but the fabric manager (a rule of the specification).

## Documents

The documents are in `doc/`: the interface specification (ports, frame formats, commands, registers and
counters), the architecture notes, the design review, the verification plan and the protocol models.
