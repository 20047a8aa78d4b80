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
  could reach them has left. SPARE_POOL_SIZE, written before the block is enabled, leaves the
  top pages to software for subtrees of its own, and the recycle FIFO entries of a page that
  goes back to the pool are purged in the background, so a command is answered stale at most
  once.
- Command ring over a 128-bit AXI4 manager: add, delete, bulk load, commit (hitless, one
  table-write slot, with a checked release list), fence, completion ring with block reports, and
  interrupt; AXI4-Lite registers. STATUS.quiet tells software when the block can be reset alone
  on a shared interconnect.
- Next hop, drop, trap and ECMP actions: 4,096 groups of up to 64 weighted members chosen by the
  flow hash, 65,536 next-hop records, group count and thresholds changed together by one commit.
- SECDED on every SRAM word (8 check bits per 64-bit granule), correctable errors corrected,
  counted and logged with table and address, uncorrectable ones flag the lookup result or abort
  the update, and a scrubber that writes corrected words back in idle and reserved slots and
  clears uncorrectable words that hold no live data.
- Per-VRF 64-bit lookup and default-hit counters kept at full lookup rate and read as coherent
  snapshots, and spare occupancy with high-water marks.
- A Python trie builder and sizing run, SystemVerilog unit and top-level testbenches with a
  brute-force reference model, SymbiYosys proofs of slot order, latency and block conservation at
  small sizes, and Murphi models of the update protocol.

The interface is specified in `doc/interface.rst` (with `doc/update_rules.rst`), the pipeline in
`doc/microarchitecture.rst`, and the design review in `doc/design_review.rst`. Software sees the
block through `sw/arl_lpm.h`, whose register offsets and fields the `header` unit test compiles
with the C compiler and checks against the register block (see `doc/test_plan.rst`).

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
make lint elab test COVERAGE=1 coverage formal mutants
```

Every test runs once there, on the coverage builds. `make test COVERAGE=1` gives the verdict and
the tally line of `make test`, and `make coverage` then reports from the data files of those runs.
Plain `make test` is the faster form for daily work.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build (waivers inline, each with its reason) |
| `make elab` | Yosys reads the whole design; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every unit testbench under `dv/unit/` and every top-level test under `dv/tb/`, with a tally line; tests in `dv/known_failures.txt` are reported but do not fail the run |
| `make test COVERAGE=1` | the same runs and tally on builds with Verilator's line and user coverage counters, in `build/coverage`, each run writing its own data file |
| `make coverage` | the report of the `make test COVERAGE=1` runs, which it makes first unless a complete set of them was run with the same seed on the same files of `rtl/`, `dv/` and `sw/` and the same Makefile; fails below 90 % of the line or branch points of `rtl/*.sv`, on a test-plan cover point never hit, or on a run that fails or left no data (see `doc/test_plan.rst`) |
| `make formal` | the SymbiYosys proofs of `dv/formal/` at the formal size, one line per proof (see Formal below) |
| `make mutants` | the 63 deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its unit test; a survivor that an equivalence proof in `dv/mutants/proofs/` settles counts as proved |
| `make unit U=<unit>` | one unit testbench |
| `make model` | the Murphi models of the update protocol (needs the `rumur` package), outside CI |
| `make sizing` | the SRAM sizing run, outside CI |
| `make cases` | regenerates the committed case sets in `dv/tests/cases/` |
| `make synth-unit UNIT=<module> [PARAMS=Name=Value]` | one module through the flow's synthesis with per-stage timing at the slow corner, outside CI |
| `make synth` | the whole block at full size with the ASAP7 macros, each distinct module synthesized once, then linked and timed at the slow corner, paths between units included, outside CI (see Timing below) |
| `make place-level [LEVEL=5]` | floorplan, macro placement and global placement of one fixed level's memory from the netlists of `make synth`, timed with wire loads from the placement, outside CI |
| `make pnr [LAYOUT_UNIT=<unit>]` | place and route of every unit of `arl_top` at the layout size, or of one, with one sign-off line per unit, outside CI (see `doc/layout.rst`) |
| `make pnr-report` | the sign-off lines of every layout unit from the runs already made, failing on a unit not run or not signed off |
| `make gate-reset` | the synthesized netlists of the layout units that drive the control outputs, in Icarus from unknown state, failing on an unknown control output after reset, outside CI |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, Python 3.11
(standard library only), and ccache, which `.ci/run` installs when it is missing.

The top-level testbench is built once at -O1 and its tests run side by side, one per core, while
the unit testbenches build at a lower priority. Every task of the top-level and unit testbenches
opens with `/*verilator no_inline_task*/`, so Verilator emits it as one C++ function instead of
copying it into each caller, and new tests keep that form (see the head of
`dv/tb/arl_tb_tests.svh`). The command processor's four register bus tasks are the exception,
because the pragma there changes the order of its random draws. The -O1 build takes about half the
compile time of -O2 (333 s against 651 s of CPU) and ran two tests within 7 % of the -O2 speed. A
copy of the testbench without the pragma, built to compare the whole suite with the same seed,
printed the same log as this build on all 58 tests (see the known issues). A profile of the top-level simulation finds about 85 %
of the time in the design and its checkers, spread over Verilator's evaluation functions, and 9 %
in Verilator's check of whether each of about 1,150 assertions is enabled, which it offers no
option to drop.

Most top-level tests start from the `skewed_mixed` or `uniform_mixed` image. Through the command
ring, the resolver tables and the 8,244 words of `skewed_mixed` are in place only at cycle
141,826, because at most four table writes are in flight. Tests whose subject is neither the bulk
load nor the ring therefore write both straight into the behavioural arrays of the RAM wrappers,
through the hierarchical paths that the ECC tests use (`load_list` in
`dv/tb/arl_tb_tests_direct.svh`, with `load_direct` set where the test is started). Every word is
stored with its SECDED check bits in the row that its table write would fill, and a later word to
the same address wins, as in a bulk load. A bulk load sets no register of its own, so the direct
load leaves the same state except for the positions of the command and completion rings, which
the CPU model tracks either way. `lookup_skewed` and `lookup_uniform` still load through the ring
and then compare every row of each table written (about 6.6 million rows) with the words of the
direct load, and fail on any difference. The bulk-load, reset-in-load, commit, AXI error and
bad-command tests keep the ring load as well. When the encoder of the direct load was broken on a
copy of the testbench (no check bits for a last granule narrower than 64 bits), `lookup_skewed`
failed on 3,760 rows and `stats_one_vrf` on its lookups. Like the ECC tests, the direct load needs
the behavioural arrays, so it cannot run on a build with the ASAP7 macros.

The CPU time of each changed test, seed 1, was taken with `/usr/bin/time` around the simulation
binary run with the arguments of `dv/tb/run_top.sh`, on a machine shared with other runs. The
plain build is that of `make test` and the coverage build that of `make test COVERAGE=1`, which CI
runs. In the columns before the change, every test loaded its tables through the ring. With the
direct load, all 57 top-level tests of that list passed and took 701 s of CPU on the plain build
and 1,034 s on the coverage build, and `dv/tb/run_top.sh` lists them longest first by the plain
build's times. The later test `scrub_rate` stands first, because it was the longest (119 s of wall
time) in the coverage runs of the fresh-clone `.ci/run`.

| test | plain build, before (s) | plain build, after (s) | coverage build, before (s) | coverage build, after (s) |
|---|---|---|---|---|
| `reset_mid_traffic` | 63.1 | 5.1 | 110.5 | 6.8 |
| `update_random_uniform` | 54.7 | 18.4 | 91.1 | 31.7 |
| `update_parked_page` | 51.8 | 53.1 | 85.1 | 78.0 |
| `update_random_skewed` | 52.4 | 20.1 | 84.4 | 29.0 |
| `update_scrub_pending` | 35.1 | 11.1 | 65.2 | 15.8 |
| `reset_alone_quiet` | 43.1 | 9.1 | 64.5 | 13.4 |
| `update_measure` | 38.5 | 10.4 | 63.5 | 11.7 |
| `lookup_uniform` (ring load and row check) | 46.5 | 43.0 | 61.8 | 57.0 |
| `measure` | 37.1 | 6.9 | 61.2 | 8.5 |
| `ecc_uncorrectable` | 31.7 | 2.6 | 59.5 | 4.1 |
| `backpressure` | 36.9 | 10.5 | 57.4 | 12.8 |
| `scrub_correct` | 28.3 | 2.0 | 56.0 | 4.4 |
| `stats_random_vrfs` | 29.8 | 4.6 | 54.9 | 6.8 |
| `lookup_skewed` (ring load and row check) | 34.6 | 35.9 | 52.1 | 51.8 |
| `ecc_correctable` | 38.2 | 10.1 | 50.5 | 17.4 |
| `vrf_stats` | 30.4 | 5.3 | 48.5 | 7.6 |
| `update_host_default` | 33.9 | 8.2 | 48.5 | 11.9 |
| `add_delete_skip` | 30.7 | 4.1 | 47.6 | 6.5 |
| `scrub_updates` | 32.9 | 4.7 | 47.6 | 8.1 |
| `stats_one_vrf` | 31.2 | 2.5 | 47.0 | 4.2 |
| `ecmp_replace` | 30.4 | 4.7 | 45.9 | 6.9 |
| all 21 | 811 | 272 | 1303 | 394 |

Unit testbenches compile at -O1 through ccache, whose cache is kept in `build/ccache` because CI
starts with an empty home folder. The mutant runs share that cache, so most mutants compile again
only the generated files that hold their module (3 of 44 for spare-level row m13, rebuilt in about
a ninth of the cold time). A mutant that folds a condition away can shift the split of the
generated files and rebuild many of them, so m20, m37 and m38 took over 1200 s on a shared machine.
The unmutated run of each unit is taken from `make test`, or else from `make test COVERAGE=1`,
when the unit passed there after the last change to any source it reads, and rows of the largest
builds start first. The mutants of a unit are built with the flags of the run that stood in for
their baseline, coverage counters included, because those are the objects in the cache. In CI
that is the coverage build. The counters cost CPU time, but less than a cold unmutated build
would: the eight fixed-level rows took 482 s of CPU from the coverage cache, against 394 s from a
plain cache and 513 s when a cold plain unmutated run has to come first, all eight killed each
time (measured on a shared machine).

A test passes only when it prints its verdict and exits with status 0. A time-out, a crash, a
build error or a missing result is a failure. The time-outs are guards, well above the measured
run times:

| run | time-out |
|---|---|
| one top-level test | 1800 s |
| one unit testbench, build and run | 3600 s |
| one mutant row, build and run | 2400 s (3600 s for an unmutated run that neither form of `make test` provided) |
| one equivalence proof | 1200 s |

## Measured results

Figures from `make test`, seed 1, unless another target is named. The top-level tests that
measure are `measure` (lookups only), `update_measure` (lookups with adds and deletes),
`update_measure_retries` (the same with adds that retry on a stale recycle entry) and
`update_measure_returns` (the same while 16 spare pages go back to the pool, see
`doc/test_plan.rst`).

| target | requirement | measured | measured by |
|---|---|---|---|
| latency | constant, at most 64 cycles | 61 cycles for every result, lookups between token and write slots included (minimum = maximum = 61) | `make test` (`measure`, `update_measure`, `update_measure_retries`) |
| throughput, no updates | 533 M lookups/s at 533 MHz | 1.0000 results per cycle over the measured window, so 533 M/s at 533 MHz | `make test` (`measure`) |
| throughput, one update per 533 cycles | at least 528 M/s | 0.9925 results per cycle with a lookup offered every cycle, so 529 M/s at 533 MHz | `make test` (`update_measure`) |
| the same, with retries | at least 528 M/s | 0.9924 results per cycle, 8.08 lost slots per delete and add pair, one stale retry in the window (see the known issues) | `make test` (`update_measure_retries`) |
| the same, with pages returning to the pool | at least 528 M/s | 0.99250 results per cycle (529.0 M/s) over 50 updates in 26,650 cycles, with 16 pool returns that left 2,048 entries stale, 200 slots taken from lookups and no stale answer or retried pass, the same with seeds 2 and 3 (see the known issues). The former test, with 34 updates and a stale retry behind each return, measured 0.99073 on the allocator before the background purge | `update_measure_returns`, seeds 1 to 3, the binary run with the arguments of `dv/tb/run_top.sh` (53 to 56 s of CPU) |
| command rate | adds and deletes without spare allocation at one per 133 cycles or better, lookups at full rate | 130 cycles per add or delete from the ring | `make test` (`update_measure`) |
| clock | 533 MHz at the ASAP7 slow corner | unit by unit, every read path meets 1876 ps after buffering (least slack 50.7 ps, spare action page read); the spare memory's write paths missed by up to 701.6 ps at its unit ports before the write decode moved ahead of the slot, and the write queue now meets it (9.3 ps buffered into the page one-hots), and the pages alone meet it from their ports (441.5 ps buffered, `make time-instance`). The whole block on 71c796e fails 36 of 110 endpoint groups as synthesized, 25 of them on unbuffered macro nets, and the command processor's fetch address registers miss by up to 604.6 ps on logic depth. After 949705d the command processor alone meets 1876 ps on every path from a register (372.5 ps buffered); the whole block was not synthesized on that tree. Buffered (OpenROAD buffering, then OpenSTA, run by hand on the 71c796e netlists), 23 of 110 groups fail, worst -710.7 ps in the command processor, -470.8 ps in the spare memory and -127.2 ps at level 5's action address fan-out (see Timing and the known issues) | `make synth-unit`, `make synth`, see Timing |
| held-table scrub rate | four scrub slots per word of tables 0x90 to 0xA1 with every slot a scrub slot, two for the other tables | 4.0009 slots per word over the 40,960 held words up to the pass count (163,876 cycles), 3.991 to 4.000 per held table, 2.0000 for tables 0x80 to 0x84, the same with SCRUB_INTERVAL at 1 | `TESTS=scrub_rate dv/tb/run_top.sh`, seed 1 |
| coverage | 90 % of the RTL's lines and branches, every test-plan cover point | 99.4 % of line points (790 of 795) and 98.9 % of branch points (1,356 of 1,371) of `rtl/*.sv`, with 28 points excluded as unreachable, and all 19 cover points hit | `make coverage` (after `make test COVERAGE=1`), fresh-clone `.ci/run` |
| formal | ordering, nothing lost or duplicated, fixed latency, at small sizes | 21 of 21 tasks pass: 7 stage proofs, the result FIFO and credit proof, the allocator's conservation and stale retry proof (five parts and a cover task) and 7 proof tasks of the allocator's neighbours and the grace rule, by k-induction | `make formal`, fresh-clone `.ci/run` |
| mutants | every one of the table's rows killed, or proved equivalent, with at most two waived | 55 killed and 8 proved equivalent of 63 rows, none waived (m63, drawn on the first form of the purge, is in `dv/mutants/removed.tsv` because its line is gone) | `make mutants`, fresh-clone `.ci/run` |
| CI time | lint, elab and test within ten minutes, the whole run within half an hour | fresh clone with an empty HOME and an empty compiler cache, on this tree. Otherwise idle 8-core machine: lint 21 s, elab 40 s, test on the coverage builds 237 s (5.0 minutes for the three), coverage report 4 s, formal 146 s, mutants 324 s, 12.9 minutes for the phases. Pinned to two cores (`taskset -c 0,1`) with the other six idle: lint 16 s, elab 33 s, test 798 s (14.1 minutes for the three), coverage 4 s, formal 313 s, mutants 966 s, 35.5 minutes for the phases | `.ci/run`, 2026-12-21, 8-core machine |
| protocol models | no error, no deadlock | all three models pass: `messages_ring` (2,205,711 states, 4,489,049 rules fired, 94 s), `messages_page` (772,871 states, 1,544,548 rules fired, 32 s) and `pipeline` (1,060,926 states, 6,153,912 rules fired, 42 s), and all nine rule-off runs fail as they must; Rumur 2025.02.02 with two threads, on the build machine shared with other runs (load average about 8 on 8 cores). An earlier run on the same models under a load near 40 stopped `messages_ring` at the five-minute limit | `make model` |

The top-level tests compare every result with a brute-force reference model in the testbench,
with the window rule for lookups accepted while a command is in flight: skewed and uniform tables
over 64 VRFs in both families, corner routes, random add, replace and delete streams, /0 and host
routes, equal bounds at fixed and spare levels, counters reaching zero under spare children, the
review's pair and free-slot cases, commits against updates of the same range in both orders,
stale and re-granted releases, block reports checked against a ledger of every block, the spare
pool running out between the two bounds, software spare pages and their owner changes, replaces
over two action slots, ECC abort in mid-walk and on token action reads, correctable and
uncorrectable errors in every kind of SRAM (allocator RAMs and statistics copies included), the
scrubber under traffic and during updates, per-VRF counters at full rate, ECMP changes under
traffic, result backpressure, resets in mid-traffic and in mid bulk load with accesses in the
first cycle after them, a reset of the block alone once STATUS.quiet is set while the host memory
and a second manager on it keep running, AXI error responses on fetch, completion writes and
commit lists with the resume rule, malformed commands and the skipping rule after failed bulk
loads and commits, the pool size taken at the first enable, releases of pool blocks under
rewritten software nodes, a page returned to the pool in every round and never parked, the
clearing of uncorrectable words that hold no live data, scrub reads of the allocator RAMs during
release bursts and purges, and the scrub rate of the held tables with every slot a scrub slot
(`scrub_rate`).

### Seed sweep

Every unit testbench and the random top-level tests were run once outside CI with seeds 1 to 20.
Each testbench was built once and every seed ran from that binary. The unit runs, on the tree
before this round's file splits and spare memory change, went three at a time on a shared
machine whose load average went from 17 up to 55 on its 8 cores. All 20 unit testbenches ran
all 20 seeds. Six of them failed with some seeds, five through testbench faults and one through
the allocator's stale drain, all now fixed, after which each unit passed seeds 1 to 20 again:

| unit | failing seeds | cause |
|---|---|---|
| `axi_manager` | 19 | the quiet model took its first sample a cycle after the first request could be accepted |
| `result_fifo` | 5, 7, 8, 16, 17 | `rst_n` began low with no edge, so flops kept their random initial values up to the first edge, where the reset check looks |
| `key_front_end` | 7, 9, 10, 11, 13, 14, 16 | the same reset start, and a damaged-entry phase in which no token pair read an uncorrectable entry |
| `scrubber` | 3, 5, 10, 12, 13, 19 | reads in flight across two port runs, a dead word read again before its cleared word went back (which ports with `WaitForWriteBack`, the only ones given dead words, cannot do), and wraps of the last table cut short while busy units held older reads |
| `update_walker` | 3, 5, 12, 14, 17 | fewer than five token-only ECC aborts of one kind, whose kind was drawn at random |
| `spare_alloc` | 4 | 45 stale retries in a row against the setup's limit of 40, because a stale answer drained only the stale heads in front of the next current entry (fixed in the RTL by the purge of returned pages, see `doc/update_rules.rst`) |

With the purge of returned pages in the RTL, `spare_alloc` ran seeds 1 to 20 again from one build,
one seed at a time on the shared machine, and passed all 20, seed 4 included, with 13 to 24 stale
answers in a run. The purge cases added to it afterwards (test plan rows 31 and 32) ran with seeds
1 to 9 and passed. `cmd_proc` passed all 20 seeds with its starvation check, which now lets a cycle
that waits on host read latency end a run (seed 3 saw the six-entry list queue drain while all of it
was requested). Every top-level test draws its lookups, host latency and resolver tables at random.
The seven random update, lookup and statistics tests (`update_random_skewed`,
`update_random_uniform`, `update_churn`, `lookup_skewed`, `lookup_uniform`, `stats_random_vrfs` and
`update_pool_empty`) ran with seeds 1 to 20 on the final tree, from one plain build, eight at a time
on an otherwise idle 8-core machine, and all 140 runs passed (6 to 58 s each). An earlier pass over
seeds 1 to 10 on a loaded machine had failed seeds 5, 8 and 10 of every test at cycle 0, through a
fault of the testbench's port checker, which looked at the first clock edge of a reset, where flops
still hold their random start values. Its reset check now starts at the second edge, as the
checkers' do.

Every test of the top-level list then ran with seeds 2, 3 and 4, on the tree before
`update_measure_returns` and the allocator's background purge (58 tests, `scrub_rate` included).
The testbench was built once with the build step of `dv/tb/run_top.sh`, and each run used that
binary with the script's arguments and its 1800 s time-out. Runs went two at a time at `nice 10`
on a shared 8-core machine whose load average stayed between 12 and 25, so their wall times (6
to 664 s) are not comparable with the figures above.

| tests | seeds | runs | passed | failed |
|---|---|---|---|---|
| all 58 of `dv/tb/run_top.sh` | 2 | 58 | 58 | none |
| all 58 | 3 | 58 | 57 | `ecc_correctable` |
| all 58 | 4 | 58 | 57 | `ecc_correctable` |

Both failures repeated when rerun with the same seed. Both were faults of the test, since fixed:

After the fix, `ecc_correctable` ran with seeds 1 to 20 and `ecc_uncorrectable` with seeds 1 to 5, each seed
from one plain build on a shared machine, and all 25 runs passed. Before the fix of two test
faults, `ecc_correctable` failed four of its 20 seeds (see `doc/test_plan.rst`, ECC tests):

| failing seeds | cause |
|---|---|
| 3, 12 | the error log was read while lookups still ran, and a correction logged after the ELOG_STATUS read made the entry just past that count valid |
| 4, 10 | about 15 of the 2,000 lookups of a phase went to VRF 17, the only VRF that reaches fixed levels 0 to 3, and none of them read one of the nine planted level 2 action words |

### Timing

Timing comes from synthesis only: ASAP7 at the slow corner, a 1876 ps clock (533 MHz), and the
RAM wrappers built from fakeram7 and fakeregfile macros (`ARL_ASAP7_MACROS`), which synthesis
keeps as black boxes. OpenSTA times data pins only, because the resets are not buffered before
placement. Each figure is given twice. "As synthesized" is the netlist as it leaves Yosys, where
the nets into the macros are unbuffered because ABC cannot see a macro pin's load, so a tile
address net shows a single stage of up to tens of ns. "Buffered" is the same netlist after
OpenROAD's `repair_design -pre_placement`, with no wire load. In a unit run the unit's ports
carry 40 % of the period as input or output delay, which is pessimistic for ports inside
`arl_top`.

#### Whole block

`make synth` elaborates `arl_top` with the flow's slang front end, which makes a module of each
of the 608 instances. `syn/unique_modules.py` compares them, after renumbering the internal names
that the front end numbers across the whole design, and keeps the 216 distinct modules. One spare
page port and its two RAM wrappers stand for all 64 pages, for example, while the six fixed
levels keep their own memories, engines and scrub ports because their parameters differ. Each
distinct module goes once through the flow's synthesis with the speed script, with its children
as black boxes. The netlists are concatenated into one hierarchical netlist of `arl_top`, which
OpenSTA and OpenROAD link and time. Because each module is mapped on its own,
nothing is optimized across a module boundary, so a constant on a unit port is not propagated
into the unit.

Every figure in this part was measured by `make synth` on commit 71c796e, which has neither the
command processor change of 949705d nor the flow changes after it.

| figure | value |
|---|---|
| distinct modules | 216, for 608 instances |
| cells | 2,782,460, of which 2,771,037 standard cells and 11,423 macros |
| macros | 10,591 `fakeram7_2048x39`, 512 `fakeram7_256x256` and 320 `fakeregfile_128x64`, 882.1 Mbit |
| area | 37.34 mm², of which 37.02 mm² macros and 0.32 mm² standard cells |
| run time | 95.6 minutes for elaboration and module synthesis with three module runs side by side (`ARL_SYNTH_JOBS=3`, cores 2 to 7 of an 8-core machine shared with other jobs, load average near 22), then about 17 minutes for the timing as synthesized |
| longest module | level 5's node RAM wrapper (`arl_sram_sp`, 279 tiles), 67.3 minutes, 1.3 GB |
| memory of the timing as synthesized | 12.8 GB resident (OpenSTA), read from the process list during the run |

The cell counts and areas are those of each distinct module times its number of instances.
Yosys needs over 12 GB to read the linked netlist back, so the script adds up the modules'
statistics instead of counting the netlist whole.
Macros hold more bits than the tables (788 Mbit with SECDED, see SRAM sizes) because every RAM
wrapper rounds its width up to whole 39-bit macro columns and its depth up to whole 2,048-word
tiles (`arl_sram_sp`).

Endpoints are grouped by the unit they sit in. For every unit we also time the paths that start
in it and end in another unit, searching from the unit's own registers and macros, which covers
every path between units. Inside `arl_top` only the block's own ports carry the 40 % budgets.

| unit | worst endpoint, as synthesized | worst path to another unit, as synthesized |
|---|---|---|
| `g_fixed[0].u_fixed_level` | 390.3 ps | -224.2 ps |
| `g_fixed[1].u_fixed_level` | 390.3 ps | -168.1 ps |
| `g_fixed[2].u_fixed_level` | 413.0 ps | -954.3 ps |
| `g_fixed[3].u_fixed_level` | -1096.8 ps | -6363.0 ps |
| `g_fixed[4].u_fixed_level` | -8422.7 ps | -123949.4 ps |
| `g_fixed[5].u_fixed_level` | -123949.4 ps | -390.1 ps |
| `g_spare[0].u_spare_level` | 641.4 ps | -321.1 ps |
| `g_spare[1].u_spare_level` | 641.4 ps | -374.1 ps |
| `g_spare[2].u_spare_level` | 635.3 ps | 18.2 ps |
| `u_cmd_proc` | -604.6 ps | -2621.5 ps |
| `u_key_front_end` | 600.8 ps | -149.9 ps |
| `u_nh_resolver` | -3315.7 ps | -172.2 ps |
| `u_regs` | 512.3 ps | -114.7 ps |
| `u_reset_sync` | 1737.3 ps | no path |
| `u_result_fifo` | 673.4 ps | 1560.8 ps |
| `u_scrub_hold` | 135.5 ps | -2754.8 ps |
| `u_scrubber` | 418.6 ps | 1322.3 ps |
| `u_spare_alloc` | -3184.1 ps | -227.1 ps |
| `u_spare_mem` | -559.0 ps | -174.2 ps |
| `u_update_walker` | 778.5 ps | -123729.0 ps |
| `u_vrf_stats` | 375.4 ps | -198.1 ps |

The block's inputs reach registers with 418.6 ps to spare and its outputs with 223.9 ps. The
script prints 111 groups (a unit, its paths to other units, its paths from its macros, each of
its sub-instances, the inputs and the outputs), 110 of them with a path, and 36 fail as
synthesized. In 25 of those the worst path has a stage above 200 ps, an address, data or enable
net into several macros that leaves synthesis unbuffered. The worst, level 4's slot register into
level 5's node macros, has one 124.7 ns stage with 3,906 loads. These include:

- In `u_spare_mem`, the head of a spare write queue's pending FIFO reaches a page's node macro
  address through the node scrub port's write-back decision, the page select and the page port in
  43 cells (-559.0 ps), with a last stage of 279.2 ps into 8 macros.
- The node read requests of the spare levels, and fixed level 5's slot that spare level 1 reads
  from, reach the page macros with -321.1 ps to -390.1 ps, ending in the same kind of 8-macro net.

The other 11 fail on logic depth, and all of them end at `u_cmd_proc`'s fetch address registers:

- Inside `u_cmd_proc`, the ring fetch's read pointer reaches the release fetch's address register
  through the executor's decode in 51 cells (-604.6 ps) and the list fetch's in 48 cells
  (-395.8 ps).
- The done flags of the RAM clears and inits (`clear_done`, `init_done`) of seven units and
  `u_regs`'s enable reach the release fetch's address register through 40 to 42 cells, with
  -227.1 ps at worst (from `u_spare_alloc`) and -114.7 ps from `u_regs`.

Commit 949705d registers the command processor's list and release windows and its fetch request
size, so on that tree the paths of the last two items end at the new window registers or at the
request size register instead. Those paths are timed only with `arl_cmd_proc` alone (see Units
alone). The whole block was not synthesized again on that tree.

The buffered run of the same netlist in one OpenROAD process (`repair_design`, then timing) did
not finish. Its `repair_design` completed after about 23 minutes and inserted 564,152 buffers on
1,018,370 nets, and the process was then killed by the kernel for want of memory at 17.4 GB
resident, during the first timing queries, on a machine of 24 GB shared with other jobs, so
`make synth` ended with status 2. The step now buffers in OpenROAD, writes the buffered netlist
and times it in a fresh OpenSTA (`syn/buffer_netlist.tcl`). Those two steps were run by hand on
the module netlists of the 71c796e run, with the environment that `syn/synth_top.sh` gives them,
on an otherwise idle machine: buffering 17.9 minutes and 14.7 GB, timing 13.1 minutes and 14.8
GB, and `syn/synth_report.py` then passed on the build. `make synth` has not run end to end with
them. Buffered, 23 of 110 groups fail on 71c796e. The worst is inside `u_cmd_proc` (-710.7 ps,
the ring fetch's read pointer into the release fetch's address register, which commit 949705d
reworked), then `u_spare_mem` (-470.8 ps, a write queue FIFO's read pointer through the node
scrub port's write-back decision into a page macro), level 5 (-127.2 ps, the walk's slot count
into the chip enable of action tile 1,507, an address fan-out over 1,854 tiles with no wires
yet) and `u_spare_alloc` (-24.9 ps). Between units the RAM clear and init done flags reach
`u_cmd_proc`'s release fetch address register with -249.5 ps, and a spare level's slot register
reaches the page macros' enables with -205.8 ps. There are no buffered whole-block figures, so the spare pages' write paths from the
write queue's page one-hots to the page macros (-701.6 ps at the spare memory's ports before the
look-ahead decode) are not timed buffered inside `arl_top` either. Timed alone from the module
netlists of this run (`syn/time_instance.sh`, the script of `make time-instance`), with 40 % of the
period on its ports, `arl_spare_pages` meets 1876 ps on every path into a page macro, by 391.2 ps
as synthesized and 441.5 ps buffered, so the page side of the write paths meets its cycle. Its
clear start net into the 128 page RAM wrappers, unbuffered, misses by 378.1 ps as synthesized and
meets with 1458.4 ps buffered. On 71c796e `syn/synth_top.sh`
has run through its module synthesis and its timing as synthesized, while its buffered timing
and its report have not finished. The cell, macro and area totals above come from
`syn/synth_report.py` run by itself on the finished module runs, which since 8d4f3b1 prints every
finished part and then fails on the missing buffered table.

These paths were not timed:

- Hold paths. The fast corner was not run and the clock is ideal.
- The reset. `rst_n` is a false path, and the recovery and removal checks of the asynchronous
  resets were not run.
- Wire loads of any kind, because nothing is placed. `make place-level`, below, is the first step.
- The whole block on any tree after 71c796e, so nothing of 949705d is timed inside `arl_top`.
- The whole block buffered (see above), and with it the spare memory's write paths from the
  write queue's registers into the page macros, which are timed buffered only from the pages'
  own ports.

`make place-level` (`syn/place_level.sh`, level 5 by default) takes the level's memory from the
netlists of `make synth`, floorplans it with the flow's macro placement, places it globally,
buffers the placed nets with the flow's resize step and times it again with wire loads estimated
from the placement. It has not been run on the real netlists. It was not started beside the
whole-block timing of 71c796e, because the two would not fit the machine's memory, and that run
ended too close to the end of this work for a placement of this size. The module netlists it
reads are complete in that run's build folder. Its steps were run end to end only on a RAM wrapper of four macros standing in for a
level's memory (floorplan, macro placement, global placement, resize and placed timing). Level
5's memory holds 9,108 macros (3,906 node, 1,953 length, 1,395 pointer and 1,854 action), and
the flow's macro placement has not been tried at that size.

#### Units alone

| path | unit run | tree | slack as synthesized | slack buffered |
|---|---|---|---|---|
| node read of levels 0 to 3 (macro, 5-tile mux, SECDED, window shift), level 3 | `arl_fixed_level`, `Level=3` | 2ab8b7d or older | 470.8 ps | 273.7 ps |
| whole level 3 | same | 2ab8b7d or older | -1349.1 ps (address net to 60 macros) | 93.7 ps |
| unregistered action read of level 5, 1,854 tiles | `arl_fixed_level`, `Level=5 NodeDepth=2048 ActionDepth=3796992 Latency=6` | 2ab8b7d or older | 564.3 ps | 415.4 ps |
| action address into the 1,854 level 5 action macros | same | 2ab8b7d or older | -58615.9 ps (unbuffered) | 99.3 ps |
| spare walk, storing rule and first-zero encoder | `arl_spare_walk` | 2ab8b7d or older | 899.4 ps | 179.7 ps |
| allocator, worst path between registers (buffered: return page register to purge end register) | `arl_spare_alloc` | f2196cf | 467.8 ps | 335.8 ps |
| allocator recycle FIFOs (worst of three) | same | f2196cf | 531.7 ps | 245.0 ps |
| allocator block state and pass lists | same | f2196cf | 377.1 ps | 342.5 ps |
| allocator output `alloc_hold_taken` (FIFO head, stale check, pop, refill read, scrub read) | same | f2196cf | 0.1 ps | -74.0 ps |
| spare node page read (macro, tile mux, hold, 64-way page mux) | `arl_spare_mem`, hierarchical, area script | e458fcd or older | 756 ps or more | 1378.8 ps or more |
| spare action page read (page mux, SECDED, to the level) | same | e458fcd or older | not reported | 50.7 ps or more |
| spare write queue, request port to a level's page write one-hot (20 % of the period between the port budgets) | `arl_spare_write_queue` | b3a9aa3 or older | 25.4 ps | 9.3 ps |
| spare write queue, registers (worst: request port to the early owner lookup's target register) | same | b3a9aa3 or older | 433.5 ps | 342.1 ps |
| spare pages, page write one-hot to a page macro | `arl_spare_pages`, hierarchical, area script | b3a9aa3 or older | not reported (register pins only) | not finished |
| spare pages, any input port to a page macro pin (page decode, page port, RAM wrapper), 750 ps input delay | `make time-instance INSTANCE=arl_top.u_spare_mem.u_pages` on the module netlists of `make synth` | 71c796e | 391.2 ps (owner entry to a node macro address) | 441.5 ps (owner entry to an action macro address) |
| resolver tables (group, threshold compare, member and next-hop reads) | `arl_nh_resolver` | 2ab8b7d or older | 499.5 ps | 399.9 ps |
| compare engines alone | `arl_fixed_pe`, `arl_spare_pe` | 2ab8b7d or older | 384 ps and 343 ps | not run |
| level 5 walk stage alone | `arl_walk_stage`, `Level=5` | 27cef0d or older | 341 ps | not run |
| command processor, worst path from a register (list fetch read pointer, executor decode, fetch address) | `arl_cmd_proc` | 71c796e | -181.4 ps (to the list fetch's own address, 38 cells) | -323.5 ps (to the release fetch's address, 51 cells) |
| command processor, worst path from an input port (750 ps input delay; `regs_cp_config` to the completion request register) | same | 71c796e | -784.6 ps | -892.9 ps |
| command processor with the window stage and the registered request size, worst path from a register (list fetch's request size to its address) | same | 949705d | 462.2 ps | 372.5 ps |
| the same, worst path from an input port (750 ps input delay; the ring base in `regs_cp_config` to the ring fetch's address) | same | 949705d | -139.1 ps | -198.3 ps |

Measured by `make synth-unit UNIT=<module> [PARAMS=...]`, the spare memory with
`ARL_SYNTH_HIERARCHICAL=1 ARL_ABC_AREA=1`, because ABC's speed script does not finish on its
flattened netlist of about 0.9 M gates (the area script maps it in 18 minutes of a 40-minute run:
1,144,292 cells with 768 macros, 54.0 Mbit and 2.40 mm²). The tree of the rows from earlier
rounds was not written down. For those rows the column names the commit that first put the figure
in this file, so the run was on that tree or an older one. The command processor's buffered
figures come from the stage grouping of the buffered netlist, which `make synth-unit` prints since
commit 573d605 (`buffered_stage_timing.txt`). The page mux is an AND-OR tree with a
registered one-hot select (`arl_spare_page_mux`). The allocator's release check used to write the
state word in the cycle of its tag compare (-132.1 ps buffered); the write now leaves a register
a cycle later, with a forward for a read of the same block.

In `arl_cmd_proc` alone every path from a register meets 1876 ps after the change, as synthesized
and buffered. Before it, the paths from registers missed by 181.4 ps into the list fetch's
address, 167.4 ps into the release fetch's and 3.6 ps into the ring fetch's (index to address
inside the queue) as synthesized. Buffered they missed by 323.5 ps, 307.8 ps and 242.1 ps, by
151.3 ps into the executor's consumer index, by 167.5 ps inside the AXI manager and by 30.5 ps
inside the completion writer. The AXI manager and the completion writer did not change, and after
the change their worst register paths came out at 589.4 ps and 513.9 ps buffered, so a flattened
run of this unit moves by a few hundred ps with ABC's choices alone. The misses left after the
change start at input ports with 40 % of the period as input delay: the ring base to the ring
fetch's address (-139.1 ps as synthesized, -198.3 ps buffered) and a completion ring field to the
completion request register (-37.2 ps and -121.8 ps). Inside `arl_top` both words come straight
from `u_regs`'s registers. The whole-block run on 71c796e, where these two paths are the same as
on 949705d, gives the ring fetch's address 360.2 ps from `u_regs`'s ring size register and every
endpoint of the completion writer at least 255.4 ps, as synthesized (see Whole block).

The purge of returned pages first missed the clock in the allocator. The return's priority pick
over the 64 pages also selected each FIFO's newest entry number for the purge, and a move put the
head's generation compare and the choice of FIFO in front of the ring's write enable. The purge
now starts one cycle after the return from the registered page number, and a move is picked in
one cycle and popped and pushed from a register in the next (see `doc/microarchitecture.rst`,
Spare allocator). The FIFO's refill read also takes the late pop as a select only. Measured by
`make synth-unit UNIT=arl_spare_alloc`, buffered:

| path | with the purge, before | now |
|---|---|---|
| worst path between the allocator's registers | -302.2 ps (`current_page_q` to `page_generation_q`) | 335.8 ps (`return_page_q` to `purge_last_q`) |
| recycle FIFO head to the allocator's registers | -248.8 ps (to `purge_last_q`) | 388.6 ps (to `alloc_regs_stats`) |
| recycle FIFO rings | 5.1 ps (FIFO head to a ring macro) | 245.0 ps (`hold_alloc_access` to the scrub port) |
| block state and pass lists | 119.6 ps | 342.5 ps |
| inputs to registers | 299.0 ps | 245.0 ps |
| FIFO head to `alloc_hold_taken` | -385.3 ps | -74.0 ps |

As synthesized, the worst figure went from -195.5 ps (FIFO head to `alloc_hold_taken`) to 0.1 ps
(the same path). On the tree just before the purge the same target gave 144.9 ps at worst
inside the allocator and -85.1 ps on the output path, which therefore missed before the purge as
well. It still misses (see the known issues).

### Layout

`make pnr` takes each unit of `arl_top` through the OpenROAD flow for ASAP7 on its own, at the
layout size (`ARL_LAYOUT_SIZE` in `arl_pkg`: fixed levels of 256 to 2,048 nodes, four spare
pages, 16 ECMP groups and 256 next hops), and signs it off at 1876 ps at the WC and BC corners.
The flow, the constraints, the sign-off and the report are described in `doc/layout.rst`, with
the results of every unit run so far. Only units below 10,000 cells have been through place and
route so far (see the known issues). `make gate-reset` found every control output known after
reset in the synthesized netlists of the four units that drive them.

| unit | cells after synthesis | laid out |
|---|---|---|
| `scrubber` | 763 | yes, signed off |
| `update_walker` | 3,942 | yes, signed off |
| `regs` | 7,038 | stopped in clock tree synthesis on hold (see the known issues) |
| `key_front_end` | 7,918, with 8 macros | stopped in clock tree synthesis on hold (see the known issues) |
| `result_fifo` | 33,758 | no |
| `spare_alloc` | 23,661 | no |
| `spare_level` | 44,814 | no |
| `vrf_stats` | 49,044, with 16 macros | no |
| `nh_resolver` | 75,192 | no |
| `cmd_proc` | 81,373 | no |
| `fixed_level0`, `fixed_level1` | 83,302 and 83,742 | no |
| `fixed_level2` to `fixed_level5` | not synthesized | no |
| `spare_mem` | 166,745 | no |

Cell counts are those of the flow's synthesis report (`synth_stat.txt`) at the layout size,
macros included.

### Formal

`make formal` runs every SymbiYosys script in `dv/formal/` and prints one line per proof with its
mode, depth, result, wall time and CPU time (sby and its solvers). `make formal FORMAL=alloc*`
runs only the proofs whose name matches the pattern. It fails on any proof that fails, stays
undecided or does not run. In a fresh-clone run of `.ci/run` on an idle 8-core machine, before
the allocator's induction was split into parts, it took 604 s, all of it the allocator's
induction (`alloc_prove`, 604 s), while the other 16 tasks ran beside it in at most 157 s each.
The proofs read the RTL with
`ARL_FORMAL_SIZE` defined, which shrinks the spare pool to four pages of two blocks, the page
generation to 2 bits and the command sequence number to 4 bits, and builds the behavioral array
of `arl_sram_1r1w` from flops so that a harness can name each word. It changes nothing else.

| script | what it shows | mode |
|---|---|---|
| `front_end.sby` | an accepted lookup, a token, a write pair and a table write each leave on `next_slot` a fixed number of cycles after their grant | k-induction, depth 6 |
| `fixed_level.sby` | every slot leaves a fixed level (levels 0, 4 and 5) exactly its latency after it entered, with its kind, sequence number and tag | k-induction, depth 8 |
| `spare_level.sby` | the same for spare levels 1 and 3, with the spare memory's answers free | k-induction, depth 7 |
| `resolver.sby` | every lookup gives one result and every table write one done, 9 cycles after the slot entered | k-induction, depth 11 |
| `result_fifo.sby` | with four credits and a FIFO of four, the slot scheduler's credits never let the result FIFO overflow, results leave in launch order, each once and unchanged, and `req_ready` is low while every credit is out | k-induction, depth 4 |
| `alloc.sby` | the allocator loses no block, grants none twice, and pushes, releases or grants none while it is tentative, owned or in grace, also while purges drop and move recycle FIFO entries, and a command retried after a stale answer is not answered stale again | k-induction, depth 1 (the retry part depth 2), in five parts |
| `walker.sby` | the walker head ends every pass exactly VerdictDelay + 1 cycles after the token high slot leaves spare level 3, asks for one token per pass, never settles and cancels together, follows every settle with one grace end, starts no pass after a cancel (a retry or the next command's) until `alloc_walker_retry_ready` has been high in a later cycle, starts a pass 64 or more cycles after a settle and settles 13 or more cycles after a grace end | k-induction, depth 4 |
| `cmd_exec.sby` | the command executor sends a release only while no walker command is open and no table-write slot is granted and not done, and gives the walker no command in the two cycles after a release | k-induction, depth 4 |
| `spare_walk.sby` | the walk of spare levels 1 to 3 requests blocks only 7 or 8 cycles after the pass's token high slot entered the level, on its own port, frees only 17 or 18 cycles after it, raises an amendment to the level above only 11 cycles after it and clears it after a start | k-induction, depth 8 |
| `grace.sby` | with the walker head and the slot timing of the stage proofs, a spare block freed by a delete or released by a commit is granted again, or its page handed over, only after every lookup that could still hold a pointer to it has left spare level 3 | k-induction, depth 4 |

The harnesses drive every input freely within the interface rules and check only the fields that
name a slot, so the data paths drop out of the models. Together the stage proofs give the fixed
lookup latency and show that no slot passes another on its way to the result FIFO.

The result FIFO proof puts the slot scheduler and the result FIFO together and replaces the lookup
pipeline with an in-order queue of any latency from one cycle up, which covers the fixed latency
that the stage proofs give. Each lookup carries its launch number in its tag, and one result,
picked freely, must come out with every field it went in with.

The allocator proof follows every block through its phases and adds invariants that say where a
block is held in each phase: in the grant, free or grace lists, in the push register, as a state
word, as a current entry of a recycle FIFO, or unused in its level's current page. The FIFO
invariants read the ring words, the refill read and the head buffer as one queue, and state that
no FIFO holds a block twice, that a current entry belongs to a page of its own level and a stale
one to a page that level does not hold, and that each page's waiting flag and newest entry number
match the queue. Every RAM word is a code word once cleared, so the scrub ports never write back.
For the purges, a FIFO holds a stale entry exactly while its purge runs, apart from the entries
that a return in the cycle before has just made stale, whose purge starts in that cycle. The
purge's last entry is still in the FIFO, is stale and has no other stale entry behind it. A move picked for
the next cycle is the FIFO's head, read back correctly and current unless its page has just been
returned, and at most one move is picked at a time. A page's return count is zero whenever none
of its waiting flags is set.

The retry bound follows `stale_once_a` of the allocator checker. Once a pass with a stale answer
is cancelled, no request with the same command sequence number is answered stale again, until a
settle, a request of another command or a release. The harness's command processor may start a
commit between two passes, so a release ends the bound as well. In the design the executor holds
a command until the walker's status comes back. The retry needs no new assumption, because the
harness already holds the walker back after every cancel until `alloc_walker_retry_ready`. An
invariant says that from then until the pass ends no block is in grace or on its way to a FIFO,
no page is due back in the pool or just returned and no drain or purge runs.

The harness leaves `regs_pool_size` free until the allocator sees its first request, free, pass
end or release, and holds it from then on. That is the form in which `arl_alloc_neighbour_checker`
asserts it in the top-level tests (`pool_size_fixed`). `arl_regs` holds the size from the first
cycle with init done and the block enabled, before any command can reach the allocator. Owner tags
are free over every field, because the allocator only compares them.

The induction runs as five tasks, `prove_blocks`, `prove_fifos`, `prove_lists`, `prove_words` and
`prove_retry`, which `make formal` runs side by side like any other tasks. Every assertion of the
harness carries a `proof_part` attribute. Each task proves the assertions of its own part and
assumes those of the other parts one cycle late (`chformal -delay 1` and `-assert2assume` in
`alloc.sby`). This is sound because in the first cycle in which any assertion fails, all of them
held in every earlier cycle, so the delayed assumptions hold up to that cycle and the task that
owns the failing assertion must find it. Each induction step still sees every assertion in all
steps but the last, as the single proof did. The script stops when an assertion has no known part,
so none can be left out.

The cover task, at depth 32, shows a release accepted at step 17, a block leaving grace for its
FIFO at step 21, a purge moving a current head to the tail of its FIFO at step 26 and a retried
command granted a block after its stale answer at step 30 (steps 24 and 29 before the purge's
timing fix, which moves a picked head a cycle later).

Two invariants close the blocks part at depth 1: a release write always comes with its FIFO push,
and the registered request names one of the three levels. The blocks, FIFO, lists and words parts
therefore run at depth 1. The retry part stays at depth 2. At depth 1 its induction starts from a
FIFO whose head is still being refilled in the cycle in which a retried request is decided, a
state that only the cycle before it rules out.

The allocator's proof times were measured on one core with `/usr/bin/time -v` (before the split,
around `sby`, and after it, around `make formal FORMAL=<task> FORMAL_JOBS=1`, which also prints
the CPU time), pinned with `taskset`, on the shared build machine (load average about 20 on 8
cores, so the wall times depend on the load):

| task | before: wall time | before: CPU time | after: wall time | after: CPU time |
|---|---|---|---|---|
| `alloc_prove` (one task, depth 2) | 585 s | 386 s | | |
| `alloc_prove_blocks` (depth 1) | | | 236 s | 100 s |
| `alloc_prove_fifos` (depth 1) | | | 305 s | 151 s |
| `alloc_prove_lists` (depth 1) | | | 140 s | 60 s |
| `alloc_prove_words` (depth 1) | | | 109 s | 39 s |
| `alloc_prove_retry` (depth 2) | | | 85 s | 33 s |
| `alloc_cover` (depth 24 before, 32 after) | 98 s | 81 s | 206 s | 126 s |

The before column is the tree without the purge, with the pool size held from reset and four
parents in owner tags. With the pool size and the owner tags freed, still without the purge, the
single task had used 14 minutes of CPU without finishing when it was stopped, while four parts at
depth 2 took 491 s of CPU together (192, 155, 84 and 60 s) and the cover task 59 s. With the purge
and every part at depth 2, the five parts took 551 s of CPU (184, 200, 85, 45 and 37 s). At the
depths above they take 383 s, at most 151 s each. With two cores, `make formal` runs two of
them side by side with the other proofs. The whole `make formal`, pinned to six cores of the
shared machine (`taskset -c 2-7`) with `FORMAL_JOBS=2`, passed all 21 tasks in 639 s of wall
time and 584 s of CPU (`/usr/bin/time -v`). Its allocator tasks took 517 s of that CPU time (83 s
for the blocks, 154 s for the FIFOs, 70 s for the lists, 39 s for the words, 33 s for the retry
and 138 s for the cover task), and the 15 other tasks 1 to 32 s of wall time each.
After the purge's timing fix, on the tree merged with these depths, the six allocator tasks
passed again through `dv/formal/run.sh` (`FORMAL=alloc*`, `FORMAL_JOBS=2`, pinned to six cores of
the shared machine): `prove_blocks` 77 s of wall time and 80 s of CPU, `prove_fifos` 135 s and
136 s, `prove_lists` 52 s and 52 s, `prove_words` 35 s and 30 s, `prove_retry` 28 s and 25 s,
and `cover` 133 s and 133 s. The other proofs of `make formal` were not run on it.

The same properties run in simulation as concurrent assertions in the checkers of the spare
allocator, the key front end, the result FIFO, the fixed and spare levels and the resolver. The
allocator checker also models every recycle FIFO and checks its count, head and waiting pages,
that no FIFO takes a block twice and that a FIFO holds a stale entry exactly while its purge runs.
The proof's other invariants about the lists, the state words, the purge's last entry and the
state during a retry are not in the checker.

### Mutants

`make mutants` runs `dv/mutants/run.sh`, which applies each row of `dv/mutants/mutants.tsv` to its
own copy of the tree and runs the row's unit test there. Eight rows survive their unit test
because the fault does not change what the block does, and each of them is settled by an
equivalence proof, `dv/mutants/proofs/<id>.sby`. A proof builds the original and the mutated
module side by side on shared free inputs, starts both in reset with equal contents in the storage
that has no reset, and shows by k-induction that their outputs and registers agree in every
cycle, except where the table says otherwise.

| mutant | fault | compared | depth |
|---|---|---|---|
| m03 | front end loads its root entry register in every cycle | front end with one free read port for both root RAMs, the root register only where stage 4 reads it | 4 |
| m05 | WLAST register resets to one | AXI manager as `arl_cmd_proc` sets it up, WLAST only while WVALID is high | 1 |
| m12 | fetch request payload resets to all ones | the three prefetch queues of `arl_cmd_proc`, the payload only while its valid is high, and two AXI managers whose client requests differ only while their valid is low | 1 |
| m24 | fetch address resets to all ones | the three prefetch queues, with every queue restarted after reset before it fetches (see below), the address once a restart has loaded it | 1 |
| m34 | free-list done flags reset to ones | block lists with one free read port for both state RAMs, a done flag only while its entry holds a free | 6 |
| m35 | default of the spare memory loads set to ones | spare walk stage at spare levels 1 to 3 | 1 |
| m45 | stage 4 finish taken as an OR | spare walk stage at spare levels 1 to 3, with lane A's valid pipeline equal to `stage_q` | 1 |
| m59 | read beat register also loads without a beat, while the R ID names a client | AXI manager as `arl_cmd_proc` sets it up, the client beat and the beat register only while a beat valid is high | 1 |

The m12 proof covers `arl_cmd_proc` in two parts. The requests of the prefetch queues feed only
the AXI manager, so queues that agree wherever a request is valid and a manager that ignores a
request while its valid is low give the same command processor. The m24 proof assumes the rule
that a prefetch queue sees a restart after reset before it may fetch, which
`arl_cmd_proc_checker` asserts in every unit and top-level test, on the executor's windows and on
the staged ones that the list and release queues see (see `doc/microarchitecture.rst`, Command
side). The proof does not read the executor, so the rule itself is not proved.

Run times of the proofs, as SymbiYosys reports its process time for one job (`sby -j 1`), were
measured on the build machine while other runs shared it (load about 30 on 8 cores):

| mutant | before | after |
|---|---|---|
| m03 | 21 s | unchanged |
| m05 | 32 s (depth 3) | 18 s |
| m12 | 726 s (depth 3, 2,040 s of wall time) | 113 s |
| m24 | 501 s (depth 3, 1,294 s of wall time) | 63 s |
| m34 | 56 s | unchanged |
| m35 | 112 s (depth 2) | 96 s |
| m45 | 109 s (depth 2) | 102 s |

The AXI manager's report of an unknown R ID added an output and a register, which the m05 and m12
proofs now compare as well. Run again after that change, on the shared machine with the default
`sby` options, they took 11 s and 96 s of process time, and the new m59 proof took 10 s.

The allocator harness assumes rules that its neighbours keep. Each of them is asserted in the form
the harness assumes it by `arl_alloc_neighbour_checker`, bound to the allocator in every top-level
test. The parts that one unit keeps alone are proved on that unit (`walker.sby`, `cmd_exec.sby`,
`spare_walk.sby`) and asserted in that unit's checker or in a checker bound in the top-level tests,
and `doc/microarchitecture.rst` (Spare allocator) puts the walk's points together with the slot
latencies. The rules that need fixed level 5's walk stage or the allocator's own registers are
asserted only (see the known issues). `grace.sby` abstracts the allocator to its rule that a freed
block enters its FIFO only after the grace end (an `alloc.sby` property), and the
executor to the rules that `cmd_exec.sby` proves. It takes write slot B one cycle after write slot A
from the slot scheduler, which no proof covers. In simulation, `arl_lookup_grace_checker` checks the
same rule against every lookup that enters a spare level with a pointer. How a spare table write
waiting in a level's queue meets its own slot is argued from the stage proofs in
`doc/microarchitecture.rst` (Table-write path), not proved, and `arl_spare_write_order_checker`
asserts the port timing that the argument uses.

## Known issues

Each line below is a failing test, a missing feature, an unmet or unmeasured target, or a
weakness found by a probe, a review or by reasoning.

- `make synth` synthesizes each distinct module on its own, so no logic is optimized across a
  module boundary and constants at unit ports stay in the netlist. It times setup only, at the
  slow corner with an ideal clock and no wire load, and leaves out hold, the reset's recovery and
  removal checks and the fast corner. On 71c796e the elaboration and module runs took 95.6
  minutes with three runs side by side and the timing as synthesized about 17 minutes and
  12.8 GB. In that run the whole-block timing with the macro nets buffered (one `openroad`
  process) was killed for want of memory at 17.4 GB. Split into buffering in OpenROAD and timing
  in a fresh OpenSTA, and run by hand on the same netlists, it finished (14.8 GB at most): 23 of
  110 groups fail buffered on 71c796e, worst -710.7 ps in `u_cmd_proc` (reworked since), -470.8
  ps in `u_spare_mem`, -127.2 ps at level 5 and -249.5 ps between units (see Timing). The new
  form has not run inside a whole `make synth`, and the whole block has not been synthesized on
  the current tree. `make place-level` has not been run on real netlists, so no path has wires.
- `make pnr` has signed off only `scrubber` and `update_walker` (see `doc/layout.rst`). The other
  units, most of them well over 10,000 cells even at the layout size, were not routed within this
  work, on an 8-core machine shared with other runs. `result_fifo` (33,758), `spare_alloc` (23,661),
  `spare_level` (44,814), `vrf_stats` (49,044), `nh_resolver` (75,192), `cmd_proc` (81,373),
  `fixed_level0` (83,302), `fixed_level1` (83,742) and `spare_mem` (166,745) are synthesized at the
  layout size and have not been placed. `fixed_level2` to `fixed_level5` have not been synthesized
  at the layout size. By the flow's figure of 18 GB for 60,000 cells, the five above 75,000 cells
  need about 22 GB or more each, close to or above the machine's 24 GB. Spare levels 2 and 3 are not
  in the unit list, because they differ from spare level 1 only in the level number.
- `key_front_end` and `regs` fail `make pnr` in clock tree synthesis. In `key_front_end`, once the
  tree is built, 1,383 flops fed from the unit's inputs miss hold by up to 636 ps, and the flow
  stops with RSZ-0060 (buffer limit reached) after 2,777 hold buffers, with the worst still -546.8
  ps at `request_s1_q`. The tree is four to five buffers deep across a 70,658 um² core, which the
  eight 167 um tall root table macros spread out, while the port budgets are set against the ideal
  clock, so an input can change 20 ps after the edge that reaches the capturing flops some 600 ps
  later. Inside `arl_top` the launching flops hang on the same tree. The same run also leaves one
  setup path from `fe_scrubber_take` 34.2 ps short after repair. `regs`, which has no macros, starts
  at -142.9 ps of hold on 975 endpoints and stops the same way after 1,978 hold buffers, still -26.2
  ps short at `stats_counters_q`. Modelling the insertion delay in the port budgets (a clock latency
  for the launching and capturing flops outside the unit) is a change of the constraints and has not
  been made.
- At the layout size, Verilator's lint of `arl_top` (`-DARL_LAYOUT_SIZE`) warns about widths in
  `arl_cmd_release.sv`, `arl_cmd_complete.sv`, `arl_regs.sv` and `arl_nh_resolver.sv`, where a
  field sized for the shipped tables meets a narrower one, as the formal size does. slang passes.
  The shipped build is unchanged.
- On 71c796e the done flags of the RAM clears and inits (`clear_done`, `init_done`) and
  `u_regs`'s enable reach `u_cmd_proc`'s release fetch address register through 40 to 42 cells
  and miss 1876 ps by up to 227.1 ps as synthesized, and inside `u_cmd_proc` the ring fetch's read
  pointer misses by 604.6 ps into the release fetch's address register and by 395.8 ps into the
  list fetch's (`make synth`). Commit 949705d registers the list and release windows and the
  fetch request size, after which `arl_cmd_proc` alone meets 1876 ps on every path from a
  register, as synthesized and buffered (`make synth-unit`). The whole block was not synthesized
  on that tree, so the fix is not confirmed inside `arl_top`. The change adds two cycles to each
  read of a list (see `doc/microarchitecture.rst`, Command side). The `cmd_proc` unit test passed
  with seeds 1 to 10 on 949705d, and the whole fresh-clone `.ci/run` passed on this tree.
- The spare memory, synthesized alone at full size with hierarchy and the area script
  (`ARL_SYNTH_HIERARCHICAL=1 ARL_ABC_AREA=1 syn/synth_unit.sh arl_spare_mem`, 40 minutes), met
  1876 ps on its page read paths but not on its write paths: a write slot's request port to a
  page macro's enable missed by 701.6 ps buffered, the same port to the scrub page-select register
  by 227.4 ps, the node scrub ports' write-back by up to 41.9 ps, and the table-write path through
  the owner lookup to a page's tile select by 543.3 ps as synthesized. The write decode and the
  owner lookup now happen before the slot (see `doc/microarchitecture.rst`, Memories), and the
  write queue was timed alone (see Timing). `arl_spare_pages` was synthesized alone as well
  (788,837 cells, hierarchical, area script), but its buffered timing to the page macros had not
  finished, and neither has the buffered whole-block run on 71c796e, so the write path from a
  request port to a macro is not measured buffered end to end. The pages alone, timed from the
  module netlists of that run with 40 % of the period on their ports, meet 1876 ps into every
  page macro pin with 441.5 ps buffered (`make time-instance`). As synthesized in that whole-block run, the
  worst path into the page macros (-559.0 ps) runs from the head of a pending FIFO of the write
  queue through the node scrub port's write-back decision into a page's node macro address, in 43
  cells with a last, unbuffered stage of 279.2 ps into 8 macros. The spare level read requests
  reach the page macros with -321.1 ps to -390.1 ps, on the same kind of unbuffered net. A scrub
  read still looks up its page's owner from the scrub slot's target in the cycle of the macro
  enable, because `arl_scrub_port` needs the owner check to decide the read. In the write queue,
  spare level 1's table-write take drives the queue and FIFO enables as well as the page
  one-hots, which puts about 140 ps of buffers on that path.
- The result FIFO keeps 6,241 bits in flops, above the flow's 4,096-bit memory limit, which
  `syn/config.mk` raises.
- SRAM is 788 Mbit including SECDED (level 5 alone 660 Mbit), above the plan's 300 to 550 Mbit
  estimate. The leaves' spare pointers are the first candidate to shrink.
- Lint, elab and test take 14.1 minutes on two cores (see the CI time row of Measured results),
  above the ten-minute aim, and 5.0 minutes on eight. Most of the two-core test phase is the
  top-level build (about 5 minutes), the top-level tests on the coverage build and the unit
  builds with an empty compiler cache. An earlier two-core run on commit 71c796e, made while the
  other six cores ran other builds, took 37.2 minutes for the three and 68.9 minutes in all, so
  the two-core figures depend much on what else the machine is doing.
- Coverage misses 20 points (listed in `build/coverage/uncovered.txt` by `make coverage`): a
  table write naming a memory that its unit does not have, the executor's own table-write budget
  clamp, a commit's first target post waiting for a table-write slot (no longer reached since the
  list and release windows pass through a register stage, which gives the budget two more cycles
  to free up), a completion request still waiting after its last data beat, TW_BUDGET written with 0 or
  above its maximum, saturated ECC counters, an error-log clear in the cycle of a new event, a
  grant in the cycle a block of the same page is pushed, a software owner write meeting an
  allocator owner change, a software node write routed to a level that owns its page, and a scrub
  of an owned spare page. Verilator counts nothing inside package functions that it inlines, so
  five points of `arl_pkg.sv` stay at zero although every test runs them. Verilator also never
  counts an `if` arm whose body is a `return`, so the points for a software node write to an owned
  page (`write_level` in `arl_spare_write_queue.sv`) and for a scrub of an owned page
  (`scrubs_page` in `arl_spare_mem.sv`) read zero, although `update_software_spare_page` writes
  page 2's owner entry before its nodes and so takes that arm of `write_level` (see
  `doc/test_plan.rst`, Points). Both functions keep their early `return`.
- The allocator's proof (`alloc.sby`, k-induction at depth 1, the retry part at depth 2) took
  338 s of CPU over its five parts in the fresh-clone `.ci/run` on this tree, at most 134 s each,
  and its cover task 146 s (see Formal). As one task it had taken
  2,026 s of wall time and 681 s of CPU on the shared build machine (load average near 50 on 8
  cores). The retry part does not close at depth 1. The harness assumes four timing rules of the walker that the
  allocator itself does not check (stated in `doc/microarchitecture.rst`, Spare allocator).
  Without them the bounded run found owned blocks pushed to a FIFO or accepted for release. A
  cover of a parked page was not reached within 26 steps.
- The result FIFO proof checks one credit depth (four), not the shipped 80.
- Not every rule that the allocator harness assumes of its neighbours is proved. All of them are
  asserted in the top-level tests by `arl_alloc_neighbour_checker`. Proved on a unit are settle
  and cancel apart, the grace-end order and the two-group limit, the wait for
  `alloc_walker_retry_ready` after every cancel, a release apart from walker commands and
  slots in flight, the points of spare levels 1 and 2's requests and frees, and the distances with
  which the walker keeps away from the allocator's settle copy and grace drain (64 cycles from a
  settle to the next start, 13 from a grace end to the next settle). Fixed level 5's walk stage,
  the third requester, has no such proof, so one request per cycle over the three ports, at most
  six requests and six frees per pass and no request in flight at a pass end are asserted only
  for its port. Also asserted only are a free once per pass and only of an owned or software block
  (this depends on the trie contents), nothing before `init_done`, the pool size held from the
  allocator's first request, free, pass end or release, and the terms that name
  allocator registers (settle copy pending, grace bank busy, grace unsettled), because no proof
  shows that the allocator finishes its settle copy and drains a grace bank within the walker's
  distances.
- No top-level test starts a pass while the allocator's ready is still low after a cancel. Built
  with the walker from before the wait after failed passes, `update_random_skewed`, `bad_command`,
  `add_fail_fetch_error`, `update_ecc_abort_action`, `commit_fail_release`, `update_pool_empty`,
  `update_failed_skip` and `update_ecc_abort` all passed with `start_after_ready` of
  `arl_alloc_neighbour_checker` bound, so the wait is shown only by `walker.sby` and the
  `update_walker` unit test, whose failed-pass case fails on that walker. After a failed pass the
  next add or delete reaches the walker only after a resume at STATUS.idle and a new ring fetch,
  by which time the returned grants are long back in their FIFOs. The wait matters only when a
  purge or drain that the failed pass's stale answer or cancel started still runs then, and no
  top-level test builds that case.
- `arl_lookup_grace_checker` has not been seen to fire on a planted fault. With one command at a
  time, a freed block can be granted again only in a later command's pass, whose first request
  comes more than 90 cycles after the write slot that unlinked the block, so a grace end that came
  too early would not show in the top-level tests. `grace.sby` does catch a copy of the walker
  whose grace ends 13 cycles early.
- `update_parked_page` no longer parks its page, whatever `+PARK_LOOPS` says, because the purge
  at each return removes the page's entries and restarts its return count. The test now checks
  that after every round, and that the level 3 add gets the page with no stale answer. Only its
  default of four rounds ran on this tree, and the run with `+PARK_LOOPS=254` was not repeated.
- In `update_measure_retries` only one stale-entry retry falls in the measured window, because
  a page returns to the pool once. A retry on blocks in grace cannot be reached from the command
  ring, since an add starts about 66 cycles after the delete's last slot, when the freed blocks
  have left grace. The purge keeps an add to one stale retry at most, and if every add retried
  once, a delete and add pair would cost 10 slots per 1,066 cycles, which is exactly 528 M/s
  with no margin.
- `update_measure_returns` met no stale answer with seeds 1 to 3, so its window has 16 pool
  returns and their purges but no retried pass. The add behind each return is written more than
  300 cycles after the page goes back, and none of its requests met a stale head. It was granted
  current entries of later pages or of the keeper page instead, and its delete gives them back
  before the next page's delete. If all 18 adds of the window retried once, the window would
  lose 236 slots and give 0.99114 results per cycle, which was computed and not measured. The
  test cannot count purges, since no port that it probes shows one.
- The spare allocator drops a recycle FIFO entry that reads back uncorrectable, so its block is
  lost until its page next goes back to the pool. A state word that reads back uncorrectable
  refuses the release or ignores the free that read it, which keeps the block and its page out of
  use until reset. The scrubber reads these RAMs, so a word is lost only after two upsets within
  one pass.
- The scrub port of a memory on the lookup path holds one corrected word, so a correction found
  while another waits for a free slot is written back only on a later pass. A pass takes 14.6 M
  scrub slots (27 ms at 533 MHz). With SCRUB_INTERVAL at 0 and a lookup in every slot, nothing of
  the statistics is scrubbed, and a statistics snapshot that finds a parked lookup waits for the
  first slot that is not a lookup.
- A page-owner change written by a table write is seen early by lookups up to 14 slots ahead of
  its slot at spare levels 2 and 3. Software must follow the interface's owner rule (change the
  owner of a software page only after reading the completion of the command that removed its last
  pointer). `update_owner_order` shows that the rule keeps every result exact; a probe that broke
  the rule on purpose saw 11 lookups return error.
- The top-level ECC tests plant errors in the behavioural arrays of the RAM wrappers, so they run
  on the simulation build only.
- The top-level build compiles every testbench task as a function of its own with `-Wno-IMPURE`, a
  combination that Verilator calls unsupported. The unit testbenches that got the same change
  printed the same logs as before. For the top level, a copy of `dv/tb` with its 157 pragmas
  removed was built in the build folder and ran all 58 tests of `dv/tb/run_top.sh` with seed 1
  and the same plusargs. Every test passed on both builds and printed the same log, line for line:
  every cycle stamp, lookup count, `MEASURE` figure and verdict, and the simulated time at
  `$finish`, with only host times and memory left out. No test differed, so no pragma was
  dropped. Other seeds were not compared.
  With Verilator's default optimizations the copy does not build in reasonable time. Its own pass
  was stopped after 327 s of CPU (1.3 GB), over 200 s of them in the variable lifetime pass
  (V3Life) with no end in sight, where this build needs 56 s in all. With `-fno-life
  -fno-life-post` the pass took 431 s of CPU and 2.5 GB and wrote 276 MB of C++ (81 MB for this
  build). The 58 files that hold the tests' processes (166 MB) were compiled at -O0 (748 s of CPU)
  and the rest at -O1 as here (1,040 s). The copy simulates about ten times slower, 5,920 s of CPU
  for the 58 tests against 624 s here. Every inlined call of a task that drives the AXI4-Lite port
  with `<=` gets its own delayed-assignment flags (89,536 in all against 1,948), and a profile of
  `scrub_rate` on the copy found 91 % of the time in the functions that apply non-blocking
  assignments.
- The spare allocator unit test reaches a parked page only by loading page 0's return count with
  254 through a write into the allocator, because with the purge at every return none of its
  stimulus keeps entries of a page waiting through 254 returns. We know of no command sequence
  that parks a page and have not shown that none exists, so the 255-return guard and the stale
  answer for a pool of parked pages stay, and only that shortcut exercises them.
- The bound of one stale answer per command needs every release to fall outside the command,
  because a release between a dropped pass and its retry can return a page and start a purge. The
  command processor runs a commit's releases only between commands, but
  `arl_alloc_neighbour_checker` asserts only that no release falls inside a pass. The allocator's
  checker asserts the bound itself against the sequence number of the retried command. An entry
  that reads back uncorrectable costs one more stale answer.
- A command that meets a stale head while a long purge runs waits for the whole purge before its
  retry. In the spare_alloc unit test, level 1 gives back all 8,192 blocks and a level 1 command
  waits 6,681 cycles (12.5 µs, about 12 update periods at one update per 533 cycles). No document
  gives the longest wait, a later return can extend the purge, and no test measures the update
  rate when commands meet such purges (design review row 32).
- A block request of one level in the one cycle between another level's last push of a page and
  that page's return to the pool sees no pool page, so with nothing in grace it is answered
  rebuild needed although the page returns in the next cycle. This predates the purge. With the
  walker's timing we believe it cannot be reached from the command ring, and no test reaches it.
- `alloc_hold_taken` misses the clock by 74.0 ps buffered in `make synth-unit
  UNIT=arl_spare_alloc` (it missed by 85.1 ps before the purge and by 385.3 ps with its first
  form). The path runs from a FIFO head's page number through the generation mux, the stale
  compare and the pop to the FIFO's refill read, which decides whether the scrub read may take
  the ring's read port. Two buffer chains take about 440 ps of it, one on the head's page number,
  which selects 64 generations, and one on the refill read, which enables the ring's macros. An
  earlier run of nearly the same RTL (the move's pick with its own generation mux for the head, and
  the pop written as a sum of terms) gave -32.3 ps. The unit run puts 40 % of the period on the
  output, and the path has not been timed inside `arl_top`.
- The seed sweeps covered every unit testbench and, on the tree before the purge, every top-level
  test with seeds 1 to 4, then `ecc_correctable` with seeds 1 to 20 and `ecc_uncorrectable` with
  seeds 1 to 5 after the fix of their checks. On this tree, the top-level tests other than
  `update_measure_returns` ran with seed 1 only, although every one of them draws its lookups,
  host latency and resolver tables at random.
- With random initial values, flops behind the block's internal reset keep them until the first
  clock edge when the synchronized reset starts low without an edge. The reset checks of the
  checkers and of the testbench's port checker therefore start at the second edge, and with some
  seeds `res_valid` is random before the first edge.
- One run of `update_random_skewed` on an earlier tree stopped on the AXI manager checker's
  `r_known` assertion after the test's second reset. The testbench's host memory model has since
  been fixed: it could serve a later burst of one read ID first, or pick an index past the end of
  its queue, which would give that stop. It was not reproduced.
- The equivalence proof of mutant m24 assumes that every prefetch queue sees a restart after
  reset before it fetches. That rule of the executor is asserted in simulation by the command
  processor's checker but not proved, so m24 is settled only for executors that keep it.
- The proofs of m12, m35 and m45 still take 96 to 113 s of process time on one core, and that of m24
  63 s, against at most 56 s for the other three. The list queue, with its 6 entries of 5 beats and
  three peeked headers, takes most of the m12 and m24 time, and a list queue miter without its entry
  storage ran in about a third of the time.
- A host that returns an R beat with an ID that names no read of the block (3 and above) breaks
  AXI4. The AXI manager drops the beat and sets ERR_STATUS.unknown_rid, but if the beat belonged
  to one of the block's reads, that read never completes and the command processor stops there
  without halting. The drop raises IRQ_STATUS.error, and the open read keeps STATUS.quiet clear, so only a reset
  of the block together with the interconnect recovers (`axi_manager` unit test, lost last beat).
  A beat whose ID names a client that has no burst outstanding is not detected and corrupts that
  client's burst count.
