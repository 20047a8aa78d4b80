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
  top pages to software for subtrees of its own, and a page parked by its generation count is
  reclaimed on demand.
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
| `make coverage` | the report of the `make test COVERAGE=1` runs, which it makes first unless a complete set of them was run with the same seed on the same files of `rtl/` and `dv/` and the same Makefile; fails below 90 % of the line or branch points of `rtl/*.sv`, on a test-plan cover point never hit, or on a run that fails or left no data (see `doc/test_plan.rst`) |
| `make formal` | the SymbiYosys proofs of `dv/formal/` at the formal size, one line per proof (see Formal below) |
| `make mutants` | the 56 deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its unit test; a survivor that an equivalence proof in `dv/mutants/proofs/` settles counts as proved |
| `make unit U=<unit>` | one unit testbench |
| `make model` | the Murphi models of the update protocol (needs the `rumur` package), outside CI |
| `make sizing` | the SRAM sizing run, outside CI |
| `make cases` | regenerates the committed case sets in `dv/tests/cases/` |
| `make synth-unit UNIT=<module> [PARAMS=Name=Value]` | one module through the flow's synthesis with per-stage timing at the slow corner, outside CI |
| `make synth` | the whole block at full size with the ASAP7 macros, timed per unit instance at the slow corner, outside CI (see Timing below) |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, Python 3.11
(standard library only), and ccache, which `.ci/run` installs when it is missing.

The top-level testbench is built once at -O1 and its tests run side by side, one per core, while
the unit testbenches build at a lower priority. Every task of the top-level and unit testbenches
opens with `/*verilator no_inline_task*/`, so Verilator emits it as one C++ function instead of
copying it into each caller, and new tests keep that form (see the head of
`dv/tb/arl_tb_tests.svh`). The command processor's four register bus tasks are the exception,
because the pragma there changes the order of its random draws. The -O1 build takes about half
the compile time of -O2 (333 s against 651 s of CPU) and ran two tests within 7 % of the -O2
speed; the whole suite was not compared. A profile of the top-level simulation finds about 85 % of
the time in the design and its checkers, spread over Verilator's evaluation functions, and 9 % in
Verilator's check of whether each of about 1,150 assertions is enabled, which it offers no option
to drop.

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
direct load, all 57 top-level tests took 701 s of CPU on the plain build, and
`dv/tb/run_top.sh` lists them longest first by those times.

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
measure are `measure` (lookups only), `update_measure` (lookups with adds and deletes) and
`update_measure_retries` (the same with adds that retry on a stale recycle entry).

| target | requirement | measured | measured by |
|---|---|---|---|
| latency | constant, at most 64 cycles | 61 cycles for every result, lookups between token and write slots included (minimum = maximum = 61) | `make test` (`measure`, `update_measure`, `update_measure_retries`) |
| throughput, no updates | 533 M lookups/s at 533 MHz | 1.0000 results per cycle over the measured window, so 533 M/s at 533 MHz | `make test` (`measure`) |
| throughput, one update per 533 cycles | at least 528 M/s | 0.9925 results per cycle with a lookup offered every cycle, so 529 M/s at 533 MHz | `make test` (`update_measure`) |
| the same, with retries | at least 528 M/s | 0.9924 results per cycle, 8.08 lost slots per delete and add pair, one stale retry in the window (see the known issues) | `make test` (`update_measure_retries`) |
| command rate | adds and deletes without spare allocation at one per 133 cycles or better, lookups at full rate | 130 cycles per add or delete from the ring | `make test` (`update_measure`) |
| clock | 533 MHz at the ASAP7 slow corner | every read path meets 1876 ps after buffering (least slack 50.7 ps, spare action page read); the spare memory's write paths miss by up to 701.6 ps at its unit ports; synthesis only, unit by unit; the whole block is not timed (see Timing and the known issues) | `make synth-unit`, see Timing |
| coverage | 90 % of the RTL's lines and branches, every test-plan cover point | 99.4 % of line points (766 of 771) and 98.9 % of branch points (1,293 of 1,307) of `rtl/*.sv`, with 28 points excluded as unreachable, and all 18 cover points hit | `make coverage` |
| formal | ordering, nothing lost or duplicated, fixed latency, at small sizes | 7 stage proofs by k-induction pass; the allocator's conservation holds to depth 24 (bounded) | `make formal` |
| mutants | every one of the table's rows killed, or proved equivalent, with at most two waived | 49 killed and 7 proved equivalent, none waived, in a fresh-clone run of `.ci/run` | `make mutants` |
| CI time | lint, elab and test within ten minutes, the whole run within half an hour | on an idle 8-core machine in a fresh clone with an empty HOME: lint 22 s, elab 38 s, test 308 s (6.1 minutes for the three), coverage 456 s, formal 153 s, mutants 652 s, 27 minutes in all; about 14.5 minutes estimated for lint, elab and test on two cores (see the known issues) | `.ci/run` |
| protocol models | no error, no deadlock | both Murphi models pass, and each rule-off variant fails as it must (not rerun since the update path was built; the models did not change) | `make model` |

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
rewritten software nodes, a page kept from the pool by its generation count, the clearing of
uncorrectable words that hold no live data, and scrub reads of the allocator RAMs during release
bursts and stale drains.

### Timing

Timing comes from synthesis only: ASAP7 at the slow corner, a 1876 ps clock (533 MHz), and the
RAM wrappers built from fakeram7 and fakeregfile macros (`ARL_ASAP7_MACROS`), which synthesis
keeps as black boxes. OpenSTA times data pins only, because the resets are not buffered before
placement. Each figure is given twice. "As synthesized" is the netlist as it leaves Yosys, where
the nets into the macros are unbuffered because ABC cannot see a macro pin's load, so a tile
address net shows a single stage of up to tens of ns. "Buffered" is the same netlist after
OpenROAD's `repair_design -pre_placement`, with no wire load. Unit ports carry 40 % of the
period as input or output delay, which is pessimistic for ports inside `arl_top`.

| path | unit run | slack as synthesized | slack buffered |
|---|---|---|---|
| node read of levels 0 to 3 (macro, 5-tile mux, SECDED, window shift), level 3 | `arl_fixed_level`, `Level=3` | 470.8 ps | 273.7 ps |
| whole level 3 | same | -1349.1 ps (address net to 60 macros) | 93.7 ps |
| unregistered action read of level 5, 1,854 tiles | `arl_fixed_level`, `Level=5 NodeDepth=2048 ActionDepth=3796992 Latency=6` | 564.3 ps | 415.4 ps |
| action address into the 1,854 level 5 action macros | same | -58615.9 ps (unbuffered) | 99.3 ps |
| spare walk, storing rule and first-zero encoder | `arl_spare_walk` | 899.4 ps | 179.7 ps |
| allocator decision cycle | `arl_spare_alloc` | 165.5 ps | 375.0 ps |
| allocator release check, then the state write a cycle later | same | 457.9 ps | 322.3 ps |
| allocator recycle FIFOs (worst of three) | same | 534.6 ps | 88.5 ps |
| allocator outputs (ECC event registered) | same | 111.5 ps | 67.8 ps |
| spare node page read (macro, tile mux, hold, 64-way page mux) | `arl_spare_mem`, hierarchical, area script | 756 ps or more | 1378.8 ps or more |
| spare action page read (page mux, SECDED, to the level) | same | not reported | 50.7 ps or more |
| spare write slot request to a page macro enable | same | not reported | -701.6 ps (40 % port budget) |
| spare table-write buffer to a page's tile select | same | -543.3 ps | not reported |
| resolver tables (group, threshold compare, member and next-hop reads) | `arl_nh_resolver` | 499.5 ps | 399.9 ps |
| compare engines alone | `arl_fixed_pe`, `arl_spare_pe` | 384 ps and 343 ps | not run |
| level 5 walk stage alone | `arl_walk_stage`, `Level=5` | 341 ps | not run |

Measured by `make synth-unit UNIT=<module> [PARAMS=...]`, the spare memory with
`ARL_SYNTH_HIERARCHICAL=1 ARL_ABC_AREA=1`, because ABC's speed script does not finish on its
flattened netlist of about 0.9 M gates (the area script maps it in 18 minutes of a 40-minute run:
1,144,292 cells with 768 macros, 54.0 Mbit and 2.40 mm²). The page mux is an AND-OR tree with a
registered one-hot select (`arl_spare_page_mux`). The allocator's release check used to write the
state word in the cycle of its tag compare (-132.1 ps buffered); the write now leaves a register
a cycle later, with a forward for a read of the same block. `make synth` synthesizes the whole
block at full size (11,103 macros, 788 Mbit) and times every unit instance the same two ways, but
it has not finished on the build machine (see the known issues).

### Formal

`make formal` runs every SymbiYosys script in `dv/formal/` and prints one line per proof with its
mode, depth, result and run time. It fails on any proof that fails, stays undecided or does not
run. In a fresh-clone run of `.ci/run` it took 153 s. The proofs read the RTL with
`ARL_FORMAL_SIZE` defined, which shrinks the spare pool to four pages of two blocks, the page
generation to 2 bits and the command sequence number to 4 bits, and changes nothing else.

| script | what it shows | mode |
|---|---|---|
| `front_end.sby` | an accepted lookup, a token, a write pair and a table write each leave on `next_slot` a fixed number of cycles after their grant | k-induction, depth 6 |
| `fixed_level.sby` | every slot leaves a fixed level (levels 0, 4 and 5) exactly its latency after it entered, with its kind, sequence number and tag | k-induction, depth 8 |
| `spare_level.sby` | the same for spare levels 1 and 3, with the spare memory's answers free | k-induction, depth 7 |
| `resolver.sby` | every lookup gives one result and every table write one done, 9 cycles after the slot entered | k-induction, depth 11 |
| `alloc.sby` | the allocator loses no block, grants none twice, and pushes, releases or grants none while it is tentative, owned or in grace | bounded, depth 24 |

The harnesses drive every input freely within the interface rules and check only the fields that
name a slot, so the data paths drop out of the models. Together the stage proofs give the fixed
lookup latency and show that no slot passes another on its way to the result FIFO (the result
FIFO itself has its own checker and no proof). The allocator check is bounded because its
recycle FIFOs keep their entries in RAM, and induction cannot relate those contents to the page
counts. Its cover task shows a block leaving grace for its FIFO at step 21. The same properties
run in simulation as concurrent assertions in the checkers of the spare allocator, the key front
end, the fixed and spare levels and the resolver.

## Known issues

Each line below is a failing test, a missing feature, an unmet or unmeasured target, or a
weakness found by a probe, a review or by reasoning.

- `make synth` does not finish at full size on the build machine, after two attempts. The flat run
  did not finish ABC's speed script on the spare memory in over two hours. The hierarchical run
  (`SYNTH_HIERARCHICAL=1` with the area script) was stopped after 54 minutes still in Yosys's
  optimization, because `read_slang` makes a module of every instance (725), so identical RAM
  wrappers are optimized and mapped once per instance. The whole-block cell count, area and
  per-unit slack inside `arl_top` are therefore unknown. The next step would be to synthesize
  each unique module once and stitch the netlists. `make pnr` does not exist.
- The spare memory, synthesized alone at full size with hierarchy and the area script
  (`ARL_SYNTH_HIERARCHICAL=1 ARL_ABC_AREA=1 syn/synth_unit.sh arl_spare_mem`, 40 minutes), meets
  1876 ps on its page read paths but not on its write paths. A write slot's request port to a
  page macro's enable misses by 701.6 ps buffered (56 cells, with the 40 % port budget, so about
  0 ps when a flop drives the port inside `arl_top`, an estimate), the same port to the scrub
  page-select register by 227.4 ps, and the node scrub ports' write-back by up to 41.9 ps. The
  table-write path from the node buffer's read pointer through the owner lookup to a page's tile
  select misses by 543.3 ps as synthesized, with one unbuffered 405 ps stage, and was not timed
  buffered. These paths were not fixed.
- The result FIFO keeps 6,241 bits in flops, above the flow's 4,096-bit memory limit, which
  `syn/config.mk` raises.
- SRAM is 788 Mbit including SECDED (level 5 alone 660 Mbit), above the plan's 300 to 550 Mbit
  estimate. The leaves' spare pointers are the first candidate to shrink.
- CI time is above the ten-minute aim on the two-core CI machine, after two attempts. On 8 cores
  lint, elab and test take 6.1 minutes and the whole run 27 minutes. Pinned to two cores (`taskset -c 0,1`,
  `JOBS=2`) in a fresh clone with an empty compiler cache, on a machine shared with other runs,
  lint took 25 s, elab 47 s and test 1,012 s (1,601 s of CPU, down from 1,875 s), so lint, elab
  and test took about 18 minutes there and about 14.5 minutes are estimated for an idle two-core
  machine, against the ten-minute aim, and the whole run with coverage, formal and mutants is
  estimated well past half an hour there. Most of the top-level simulation time is the design
  itself and its checkers. The figures of the 8-core run are in the measured results.
- Coverage misses 19 points (listed in `build/coverage/uncovered.txt` by `make coverage`): a
  table write naming a memory that its unit does not have, the executor's own table-write budget
  clamp, a completion request still waiting after its last data beat, TW_BUDGET written with 0 or
  above its maximum, saturated ECC counters, an error-log clear in the cycle of a new event, a
  grant in the cycle a block of the same page is pushed, a software owner write meeting an
  allocator owner change, a software node write routed to a level that owns its page, and a scrub
  of an owned spare page. Verilator counts nothing inside package functions that it inlines, so
  five points of `arl_pkg.sv` stay at zero although every test runs them. The point in
  `arl_spare_mem.sv` for a software node write to an owned page is not explained, because test
  `update_software_spare_page` writes an owner before its nodes and should reach it.
- The allocator's conservation properties hold only to depth 24 in `make formal` (bounded, not
  proved), and the harness assumes four timing rules of the walker that the allocator itself does
  not check (stated in `doc/microarchitecture.rst`, Spare allocator). Without them the bounded run
  finds owned blocks pushed to a FIFO or accepted for release. A cover of a parked page was not
  reached within 26 steps. The result FIFO has no proof.
- `update_parked_page` reaches a parked page only with `+PARK_LOOPS=254 +PARK_TRAFFIC=10`, which
  takes 1,422 s for 8.7 M cycles and passes with two stale answers before the level 3 add is
  granted. The default run, in `make test`, returns the page to the pool five times and does not
  park it. The spare allocator unit test parks a page in every run.
- Design review row 26: with every slot a scrub slot, the words of tables 0x90 to 0xA1 take four
  scrub slots each, which the documents now state. No test measures that rate.
- In `update_measure_retries` only one stale-entry retry falls in the measured window, because
  a page returns to the pool once. A retry on blocks in grace cannot be reached from the command
  ring, since an add starts about 66 cycles after the delete's last slot, when the freed blocks
  have left grace. If every add retried once, a delete and add pair would cost 10 slots per
  1,066 cycles, which is exactly 528 M/s with no margin.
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
- The top-level build compiles every testbench task as a function of its own with `-Wno-IMPURE`,
  a combination that Verilator calls unsupported. The unit testbenches that got the same change
  printed the same logs as before, while the top-level build was compared with the former inlined
  build on two tests only (equal cycle and lookup counts).
- With random initial values, flops behind the block's internal reset keep them until the first
  clock edge when the synchronized reset starts low without an edge. The reset checks of the
  checkers therefore start at the second edge, and with some seeds `res_valid` is random before
  the first edge.
- The command processor unit test fails with seed 3 on its bulk-load starvation check (5 cycles
  against a limit of 4); 52 other seeds pass, and `make test` runs seed 1. Not investigated.
- One run of `update_random_skewed` on an earlier tree stopped on the AXI manager checker's
  `r_known` assertion after the test's second reset. The testbench's host memory model has since
  been fixed: it could serve a later burst of one read ID first, or pick an index past the end of
  its queue, which would give that stop. It was not reproduced.
