Design review
=============

The architecture was reviewed before any design work by engineers who had no
part in it. They worked concrete cases through it and reported only faults
that they could show. The update protocol was then checked with the Murphi
models in ``model/``, and their counterexamples are rows f to h. Each row
gives the failing case, its severity, the fix, and the test or run that
covers it. A test marked planned does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Four /24 children of 10.0.0.0/22 share slot 0. Adding 10.0.3.0/24 gives c3 slot 1, and adding 10.0.2.0/23 picks slot 1 again because the slot finder decoded only children outside the update set. 10.0.3.5 then forwards to the /23's action.
     - high
     - The finder decodes the slot of every child whose entry survives the write, including children of the update set that keep a longer route, and only indices below the child count.
     - Planned: directed test of a specific route, then its aggregate, then deleting the aggregate, in both orders and with random nesting.
   * - 2
     - Both bounds of a new route land in one IPv6 spare node with one bound, and each sees room, so three bounds are written. Or both bounds need the same missing block and take one each, and one block is lost. Or two sibling nodes emptied by one token clear their bits in a stale mask and the block is never freed.
     - high
     - The high bound is judged against the low bound's tentative image at the same node or parent pointer: shared grant, combined mask, capacity with both insertions, one merged write.
     - Model run pipeline_no_forward fails without the forwarding, and pipeline passes with it. Planned: directed tests for both bounds new in one IPv4 node with six bounds, in one IPv6 node with one bound, both bounds needing the same block, and a delete emptying two nodes of one block, each followed by the allocator conservation check.
   * - 3
     - An add under fixed node N is followed in the ring by a commit rewriting N. The commit's table write lands between the add's read pass and its write slots, and the add's parked words then overwrite the new N.
     - high
     - A command's first slot is issued only after the previous command's last slot.
     - Model run pipeline_no_command_order fails without the rule. The cmd_proc unit test checks that every posted table write and every slot request follow ring order. Planned: directed test of a commit of the same node straight after an add and straight after a delete.
   * - 4
     - A release list names block B1 under old leaf L. An earlier delete frees B1 and an add in another VRF is granted it, and then the commit releases B1, which is handed out twice.
     - high
     - Each block has an owner tag. A release names the expected tag and is refused when the tag does not match or the block is not owned, and completions report grants and frees with their tags.
     - Planned: directed test of this sequence and of its mirror (a block missing from the list, released by a following commit with no target), and a formal allocator proof of refused releases.
   * - 5
     - A block released by a commit still holds another VRF's node at offset 5, and a new grant writes only offset 1. A lookup in the sibling range reads offset 5 and takes the other VRF's /25.
     - high
     - Every node has an occupancy bit in its parent. Lookups and tokens descend only through a set bit, and a node is written whole when it is first populated.
     - Lookup side: the fixed_level unit test (level 5 leaves with random occupancy masks) and the spare_level unit test (at least 20 lookups that stop at a clear occupancy bit of a block whose other nodes exist) check that lookups descend only through a set bit. Planned: directed test that reuses a released block whose other nodes were populated, with lookups in every sibling range.
   * - 6
     - A flap burst grows spare level 3 to 56 pages. After the withdrawal the blocks sit in the level 2 and 3 FIFOs, level 1 runs out, and every add in an untouched range fails until reset.
     - medium
     - Per-page live counts return an empty page to the pool, and a per-page generation marks stale FIFO entries. An add that finds blocks only in grace waits and runs again.
     - Model run messages_page passes, and messages_no_page_gen fails without the generation. Planned: churn test that fills one level, withdraws, then allocates at another, and a delete followed at once by an add with the pool empty.
   * - 7
     - Lookups at full rate keep the statistics read port busy every cycle, so a counter read never returns, and a VRF with only its /0 route needs two read-modify-writes per lookup.
     - medium
     - One word per VRF holds both counters, with same-VRF forwarding and a coalescing buffer that gives a host or scrub read the port within a stated wait.
     - The vrf_stats unit test compares every snapshot with a model at full lookup rate on one VRF, on four VRFs and on all 4,096, with clears, ECC errors and a reset in mid-traffic, and its checker bounds the wait of a snapshot by the next slot that is not a lookup. Planned: scrub coverage of the statistics table.
   * - 8
     - 256K uniform IPv6 routes give about 480K bounds. With route bounds as internal keys the fan-out is about 8, and six levels hold only about 150K intervals.
     - high
     - Internal bounds are separators chosen by the builder with the fewest significant bits in each gap (fan-out up to 17). A seventh level would break the latency budget.
     - Run: ``make sizing``. The uniform 256K IPv6 table fits the six fixed levels, in one VRF (511,022 bounds) and spread over 4,096 VRFs (517,752 bounds).
   * - 9
     - The leaf level's node RAM is hundreds of macros deep, and its read-data mux and wires do not fit one cycle with the other work. The spare pages add a 64-way return mux.
     - medium
     - Two read cycles for the two deepest fixed levels and for the spare levels, and thresholds stored pre-scaled so the resolver needs no multiply. The total is 61 of 64 cycles.
     - Run: ``syn/synth_unit.sh`` on arl_fixed_pe (levels 0 and 5) and arl_spare_pe meets 1876 ps in every stage (microarchitecture, Timing). Planned: the full-size build timed whole, with the RAM read paths.
   * - 10
     - Leaf rows of about 780 bits and one action row per interval give a leaf level near 440 Mbit.
     - low
     - The estimate is 300 to 550 Mbit until the builder reports, and the leaves' spare pointers may shrink.
     - Run: ``make sizing``. Level 5 needs 456,332 nodes and 3,036,461 action slots and is built with 571,392 and 3,796,992 after the 25 % shadow margin, 660 Mbit with SECDED, which is above the estimate. The fixed levels and the root table take 726 Mbit.
   * - a
     - An add fails, and a delete of the same route that software queued behind it runs anyway. It decrements the counter of a bound that another route shares and removes that route's bound.
     - high
     - After an add or delete ends in anything but done, every later command completes skipped until CTRL.resume.
     - Model run messages_no_skip fails without the rule, and messages_ring passes. The top-level test add_delete_skip and the cmd_proc unit test check that after an add or delete completes not supported or bad command, every later fence, bulk load, commit and delete completes skipped until CTRL.resume. Planned: directed test of a failed add (uncorrectable error injected) followed by a delete of the same route and by another route on the same bound.
   * - b
     - A release list names block B with its parent position. B is freed and granted again to the same parent position, and the stale release matches and frees a block that the leaf points to.
     - high
     - The owner tag includes the sequence number of the command that was granted the block, and a release must match it.
     - Model run messages_no_owner_seq fails without the sequence number. Planned: directed test of detach, release, re-grant to the same position, then the stale release again.
   * - c
     - Depths sized with the routes in one VRF are too small when the same routes are spread over 4,096 VRFs, because many small tries fill their nodes less well.
     - medium
     - The builder sizes every level for both placements and takes the larger figure.
     - Run: ``make sizing`` builds each of the four tables in one VRF and over 4,096 VRFs and sizes every level from the larger figures.
   * - d
     - The statistics table needs a read and a write every cycle, but the PDK's macros have one port.
     - medium
     - Two one-port copies and one flop per VRF marking the current copy. The read goes to the marked copy and the write to the copy not read in that cycle.
     - The vrf_stats unit test runs random VRFs at full rate against a model of both counters, and its checker asserts in every cycle that no copy sees a read and a write.
   * - e
     - A block request meets stale FIFO entries of a page that has since returned to the pool. Draining them in the pass breaks the two-cycle grant, and answering rebuild needed fails an add that could be placed.
     - medium
     - The pass is dropped, the stale entries are drained, and the command runs again, as for blocks in grace.
     - Model run messages_no_stale_retry fails with the rebuild-needed answer, and messages_page passes. Planned: directed test that returns a level 1 page to level 2, then adds at level 1.
   * - f
     - The scrubber reads a word's pending entry and writes it back in an idle slot before write slot A. A lookup then sees the new leaf word with the old action word, and a failed update leaves the word behind, pointing into a block that went back to the allocator.
     - high
     - The scrubber reads memory only. A write-back is dropped when a write slot, a table write or a new pending entry touched the word after the read.
     - Model run pipeline_scrub_writes_pending fails with the original rule, and pipeline passes. The scrubber unit test checks the scrub port against a model with random writes and pending-entry touches, the fixed_level unit test checks a write-back and a write-back dropped after a table write in each of the four memories, and the bound arl_scrubber_checker flags any write-back after a touch of its word. Planned: top-level test with the scrub interval at 1 during adds and deletes, lookups at full rate.
   * - g
     - Software writes CTRL.resume as soon as it sees a failed completion. A delete or a release still in the ring then runs, although the command before it never took effect.
     - high
     - Software writes CTRL.resume only when STATUS.idle is set.
     - Model run messages_early_resume fails with the early resume. Planned: the host model resumes only when idle, checked by an assertion in the top-level testbench.
   * - h
     - A commit that detaches a leaf is skipped, and after the resume a release-only commit names a block under that leaf. The tag still matches and a block in use is freed.
     - high
     - A release list names only blocks under leaves detached by a commit that completed done or is still ahead in the ring.
     - Found by messages_ring while writing the host rules. The cmd_proc unit test checks that a skipped commit and a skipped bulk load post no table write. Planned: directed test that a skipped commit changes no block owner.
