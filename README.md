# Panaro-INA

Panaro-INA is an SRv6 in-network aggregation engine for a data-center switch, delivered as a SystemVerilog IP
block. It sits beside the switch pipeline on 512-bit AXI4-Stream ports, executes the Reduce and Replicate
behaviors of packet-carried collective programs (Collectives Are Network Programs, Sections 3 and 4), returns
receiver-driven credits to producers, and passes every other frame through untouched. The fabric manager
configures it over AXI4-Lite through a command FIFO.

```
 s_axis ──► pna_parse ──lookup──► pna_sid_lpm ──┐
              │  ▲                               ├──► pna_ctx (decision) ──┐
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
- Table versions: `commit` flips the SID root and the group tables in one cycle, counts frames in flight per
  version, and reclaims old nodes after the old version drains.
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
  replicate at a root (`local` destination).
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
| Hitless update: 64-command batch under full-rate traffic, no misroute, at most 2% of lookup slots lost | 0 misrouted, 0.00% lost | `make test-top`, test `hitless` |
| SID lookup result at most 15 cycles after issue | 15 cycles | assertion in `pna_sid_lpm`, every `sid_lpm` unit test |
| Decision at most 18 cycles after beat 0 | 18 cycles (17 after the lookup issue) | assertion in the `ctx` unit testbench |

In the hitless test, a frame whose lookup falls inside the commit window may take either version; the
scoreboard requires that no frame uses the old version after any frame has used the new one. Timing at
600 MHz has not been signed off: no synthesis of the whole design has been timed yet.

## Known issues

Each line is a missing feature, a failing test or a weakness, with its reason.

- The ACL unit (`pna_acl`) is not built. `acl_add` and `acl_del` return UNSUPPORTED, and apart from the qid
  and pid range checks every contribution is permitted. The top-level test `acl_move` fails for this reason
  and is listed in `dv/top/known_failures.txt`.
- Timing at 600 MHz is not signed off, and `make synth` and `make pnr` do not exist yet. Unit estimates
  outside the flow point at two paths: the credit unit's broadcast of a queue event into its per-queue flops
  (a placed estimate without timing repair missed by about 1.95 ns), and the accumulator's forwarded line,
  which now leaves combinationally from its write stage into the emit buffer.
- Planted faults M03 and M21 survive and are listed as open in `dv/mutants/survivors.txt`: M03 needs an
  equivalence proof and M21 needs a test that loads both replica-buffer write sources at once.
- Coverage and formal targets are not in CI yet.
- Local aggregates are not tied to a table version. The fabric manager must not rewrite the children of a
  group that an open `local` queue names (stated in the specification).
- A replay to the queue's current epoch is not rejected. The specification makes a new epoch the fabric
  manager's duty.
- The group table is held twice in the replica unit (about 9 kbit), because the decision stage's group read
  has no valid.
- The SID trie's bank depths suit SID plans like the benchmark. Other plans can meet TABLE_FULL earlier.

## Documents

The documents are in `doc/`: the interface specification (ports, frame formats, commands, registers and
counters), the architecture notes, the design review, the verification plan and the protocol models.
