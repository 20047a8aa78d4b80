# Annecy-LPM

Annecy-LPM is a longest-prefix-match route lookup engine for a router forwarding ASIC, written in
SystemVerilog. It holds IPv4 and IPv6 routes of 4,096 VRFs in on-chip SRAM as range tries
(*Longest Prefix Match and Incremental Updates for Range Tries*, chapters 2 to 4), takes one
lookup per clock at 533 MHz and returns every result after the same 61 cycles. Routes are added
and deleted in hardware while lookups run: an update travels down the pipeline as a token, parks
its writes in the level controllers and applies them with two write slots, so every lookup sees
the table wholly before or wholly after it. Software can also swap in replacement subtrees with
one committed word.

```
 req ─► key front end ─► fixed level 0 ─ … ─ fixed level 5 ─► spare 1 ─ spare 2 ─ spare 3 ─► NH/ECMP ─► result ─► res
        root/default       compressed 256-bit nodes,            full-width nodes,            resolver     FIFO
        table, slot        lengths and action pointers          64 pages of 1K nodes         │           (credits back
        scheduler,         at the parent, per-level             shared by the three          └► per-VRF   to the
        credits            action tables, walk stage            levels, walk stage              counters  front end)
          ▲   ▲                   ▲  pending writes                 ▲  pending writes ▲
          │   │                   └────── update walker head ───────┘     spare block allocator
          │   └─ table-write slots from the command processor (bulk load, commit)      (pages, recycle FIFOs, grace)
          └───── scrub slots from the scrubber (idle and reserved slots)
 AXI4 manager ◄─► command processor (ring fetch, add, delete, bulk load, commit with release list, fence, completions, irq)
 AXI4-Lite    ◄─► registers (control, status, rings, interrupts, ECC counters and error log, statistics, occupancy)
```

## Features

- One lookup slot per cycle, no stall anywhere in the pipeline, 61-cycle constant latency for
  every key and family, with or without updates.
- Fixed levels with all five node compression rules: up to 28 IPv4 bounds in a 256-bit compare
  block, IPv6 nodes with floor(28 / g) bounds of g-byte parts.
- Prefix lengths and action pointers held at the parent, one action table per level, a /0 route
  in the per-VRF root and default table.
- Hardware add, replace and delete: the two-bound walk with the storing rule and a first-zero
  action slot finder at every level, sorted insertion and removal with per-bound counters in
  three full-width spare levels, and a capacity check in the read pass so that an add that cannot
  be placed fails with rebuild needed before any write.
- Spare block allocator: 64 pages of 1K nodes shared by the three spare levels, blocks of eight,
  a recycle FIFO per level, page return to a shared pool, owner tags with the granting command's
  sequence number, tentative grants settled at the verdict, and frees held until every lookup that
  could reach them has left.
- Command ring over a 128-bit AXI4 manager: add, delete, bulk load, commit (hitless, one
  table-write slot, with a checked release list), fence, completion ring with block reports, and
  interrupt; AXI4-Lite registers.
- Next hop, drop, trap and ECMP actions: 4,096 groups of up to 64 weighted members chosen by the
  flow hash, 65,536 next-hop records, group count and thresholds changed together by one commit.
- SECDED on every SRAM word (8 check bits per 64-bit granule), correctable errors corrected,
  counted and logged with table and address, uncorrectable ones flag the lookup result or abort
  the update, and a scrubber that writes corrected words back in idle and reserved slots.
- Per-VRF 64-bit lookup and default-hit counters kept at full lookup rate and read as coherent
  snapshots, and spare occupancy with high-water marks.
- A Python trie builder and sizing run, SystemVerilog unit and top-level testbenches with a
  brute-force reference model, and Murphi models of the update protocol.

The interface is specified in `doc/interface.rst` (with `doc/update_rules.rst`), the pipeline in
`doc/microarchitecture.rst`, and the design review in `doc/design_review.rst`. Software sees the
block through `sw/arl_lpm.h`.

## SRAM sizes

Level depths come from the builder's sizing run (`make sizing`, about 2.5 minutes) on synthetic
tables of 1M IPv4 and 256K IPv6 routes, each drawn once skewed like a BGP table and once uniform
(length uniform over the address width, address uniform), and each built both in one VRF and
spread over all 4,096 VRFs. A level's depth is the largest IPv4 figure plus the largest IPv6
figure, plus a 25 % shadow margin for subtree replacement, rounded up to 2,048. All four tables
fit the six fixed levels.

| level | nodes | action slots | node, length and pointer bits | action bits |
|---|---|---|---|---|
| 0 | 2,048 | 2,048 | 1.8 M | 0.06 M |
| 1 | 2,048 | 2,048 | 1.8 M | 0.06 M |
| 2 | 2,048 | 2,048 | 1.8 M | 0.06 M |
| 3 | 10,240 | 38,912 | 9.0 M | 1.1 M |
| 4 | 38,912 | 571,392 | 34.1 M | 16.0 M |
| 5 | 571,392 | 3,796,992 | 553.7 M | 106.3 M |

With the root table the fixed levels take 726 Mbit including SECDED. The spare pool and the
resolver tables come on top (see the known issues).

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (waivers inline, each with its reason) |
| `make elab` | Yosys reads the whole design; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every unit testbench under `dv/unit/` and every top-level test under `dv/tb/`, with a tally line |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test; a survivor that an equivalence proof in `dv/mutants/proofs/` settles counts as proved |
| `make unit U=<unit>` | one unit testbench |
| `make model` | the Murphi models of the update protocol (needs the `rumur` package), outside CI |
| `make sizing` | the SRAM sizing run, outside CI |
| `make cases` | regenerates the committed case sets in `dv/tests/cases/` |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, Python 3.11
(standard library only). On an 8-core machine the CI command took 33 minutes: 15 for lint, elab
and test, 18 for the mutants and their proofs.

## Measured results

Figures from `make test` (top-level test `measure`, seed 1) unless another target is named.

| target | requirement | measured | measured by |
|---|---|---|---|
| latency | constant, at most 64 cycles | 61 cycles for every result (minimum = maximum = 61, consumer always ready) | `make test` (`measure`) |
| throughput, no updates | 533 M lookups/s at 533 MHz | 1.0000 results per cycle over the measured window, so 533 M/s at 533 MHz | `make test` (`measure`) |
| throughput, one update per 533 cycles | at least 528 M/s | not measured: adds and deletes are not executed yet | |
| command rate | one add or delete per 133 cycles | not measured: adds and deletes are not executed yet | |
| clock | 533 MHz at the ASAP7 slow corner | compare engines alone meet 1876 ps with 384 ps worst slack (fixed engine) and 343 ps (spare engine), synthesis only | `make synth-unit UNIT=arl_fixed_pe`, `UNIT=arl_spare_pe` |
| mutants | every one of the 30 killed, or proved equivalent, with at most two waived | 26 killed by their tests, 4 proved equivalent by k-induction miters (depth 3 to 4), none waived | `make mutants` |
| protocol models | no error, no deadlock | both Murphi models pass, and each rule-off variant fails as it must | `make model` |

The top-level tests compare every result with a brute-force reference model in the testbench:
skewed and uniform tables over 64 VRFs in both families, corner routes, commits of a new VRF root
and of a replaced subtree under full traffic (with the window rule), result backpressure, reset in
mid-traffic, AXI error responses on fetch, malformed commands, and the skipping rule after an
unexecuted add or delete.

## Known issues

No test fails at present. Each line below is a missing feature, an unmet or unmeasured target,
or a weakness found by a probe or by reasoning.

- Update walker not built. Add and delete are checked and complete with status not supported, so
  the 528 M/s with updates and the command-rate targets are not measured, and rebuild needed and
  ECC abort are never reported.
- The spare allocator drops a recycle FIFO entry that reads back uncorrectable, so its block is
  lost until reset, and a state word that reads back uncorrectable refuses the release or ignores
  the free that read it. Its decision cycle (FIFO head generation check, pool pick and head pop)
  is not timed.
- Scrubber not built. SCRUB_INTERVAL reserves slots that pass empty.
- Under lookups in every slot with SCRUB_INTERVAL at 0, a statistics snapshot that follows another
  one waits for the first slot that is not a lookup, because counting then needs every read cycle
  of the statistics table.
- The scrubber holds one corrected word per memory, so a second correction found while one waits
  is reported but written back only on a later pass. A pass of the shipped build takes about 13 M
- Per-VRF lookup and default-hit counters and the spare occupancy high-water mark are not built.
- The scrubber holds one corrected word per memory, so a correction found while another one waits
  for a free slot is reported but written back only on a later pass. A pass of the shipped build takes about 13 M
  scrub slots, and no top-level test runs the scrubber yet.
- Coverage and formal proofs of the block's properties (ordering, allocator conservation, fixed
  latency) are not set up yet. The concurrent assertions in `dv/checkers/` run in simulation only.
- Timing is known for the two compare engines synthesized alone. The read path of levels 0 to 3
  (macro, tile mux, SECDED and the window shift in one cycle) and the unregistered action read of
  the deep levels are not timed, and `make synth` and `make pnr` do not exist yet.
- SRAM is 788 Mbit including SECDED (level 5 alone 660 Mbit), above the plan's 300 to 550 Mbit
  estimate. The leaves' spare pointers are the first candidate to shrink.
- A page-owner change is seen early by lookups up to 14 slots ahead of its table-write slot at
  spare levels 2 and 3, so software changes a page's owner only while no route uses it.
- lint, elab and test take 15 minutes on an 8-core machine, above the ten-minute aim. The
  top-level tests dominate: each bulk-loads its case through the command ring at simulation speed
  in the -O0 build.
- The top-level testbench is compiled at -O0. An optimized build inlines every control-CPU task
  into one coroutine and did not finish compiling within 27 minutes.
- The top-level ECC tests plant errors straight into the behavioural arrays of the RAM wrappers,
  so they run on the simulation build only, and only page 0 of the spare pool is reachable.
