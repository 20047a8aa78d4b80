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
  could reach them has left. SPARE_POOL_SIZE, written during init, leaves the top pages to
  software for subtrees of its own.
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
make lint elab test formal mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (waivers inline, each with its reason) |
| `make elab` | Yosys reads the whole design; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every unit testbench under `dv/unit/` and every top-level test under `dv/tb/`, with a tally line; tests in `dv/known_failures.txt` are reported but do not fail the run |
| `make mutants` | the 50 deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its unit test; a survivor that an equivalence proof in `dv/mutants/proofs/` settles counts as proved |
| `make unit U=<unit>` | one unit testbench |
| `make model` | the Murphi models of the update protocol (needs the `rumur` package), outside CI |
| `make sizing` | the SRAM sizing run, outside CI |
| `make cases` | regenerates the committed case sets in `dv/tests/cases/` |
| `make synth-unit UNIT=<module> [PARAMS=Name=Value]` | one module through the flow's synthesis with per-stage timing at the slow corner, outside CI |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, Python 3.11
(standard library only), and ccache, which `.ci/run` installs when it is missing.

The top-level testbench is built once at -O2 and its tests run side by side, one per core, while
the unit testbenches build at a lower priority. Every task of the top-level testbench opens with
`/*verilator no_inline_task*/`, so Verilator emits it as one C++ function instead of copying it
into each caller, and new tests keep that form (see the head of `dv/tb/arl_tb_tests.svh`). That cut
the generated C++ from 146 MB to 66 MB, and the -O2 build now costs about the CPU time the old -O0
build did while it simulates about 20 times faster. The 40 tests simulate 5.1 M cycles in about 17
CPU minutes, the longest (`update_pool_empty`, 639,000 cycles) in about 2.

Unit testbenches compile at -O1 through ccache, whose cache is kept in `build/ccache` because CI
starts with an empty home folder. The mutant runs share that cache, so most mutants compile again
only the generated files that hold their module (3 of 44 for spare-level row m13, rebuilt in about
a ninth of the cold time). A mutant that folds a condition away can shift the split of the
generated files and rebuild many of them, so m20, m37 and m38 took over 1200 s on a shared machine.
The unmutated run of each unit is taken from `make test` when the unit passed there after the last
change to any source it reads, and rows of the largest builds start first.

A test passes only when it prints its verdict and exits with status 0. A time-out, a crash, a
build error or a missing result is a failure. The time-outs are guards, well above the measured
run times:

| run | time-out |
|---|---|
| one top-level test | 1800 s |
| one unit testbench, build and run | 3600 s |
| one mutant row, build and run | 2400 s (3600 s for an unmutated run that `make test` did not provide) |
| one equivalence proof | 1200 s |

## Measured results

Figures from `make test`, seed 1, unless another target is named. The top-level tests that
measure are `measure` (lookups only) and `update_measure` (lookups with adds and deletes).

| target | requirement | measured | measured by |
|---|---|---|---|
| latency | constant, at most 64 cycles | 61 cycles for every result, lookups between token and write slots included (minimum = maximum = 61) | `make test` (`measure`, `update_measure`) |
| throughput, no updates | 533 M lookups/s at 533 MHz | 1.0000 results per cycle over the measured window, so 533 M/s at 533 MHz | `make test` (`measure`) |
| throughput, one update per 533 cycles | at least 528 M/s | 0.9925 results per cycle with a lookup offered every cycle, so 529 M/s at 533 MHz | `make test` (`update_measure`) |
| command rate | adds and deletes without spare allocation at one per 133 cycles or better, lookups at full rate | 130 cycles per add or delete from the ring | `make test` (`update_measure`) |
| clock | 533 MHz at the ASAP7 slow corner | compare engines alone meet 1876 ps with 384 ps worst slack (fixed engine) and 343 ps (spare engine); the level 5 walk stage alone with 341 ps; synthesis only | `make synth-unit UNIT=arl_fixed_pe`, `UNIT=arl_spare_pe`, `UNIT=arl_walk_stage PARAMS=Level=5` |
| mutants | every one of the table's rows killed, or proved equivalent, with at most two waived | the 30 earlier rows: 26 killed and 4 proved before this build; the 20 new rows: see the known issues | `make mutants` |
| protocol models | no error, no deadlock | both Murphi models pass, and each rule-off variant fails as it must (not rerun since the update path was built; the models did not change) | `make model` |

The top-level tests compare every result with a brute-force reference model in the testbench,
with the window rule for lookups accepted while a command is in flight: skewed and uniform tables
over 64 VRFs in both families, corner routes, random add, replace and delete streams, /0 and host
routes, equal bounds at fixed and spare levels, counters reaching zero under spare children, the
review's pair and free-slot cases, commits against updates of the same range in both orders,
stale and re-granted releases, block reports checked against a ledger of every block, ECC abort
in mid-walk, correctable and uncorrectable errors in every kind of SRAM, the scrubber under
traffic and during updates, per-VRF counters at full rate, ECMP changes under traffic, result
backpressure, reset in mid-traffic, AXI error responses on fetch and on commit lists, malformed
commands and the skipping rule.

## Known issues

Each line below is a failing test, a missing feature, an unmet or unmeasured target, or a
weakness found by a probe, a review or by reasoning.

- Coverage (90 % of lines and branches) and the formal proofs of the block's properties
  (allocator conservation, ordering of tokens and lookups, fixed latency) are not set up. The
  allocator checker carries the three conservation properties in a single-expression form for a
  later SymbiYosys run; all concurrent assertions in `dv/checkers/` run in simulation only.
- Open rows of the design review (`doc/design_review.rst`, rows 11 to 18): a resume after an AXI
  halt behind a failed add also clears the skipping state; a reset of the block alone with AXI transfers
  outstanding is not specified; the replace rule in the update semantics describes in-place
  rewrites that the walk stages do not do; the allocator RAMs and the statistics copies are not
  scrubbed; an uncorrectable action read of a token at level 5 or a spare level does not abort
  the update; the statistics snapshot wait is stated too tightly; a parked page can fail an add.
- Of the 20 mutant rows of the latest draw, m31 to m34, m36, m39 to m43 and m48 were seen killed
  (m34 proved equivalent) in runs of their unit tests. `dv/mutants/run.sh spare_level` kills
  m13, m15, m20, m37, m38, m44, m47, m49 and m50 and proves m35 and m45 equivalent, and
  `dv/mutants/run.sh fixed_level` kills all eight of its rows (m17, m18, m26, m32, m36, m40, m42,
  m46). The other units' rows were not rerun since. The spare-level unit test used to take more
  than the 2400 s limit to build on a loaded machine, so its rows could end as time-outs. Built
  side by side under the same load, the former testbench took 25 minutes (14.4 CPU minutes) and
  the present one takes 8 minutes (2.0 CPU minutes), its run included.
- The random update streams (`update_random_skewed`, `update_random_uniform`) and the churn test
  with commits (`update_churn`) have no complete passing run yet; earlier runs timed out or
  failed on a testbench fault since fixed.
- Timing of the update path is known only for the level 5 walk stage alone. The spare walk's
  storing rule with its first-zero encoder (one cycle), the allocator's decision cycle, the read
  path of levels 0 to 3 and the deep levels' unregistered action read are not timed, and
  `make synth` and `make pnr` do not exist yet.
- SRAM is 788 Mbit including SECDED (level 5 alone 660 Mbit), above the plan's 300 to 550 Mbit
  estimate. The leaves' spare pointers are the first candidate to shrink.
- The spare allocator drops a recycle FIFO entry that reads back uncorrectable, so its block is
  lost until reset, and a state word that reads back uncorrectable refuses the release or ignores
  the free that read it.
- The scrubber holds one corrected word per memory, so a correction found while another waits for
  a free slot is written back only on a later pass. A pass of the shipped build takes about 13 M
  scrub slots. No top-level test plants a correctable error in a word that an update then
  rewrites, so the dropped write-back of design review row f is tested in the unit tests only.
- With SCRUB_INTERVAL at 0 and a lookup in every slot, a statistics snapshot that follows another
  one waits for the first slot that is not a lookup.
- A page-owner change written by a table write is seen early by lookups up to 14 slots ahead of
  its slot at spare levels 2 and 3. The interface's owner rule (change the owner of a software
  page only after reading the completion of the command that removed its last pointer) makes this
  harmless, but the top-level test that shows it, `update_software_spare_page`, is not written
  yet. The allocator changes owners only of pages that no lookup can reach.
- The top-level ECC tests plant errors in the behavioural arrays of the RAM wrappers, so they run
  on the simulation build only, and only page 63 of the spare pool, a software page, is reached.
- One run of `update_random_skewed` on an earlier tree stopped on the AXI manager checker's
  `r_known` assertion after the test's second reset; it was not reproduced or investigated.
- lint, elab, test and mutants take well over the ten- and thirty-minute aims: the top-level tests
  simulate about 590 cycles per CPU second in the -O0 build.
