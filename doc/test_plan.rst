Test plan cover points
======================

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
