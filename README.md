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
make ci        # lint, elab, test and mutants: what CI runs
make lint      # Verilator -Wall and slang on the small, medium and full builds
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net
make test      # unit testbenches and the top-level suite
make mutants   # planted faults against the unit testbenches
make model     # rumur protocol models (outside CI)
```

The tools are Verilator 5.052, slang, Yosys with read_slang, Python with Scapy, tshark and rumur. `.ci/run`
installs the Debian and PyPI packages and runs `make ci`.

## Measured results

@RESULTS@

## Known issues

@KNOWN@

## Documents

- `doc/interface.rst`: ports, frame formats, commands, registers and counters (the specification).
- `doc/architecture.rst`: design notes.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: the test plan.
- `doc/models.rst`: the credit and replay protocol models.
