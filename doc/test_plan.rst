Test plan
=========

The unit and top-level tests check results against models. Coverage tells us
which parts of the RTL those tests reached. ``make test COVERAGE=1`` builds
every testbench of ``make test`` with Verilator's line and user coverage and
runs the same tests with the same seed, and CI runs the tests only in this
form. ``make coverage`` then merges the data of all runs and reports the points
of ``rtl/*.sv`` per file and in all. It makes the runs itself first unless a
complete set of them was run on the same sources with the same seed. Testbench
code, models and checkers are not counted. The results are written to
``build/coverage``: ``merged.dat``, the annotated sources in ``annotated/`` and
the list of points that no test reached in ``uncovered.txt``.

Points
------

Verilator places the points while it builds the model, so a generate branch
that the build does not elaborate has no points at all. A point is counted
once per source location, and it is hit when any instance in any run reached
it. Note that Verilator counts nothing inside a package function that it
inlines into its callers. The package copy of such a function keeps its points
at zero, so the five points of ``ecc_event_of``, ``ecc_event_merge`` and
``access_slot_of`` in ``arl_pkg.sv`` stay in the figure as misses although
every test runs them.

Verilator 5.052 also never counts the ``if`` arm whose body is a ``return``,
because it places the arm's counter after the jump. A small module that we
built with both forms counted the arm written with a result variable and
left the same arm written as ``return`` at zero, with the function's last line
counted on every call. ``write_level`` in ``arl_spare_write_queue.sv`` and
``scrubs_page`` in ``arl_spare_mem.sv`` return early for an owned page, so
their points for a
software node write to an owned page and for a scrub of an owned page read
zero. ``update_software_spare_page`` still reaches the first one, since it
bulk-loads the owner entry of page 2 before the node and action words of that
page, one table-write slot each. A function with one ``return`` at its end
would make both points count.

The top-level testbench is built with its slow path at -O0 instead of the -O1
of ``make test``, because the counters make the generated C++ far slower to
compile. The tests and seeds are the same.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Kind
     - Meaning
   * - line
     - A block of straight-line statements: the body of a process or a
       function, and the body of each ``case`` item (``default``
       included). Verilator also reports the arms of some ``if`` chains
       inside functions as line points. It is hit when the block runs.
   * - branch
     - One arm of an ``if`` (the ``if`` and the ``else`` arm, an absent
       ``else`` included) or one side of a ``?:`` operator. It is hit when
       that arm is taken.
   * - cover
     - A ``cover property`` of a checker. It is hit when its expression holds
       on a clock edge outside reset.

The target fails when line or branch coverage over ``rtl/*.sv`` is below
90 %, when a cover point of the table below is never hit, or when a build, a
run, the merge or the report fails or gives no figure. A test that fails
fails the coverage run too, unless ``dv/known_failures.txt`` lists it, and its
data is still required.

Exclusions
----------

``dv/coverage_exclusions.txt`` lists points that can never be reached in this
build, one per line with four tab-separated fields: the file, the kind, the
source line and the reason. The kind is the point's type as the annotated
source shows it (``block``, ``if``, ``else``, ``case``, ``cond_then``,
``cond_else``), or ``function`` for every point of a function that only
computes parameters. The source line is the text of the point's line without
its indentation and must occur exactly once in the file, so an entry follows
its line when code above it moves. Typical cases are the ``default`` of a
case whose items cover every value and a constant function. Code that the
tests merely do not reach is never excluded. An entry whose line is gone or
that matches no point fails the run, so the list cannot go stale silently.

Cover points
------------

Each corner case of the plan is a ``cover property`` whose label starts with
``plan_``. The report collects every such label from ``dv/checkers``, so a
new one is required as soon as it is written.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Label
     - Checker
     - Hit when
   * - ``plan_default_route_ipv4``, ``plan_default_route_ipv6``
     - update walker
     - an add or delete of a /0 route completes done, per family
   * - ``plan_host_route_ipv4``, ``plan_host_route_ipv6``
     - update walker
     - an add or delete of a /32 or /128 route completes done
   * - ``plan_fixed_add_equal_bound``
     - walk stage
     - an added bound equals a bound stored in a fixed node
   * - ``plan_spare_add_equal_bound``
     - spare node edit
     - an added bound equals a bound of a spare node, whose counter goes up
   * - ``plan_delete_counter_zero_with_children``
     - spare node edit
     - a delete takes a bound's counter to zero while the node still has a
       child block, so the bound stays in the node
   * - ``plan_pool_empty_between_bounds``
     - spare allocator
     - the pool answers empty to a pass that already holds a granted block
   * - ``plan_commit_behind_update``, ``plan_update_behind_commit``
     - command executor
     - a commit starts within 16 cycles of an add or delete finishing, and
       the other way round
   * - ``plan_fixed_node_ecc_mid_walk``
     - walk stage
     - a node read of an update token at fixed level 1 to 5 is uncorrectable
   * - ``plan_backpressure_zero_credits``
     - slot scheduler
     - a lookup is offered while every result credit is out
   * - ``plan_halt_ring_fetch``, ``plan_halt_list_read``,
       ``plan_halt_completion_write``
     - command executor
     - an AXI error on a ring fetch, on a list or release read, or on a
       completion write halts the command processor
   * - ``plan_skipped_completion``
     - command executor
     - a command completes skipped
   * - ``plan_stale_fifo_retry``
     - spare allocator
     - a recycle FIFO head turns out stale and the request is answered retry
   * - ``plan_scrub_write_back``
     - scrubber port
     - a corrected word is written back

The commit and the update of ``update_commit_order`` target the same range,
but the cover point sees only that the two commands run back to back, because a
commit names table addresses and not a range. With seed 1 that test is the only
one to hit either order.

Design review cases
-------------------

The design review names the tests of each row. This is what they do. A row
that is not listed here is covered by a model run or by a test that its cell
describes whole.

Row 1
   ``update_slot_nesting`` adds a specific route, then its aggregate, then
   deletes the aggregate, in both orders, and then runs 120 random adds and
   deletes of nested routes on one leaf.

Row 2
   ``update_pair_forward`` makes both bounds new in one IPv4 node with six
   bounds and in one IPv6 node with one bound, has both bounds need the same
   block, and empties two nodes of one block with one delete. Each step is
   checked against the block reports of its completion.

Row 3
   The cmd_proc unit test checks that every posted table write and every slot
   request follows ring order. ``update_commit_order`` commits a leaf straight
   after an add to it and straight after a delete, and commits a subtree
   straight after an add below it and straight before one.

Row 5
   The fixed_level unit test gives level 5 leaves random occupancy masks, and
   the spare_level unit test stops at least 20 lookups at a clear occupancy bit
   of a block whose other nodes exist. In ``update_block_reuse`` a released
   block whose eight nodes were populated is granted to another VRF, with
   lookups in every sibling range.

Rows 6 and e
   ``update_pool_empty`` fills the pool with level 1 blocks, runs an add at once
   after a delete with the pool empty, withdraws two pages and then takes a
   level 2 block from the pool. Level 1 pages go back to the pool, level 2
   takes one, and an add at level 1 then meets the stale recycle entries.

Rows 7, 17 and d
   The vrf_stats unit test compares every snapshot with a model of both
   counters at full lookup rate on one VRF, on four and on all 4,096, with
   clears, ECC errors and a reset in mid-traffic. Its checker bounds the wait
   of a snapshot by the next slot that is not a lookup and asserts in every
   cycle that no copy sees a read and a write. For row 17 it runs 24 rounds of
   three snapshots and a fourth at full rate with one free slot in 16. The
   second and third must wait when the first parks a lookup, and the fourth,
   after a free slot that no snapshot took, must not.

Rows 8, 10 and c
   ``make sizing`` builds each of the four synthetic tables in one VRF and over
   4,096 VRFs. The uniform 256K IPv6 table takes 511,022 bounds in one VRF and
   517,752 spread out. Level 5 needs 456,332 nodes and 3,036,461 action slots
   and is built with 571,392 and 3,796,992 after the 25 % shadow margin. The
   fixed levels and the root table take 726 Mbit with SECDED.

Row a
   ``add_delete_skip`` fails an add to a VRF without a trie (rebuild needed), a
   delete of a route that is not stored and an add of a /33 (bad command), and
   every later fence, bulk load, commit and delete must complete skipped until
   CTRL.resume. The cmd_proc unit test checks the same for its own failed
   commands. ``update_ecc_abort`` (an uncorrectable error on the high bound's
   leaf) and ``update_failed_skip`` (no room at spare level 3) follow a failed
   add with a delete of the same route and with another route on the same
   bound.

Row f
   The scrubber unit test checks the scrub port against a model with random
   writes and pending-entry touches, and the fixed_level unit test checks a
   write-back, and one dropped after a table write, in each of its four
   memories. The bound arl_scrubber_checker flags any write-back after a touch
   of its word. ``update_scrub_pending`` gives the scrubber every other slot
   and the idle lookup cycles while adds, deletes and adds that fail after the
   low bound parked its words run with lookups at full rate.

Row h
   The cmd_proc unit test checks that a skipped commit and a skipped bulk load
   post no table write. In ``update_skipped_commit`` a commit that detaches a
   leaf is skipped behind a failed add, and its block must stay owned and in
   use.

Row 11
   The cmd_proc unit test follows a failed add with SLVERR on the ring fetch of
   the delete behind it, does the same with SLVERR on the failed add's own
   completion write, and writes a resume while disabled with commands queued.
   The queued commands must complete skipped without reaching the walker, and
   STATUS must read skipping after the first resume and neither skipping nor
   halted after the resume at idle. In ``add_fail_fetch_error`` an add of a /16
   whose bounds both belong to two stored /17 routes ends with ECC abort, the
   fetch of the delete of the /16 queued behind it gets SLVERR, and later a
   completion write gets SLVERR with a delete of one /17 queued behind it.
   Every resume is written while STATUS.idle is clear. Both deletes must
   complete skipped, the /17 routes must still resolve, and a resume at idle
   must end skipping.

Row 12
   The spare_alloc unit test runs its model with 64, 5 and 0 pool pages, with
   frees and releases of software blocks, and its checker asserts that no block
   is granted and no owner written at or above the pool size. The cmd_proc unit
   test refuses a bulk-load entry of each spare table in the last pool page and
   writes the first software word of each, and the regs unit test checks
   SPARE_POOL_SIZE before and after init. ``update_software_spare_page`` keeps
   a pool of two pages, bulk-loads the owner entry of page 2 and then a level 1
   node and its actions there, commits a leaf that points to the node, and
   adds routes next to it that take pool blocks. Bulk loads and commit targets
   aimed at a pool page must be refused, and a chain of adds must find no page
   left for level 3, with lookups throughout.

Row 13
   ``reset_mid_bulk_load`` asserts rst_n with list bursts still queued in the
   host memory, which is reset with the block, and lookups running. After init
   every lookup must miss, no completion or manager transfer may appear before
   the rings are set up again, and a new bulk load must give exactly its own
   tables. ``reset_first_cycle`` offers a register write, a register read and a
   lookup as rst_n rises and sets up the rings during init, checked against the
   acceptance cycles of the interface. The port checker's reset checks run in
   every top-level test, and ``reset_mid_traffic`` also resets a bulk load in
   flight.

Row 14
   ``update_replace_two_slots`` runs the sequence at a fixed and at a spare
   level with lookups in all four children. The spare_level unit test's pass
   "replace over two slots" moves four children of a spare node on two slots
   to the first free slot, with lookups under every child before and after the
   write slots.

Row 15
   The spare_alloc unit test scrubs planted single and double errors in a state
   word and in a FIFO entry, drops the write-back after a release and after a
   push that follow the scrub read, drops an uncorrectable entry and checks
   every page's waiting flag against its model. It also scrubs at random during
   its traffic. The vrf_stats unit test walks both copies at full lookup rate
   with planted errors and drops the write-back after a lookup writes the word.
   In ``scrub_alloc_stats`` the scrubber corrects single-bit errors in an owned
   block's state word, in each recycle FIFO ring and in both statistics copies
   under full traffic (log entry, ECC_CORRECTED, word written back). Double
   errors are logged with table and address and left, and every VRF's counters
   must stay exact.

Row 16
   ``update_ecc_abort_action`` plants the error in the level 5 action word and
   in a spare level 3 action word that a token slot reads. The update_walker
   unit test expects ECC abort for an error on either token slot or on either
   token's action read after spare level 3, and no abort for random errors on
   other slots. The spare_level unit test's passes "level 5 action error on the
   low slot", "on the high slot", "error flag on the high slot" and "spare
   action error of a win" check the statuses of all three levels and that
   nothing stays parked.

Row 18
   The spare_alloc unit test parks page 0 of a three-page pool by 255 returns
   through level 2, while level 1 FIFO entries of the page wait behind a
   current entry and the other two pages are owned. A level 3 request must be
   answered stale once for each of the two FIFOs that hold page 0, the FIFO
   contents and waiting flags must match the model after each reclaim, and the
   retry must take page 0. The checker asserts that no request is answered
   empty while a page is parked and that a reclaim ends. The allocator's
   bounded proof does not reach a parked page. ``update_parked_page`` returns a
   level 2 page to the pool with a current entry of the next level 2 page ahead
   of its 128 FIFO entries, then once per round through level 1, with lookups
   running. With ``+PARK_LOOPS=254 +PARK_TRAFFIC=10`` the page is parked, and a
   level 3 add with every other page owned must complete done with a block of
   it after one stale answer per FIFO. That run is 8.7 million cycles, so the
   default of four rounds checks the same add with the page still in the pool.

Row 19
   The regs unit test writes SPARE_POOL_SIZE during init and after init_done
   before the first enable and checks that size_in_effect takes each value,
   that writes after the enable change size only, also once the block is
   disabled again, and that a reset frees the value. The bound
   arl_regs_checker asserts that size_in_effect never changes once the pool is
   fixed. The cmd_proc unit test stops bulk loads at an entry in a pool page of
   each of tables 0x70 to 0x72, and the fence, commits, bulk load and update
   queued behind must complete skipped with nothing posted or released.
   ``bulk_load_stop_skip`` stops a bulk load at an entry in a pool page, and the
   commit of a leaf that points into it must complete skipped and leave the
   leaf unchanged.

Row 20
   The cmd_proc unit test fails every ring entry check of a bulk load and a
   commit, the seven target checks of a fixed-level and of an ECMP group
   commit, and malformed release entries of commits with and without targets,
   and stops bulk loads at a refused entry. A fence, a commit with targets and
   releases, a release-only commit, a bulk load and an update follow each, and
   all must complete skipped without a table write, a release or a walker
   command until a resume at idle. Unknown opcodes are followed by commands
   that must complete done. ``commit_fail_release`` runs the row's sequence on
   a smaller subtree with lookups under every old leaf. C2 must complete
   skipped, every block must stay owned and the lookups must keep their routes.

Row 21
   The axi_manager unit test compares the manager's quiet output in every cycle
   with a model of accepted and returned beats and answered write bursts, with
   reads and writes pausing separately so that quiet rises in mid-run. The
   cmd_proc unit test disables the block at ten random points of a busy ring
   with 30 to 90 cycles of host latency. Quiet must be clear while a burst is
   outstanding or partly sent, must rise within four cycles of the last
   response or the disabling write, and must stay clear while completions wait
   for room or a failed completion write waits for a resume. Nothing may be
   fetched or written while it is set. The bound arl_cmd_proc_checker and
   arl_axi_manager_checker assert that no AXI4 transfer is outstanding while
   quiet is set and that none starts in the next cycle. ``reset_alone_quiet``
   keeps the host memory and register master out of reset and puts a second
   manager on the host memory. CTRL.enable is cleared while a bulk load and
   completion writes run, rst_n is asserted once STATUS.quiet is set, and every
   read of the second manager and every register access must complete.

Row 22
   The vrf_stats unit test leaves an uncorrectable word in the old copy of four
   idle VRFs and in the current copy of two and runs three scrub passes. Each
   old copy must give one event and a cleared word, and each current copy an
   event in every pass. The spare_alloc unit test does the same with a ring
   position behind the read pointer, a state word in a software page and one in
   a pool page that no level holds (one event, cleared, later passes clean),
   and a free block's state word in a held page, which is left. The scrubber
   unit test checks the cleared write-back against its model.

Row 23
   The spare_alloc unit test sends 3,000 releases back to back and then drains
   about 7,800 stale entries with a release in every cycle, while the scrub
   walk covers the state RAM and level 1's ring, and checks that every word is
   read exactly once. The scrubber unit test runs the scrubber and the hold
   behind a 48-cycle slot chain through three passes of the held tables, with
   units that are always ready, ready in 30 % and in 5 % of the cycles with
   busy bursts, and seeks among the held tables. It checks every target, every
   read presented and that each word is read once per pass.

Row 24
   The spare_alloc unit test grants a level 2 block under node 63,500 (page 62,
   outside a five-page pool), releases it with its tag, which must be
   accepted, and the next level 2 request must be granted it again.
   ``update_software_parent_release`` grants a pool block under a full software
   node, rewrites the node with a bulk load that stops part way, with the
   release queued behind it (completed skipped), then rewrites it whole and
   releases the block with a release-only commit. The release must be accepted
   and the block granted again.

Row 26
   ``scrub_rate`` brings the block up with no lookups, so every slot given to
   the scrubber is a scrub slot, and polls SCRUB_POSITION and SCRUB_PASSES
   back to back. With SCRUB_INTERVAL[8] set, a seek to word 0 of table 0x80
   first times tables 0x80, 0x83 and 0x84, which are on the lookup path, at
   two slots per word. A seek to word 0 of table 0x90 then times each held
   table from the first poll that names it to the first that names the next,
   and the whole run of 40,960 words up to the SCRUB_PASSES increment, at four
   slots per word. A seek to table 0x93 with SCRUB_INTERVAL at 1 repeats the
   last three tables. The tolerance is 0.02 slots per word for one table,
   because the scrubber runs up to 32 reads ahead of the units and the first
   table of a walk looks up to 64 slots short. A whole run has 0.01, which
   covers the 130 cycles of the pass count. ``req_valid`` must stay low
   throughout.

Row 27
   The bound arl_cmd_proc_checker asserts the restart rule on the restart and
   limit that the list and release queues see after the register stage, and
   that STATUS.idle and STATUS.quiet are clear while a window opens in that
   stage. It runs in the cmd_proc unit test and in every top-level test.

Row 28
   The bound arl_cmd_fetch_checker asserts on every prefetch queue that a
   request never takes more entries than the window and the free space allow
   in its own cycle, and that no request is loaded in the cycle after a
   restart. The cmd_proc unit test publishes bulk loads of 1, 6 and 12
   entries, commits with and without targets and fences together, so each
   starts in the cycle after the one before it ends. It fails unless a list
   window reopens behind a stop that still waits in the stage and a release
   window opens behind one.
