========================
Annecy-LPM layout flow
========================

The whole block is far too large for one place and route run, so ``make pnr`` takes each unit of
``arl_top`` through the OpenROAD flow for ASAP7 on its own, at a reduced size. Each unit is a top
of its own, with the block's clock and a budget on every port, and it is signed off at 533 MHz at
both corners. The flow is configured by ``syn/config.mk`` and ``syn/constraint.sdc``, the same
files that ``make synth`` and ``make synth-unit`` use, and ``syn/pnr_report.py`` reads the results.

Layout size
===========

Defining ``ARL_LAYOUT_SIZE`` switches the size constants of ``arl_pkg`` to the layout size, and
every unit takes its depths from there. ``syn/config.mk`` defines it for every layout unit. Widths
that follow a depth (the ECMP group, next-hop and spare node indices) shrink with it, while the
table formats and the number of VRFs stay as shipped.

=================================== ==================================== ==================
Constant                            Shipped                              Layout size
=================================== ==================================== ==================
``FixedNodeDepth``, levels 0 to 5   2,048 to 571,392                     256, 256, 256,
                                                                         512, 1,024, 2,048
``FixedActionDepth``, levels 0 to 5 2,048 to 3,796,992                   256, 256, 256,
                                                                         1,024, 2,048, 4,096
``SparePages``                      64                                   4
``EcmpGroups``                      4,096                                16
``NextHops``                        65,536                               256
=================================== ==================================== ==================

The RAM wrappers still build every array over 4,096 bits from fakeram7 and fakeregfile macros, so
at the layout size most tables fill one tile of their macro, and level 5's action table fills two.
The spare pages keep their shipped 1,024 nodes. With smaller pages the allocator's state RAM and
recycle FIFOs fall under 4,096 bits and turn into flops, which made the allocator 63,332 cells.

Units
=====

=================== ===================== =====================================================
Unit                Top module            Parameters
=================== ===================== =====================================================
``key_front_end``   ``arl_key_front_end``
``fixed_level0``    ``arl_fixed_level``   ``Level`` 0, ``Latency`` 5 (likewise levels 1 to 3)
``fixed_level4``    ``arl_fixed_level``   ``Level`` 4, ``Latency`` 6 (likewise level 5)
``spare_level``     ``arl_spare_level``   ``SpareLevel`` 1
``spare_mem``       ``arl_spare_mem``
``spare_alloc``     ``arl_spare_alloc``
``update_walker``   ``arl_update_walker``
``nh_resolver``     ``arl_nh_resolver``
``result_fifo``     ``arl_result_fifo``
``cmd_proc``        ``arl_cmd_proc``      includes the AXI4 manager
``regs``            ``arl_regs``          ``EccSources`` 22, includes the error log
``scrubber``        ``arl_scrubber``
``vrf_stats``       ``arl_vrf_stats``
=================== ===================== =====================================================

Spare levels 2 and 3 differ from spare level 1 only in the level number they compare against, so
only spare level 1 is routed. The scrub hold and the reset synchronizer are a few flops each and
are left out.

Constraints
===========

Every unit is timed at the slow corner (WC, SS cells at 0.63 V and 100 °C) and the fast corner
(BC, FF cells at 0.77 V and 25 °C). The fakeram7 and fakeregfile macros have one timing view,
which both corners read.

====================== ==================================================================
Constraint             Value
====================== ==================================================================
clock ``clk``          1876 ps (533 MHz)
input delay            at most 750.4 ps (40 % of the period), at least 20 ps
output delay           at most 750.4 ps (40 % of the period), at least 20 ps
macro halo             2 um on every side
core utilization       40 %, placement density 0.5
====================== ==================================================================

The budgets apply to every port, ``rst_n`` included. Inside ``arl_top`` a unit gets its reset from
the synchronizer's flop, so a unit's reset port is timed like any other input and its recovery
and removal checks count. Only at ``arl_top`` itself is ``rst_n`` a false path, because there it
is the raw reset that the synchronizer takes in. There is no other exception.

Sign-off
========

A unit passes when all of the following hold on its final database:

- every signal net is routed,
- the detailed router leaves no DRC violation,
- the worst setup slack and the worst hold slack are zero or more at both corners, recovery and
  removal included.

``syn/pnr_report.py`` prints one line per unit with the standard cells and macros, their area, the worst setup and hold slack at each corner, the router's DRC count and the number of
unrouted nets. It reads the cell counts and areas from the flow's final metrics, and it checks that
the DRC report lists as many violations as the router's own metric. The flow reports slack only as
the worst over both corners, so the script times the final database and its extracted parasitics
again at each corner in OpenROAD, with the clock propagated as in the flow's final step, and checks
that the worse of the two corners matches the flow's own figure. The same OpenROAD run counts the
signal nets with two or more pins and no wire. A missing report, a missing metric or an output line
it cannot parse fails the script, and so does a unit that misses sign-off.

Running it
==========

``make pnr LAYOUT_UNIT=<unit>`` routes one unit and prints its line. ``make pnr`` routes every
unit in turn, and ``make pnr-report`` prints the lines of all units from the runs already made,
failing on any unit that has not been run. Runs go to ``build/pnr``, one flow variant per unit,
and the flow's log of each run is ``build/pnr/<unit>.log``. ``PNR_CORES`` sets the flow's
``NUM_CORES`` (2 by default).

The flow needs about 18 GB for 60,000 cells, so run one large unit at a time.

Results
=======

The lines of ``make pnr`` for the units routed so far, each run on two cores of an 8-core machine
shared with other work (load average near 22). Cells are the standard cells of the final
database, with the buffers and hold cells that the flow added and the tap cells, but without fill.
Area is that of these cells and the macros. Slack is in ps and area in um².

================= ====== ====== ======== ======== ======== ======= ======= ===== ======== =========
Unit              Cells  Macros Area     Setup WC Setup BC Hold WC Hold BC DRC   Unrouted Run time
================= ====== ====== ======== ======== ======== ======= ======= ===== ======== =========
``scrubber``      1,055  0      106.0    451.8    827.0    2.8     7.6     0     0        855 s
``update_walker`` 6,168  0      667.5    669.7    932.6    12.3    10.1    0     0        2,829 s
================= ====== ====== ======== ======== ======== ======= ======= ===== ======== =========

Both units are signed off. ``key_front_end`` and ``regs`` stopped in clock tree synthesis, where
the hold repair of their input paths ran out of buffers, and every other unit is still to be
routed. Only units below 10,000 cells have been through place and route so far. The table gives
the state of every unit, with its cells after synthesis as the flow's synthesis report
(``synth_stat.txt``) counts them at the layout size, macros included. The README's known issues
give the figures of the two units that stopped.

======================================= ============================ ==========================
Unit                                    Cells after synthesis        Laid out
======================================= ============================ ==========================
``scrubber``                            763                          yes, signed off
``update_walker``                       3,942                        yes, signed off
``regs``                                7,038                        stopped in clock tree
                                                                     synthesis on hold
``key_front_end``                       7,918, with 8 macros         stopped in clock tree
                                                                     synthesis on hold
``result_fifo``                         33,758                       no
``spare_alloc``                         23,661                       no
``spare_level``                         44,814                       no
``vrf_stats``                           49,044, with 16 macros       no
``nh_resolver``                         75,192                       no
``cmd_proc``                            81,373                       no
``fixed_level0``, ``fixed_level1``      83,302 and 83,742            no
``fixed_level2`` to ``fixed_level5``    not synthesized              no
``spare_mem``                           166,745                      no
======================================= ============================ ==========================

Reset check of the netlists
===========================

``make gate-reset`` synthesizes the units that drive the block's control outputs
(``key_front_end``, ``result_fifo``, ``cmd_proc`` and ``regs``) with the layout configuration and
simulates each netlist in Icarus with the platform's ASAP7 cell models and the project's macro
models. Every flop and macro starts unknown. The testbench holds ``rst_n`` low for four cycles
with every other input at zero, releases it, and then samples each control output the unit drives
(``req_ready``, ``res_valid``, the valids and readies of the AXI4 and AXI4-Lite ports that are
outputs, and ``irq``) on 32 falling edges. Any unknown or floating bit fails the unit.

All 13 control outputs were known after reset in every sampled cycle. On a copy of the regs
testbench with ``rst_n`` held high from the start, the same check failed with 96 unknown values
(``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` in all 32 cycles). The check covers the units one at a time, with their inputs at zero,
not the whole block with its units driving each other.

Whole-block netlist checks
==========================

Two checks run on one netlist of the whole block at the layout size, outside CI. ``syn/gate_top.sh``
makes it with ``syn/synth_top.sh`` (``ARL_SYNTH_LAYOUT_SIZE=1`` and ``ARL_SYNTH_NETLIST_ONLY=1``, three
module runs side by side), so each distinct module is synthesized once and the netlists are linked
into ``build/gate_top/synth/arl_top.v``. The netlist is made again only when a file of ``rtl/``, the
flow configuration or the synthesis scripts has changed.

Neither simulator takes that netlist with the platform's Verilog cell models on this machine.
Verilator passed 7 GB and Icarus 5 GB within a minute, and on the register block alone Verilator
wrote about 2 KB of C++ per cell for the UDP flops and timing checks of those models. So ``syn/gate_top.sh`` runs every module of the netlist through Yosys on its own,
with the cells read from the platform's Liberty files (typical corner, RVT) and flattened into it,
and writes it back as gates (``build/gate_top/gates/arl_top_gates.v``). Instances of other modules
and of the macros are kept, and the macros are simulated with the project's models. Note that the
flops of these gate models take an unknown asynchronous set or reset as inactive, where the
platform's models give an unknown output.

``make gate-top`` simulates the gates in Verilator with the testbench of ``dv/gate``, which drives
only the block's ports. It reuses the CPU model, host memory, lookup source, result consumer,
scoreboard and port checker of ``dv/tb``, and it binds no checker and loads nothing directly. The
test (``gate_top``) runs as follows:

#. Reset, ``STATUS.init_done`` and the ring setup.
#. Bulk loads through the command ring of random resolver tables (256 next hops, 16 ECMP groups)
   and of the ``corner`` case image (446 entries, VRFs 0, 1, 3, 5 and 4095 in both families).
#. 600 lookups, half of them with the consumer stalling at random.
#. An add of 10.11.12.0/24 in VRF 0, then 600 lookups.
#. A delete of the same route, then 600 lookups.

Every result is compared with the reference model. Each phase must include lookups of both
families in at least three VRFs of the case, and after each update some lookups must get an answer
that the update changed. ``ARL_GATE_RTL=1 syn/gate_top.sh build/gate_top`` runs the same test on the
RTL at the layout size with the macro models, and ``ARL_GATE_NETLIST`` points the script at another
netlist, such as a copy with a planted fault.

``make gate-reset-top`` simulates the same gates in Icarus with ``syn/gate_reset.py``, as
``make gate-reset`` does for each unit. Every flop and macro starts unknown, ``rst_n`` is held low
for four cycles with every other input at zero, and the 13 control outputs are sampled on 32
falling edges after the release.

Results so far, from runs on an 8-core machine shared with other work:

================================ ==================================================================
Step                             Result
================================ ==================================================================
netlist (``syn/synth_top.sh``)   1,199,245 cells (1,198,967 standard cells and 278 macros: 226
                                 ``fakeram7_2048x39``, 32 ``fakeram7_256x256`` and 20
                                 ``fakeregfile_128x64``), 216 distinct modules for 428 instances,
                                 63 minutes with three module runs, 0.42 GB at most
gate models                      216 modules, 3.5 million lines, 5.5 minutes
``gate_top`` on the RTL          passed with seeds 1 to 4, 1,800 lookups in about 23,300 cycles
``make gate-top``                not run to the end: the Verilator build of the gates was stopped at
                                 5.7 GB after 47 s, with 2 GB of the machine left
``make gate-reset-top``          not run to the end: ``iverilog`` was stopped at 4.1 GB after 30 s
================================ ==================================================================

Both whole-block runs need more memory than the machine had free while other runs held it, and
neither has a figure for its peak yet. Faults planted in a copy of the whole netlist have
therefore not been run either. What was run in their place:

- The test on a copy of the testbench whose reference model expects every next hop with its
  lowest bit flipped, built against the RTL, failed on 1,532 of its 1,800 lookups.
- The reset check of a named top, run on the gate models of ``arl_regs`` and ``arl_error_log``
  alone, found its six control outputs known. A copy with ``irq`` tied to an unknown value failed
  with 32 unknown values.
