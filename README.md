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
(architecture notes) and in the fixes of the design review's H1 to H6, and `make synth` has not been run on
this revision. The layouts below synthesize each unit again in the same flow. Each unit is synthesized and fan-out repaired alone, with 30% of the period given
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
a missing report, section or line.

A unit's ports are timed against the flops of its neighbours, which sit at the leaves of the same clock
tree. Each port leaves 30 % of the period to the logic on the other side, for setup. For hold, the two
sides of a boundary share one budget of 25 ps (`syn/config.mk`, PORT BUDGETS). An input counts on its data
changing no earlier than 25 ps after the clock at the unit's reference flop, and an output must keep its
data that long. A path between two units therefore meets hold when each unit meets its own checks and the
two reference flops have the same clock latency, which the top-level clock tree must provide. The figure is
below the 32 ps fast-corner clock to output of the library's fastest flop, so an output seldom needs added
delay, and each unit repairs the hold of its own late flops behind its inputs.

Until the tree is built, the SDC gives the port delays a virtual clock with 200 ps of latency. The tree
that the flow builds in `pna_repl` is about 600 ps deep at WC, so with that figure alone nearly every input
failed hold after clock tree synthesis, and the hold buffers crowded the macro edges until detailed
placement failed. Once the tree is built, `make pnr` therefore refers the port delays, with the same
budgets, to the clock pin of the flop whose latency is nearest the unit's mean (`syn/cts_ports.tcl`), so
that the ports follow the tree at both corners. The macros get 6 um halos and a 6 um placement blockage,
and the cells are placed at a density of 0.50 with two sites of padding in global placement and one in
detailed placement, which leaves the hold buffers room at the macro pins. The clock tree options stay the
flow's defaults, since none of those we tried narrowed the spread of the macro latencies. The figures below
were measured on `pna_repl` at WC after clock tree synthesis, before (2 um halos, ports on the SDC's
virtual clock) and with these settings, while the inputs still took 83 ps of hold budget.

| `pna_repl`, WC | Before | After |
|---|---:|---:|
| Macro clock latency, min / mean / max (ps) | 479 / 583 / 719 | 506 / 631 / 772 |
| Flop clock latency, min / mean / max (ps) | 579 / 602 / 670 | 609 / 645 / 703 |
| Hold endpoints before repair (both corners) | 2,865 | 82 |
| Hold buffers inserted at clock tree synthesis | not reached | 117 |
| Detailed placement after the repair | failed (earlier layouts) | passed |

Before the change, 2,617 of the 2,622 hold endpoints at WC started at an input port, and the outputs failed
setup for the same reason. After it, the setup WNS at WC is +131 ps after the repair, and the macro and
flop means differ by 14 ps. The macros spread over 266 ps, because the tree drives up to four
macros from one buffer, so the earliest macro leads the flop mean by 139 ps and 82 macro pins fail hold at
BC before the repair.

The earlier layouts gave the inputs and the outputs the same minimum delay of 83 ps. The receiving unit
counted on 83 ps that the driving unit was never asked to supply, so each unit met hold alone while a path
between two units could fail (design review J10). The table shows this on `pna_tblmgr` at BC, for its worst
output path (`status_q[4]` to `res_o[68]`) and its worst input path (`rst_ni` to `u_ver.inflight_q[10]`).
The first three rows time the routed database of `make pnr` at the 83 ps budget again in OpenSTA with the
output and input minimum delays set as the row says, and the last row is the layout of `make pnr` with the
25 ps budget.

| `pna_tblmgr`, BC | Output path slack (ps) | Input path slack (ps) |
|---|---:|---:|
| Layout at the 83 ps budget, as it was timed | +146.5 | +77.8 |
| The same, with the outputs held to the 83 ps that the inputs counted on | -19.9 (413 outputs fail) | +77.8 |
| The same, with the 25 ps budget | +38.1 | +19.4 |
| Layout with the 25 ps budget | +38.1 | +19.4 |

The layout at the 83 ps budget passed with a hold WNS of +29 ps at BC while 413 of its outputs changed
earlier than its neighbours counted on. With 25 ps on both sides its outputs keep at least 38 ps of slack
without added delay, and the budget is spent on the receiving side, where the worst input slack falls from
+77.8 to +19.4 ps.

The die of each run is sized from its cells and from its macros with their halos (`syn/floorplan_area.tcl`),
at 40 % utilization or less. With a fixed 40 %, the macro placer could not fit the cells of `pna_csr` among
its 42 register files and their halos.

A unit past about 40,000 cells at the full size runs at the small build (16 queues, 256 pool lines, fan-in
2), where it has those parameters. `pna_acl`, `pna_parse`, `pna_repl` and `pna_sid_lpm` have no size
parameter. `pna_parse` (41,814 cells) and `pna_sid_lpm` (73,507 cells) therefore run block by block, each
block with the sizes that its unit passes it (`syn/config.mk`). The blocks of `pna_parse` are the intake
and the release with its output buffer. Its ingress FIFO and the three small FIFOs at its top level are not
laid out on their own.

The detailed router needed about 0.55 MB of memory per instance on this flow (3.1 GB for `pna_tblmgr`,
5.7 GB for `pna_credit` at the small build, 23.3 GB for `pna_acl`), which did not depend on its thread
count (2 and 6 threads gave about the same memory at the same progress). A unit of about 35,000 instances or
more therefore does not route in 24 GB of memory alone. `pna_acl` routed with a swap file beside it: its
detailed route ran from the saved global route of its fifth attempt and took 2 hours 3 minutes on 4
threads (22.6 GB resident at the peak, 11,071 violations after the first pass and none after the seventh).
`pna_ctx` ran at the small build before that, although it is under 40,000 cells at the full size.

| Unit | Size | Setup WNS WC (ps) | Hold WNS WC (ps) | Setup WNS BC (ps) | Hold WNS BC (ps) | TNS | DRC | Unrouted | Cells | Utilization | Macros | Result |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| `pna_tblmgr` | full | +494 | +20 | +587 | +19 | 0 | 0 | 0 | 5,127 | 44.1 % | 0 | pass |
| `pna_credit` | small | +346 | +39 | +793 | +2 | 0 | 0 | 0 | 12,573 | 31.0 % | 5 | pass |
| `pna_parse_intake` | block of `pna_parse` | +544 | +6 | +635 | +11 | 0 | 0 | 0 | 4,133 | 34.1 % | 0 | pass |
| `pna_csr` | full | +111 | +43 | +484 | +20 | 0 | 0 | 0 | 31,415 | 26.2 % | 42 | pass |
| `pna_ctx` | small | +88 | +12 | +520 | +14 | 0 | 0 | 0 | 28,076 | 19.4 % | 71 | pass |
| `pna_sid_lpm_alloc` | block of `pna_sid_lpm` | +136 | +13 | +683 | +18 | 0 | 0 | 0 | 10,866 | 43.1 % | 0 | pass |
| `pna_sid_lpm_root` | block of `pna_sid_lpm` | +380 | +19 | +531 | +20 | 0 | 0 | 0 | 1,800 | 45.5 % | 0 | pass |
| `pna_sid_lpm_release` | block of `pna_sid_lpm` | +637 | +32 | +826 | +6 | 0 | 0 | 0 | 575 | 6.2 % | 5 | pass |
| `pna_sid_lpm_walk` | block of `pna_sid_lpm` | +521 | +44 | +908 | +28 | 0 | 0 | 0 | 7,546 | 45.5 % | 0 | pass |
| `pna_sid_lpm_rebuild` | block of `pna_sid_lpm` | +160 | +40 | +592 | +24 | 0 | 0 | 0 | 6,894 | 43.5 % | 0 | pass |
| `pna_sid_lpm_lookup` | block of `pna_sid_lpm` | +43 | +10 | +556 | +6 | 0 | 0 | 0 | 15,863 | 42.8 % | 0 | pass |
| `pna_sid_lpm_mknode` | block of `pna_sid_lpm` | +40 | +27 | +541 | +24 | 0 | 0 | 0 | 3,592 | 43.4 % | 0 | pass |
| `pna_sid_lpm_update` | block of `pna_sid_lpm` | +36 | +12 | +483 | +6 | 0 | 0 | 0 | 14,898 | 19.8 % | 0 | pass |

TNS is the total negative slack of setup and hold at both corners. Every run in the table used the `make
pnr` settings with the 25 ps hold budget, on the RTL of this revision.

These units and blocks have not been laid out with the 25 ps budget. Their last layouts, at the 83 ps
budget and some on earlier RTL, routed clean with the figures below (setup WNS at WC, hold WNS at WC, setup
WNS at BC, hold WNS at BC, in ps). Those hold figures do not show that their boundaries meet hold, so none
of them counts as a pass.

| Unit | Size | Figures at the 83 ps budget |
|---|---|---|
| `pna_parse_release` | block of `pna_parse` | +59 / +63 / +415 / +31 |
| `pna_acl` | full | +71 / +54 / +821 / +16 |
| `pna_emit` | small | +28 / +65 / +456 / +15 |

The runs below did not pass or did not finish, each at the 83 ps budget. None of them has been run with the
25 ps budget.

| Unit | Size | Attempts | Outcome |
|---|---|---|---|
| `pna_repl` | full | 3 | The first two failed detailed placement at clock tree synthesis, with the ports on the SDC's virtual clock. The third, with the port referral and the halos above, passed clock tree synthesis (82 hold endpoints, 117 hold buffers) and global routing with no setup violation and 2 hold endpoints. Its first detailed-routing pass ended with 8,858 violations at 22 GB, and it was stopped there for lack of memory. |
| `pna_ctx` | full | 2 | The first was stopped by the machine running out of memory in detailed routing (13 GB). The second, on an earlier RTL and before the port referral, failed detailed placement beside its slot-count macros. The small build runs instead. |
| `pna_accum` | small | 1 | Stopped at clock tree synthesis. It has 46,066 instances at the small build, because its lane ALU does not scale with the size parameters, so its detailed route needs about 25 GB. |
| `pna_sid_lpm_mem` | block of `pna_sid_lpm` | 2 | The first (221 macros, 1,313 um2 of cells) failed macro placement in a core of 1.27 times its macros with their halos, so a block whose cells are under a tenth of its macro area now gets twice that area (design review J2). The second placed its macros in a core of 250,000 um2 and failed setup at WC by 1,000 ps after clock tree synthesis (4,446 endpoints), from the banks' read data to the block's read-data ports, which leave it only 20 % of the period across a die about 500 um wide. It was stopped during the repair after global routing at -850 ps. In the unit those paths end in the lookup logic beside the banks, so the bank block does not lay out alone with port budgets, and `pna_sid_lpm` needs a run of the banks together with the lookup. |

The other blocks of `pna_sid_lpm` routed clean at the 83 ps budget after these fixes of earlier attempts: a block of at most eight
macros gets a core of at least three times its macros with their halos (`release`, design review J2), the
ports between `lookup` and the bank block leave 20 % of the period to the macro side and those of `update`
to the walk and the rebuild 15 % (design review J8), and a core is sized for its pins as well (`update`,
design review J9).

## Release status

Release 1.0 is held, because `make pnr` has not passed with the 25 ps hold budget (Layout above). 12 of the 19
runs of `make pnr` have passed with it. The release block of `pna_parse`, `pna_acl` and `pna_emit` (small
build) have not been laid out again with it. `pna_repl` and `pna_ctx` at their full size and `pna_accum` at
the small build have never finished a layout, and the bank block of `pna_sid_lpm` failed setup at WC by 1,000
ps, laid out alone. `make ci` passes on this revision (lint, elab, the tests once on coverage builds with the coverage
check, the planted faults and the formal proofs). `make gls` passed on the release RTL before the RAM models
stopped holding their read data and before the port-path and fault fixes since, and has not been run on
this revision.

## Known issues

Each line is a missing feature, a failing check or a weakness, with its reason.

- `make pnr` does not pass, so the release is held. With the 25 ps hold budget shared by the two sides of each
  unit boundary, `pna_tblmgr`, `pna_credit` (small build), the intake block of `pna_parse`, `pna_csr`,
  `pna_ctx` (small build) and the `alloc`, `root`, `release`, `walk`, `rebuild`, `lookup`, `mknode` and
  `update` blocks of `pna_sid_lpm` routed with no DRC violation and no negative slack at either corner (`make
  pnr`, Layout above). The release block of `pna_parse`, `pna_acl` and `pna_emit` (small build) have not been
  laid out with that budget, and their earlier layouts at the 83 ps budget do not show that their boundaries
  meet hold. The detailed router takes about 0.55 MB per instance, so `pna_acl`, `pna_repl` and `pna_ctx` at
  their full size and `pna_accum` even at the small build (46,066 instances) do not route in 24 GB of memory
  alone. `pna_acl` routed with a swap file in 2 hours, and `pna_repl`, `pna_ctx` at the full size and
  `pna_accum` need runs of that kind, each of three hours or more. The bank block of `pna_sid_lpm` failed
  setup at WC by 1,000 ps after clock tree synthesis when laid out alone, because its read data must reach its
  ports across the macro array within 20 % of the period, and the banks need a run together with the lookup.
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
  entry tables and the child table (architecture notes, Port paths). Laid out alone, the `mem` block of
  `pna_sid_lpm` takes its RAM enables from its own block ports, which is inherent to that split. Every
  other unit takes its input ports to data inputs only.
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
