Design review
=============

The architecture was reviewed before any design work by engineers who had no
part in it. They worked concrete cases through it and reported only faults
that they could show. The update protocol was then checked with the Murphi
models in ``model/``, and their counterexamples are rows f to h. Rows 11 to
18 come from a later review of the update path, the allocator, the scrubber
and the statistics, done the same way on their design, and rows 19 to 25
from the same kind of review of the fixes of rows 11 to 18. Row 26 comes
from a review of the fixes of rows 18 to 25. Each row gives the
failing case, its severity, the fix, and the test or run that covers it. A
fix marked open is not made yet, and a test marked planned does not exist
yet.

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
     - Top-level test update_slot_nesting: a specific route, then its aggregate, then deleting the aggregate, in both orders, then 120 random adds and deletes of nested routes on one leaf.
   * - 2
     - Both bounds of a new route land in one IPv6 spare node with one bound, and each sees room, so three bounds are written. Or both bounds need the same missing block and take one each, and one block is lost. Or two sibling nodes emptied by one token clear their bits in a stale mask and the block is never freed.
     - high
     - The high bound is judged against the low bound's tentative image at the same node or parent pointer: shared grant, combined mask, capacity with both insertions, one merged write.
     - Model run pipeline_no_forward fails without the forwarding, and pipeline passes with it. Top-level test update_pair_forward: both bounds new in one IPv4 node with six bounds, in one IPv6 node with one bound, both bounds needing the same block, and a delete emptying two nodes of one block, each checked against the block reports of its completion.
   * - 3
     - An add under fixed node N is followed in the ring by a commit rewriting N. The commit's table write lands between the add's read pass and its write slots, and the add's parked words then overwrite the new N.
     - high
     - A command's first slot is issued only after the previous command's last slot.
     - Model run pipeline_no_command_order fails without the rule. The cmd_proc unit test checks that every posted table write and every slot request follow ring order. Top-level test update_commit_order: a commit of the same leaf straight after an add and straight after a delete, and a subtree commit straight after an add below it and straight before one.
   * - 4
     - A release list names block B1 under old leaf L. An earlier delete frees B1 and an add in another VRF is granted it, and then the commit releases B1, which is handed out twice.
     - high
     - Each block has an owner tag. A release names the expected tag and is refused when the tag does not match or the block is not owned, and completions report grants and frees with their tags.
     - Top-level test update_stale_release: this sequence and its mirror (a block missing from the list, released by a following commit with no target). Planned: a formal allocator proof of refused releases.
   * - 5
     - A block released by a commit still holds another VRF's node at offset 5, and a new grant writes only offset 1. A lookup in the sibling range reads offset 5 and takes the other VRF's /25.
     - high
     - Every node has an occupancy bit in its parent. Lookups and tokens descend only through a set bit, and a node is written whole when it is first populated.
     - Lookup side: the fixed_level unit test (level 5 leaves with random occupancy masks) and the spare_level unit test (at least 20 lookups that stop at a clear occupancy bit of a block whose other nodes exist) check that lookups descend only through a set bit. Top-level test update_block_reuse: a released block whose eight nodes were populated is granted to another VRF, with lookups in every sibling range.
   * - 6
     - A flap burst grows spare level 3 to 56 pages. After the withdrawal the blocks sit in the level 2 and 3 FIFOs, level 1 runs out, and every add in an untouched range fails until reset.
     - medium
     - Per-page live counts return an empty page to the pool, and a per-page generation marks stale FIFO entries. An add that finds blocks only in grace waits and runs again.
     - Model run messages_page passes, and messages_no_page_gen fails without the generation. Top-level test update_pool_empty: the pool filled with level 1 blocks, a delete followed at once by an add with the pool empty, two pages withdrawn, then a level 2 block taken from the pool.
   * - 7
     - Lookups at full rate keep the statistics read port busy every cycle, so a counter read never returns, and a VRF with only its /0 route needs two read-modify-writes per lookup.
     - medium
     - One word per VRF holds both counters, with same-VRF forwarding and a coalescing buffer that gives a host or scrub read the port within a stated wait.
     - The vrf_stats unit test compares every snapshot with a model at full lookup rate on one VRF, on four VRFs and on all 4,096, with clears, ECC errors and a reset in mid-traffic, and its checker bounds the wait of a snapshot by the next slot that is not a lookup. The same test scrubs both copies at full lookup rate (row 15).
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
     - Model run messages_no_skip fails without the rule, and messages_ring passes. The top-level test add_delete_skip checks that after an add to a VRF without a trie (rebuild needed), a delete of no stored route or an add of a /33 (bad command), every later fence, bulk load, commit and delete completes skipped until CTRL.resume, and the cmd_proc unit test checks the same for its own failed commands. Top-level tests update_ecc_abort (uncorrectable error injected on the high bound's leaf) and update_failed_skip (no room at spare level 3): a failed add followed by a delete of the same route and by another route on the same bound.
   * - b
     - A release list names block B with its parent position. B is freed and granted again to the same parent position, and the stale release matches and frees a block that the leaf points to.
     - high
     - The owner tag includes the sequence number of the command that was granted the block, and a release must match it.
     - Model run messages_no_owner_seq fails without the sequence number. Top-level test update_release_regrant: detach, release, re-grant to the same position, then the stale release again.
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
     - Model run messages_no_stale_retry fails with the rebuild-needed answer, and messages_page passes. Top-level test update_pool_empty: level 1 pages return to the pool, level 2 takes one, then an add at level 1 meets the stale recycle entries.
   * - f
     - The scrubber reads a word's pending entry and writes it back in an idle slot before write slot A. A lookup then sees the new leaf word with the old action word, and a failed update leaves the word behind, pointing into a block that went back to the allocator.
     - high
     - The scrubber reads memory only. A write-back is dropped when a write slot, a table write or a new pending entry touched the word after the read.
     - Model run pipeline_scrub_writes_pending fails with the original rule, and pipeline passes. The scrubber unit test checks the scrub port against a model with random writes and pending-entry touches, the fixed_level unit test checks a write-back and a write-back dropped after a table write in each of the four memories, and the bound arl_scrubber_checker flags any write-back after a touch of its word. Top-level test update_scrub_pending: scrub slots every other cycle and in idle lookup cycles during adds, deletes and adds that fail after the low bound parked its words, lookups at full rate. An interval of 1 would leave no lookup slot.
   * - g
     - Software writes CTRL.resume as soon as it sees a failed completion. A delete or a release still in the ring then runs, although the command before it never took effect.
     - high
     - Software writes CTRL.resume only when STATUS.idle is set.
     - Model run messages_early_resume fails with the early resume. The top-level testbench writes CTRL.resume only after it reads STATUS.idle set, and fails the test when idle never comes.
   * - h
     - A commit that detaches a leaf is skipped, and after the resume a release-only commit names a block under that leaf. The tag still matches and a block in use is freed.
     - high
     - A release list names only blocks under leaves detached by a commit that completed done or is still ahead in the ring.
     - Found by messages_ring while writing the host rules. The cmd_proc unit test checks that a skipped commit and a skipped bulk load post no table write. Top-level test update_skipped_commit: a detaching commit skipped behind a failed add leaves its block owned and in use.
   * - 11
     - Add A of 10.1.0.0/16 fails with rebuild needed, and the ring still holds delete D of the same route, whose bounds are shared with other stored routes. The ring fetch of D gets SLVERR, so the processor halts with CMD_CONS at D and STATUS.idle clear. Only CTRL.resume clears the halt, and it clears the skipping state too, so D is fetched again and executed. It decrements the counters of the shared bounds and removes another route's bound. A completion write error behind a failed add ends the same way, and in both cases the rule of row g (resume only when idle) cannot be kept.
     - high
     - CTRL.resume always clears the halt, and it clears skipping only when STATUS.idle is set as the write takes effect. The command processor qualifies the resume strobe with STATUS.idle before the executor's skipping flag sees it. A resume written while halted therefore leaves skipping set, the queued delete completes skipped, and a second resume at idle ends skipping. The interface's CTRL register, AXI error and skipping rule sections state it.
     - The cmd_proc unit test: a failed add followed by SLVERR on the ring fetch of the delete behind it, the same with SLVERR on the failed add's own completion write, and a resume written while disabled with commands queued. In each case the queued commands complete skipped without reaching the walker, STATUS reads skipping after the first resume and neither skipping nor halted after the resume at idle. Top-level test add_fail_fetch_error: an add of a /16 whose bounds both belong to two stored /17 routes ends with ECC abort, the ring fetch of the delete of the /16 queued behind it gets SLVERR, and later a completion write gets SLVERR with a delete of one /17 queued behind it. Each resume is written while STATUS.idle is clear, both deletes must complete skipped, the /17 routes must still resolve, and a resume at idle must clear skipping. The models leave out AXI errors, so no model run covers it.
   * - 12
     - After init, software bulk-loads a level 1 spare node at node 0, sets page 0's owner entry (table 0x72) to level 1 and commits a leaf whose spare_block[0] is 0 with occupancy bit 0 set. The allocator never sees table writes and still holds page 0 in its pool. The first add that needs a level 1 block takes the lowest pool page, which is page 0, and writes block 0 whole, so lookups under the committed leaf read the add's node. A later delete frees block 0 while the leaf still points to it.
     - high
     - Software takes pages out of the pool. SPARE_POOL_SIZE (0x254), written during init, fixes the pool at pages 0 to size_in_effect - 1 when init ends, and the allocator never grants in or writes the owner of the pages above. A bulk-load entry of tables 0x70 to 0x72 in a pool page stops the load with bad command, and commit targets never name a spare table. Software changes the owner of one of its pages only while no pointer reaches it and after reading the completion of the command that removed the last pointer, which covers the early owner visibility of up to 14 slots.
     - The spare_alloc unit test runs its model with 64, 5 and 0 pool pages, with frees and releases of software blocks, and its checker asserts that no block is granted and no owner written at or above the pool size. The cmd_proc unit test refuses a bulk-load entry of each spare table in the last pool page and writes the first software word of each, and the regs unit test checks the register before and after init. Top-level test update_pool_empty runs on a pool of two pages, and the ECC tests keep their spare node in page 63 with a pool of 63. Planned: top-level test update_software_spare_page, this sequence with lookups under both leaves.
   * - 13
     - A bulk load's list read has 16 beats outstanding when rst_n is asserted for the block alone, and the host memory, which is not reset, keeps the remaining beats queued. After init the block fetches the ring and then a new bulk load's list with the same read ID, takes the stale beats as list entries and writes them into the tables. A register write accepted by the AXI4-Lite port just before the reset never gets its response either. The interface does not say what a reset does to transfers still outstanding on either port.
     - high
     - The interface's reset section now states that rst_n is also the ARESETn of both AXI ports and must be asserted together with the interconnect's reset on both, so an outstanding transfer is dropped on both sides, and that a reset of the block alone with a transfer outstanding is not supported. The RTL was checked against that section and needed no change: the AXI4-Lite readies and valids are low while rst_n is low, the first register transfer completes at the fourth rising edge with rst_n high (the third cycle after release), the AXI4 manager's valids are flops cleared by the reset, and no fetch starts before STATUS.init_done.
     - Top-level test reset_mid_bulk_load: rst_n asserted with list bursts still queued in the host memory, which is reset with the block as the interconnect would be, and lookups running. After init every lookup misses, no completion or manager transfer appears before the rings are set up again, and a new bulk load gives exactly its own tables while the old list's next hops and root entries never show. Top-level test reset_first_cycle: a register write, a register read and a lookup offered as rst_n rises, and the rings set up during init, checked against the acceptance cycles of the interface. The reset checks of the top-level port checker, with the host memory and register master following rst_n, run in every top-level test, and reset_mid_traffic now also resets a bulk load in flight.
   * - 14
     - Adding 10.0.0.0/22 gives children c0 to c3 of one node slot 0. Adding 10.0.2.0/23 moves c2 and c3 to slot 1, and deleting it with replacement 10.0.0.0/22 gives c2 and c3 a new slot holding the /22's action, so two slots hold it. An add of the /22 with the replace flag then rewrites, as the update semantics state it, the action entry of each matching child's slot, but an entry holds one action write per node, so c2 and c3 keep the old action. A builder-loaded node whose routes share a slot by action value is changed for every route on that slot.
     - medium
     - The update semantics now give the replace rule of an add: every child of the update set whose stored length is len(p) is repointed to one new slot from the first-zero encoder, and the new action is written there. The fixed walk stages (arl_walk_stage) and the spare node edit (arl_spare_node_edit) already did this, with no length or counter change, so the RTL is unchanged.
     - Top-level test update_replace_two_slots, this sequence at a fixed level and at a spare level with lookups in all four children. The spare_level unit test's pass "replace over two slots": four children of a spare node on two slots move to the first free slot, with lookups under every child before and after the write slots.
   * - 15
     - A block is owned under a stable route for days, and its allocator state word is never read because no scrub slot names the allocator's RAMs. After two upsets the delete that frees it reads the word uncorrectable and ignores the free, so the block stays live and its page never returns to the pool. A waiting recycle FIFO entry that reads back uncorrectable is dropped, but its page number is in the lost word, so that page's count of waiting entries never reaches zero and it is parked for good after 255 further returns. The two statistics copies are missing from the scrub order as well, although the interface says every SECDED word is scrubbed.
     - low
     - The block state RAM (0x90), the three recycle FIFO rings (0x91 to 0x93) and both statistics copies (0xA0, 0xA1) follow the resolver in the scrub order, with the write-back dropped after any owner write of the word. The statistics copies are scrubbed only in cycles that counting leaves free. Each page keeps, per FIFO, the push number of its newest entry and stops waiting at the pop with that number, so a dropped entry clears its page without its data. An uncorrectable FIFO entry loses its block until the page next returns to the pool.
     - The spare_alloc unit test scrubs a planted single and double error in a state word and in a FIFO entry, drops the write-back after a release and after a push that follow the scrub read, drops an uncorrectable entry and checks every page's waiting flag against its model, and scrubs at random during its traffic. The vrf_stats unit test walks both copies at full lookup rate with planted errors and checks every count, and drops the write-back after a lookup writes the word. Top-level test scrub_alloc_stats: single-bit errors in an owned block's state word, in each recycle FIFO ring and in both statistics copies are corrected by the scrubber under full traffic (log entry, ECC_CORRECTED, word written back), double errors are logged with table and address and left, and every VRF's counters stay exact against the model. Planned: top-level test update_ecc_allocator, a double error planted in an owned block's state word and in a waiting FIFO entry, and the allocator's formal proof with a 2-bit generation.
   * - 16
     - An add's token low slot wins at fixed level 5, and its action read is uncorrectable. The error is merged into the slot at spare level 1, whose walk stage checks only its own node read, and a spare level's action error is merged at the next spare level or in the resolver, which no stage checks. The add completes done, although an uncorrectable read anywhere in the read pass must give ECC abort. The walker uses no action value that it reads, so no table word is wrong.
     - low
     - The fixed stages already set ecc_abort for a token slot that leaves with its error flag set, which catches the action errors of fixed levels 0 to 4. Each spare walk stage (arl_spare_walk) now does the same, which catches fixed level 5's action error at spare level 1 and the action errors of spare levels 1 and 2 one level down. The walker head repeats the resolver's merge for both token slots from spare level 3's slot and action error flags, which catches spare level 3's action error at H+3, before the verdict at H+8.
     - Top-level test update_ecc_abort_action, with the error in the level 5 action word and in a spare level 3 action word that a token slot reads. The update_walker unit test gives ECC abort for an error on either token slot or on either token's action read after spare level 3, and no abort for the random errors on other slots. The spare_level unit test passes "level 5 action error on the low slot" and "on the high slot", "error flag on the high slot" and "spare action error of a win" check the statuses of all three levels against the model and that nothing stays parked.
   * - 17
     - SCRUB_INTERVAL is 0 and every slot is a lookup apart from token slots. Snapshot 1 of VRF 5 takes its read at once and parks a lookup of VRF 9. Snapshot 2 of VRF 7 then takes the next token slot, so the parked count is not added there. The interface says the buffer empties at that slot and that the first snapshot after it never waits, but snapshot 3 waits for the next slot that is not a lookup.
     - low
     - The interface now says that the buffer empties at the next slot that is not a lookup and is not taken by a snapshot, and gives this case as its example. The counts stay exact.
     - The vrf_stats unit test runs 24 rounds of three snapshots and a fourth at full rate with one free slot in 16, checks each wait against that interval, checks that the second and third wait when the first parks a lookup, and that the fourth, after a free slot that no snapshot took, does not wait.
   * - 18
     - A level 1 FIFO entry of page 4 waits while no add needs a level 1 block, and page 4 returns to the pool 255 times through level 2, so it is parked. With every other page owned, an add that needs a new level 2 page completes rebuild needed, although draining one stale entry would free 128 blocks.
     - low
     - A request that finds only parked pages in the pool is answered stale, and the allocator reclaims the lowest parked page from the lowest FIFO that holds an entry of it. The reclaim drops the stale entries and moves the current ones to the tail until the page's last entry there has left, so a current entry ahead of the parked page's entries cannot stop it. The command runs again once the reclaim has ended, with one retry per FIFO that holds the page.
     - The spare_alloc unit test parks page 0 of a three-page pool by 255 returns through level 2 while level 1 FIFO entries of it wait behind a current entry, with the other two pages owned. A level 3 request must be answered stale once for each of the two FIFOs holding page 0, the model's FIFO contents and every page's waiting flag must match after each reclaim, and the retry must take page 0. The checker asserts that no request is answered empty while a page is parked and that a reclaim ends. The allocator's induction proof covers every reachable state, parked pages included, but has no property of the reclaim itself. Top-level test update_parked_page, on a pool of three pages: a level 2 page returns to the pool with a current entry of the next level 2 page ahead of its 128 entries in the level 2 FIFO, and then once per round through level 1, while lookups run. With ``+PARK_LOOPS=254`` it is parked, and a level 3 add with every other page owned must complete done with a block of that page after a stale answer for each of the two FIFOs that hold its entries. The default of four rounds checks the same add with the page still in the pool and no stale answer, because the 254 rounds are 8.7 million cycles, which took 24 minutes of simulation with lookups offered in one cycle in ten (``+PARK_TRAFFIC=10``).
   * - 19
     - A reset is released, and the driver's write of 62 to SPARE_POOL_SIZE reaches the block after STATUS.init_done has risen, about 2,050 cycles (3.8 µs) later. The write sets size to 62 and size_in_effect stays 64. Software that reads it back can only reset the block again, into the same window. Software that does not sends its bulk load of a software subtree, which stops with bad command at its first entry in page 62. A bulk load does not start skipping, so the commit behind it runs and points leaf L at node 63,488. Lookups under L end with error while page 62 has no owner, and once the allocator takes page 62 for spare level 1 they read the nodes that adds in other VRFs write there, which is the failure of row 12.
     - medium
     - arl_regs loads size_in_effect together with size on every write until the first cycle after reset in which STATUS.init_done and CTRL.enable are both 1, and holds it from then on until the next reset. No command runs before that cycle, so neither the allocator's pool mask nor the bulk-load check sees the pool move once a block can be granted. A bulk load that stops with bad command starts skipping like a failed add, so the commit queued behind it completes skipped (row 20 does the same for a commit).
     - The regs unit test writes SPARE_POOL_SIZE enabled during init and after init_done before the first enable and checks that size_in_effect takes each value, then checks that writes after the enable change size only, also once the block is disabled again, and that a reset frees the value until the next first enable. The bound arl_regs_checker asserts that size_in_effect never changes once the pool is fixed. The cmd_proc unit test stops bulk loads at an entry in a pool page of each of tables 0x70 to 0x72 and checks that the fence, commits, bulk load and add or delete queued behind complete skipped with nothing posted or released. Top-level test bulk_load_stop_skip, a bulk load with an entry in a pool page followed by the commit of a leaf that points into it, which must complete skipped and leave the leaf unchanged.
   * - 20
     - Commit C1 replaces a level 3 subtree whose leaves hold 1,500 spare blocks. It releases 1,024 of them, the most one commit may, and one of its release entries names a parent beyond the fixed level 5 depth. Release-only commit C2, queued behind it, releases the other 476, which the release rule allows because C1 is still ahead in the ring. C1 completes with bad command and writes nothing, and a commit does not start skipping. C2 then runs, the owner tags still match, and its blocks go back to their recycle FIFOs while the old leaves still point to them. The next add in another VRF is granted one of them and writes it whole, and lookups under the old leaf return that VRF's routes. Software cannot keep the release rule here, because it learns of the failure only after C2 is in the ring.
     - medium
     - The command executor (arl_cmd_exec) starts skipping when a bulk load or a commit completes with bad command, whichever check failed: its ring entry, a list entry, its targets or a release entry. C2 and every other command queued behind C1 then complete skipped. A fence has no check to fail, and an unknown opcode that completes with bad command still does not start skipping.
     - The cmd_proc unit test fails every ring entry check of a bulk load and a commit, the seven target checks of a fixed-level commit and of an ECMP group commit, and malformed release entries of commits with and without targets, and stops bulk loads at a refused entry. Each is followed by a fence, a commit with targets and releases, a release-only commit, a bulk load and an add or delete, which must all complete skipped without a table write, a release or a walker command, and a resume at idle then ends skipping. Unknown opcodes are followed by a fence, a bulk load, a commit, a fence with random reserved bits and an add that complete done. Top-level test commit_fail_release, this sequence on a smaller subtree with lookups under every old leaf. C2 must complete skipped, every block must stay owned, and the lookups must keep their routes.
   * - 21
     - The engine of slice 2 is reset while the engine of slice 1, on the same AXI4 interconnect to host memory, has a ring fetch outstanding, and while the control CPU has a STATUS read outstanding at the AXI4-Lite port of slice 2. The interface requires both interconnects to be reset with rst_n. The read of slice 1 is then dropped, and slice 1, which is not in reset, waits for its beats forever, as the CPU waits for its STATUS data. Resetting slice 2 without the interconnect instead leaves a read in flight that slice 2 takes after init as a beat of its new fetch with the same ID (row 13). One engine therefore cannot be reset in service, and no test shows it because the testbench's host memory and register master follow rst_n.
     - medium
     - STATUS[4] quiet (reset value 1) is set while CTRL.enable is 0, the executor is idle with every table-write slot done, the completion queue is empty with its writer idle, and the AXI manager has no client request offered, no request being cut into bursts and no burst outstanding or partly sent (an AR or AW still valid, a read without its last R beat, a write without its last W beat or its B). A reset of the block alone is supported once quiet is set and software has no register access to the block outstanding, and the interconnects then stay out of reset. The present rule, with both interconnects reset, remains for a block that never reaches quiet.
     - The axi_manager unit test compares the manager's quiet output in every cycle with a model of accepted and returned read beats, accepted and sent write beats and answered write bursts. Reads and writes pause separately now and then, and the writer at times waits for its previous outcome, so that quiet rises in mid-run and a read burst or a write response is at times the only transfer open. The cmd_proc unit test disables the block at ten random points of a busy ring with 30 to 90 cycles of host latency and checks in every cycle that quiet is clear while a burst is outstanding or partly sent, that it rises within four cycles of the last response or the disabling write, that nothing is fetched or written while it is set, that completions waiting for room in the completion ring keep it clear, and that a failed completion write keeps it clear until a resume written with the enable at 0 retries the write. The bound arl_cmd_proc_checker and arl_axi_manager_checker assert that no AXI4 transfer is outstanding while quiet is set and that none starts in the next cycle. Top-level test reset_alone_quiet, with the host memory and register master not reset and a second manager on the host memory. CTRL.enable is cleared while a bulk load and completion writes run, rst_n is asserted once STATUS.quiet is set, and every read of the second manager and every register access must complete.
   * - 22
     - VRF 7 counts a lookup whose read finds an uncorrectable word in copy 0, which gives the one event that the interface allows. The word is written back as decoded into copy 1, and VRF 7 then sees no traffic. The bad word stays in copy 0, which no count reads, and the scrubber reads it in every pass, so ECC_UNCORRECTABLE, IRQ_STATUS.ecc and an error-log entry for table 0xA0 come back every pass until reset. A snapshot with clear cannot be relied on to rewrite copy 0, because its write goes to whichever copy is not read in that cycle, and tables 0x90 to 0xA1 cannot be named in a table write. The same holds for the state word of a block in a software page, which the allocator never writes, and for a ring position behind the read pointer, which is written again only when the write pointer comes round to it.
     - low
     - After an uncorrectable scrub read of a word that holds no live data, the port writes back the cleared word (zero data with its check bits), and the event is logged once. Such words are a counter word in the copy that copy_current_q does not name, a ring position outside the ram_count_q positions from read_ptr_q on, and the state word of a block in a software page or in a page that no level holds, each judged in the cycle of the read. A state word of a page that no level holds is dead because such a page has no owned block and keeps its generation outside the word. A touch between the read and the write-back drops it as for any other write-back.
     - The vrf_stats unit test leaves an uncorrectable word in the old copy of four idle VRFs and in the current copy of two and runs three scrub passes: one event and a cleared word for each old copy, an event in every pass for each current copy. The spare_alloc unit test does the same with a ring position behind the read pointer, a state word in a software page and one in a pool page that no level holds (one event, cleared, later passes clean), and a free block's state word in a held page (left). The scrubber unit test checks the cleared write-back of the port against its model.
   * - 23
     - The lookup port is idle with SCRUB_INTERVAL[8] set, so every cycle is a scrub slot, and the walk is at the start of table 0x90. A commit then releases 1,024 blocks, one per cycle, and each release reads the state RAM. The target of a state word is held only until the scrub slot of the next word two cycles later, so about 512 state words go unread, and SCRUB_PASSES still counts the pass. With SCRUB_INTERVAL = 16 the same commit skips 32 words, and a stale drain, which reads its FIFO ring in every cycle, skips ring positions in the same way. A word skipped in one pass collects upsets over two passes, so the rule that a state word needs two upsets within one pass to be lost does not hold.
     - low
     - One scrub hold in front of the allocator and the statistics queues the reads of tables 0x90 to 0xA1 in walk order, and each unit reports when it takes the oldest one. The scrubber keeps at most 32 such reads outstanding and otherwise launches scrub slots that name no table, which covers the round trip of a quiet block, and after a seek it waits until they are all taken. SCRUB_PASSES counts a pass when the read of the last word of table 0xA1 is taken. Bursts of releases or pops then lengthen the pass, and every word is still read once in it.
     - The spare_alloc unit test sends 3,000 releases back to back and then drains about 7,800 stale entries with a release in every cycle, while the scrub walk covers the state RAM and level 1's ring, and checks that every word is read exactly once. The scrubber unit test runs the scrubber and the hold behind a 48-cycle slot chain through three passes of the held tables, with the units always ready (no slot held back), ready 30% and 5% of the cycles with busy bursts, and seeks among the held tables, checking every target, every presented read and that each word is read once per pass.
   * - 24
     - Software node 63,500 in page 62 (spare level 1) is full, and an add is granted pool block 40 at spare level 2 under it, which the completion reports with parent 63,500. Software then rewrites node 63,500 with a bulk load whose child_block names a block of its own, which the ordering rule for software pages counts as removing a pointer. Block 40 is now unreachable but still owned. The release rule lets a release list name only blocks below leaf words that a commit detached, so no release of block 40 is allowed, and it stays owned, with its page kept from the pool, until reset.
     - low
     - A release list may also name a pool block whose parent is a software node that a bulk load has rewritten, once software has read that bulk load's completion with done. A bulk load still ahead in the ring is not enough, because it can stop part way with bad command. No hardware change is needed: the allocator accepts a release on the owned flag and the whole tag, and the command processor checks only that a level 2 or 3 parent is a node number below 65,536, so neither compares the parent with the pool.
     - The spare_alloc unit test grants a level 2 block under node 63,500 (page 62, outside a five-page pool), releases it with its tag, which must be accepted, and must be granted it again by the next level 2 request. Top-level test update_software_parent_release: a pool block granted under a full software node, a rewrite of the node that stops part way with its release queued behind it (which completes skipped), then the full rewrite and a release-only commit of the block, which is accepted, after which the block is granted again.
   * - 25
     - The interface specifies rst_n as an asynchronous reset that the block releases through its own synchronizer, so rst_n may rise anywhere in a clock cycle. As the ARESETn of both AXI ports it must be deasserted synchronously with clk, as the AXI protocol requires. When rst_n rises 20 ps before an edge, the flops of the interconnect and of the host memory can leave reset one edge apart from each other and from the block, and the interconnect's own state after reset is then undefined.
     - low
     - The interface requires rst_n to be deasserted synchronously with clk, with recovery and removal met at the block and at the interconnects, and keeps the block's synchronizer for its internal release. Its overview and its reset section say the same.
     - Planned: make pnr times rst_n as a synchronous input with recovery and removal checks at both corners. No simulation shows the fault, because the testbench releases rst_n on a clock edge.
   * - 26
     - The lookup port is idle with SCRUB_INTERVAL[8] set, so every cycle is a scrub slot and the scrubber names a word in every second one. The walk reaches word 0 of table 0x90, and the allocator leaves both RAM ports free. The state RAM's scrub port is built with ``WaitForWriteBack``, so after each read it takes no other until the word has been decoded, and it takes one read in every four cycles. Reads reach the hold twice as fast as they are taken, 32 are outstanding 80 cycles after the walk enters the table, and from then on the scrubber names no table in every other read slot. Each of the 40,960 words of tables 0x90 to 0xA1 then costs four scrub slots instead of two, so a pass takes about 14,626,816 slots and not the 14,544,896 that the interface gives. The interface's sentence that a block with free RAM ports is never held back and the microarchitecture's round-trip argument (26 reads in 51 cycles, so 32 never hold a quiet block back) count only the launch rate. The scrubber unit test cannot see it, because its units take every read at once. A bench of arl_scrubber, arl_scrub_hold and arl_vrf_stats behind a 48-cycle slot chain with no lookups, run for this review and not kept, counted the pass 32,813 cycles after a seek to word 0 of table 0xA0, for 8,192 reads, and arl_scrubbed_1r1w of table 0x90 on the same chain took 32,815 cycles for its 8,192 words. The pass was counted 127 cycles after the last read of 0xA1 was launched, where the interface says a few tens of cycles.
     - low
     - The interface and the microarchitecture now give four scrub slots for each word of tables 0x90 to 0xA1 whenever scrub slots come more often than one in two cycles, the pass of the shipped build as 14,626,816 slots (27 ms at 533 MHz) with every slot given to the scrubber, and the pass count up to about 130 cycles after the last launch. The 32 credits still cover the round trip at that rate. Keeping the old pass length would need ports that take a read in every second cycle with room for two corrected words, which costs more than the 0.6 % it saves.
     - Planned: the scrubber unit test with unit models that take at most one read in four cycles, checking the cycles per held word. Top-level test scrub_held_rate, a seek to word 0 of table 0x90 with SCRUB_INTERVAL[8] set and no lookups, and the cycles to the next SCRUB_PASSES increment checked against four per held word (163,840) plus the round trip.
