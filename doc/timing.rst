=================
Annecy-LPM timing
=================

Timing at full size comes from synthesis only: ASAP7 at the slow corner, a 1876 ps clock (533 MHz), and the
RAM wrappers built from fakeram7 and fakeregfile macros (``ARL_ASAP7_MACROS``), which synthesis
keeps as black boxes. OpenSTA times data pins only, because the resets are not buffered before
placement. Each figure is given twice. "As synthesized" is the netlist as it leaves Yosys, where
the nets into the macros are unbuffered because ABC cannot see a macro pin's load, so a tile
address net shows a single stage of up to tens of ns. "Buffered" is the same netlist after
OpenROAD's ``repair_design -pre_placement``, with no wire load. In a unit run the unit's ports
carry 40 % of the period as input or output delay, which is pessimistic for ports inside
``arl_top``. The layout units are timed after routing at both corners, at a reduced size, and
``doc/layout.rst`` gives those results.

Where the clock stands
======================

The whole block meets 1876 ps at the slow corner once its macro nets are buffered, with no wires.
On 06240cc, whose RTL is that of the current tree, ``make synth`` gives 0 of 110 endpoint groups
failing buffered, worst 70.5 ps from spare level 1's slot register into a spare page's action macro
address. The command processor has 125.1 ps, the spare memory 70.5 ps, level 5 280.7 ps and the
allocator 226.3 ps. As synthesized, 25 groups fail, each on an unbuffered net into macros or on the
page RAMs' clear start net. The run was two calls of ``syn/synth_top.sh``. The first, with
``ARL_SYNTH_NETLIST_ONLY=1`` and ``ARL_SYNTH_REUSE`` naming a build of 638232a, synthesized
``arl_regs`` and ``arl_cmd_release`` again and took the other 214 module netlists from that build,
whose RTLIL was the same (2.9 minutes). The second, with ``ARL_SYNTH_SKIP=1``, ran the timing steps
(38 minutes, 14.3 GB at most, in the buffering). The build of 638232a synthesized all 216 modules
in 24 minutes with four module runs side by side. Buffering inserted 563,215 buffers in 1,021,450
nets. No path has wires, and the fast corner was not run at full size.

Unit by unit, every read path meets 1876 ps after buffering, with the least slack (50.7 ps, on
e458fcd or older) on the spare action page read. Units alone below gives the tree of each unit
run.

The figures of 71c796e follow. That tree failed 36 of 110 endpoint groups as synthesized, 25 of them
on unbuffered macro nets, and the command processor's fetch address registers missed by up to 604.6
ps on logic depth. Buffered (OpenROAD buffering, then OpenSTA, run by hand on the 71c796e netlists),
23 of 110 groups failed, worst -710.7 ps in the command processor, -470.8 ps in the spare memory and
-127.2 ps at level 5's action address fan-out. The fixes since are in Units alone below.

Whole block
===========

Worst setup slack per unit on 06240cc (RTL of the current tree), from the report of ``make synth``
(``syn/synth_report.py``). "All" is every endpoint group of the unit, "to other units" the paths that
start in it and end in another unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - As synthesized, all
     - As synthesized, to other units
     - Buffered, all
     - Buffered, to other units
   * - ``g_fixed[0].u_fixed_level``
     - 437.7 ps
     - 583.0 ps
     - 182.2 ps
     - 586.6 ps
   * - ``g_fixed[1].u_fixed_level``
     - 437.7 ps
     - 581.9 ps
     - 182.2 ps
     - 664.5 ps
   * - ``g_fixed[2].u_fixed_level``
     - 428.1 ps
     - -996.4 ps
     - 228.2 ps
     - 696.4 ps
   * - ``g_fixed[3].u_fixed_level``
     - -1199.6 ps
     - -6346.5 ps
     - 109.6 ps
     - 697.1 ps
   * - ``g_fixed[4].u_fixed_level``
     - -8022.4 ps
     - -123797.2 ps
     - 441.7 ps
     - 476.5 ps
   * - ``g_fixed[5].u_fixed_level``
     - -123797.2 ps
     - -62.6 ps
     - 280.7 ps
     - 274.3 ps
   * - ``g_spare[0].u_spare_level``
     - 641.4 ps
     - -45.5 ps
     - 729.9 ps
     - 151.5 ps
   * - ``g_spare[1].u_spare_level``
     - 641.4 ps
     - -14.5 ps
     - 737.2 ps
     - 70.5 ps
   * - ``g_spare[2].u_spare_level``
     - 635.3 ps
     - 82.4 ps
     - 735.7 ps
     - 119.9 ps
   * - ``u_cmd_proc``
     - 277.3 ps
     - -2763.6 ps
     - 125.1 ps
     - 691.4 ps
   * - ``u_key_front_end``
     - 589.8 ps
     - 624.7 ps
     - 597.7 ps
     - 595.4 ps
   * - ``u_nh_resolver``
     - -3270.2 ps
     - 822.4 ps
     - 311.7 ps
     - 810.1 ps
   * - ``u_regs``
     - 476.3 ps
     - 479.9 ps
     - 418.5 ps
     - 382.8 ps
   * - ``u_reset_sync``
     - 1737.3 ps
     - no path
     - 1738.9 ps
     - no path
   * - ``u_result_fifo``
     - 673.4 ps
     - 1560.8 ps
     - 598.6 ps
     - 1557.4 ps
   * - ``u_scrub_hold``
     - 609.3 ps
     - -2746.6 ps
     - 530.5 ps
     - 628.8 ps
   * - ``u_scrubber``
     - 365.1 ps
     - 1355.3 ps
     - 288.7 ps
     - 1309.5 ps
   * - ``u_spare_alloc``
     - -3263.1 ps
     - 737.8 ps
     - 226.3 ps
     - 710.9 ps
   * - ``u_spare_mem``
     - -378.1 ps
     - 778.4 ps
     - 70.5 ps
     - 729.9 ps
   * - ``u_update_walker``
     - 806.1 ps
     - -2786.8 ps
     - 691.4 ps
     - 747.0 ps
   * - ``u_vrf_stats``
     - 394.6 ps
     - 609.3 ps
     - 452.9 ps
     - 530.5 ps

The rest of this section describes the run on 71c796e.

``make synth`` elaborates ``arl_top`` with the flow's slang front end, which makes a module of each
of the 608 instances. ``syn/unique_modules.py`` compares them, after renumbering the internal names
that the front end numbers across the whole design, and keeps the 216 distinct modules. One spare
page port and its two RAM wrappers stand for all 64 pages, for example, while the six fixed
levels keep their own memories, engines and scrub ports because their parameters differ. Each
distinct module goes once through the flow's synthesis with the speed script, with its children
as black boxes. The netlists are concatenated into one hierarchical netlist of ``arl_top``, which
OpenSTA and OpenROAD link and time. Because each module is mapped on its own,
nothing is optimized across a module boundary, so a constant on a unit port is not propagated
into the unit.

Every figure in this part was measured by ``make synth`` on commit 71c796e, which has neither the
command processor change of 949705d nor the flow changes after it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - distinct modules
     - 216, for 608 instances
   * - cells
     - 2,782,460, of which 2,771,037 standard cells and 11,423 macros
   * - macros
     - 10,591 ``fakeram7_2048x39``, 512 ``fakeram7_256x256`` and 320 ``fakeregfile_128x64``, 882.1 Mbit
   * - area
     - 37.34 mm², of which 37.02 mm² macros and 0.32 mm² standard cells
   * - run time
     - 95.6 minutes for elaboration and module synthesis with three module runs side by side (``ARL_SYNTH_JOBS=3``, cores 2 to 7 of an 8-core machine shared with other jobs, load average near 22), then about 17 minutes for the timing as synthesized
   * - longest module
     - level 5's node RAM wrapper (``arl_sram_sp``, 279 tiles), 67.3 minutes, 1.3 GB
   * - memory of the timing as synthesized
     - 12.8 GB resident (OpenSTA), read from the process list during the run

The cell counts and areas are those of each distinct module times its number of instances. Yosys
passed 12 GB reading the linked netlist back in a run on ee2ed06 or older, so the script adds up the
modules' statistics instead of counting the netlist whole. Macros hold more bits than the tables
(788 Mbit with SECDED, see the SRAM sizes in the README) because every RAM wrapper rounds its width
up to whole 39-bit macro columns and its depth up to whole 2,048-word tiles (``arl_sram_sp``).

Endpoints are grouped by the unit they sit in. For every unit we also time the paths that start
in it and end in another unit, searching from the unit's own registers and macros, which covers
every path between units. Inside ``arl_top`` only the block's own ports carry the 40 % budgets.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst endpoint, as synthesized
     - Worst path to another unit, as synthesized
   * - ``g_fixed[0].u_fixed_level``
     - 390.3 ps
     - -224.2 ps
   * - ``g_fixed[1].u_fixed_level``
     - 390.3 ps
     - -168.1 ps
   * - ``g_fixed[2].u_fixed_level``
     - 413.0 ps
     - -954.3 ps
   * - ``g_fixed[3].u_fixed_level``
     - -1096.8 ps
     - -6363.0 ps
   * - ``g_fixed[4].u_fixed_level``
     - -8422.7 ps
     - -123949.4 ps
   * - ``g_fixed[5].u_fixed_level``
     - -123949.4 ps
     - -390.1 ps
   * - ``g_spare[0].u_spare_level``
     - 641.4 ps
     - -321.1 ps
   * - ``g_spare[1].u_spare_level``
     - 641.4 ps
     - -374.1 ps
   * - ``g_spare[2].u_spare_level``
     - 635.3 ps
     - 18.2 ps
   * - ``u_cmd_proc``
     - -604.6 ps
     - -2621.5 ps
   * - ``u_key_front_end``
     - 600.8 ps
     - -149.9 ps
   * - ``u_nh_resolver``
     - -3315.7 ps
     - -172.2 ps
   * - ``u_regs``
     - 512.3 ps
     - -114.7 ps
   * - ``u_reset_sync``
     - 1737.3 ps
     - no path
   * - ``u_result_fifo``
     - 673.4 ps
     - 1560.8 ps
   * - ``u_scrub_hold``
     - 135.5 ps
     - -2754.8 ps
   * - ``u_scrubber``
     - 418.6 ps
     - 1322.3 ps
   * - ``u_spare_alloc``
     - -3184.1 ps
     - -227.1 ps
   * - ``u_spare_mem``
     - -559.0 ps
     - -174.2 ps
   * - ``u_update_walker``
     - 778.5 ps
     - -123729.0 ps
   * - ``u_vrf_stats``
     - 375.4 ps
     - -198.1 ps

The block's inputs reach registers with 418.6 ps to spare and its outputs with 223.9 ps. The
script prints 111 groups (a unit, its paths to other units, its paths from its macros, each of
its sub-instances, the inputs and the outputs), 110 of them with a path, and 36 fail as
synthesized. In 25 of those the worst path has a stage above 200 ps, an address, data or enable
net into several macros that leaves synthesis unbuffered. The worst, level 4's slot register into
level 5's node macros, has one 124.7 ns stage with 3,906 loads. These include:

- In ``u_spare_mem``, the head of a spare write queue's pending FIFO reaches a page's node macro
  address through the node scrub port's write-back decision, the page select and the page port in
  43 cells (-559.0 ps), with a last stage of 279.2 ps into 8 macros.
- The node read requests of the spare levels, and fixed level 5's slot that spare level 1 reads
  from, reach the page macros with -321.1 ps to -390.1 ps, ending in the same kind of 8-macro net.

The other 11 fail on logic depth, and all of them end at ``u_cmd_proc``'s fetch address registers:

- Inside ``u_cmd_proc``, the ring fetch's read pointer reaches the release fetch's address register
  through the executor's decode in 51 cells (-604.6 ps) and the list fetch's in 48 cells
  (-395.8 ps).
- The done flags of the RAM clears and inits (``clear_done``, ``init_done``) of seven units and
  ``u_regs``'s enable reach the release fetch's address register through 40 to 42 cells, with
  -227.1 ps at worst (from ``u_spare_alloc``) and -114.7 ps from ``u_regs``.

Commit 949705d registers the command processor's list and release windows and its fetch request
size, so on that tree the paths of the last two items end at the new window registers or at the
request size register instead. Those paths are timed only with ``arl_cmd_proc`` alone (see Units
alone below). The whole block was not synthesized again on that tree.

Buffered
--------

The buffered run of the same netlist in one OpenROAD process (``repair_design``, then timing) did
not finish. Its ``repair_design`` completed after about 23 minutes and inserted 564,152 buffers on
1,018,370 nets, and the process was then killed by the kernel for want of memory at 17.4 GB
resident, during the first timing queries, on a machine of 24 GB shared with other jobs, so
``make synth`` ended with status 2. The step now buffers in OpenROAD, writes the buffered netlist
and times it in a fresh OpenSTA (``syn/buffer_netlist.tcl``). Those two steps were run by hand on
the module netlists of the 71c796e run, with the environment that ``syn/synth_top.sh`` gives them,
on an otherwise idle machine: buffering 17.9 minutes and 14.7 GB, timing 13.1 minutes and 14.8
GB, and ``syn/synth_report.py`` then passed on the build. ``make synth`` has not run end to end with
them. Buffered, 23 of 110 groups fail on 71c796e. The worst is inside ``u_cmd_proc`` (-710.7 ps,
the ring fetch's read pointer into the release fetch's address register, which commit 949705d
reworked), then ``u_spare_mem`` (-470.8 ps, a write queue FIFO's read pointer through the node
scrub port's write-back decision into a page macro), level 5 (-127.2 ps, the walk's slot count
into the chip enable of action tile 1,507, an address fan-out over 1,854 tiles with no wires
yet) and ``u_spare_alloc`` (-24.9 ps). Between units the RAM clear and init done flags reach
``u_cmd_proc``'s release fetch address register with -249.5 ps, and a spare level's slot register
reaches the page macros' enables with -205.8 ps.

The spare pages' write paths from the write queue into the page macros are part of this buffered
run, whose worst path into a page macro is the -470.8 ps one above. Timed alone from the module
netlists of this run (``syn/time_instance.sh``, the script of ``make time-instance``), with 40 % of
the period on its ports, ``arl_spare_pages`` meets 1876 ps on every path into a page macro, by 391.2
ps as synthesized and 441.5 ps buffered, so the page side of the write paths meets its cycle. Its
clear start net into the 128 page RAM wrappers, unbuffered, misses by 378.1 ps as synthesized and
meets with 1458.4 ps buffered.

Within ``make synth`` on 71c796e, ``syn/synth_top.sh`` ran through its module synthesis and its
timing as synthesized and then stopped in the buffered step. The cell, macro and area totals above
come from ``syn/synth_report.py`` run by itself on the finished module runs. Since 8d4f3b1 it prints
every finished part and then fails on a missing buffered table, and it passed on the same build
once the two buffered steps had been run by hand.

Not timed
---------

These paths were not timed:

- Hold paths. The fast corner was not run and the clock is ideal.
- The reset. ``rst_n`` is a false path, and the recovery and removal checks of the asynchronous
  resets were not run.
- Wire loads of any kind, because nothing is placed. ``make place-level`` did not reach a
  placement of level 5 in two runs (see Placement below).
- The whole block buffered within one uninterrupted ``make synth`` call. On 06240cc its module runs
  and its timing steps were two calls of the same script.

Placement
---------

``make place-level`` (``syn/place_level.sh``, level 5 by default) takes the level's memory from the
netlists of ``make synth``, floorplans it with the flow, places its macros and then its cells,
buffers the placed nets and times it again with wire loads estimated from the placement. Level 5's
memory holds 9,108 macros (3,906 node, 1,953 length, 1,395 pointer and 1,854 action) and 753,893
instances, in a core of 77.3 mm² at the flow's 40 % utilization (30.8 mm² of macros, 70,067 um²
of standard cells). It was run twice on the module netlists of 71c796e, whose level memory differs
from the current tree only in the write side of 11c8952, and neither run reached a placement.

In the first run the flow placed the macros itself. Its floorplan first tried to repair timing by
sizing, at about eight passes a minute over 436,945 failing endpoints on the unbuffered macro nets,
and removing the netlist's buffers instead merged nets one pin at a time and had not finished
after 25 minutes. With the setup margin set far below any slack, so that the floorplan's repair
has nothing to do, the floorplan finished in about 12 minutes. The flow's macro placer
(``rtl_macro_placer``) was then still clustering the level with TritonPart after 64 minutes (97
minutes of CPU on two threads, 2.8 GB) and was stopped.

In the second run (``ARL_MACRO_GRID=1``) a script puts the macros into an even grid in name order,
274 columns by 34 rows at a pitch of 32.1 by 258.6 um, and locks them (``syn/macro_grid.tcl``).
Inside the flow the macro placer then skips, but the tap cell step was still cutting the core's
rows around the 9,108 macros after 20 minutes and was stopped. The script's own step
(``syn/place_grid.tcl``: pins, global placement around the locked macros, placed buffering) was
killed by the machine's out-of-memory killer at 22.5 GB during the global placer's initialization.
A whole-block timing (806a53d or older) ran beside it with 12 GB and was killed first, so the
placer alone held 22.5 GB when it was killed, on a 24 GB machine.

So no path of the level has wires. The level's read paths meet 1876 ps buffered without wires (the
action address into the 1,854 action macros by 99.3 ps on 2ab8b7d or older, see Units alone), and
how much of that margin the wires across a core of 8.8 mm take is not known. A placement of this
size needs a machine with more memory, or a level memory cut into placement blocks of a few hundred
macros each.

Units alone
===========

.. list-table::
   :header-rows: 1

   * - Path
     - Unit run
     - Tree
     - Slack as synthesized
     - Slack buffered
   * - node read of levels 0 to 3 (macro, 5-tile mux, SECDED, window shift), level 3
     - ``arl_fixed_level``, ``Level=3``
     - 2ab8b7d or older
     - 470.8 ps
     - 273.7 ps
   * - whole level 3
     - same
     - 2ab8b7d or older
     - -1349.1 ps (address net to 60 macros)
     - 93.7 ps
   * - unregistered action read of level 5, 1,854 tiles
     - ``arl_fixed_level``, ``Level=5 NodeDepth=2048 ActionDepth=3796992 Latency=6``
     - 2ab8b7d or older
     - 564.3 ps
     - 415.4 ps
   * - action address into the 1,854 level 5 action macros
     - same
     - 2ab8b7d or older
     - -58615.9 ps (unbuffered)
     - 99.3 ps
   * - spare walk, storing rule and first-zero encoder
     - ``arl_spare_walk``
     - 2ab8b7d or older
     - 899.4 ps
     - 179.7 ps
   * - level 5 walk stage into the action tiles' chip enables (other RAM wrappers reduced to their ports, 40 % port budgets)
     - ``arl_top.g_fixed[5].u_fixed_level`` from the module netlists of ``make synth``, ``syn/top_timing.tcl``
     - 71c796e, then 11c8952 (``arl_level_write`` synthesized again)
     - not taken
     - -127.2 ps, then 433.7 ps (engine slot register to action tile 1,507's chip enable)
   * - level 5 length and pointer RAMs, and node RAM from the level's registers
     - same
     - 11c8952
     - not taken
     - 461.0 ps, 323.4 ps and 332.5 ps
   * - level 5 slot input (``prev_slot``, 750 ps input budget) into the node tiles' chip enables
     - same
     - 71c796e, then 11c8952
     - not taken
     - -304.0 ps, then -274.3 ps
   * - ``all_init_done`` at its whole-block arrival (269.6 ps, bbd4ac7 or older) into the command processor
     - ``arl_cmd_proc``
     - 21986e9, then ae7bfb1
     - 830.9 ps, then ends at ``all_init_done_q``
     - 789.9 ps (no path to a fetch address), then 1576.4 ps
   * - spare memory, worst path into a page macro pin (pages 0, 40 and 63 kept, 200 ps input delay)
     - ``ARL_SYNTH_INSTANCE=arl_top.u_spare_mem make synth``, then ``make time-instance INSTANCE=arl_top.u_spare_mem`` with ``ARL_STUB`` and ``ARL_INPUT_DELAY=200``
     - 71c796e
     - -556.0 ps (level 3 node queue FIFO read pointer)
     - -470.7 ps (same path)
   * - same
     - same
     - 4920717
     - -333.6 ps (slot seq to a node macro address)
     - -44.6 ps (slot seq to a node macro enable)
   * - same
     - same
     - 72d6631
     - 32.4 ps (node access slot to a node macro address)
     - 200.6 ps (action access slot to an action macro address)
   * - allocator, worst path between registers (buffered: ``current_page_q`` to ``page_generation_q``)
     - ``arl_spare_alloc``
     - 72d5f62
     - 377.5 ps
     - 276.6 ps
   * - allocator recycle FIFOs (worst of three)
     - same
     - 72d5f62
     - 346.0 ps
     - 214.7 ps
   * - allocator block state and pass lists
     - same
     - 72d5f62
     - 334.9 ps
     - 203.2 ps
   * - AXI manager, worst path of any kind (a client's valid through to ``axi_client_quiet`` or ``axi_client_wr_data_ready``)
     - ``arl_axi_manager``
     - 453aa77, then 750de1b (write fault)
     - 143.7 ps, then 144.4 ps
     - 106.6 ps, then 123.8 ps
   * - AXI manager, worst path between registers (a request splitter's address register)
     - same
     - 453aa77, then 750de1b
     - 1073.4 ps, then 954.5 ps
     - 988.8 ps, then 938.4 ps
   * - AXI manager, worst path into a register of the write side (from a client's data valid or AWREADY)
     - same
     - 453aa77, then 750de1b
     - 724.9 ps, then 689.0 ps
     - 683.6 ps, then 666.9 ps
   * - allocator output ``alloc_hold_taken`` (from the request index, head stale flags)
     - same
     - 72d5f62
     - 405.5 ps
     - 368.9 ps
   * - allocator after the review's test changes (RTL of 97ccc6a): registers, FIFOs, ``alloc_hold_taken``, ``hold_alloc_access`` to ``alloc_hold_taken``
     - same
     - 54936ef
     - 383.8 ps, 383.8 ps, 407.5 ps, 87.2 ps
     - 265.2 ps, 228.6 ps, 292.1 ps, 64.0 ps
   * - spare node page read (macro, tile mux, hold, 64-way page mux)
     - ``arl_spare_mem``, hierarchical, area script
     - e458fcd or older
     - 756 ps or more
     - 1378.8 ps or more
   * - spare action page read (page mux, SECDED, to the level)
     - same
     - e458fcd or older
     - not reported
     - 50.7 ps or more
   * - spare write queue, request port to a level's page write one-hot (20 % of the period between the port budgets)
     - ``arl_spare_write_queue``
     - b3a9aa3 or older
     - 25.4 ps
     - 9.3 ps
   * - spare write queue, registers (worst: request port to the early owner lookup's target register)
     - same
     - b3a9aa3 or older
     - 433.5 ps
     - 342.1 ps
   * - spare pages, page write one-hot to a page macro
     - ``arl_spare_pages``, hierarchical, area script
     - b3a9aa3 or older
     - not reported (register pins only)
     - not finished
   * - spare pages, any input port to a page macro pin (page decode, page port, RAM wrapper), 750 ps input delay
     - ``make time-instance INSTANCE=arl_top.u_spare_mem.u_pages`` on the module netlists of ``make synth``
     - 71c796e
     - 391.2 ps (owner entry to a node macro address)
     - 441.5 ps (owner entry to an action macro address)
   * - resolver tables (group, threshold compare, member and next-hop reads)
     - ``arl_nh_resolver``
     - 2ab8b7d or older
     - 499.5 ps
     - 399.9 ps
   * - compare engines alone
     - ``arl_fixed_pe``, ``arl_spare_pe``
     - a9bec13 or older
     - 384 ps and 343 ps
     - not run
   * - level 5 walk stage alone
     - ``arl_walk_stage``, ``Level=5``
     - 319ff34 or older
     - 341 ps
     - not run
   * - command processor, worst path from a register (list fetch read pointer, executor decode, fetch address)
     - ``arl_cmd_proc``
     - 71c796e
     - -181.4 ps (to the list fetch's own address, 38 cells)
     - -323.5 ps (to the release fetch's address, 51 cells)
   * - command processor, worst path from an input port (750 ps input delay; ``regs_cp_config`` to the completion request register)
     - same
     - 71c796e
     - -784.6 ps
     - -892.9 ps
   * - command processor with the window stage and the registered request size, worst path from a register (list fetch's request size to its address)
     - same
     - 949705d
     - 462.2 ps
     - 372.5 ps
   * - the same, worst path from an input port (750 ps input delay; the ring base in ``regs_cp_config`` to the ring fetch's address)
     - same
     - 949705d
     - -139.1 ps
     - -198.3 ps

Measured by ``make synth-unit UNIT=<module> [PARAMS=...]``, the spare memory with
``ARL_SYNTH_HIERARCHICAL=1 ARL_ABC_AREA=1``, because ABC's speed script does not finish on its
flattened netlist of about 0.9 M gates (on e458fcd or older, the area script mapped it in 18
minutes of a 40-minute run: 1,144,292 cells with 768 macros, 54.0 Mbit and 2.40 mm²). The tree of
the rows from earlier rounds was not written down. For those rows the column names the commit that
first recorded the figure, so the run was on that tree or an older one, and the text marks such a
commit "or older" as well. The command processor's buffered
figures come from the stage grouping of the buffered netlist, which ``make synth-unit`` prints since
commit 573d605 (``buffered_stage_timing.txt``). The page mux is an AND-OR tree with a
registered one-hot select (``arl_spare_page_mux``). The allocator's release check used to write the
state word in the cycle of its tag compare (-132.1 ps buffered, e458fcd or older). The write now
leaves a register a cycle later, with a forward for a read of the same block.

Spare memory
------------

In a run on e458fcd or older, the spare memory, synthesized alone at full size with hierarchy and
the area script (``ARL_SYNTH_HIERARCHICAL=1 ARL_ABC_AREA=1 syn/synth_unit.sh arl_spare_mem``, 40
minutes), met 1876 ps on its page read paths but not on its write paths. A write slot's request port
to a page macro's enable missed by 701.6 ps buffered, the same port to the scrub page-select
register by 227.4 ps, the node scrub ports' write-back by up to 41.9 ps, and the table-write path
through the owner lookup to a page's tile select by 543.3 ps as synthesized. The write decode and
the owner lookup now happen before the slot (see ``doc/microarchitecture.rst``, Memories), and the
write queue was timed alone (see the table above). ``arl_spare_pages`` was synthesized alone as well
(788,837 cells on b3a9aa3 or older, hierarchical, area script), but its buffered timing to the page
macros did not finish. The pages alone, timed from the module netlists of the 71c796e whole-block
run with 40 % of the period on their ports, meet 1876 ps into every page macro pin with 441.5 ps
buffered (``make time-instance``). No run has timed the write path buffered from a request port of
the spare memory to a page macro with the unit's own port budgets.

As synthesized in the whole-block run of 71c796e, the worst path into the page macros (-559.0 ps)
runs from the head of a pending FIFO of the write queue through the node scrub port's write-back
decision into a page's node macro address, in 43 cells with a last, unbuffered stage of 279.2 ps
into 8 macros. The spare level read requests reach the page macros with -321.1 ps to -390.1 ps, on
the same kind of unbuffered net. A scrub read still looks up its page's owner from the scrub slot's
target in the cycle of the macro enable, because ``arl_scrub_port`` needs the owner check to decide
the read. In the write queue, spare level 1's table-write take drives the queue and FIFO enables as
well as the page one-hots, which put about 140 ps of buffers on that path in the write queue's unit
run (b3a9aa3 or older).

Command processor
-----------------

In ``arl_cmd_proc`` alone on 949705d, with the window stage and the registered request size, every
path from a register meets 1876 ps, as synthesized and buffered. On 71c796e, before that change,
the paths from registers missed by 181.4 ps into the list fetch's
address, 167.4 ps into the release fetch's and 3.6 ps into the ring fetch's (index to address
inside the queue) as synthesized. Buffered they missed by 323.5 ps, 307.8 ps and 242.1 ps, by
151.3 ps into the executor's consumer index, by 167.5 ps inside the AXI manager and by 30.5 ps
inside the completion writer. The AXI manager and the completion writer did not change, and on
949705d their worst register paths came out at 589.4 ps and 513.9 ps buffered, so a flattened
run of this unit moves by a few hundred ps with ABC's choices alone. The misses left on 949705d
start at input ports with 40 % of the period as input delay: the ring base to the ring
fetch's address (-139.1 ps as synthesized, -198.3 ps buffered) and a completion ring field to the
completion request register (-37.2 ps and -121.8 ps). Inside ``arl_top`` both words come straight
from ``u_regs``'s registers. The whole-block run on 71c796e, where these two paths are the same as
on 949705d, gives the ring fetch's address 360.2 ps from ``u_regs``'s ring size register and every
endpoint of the completion writer at least 255.4 ps, as synthesized (see Whole block above).

Spare allocator
---------------

The purge of returned pages first missed the clock in the allocator. The return's priority pick
over the 64 pages also selected each FIFO's newest entry number for the purge, and a move put the
head's generation compare and the choice of FIFO in front of the ring's write enable. The purge
now starts one cycle after the return from the registered page number, and a move is picked in
one cycle and popped and pushed from a register in the next (see ``doc/microarchitecture.rst``,
Spare allocator). The FIFO's refill read also takes the late pop as a select only. Measured by
``make synth-unit UNIT=arl_spare_alloc``, buffered:

.. list-table::
   :header-rows: 1

   * - Path
     - With the purge, before the fix (e6ca368 or older, and 6ac75bd or older for 5.1, 119.6 and 299.0 ps)
     - After the fix (f2196cf)
   * - worst path between the allocator's registers
     - -302.2 ps (``current_page_q`` to ``page_generation_q``)
     - 335.8 ps (``return_page_q`` to ``purge_last_q``)
   * - recycle FIFO head to the allocator's registers
     - -248.8 ps (to ``purge_last_q``)
     - 388.6 ps (to ``alloc_regs_stats``)
   * - recycle FIFO rings
     - 5.1 ps (FIFO head to a ring macro)
     - 245.0 ps (``hold_alloc_access`` to the scrub port)
   * - block state and pass lists
     - 119.6 ps
     - 342.5 ps
   * - inputs to registers
     - 299.0 ps
     - 245.0 ps
   * - FIFO head to ``alloc_hold_taken``
     - -385.3 ps
     - -74.0 ps

As synthesized, the worst figure went from -195.5 ps (FIFO head to ``alloc_hold_taken``, 6ac75bd or
older) to 0.1 ps (the same path, f2196cf). On the tree just before the purge (e6ca368 or older) the
same target gave 144.9 ps at worst inside the allocator and -85.1 ps on the output path, which
therefore missed before the purge as well.

The path of ``alloc_hold_taken`` runs from a FIFO head's page number through the generation mux, the
stale compare and the pop to the FIFO's refill read, which decides whether the scrub read may take
the ring's read port. In the run of f2196cf two buffer chains took about 440 ps of it, one on the
head's page number, which selects 64 generations, and one on the refill read, which enables the
ring's macros. An earlier run of nearly the same RTL (the move's pick with its own generation mux
for the head, and the pop written as a sum of terms) gave -32.3 ps (6ac75bd or older). The unit run
puts 40 % of the period on the output, and the path has not been timed inside ``arl_top``.

The head's stale check then moved off the pop. Every entry of a recycle FIFO's head buffer now
carries a stale flag, set by the generation compare as it comes in from the ring and by its page's
return, so the pop, the ring's read enable and ``alloc_hold_taken`` start at registers (see
``doc/microarchitecture.rst``, Spare allocator). Measured by ``make synth-unit
UNIT=arl_spare_alloc``, buffered, the output went from -74.0 ps on f2196cf to 368.9 ps on 72d5f62,
and every endpoint group meets the clock (least 203.2 ps, in the block state, whose RTL did not
change, so the swing from 342.5 ps on f2196cf is the run's own variation).

The 200 ps input delay of the spare memory rows is the slot kind's arrival at the spare memory in
the 71c796e whole-block run (177 to 184 ps). On 71c796e that setup gives -470.7 ps against -470.8
ps in the whole block. The RAM wrappers of the other 61 pages are reduced to their ports, and all
64 page ports are kept, so the page-select nets carry their real loads.
