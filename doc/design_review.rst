Design review
=============

The architecture was reviewed before any design work by engineers who had no
part in it. They worked concrete cases through it and reported only faults
that they could show. The update protocol was then checked with the Murphi
models in ``model/``, and their counterexamples are rows f to h. Rows 11 to
18 come from a later review of the update path, the allocator, the scrubber
and the statistics, done the same way on their design, and rows 19 to 25
from the same kind of review of the fixes of rows 11 to 18. Row 26 comes
from a review of the fixes of rows 18 to 25, and rows 27 to 30 from a review
of the update walker's wait after every cancel and of the AXI manager's drop
of read beats with an unknown ID. Row 31 comes from a seed of the
spare_alloc unit test that failed, and row 32 from a review of the fix of
row 31. Rows 33 and 34 come from a review of the register stage in front
of the list and release queues of the command processor, and rows 35 and
36 from a review of the spare memory's late-blocked scrub ports and of the
head registers of its per-level table-write queues. Each row gives the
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
     - Top-level test update_slot_nesting: nested routes on one leaf, added and deleted in both orders.
   * - 2
     - Both bounds of a new route land in one IPv6 spare node with one bound, and each sees room, so three bounds are written. Or both bounds need the same missing block and take one each, and one block is lost. Or two sibling nodes emptied by one token clear their bits in a stale mask and the block is never freed.
     - high
     - The high bound is judged against the low bound's tentative image at the same node or parent pointer: shared grant, combined mask, capacity with both insertions, one merged write.
     - Model run pipeline_no_forward fails without the forwarding. Top-level test update_pair_forward: both bounds new in one node or needing one block.
   * - 3
     - An add under fixed node N is followed in the ring by a commit rewriting N. The commit's table write lands between the add's read pass and its write slots, and the add's parked words then overwrite the new N.
     - high
     - A command's first slot is issued only after the previous command's last slot.
     - Model run pipeline_no_command_order fails without the rule. The cmd_proc unit test and top-level test update_commit_order: commits straight before and after updates of the same leaf.
   * - 4
     - A release list names block B1 under old leaf L. An earlier delete frees B1 and an add in another VRF is granted it, and then the commit releases B1, which is handed out twice.
     - high
     - Each block has an owner tag. A release names the expected tag and is refused when the tag does not match or the block is not owned, and completions report grants and frees with their tags.
     - Top-level test update_stale_release: this sequence and its mirror. Planned: a formal allocator proof of refused releases.
   * - 5
     - A block released by a commit still holds another VRF's node at offset 5, and a new grant writes only offset 1. A lookup in the sibling range reads offset 5 and takes the other VRF's /25.
     - high
     - Every node has an occupancy bit in its parent. Lookups and tokens descend only through a set bit, and a node is written whole when it is first populated.
     - The fixed_level and spare_level unit tests: lookups at a clear occupancy bit. Top-level test update_block_reuse: a reused block with lookups in every sibling range.
   * - 6
     - A flap burst grows spare level 3 to 56 pages. After the withdrawal the blocks sit in the level 2 and 3 FIFOs, level 1 runs out, and every add in an untouched range fails until reset.
     - medium
     - Per-page live counts return an empty page to the pool, and a per-page generation marks stale FIFO entries. An add that finds blocks only in grace waits and runs again.
     - Model runs messages_page (passes) and messages_no_page_gen (fails without the generation). Top-level test update_pool_empty.
   * - 7
     - Lookups at full rate keep the statistics read port busy every cycle, so a counter read never returns, and a VRF with only its /0 route needs two read-modify-writes per lookup.
     - medium
     - One word per VRF holds both counters, with same-VRF forwarding and a coalescing buffer that gives a host or scrub read the port within a stated wait.
     - The vrf_stats unit test: snapshots at full lookup rate checked against a model.
   * - 8
     - 256K uniform IPv6 routes give about 480K bounds. With route bounds as internal keys the fan-out is about 8, and six levels hold only about 150K intervals.
     - high
     - Internal bounds are separators chosen by the builder with the fewest significant bits in each gap (fan-out up to 17). A seventh level would break the latency budget.
     - Run: ``make sizing``. The uniform 256K IPv6 table fits the six fixed levels in one VRF and over 4,096 VRFs.
   * - 9
     - The leaf level's node RAM is hundreds of macros deep, and its read-data mux and wires do not fit one cycle with the other work. The spare pages add a 64-way return mux.
     - medium
     - Two read cycles for the two deepest fixed levels and for the spare levels, and thresholds stored pre-scaled so the resolver needs no multiply. The total is 61 of 64 cycles.
     - Run: ``syn/synth_unit.sh`` on arl_fixed_pe and arl_spare_pe meets 1876 ps in every stage. Planned: the full-size build timed whole.
   * - 10
     - Leaf rows of about 780 bits and one action row per interval give a leaf level near 440 Mbit.
     - low
     - The estimate is 300 to 550 Mbit until the builder reports, and the leaves' spare pointers may shrink.
     - Run: ``make sizing``. Level 5 takes 660 Mbit with SECDED, above the estimate.
   * - a
     - An add fails, and a delete of the same route that software queued behind it runs anyway. It decrements the counter of a bound that another route shares and removes that route's bound.
     - high
     - After an add or delete ends in anything but done, every later command completes skipped until CTRL.resume.
     - Model run messages_no_skip fails without the rule. Top-level tests add_delete_skip, update_ecc_abort and update_failed_skip, and the cmd_proc unit test.
   * - b
     - A release list names block B with its parent position. B is freed and granted again to the same parent position, and the stale release matches and frees a block that the leaf points to.
     - high
     - The owner tag includes the sequence number of the command that was granted the block, and a release must match it.
     - Model run messages_no_owner_seq fails without the sequence number. Top-level test update_release_regrant: a stale release after a re-grant to the same position.
   * - c
     - Depths sized with the routes in one VRF are too small when the same routes are spread over 4,096 VRFs, because many small tries fill their nodes less well.
     - medium
     - The builder sizes every level for both placements and takes the larger figure.
     - Run: ``make sizing`` sizes every level from both placements.
   * - d
     - The statistics table needs a read and a write every cycle, but the PDK's macros have one port.
     - medium
     - Two one-port copies and one flop per VRF marking the current copy. The read goes to the marked copy and the write to the copy not read in that cycle.
     - The vrf_stats unit test and its checker: no copy sees a read and a write in one cycle.
   * - e
     - A block request meets stale FIFO entries of a page that has since returned to the pool. Draining them in the pass breaks the two-cycle grant, and answering rebuild needed fails an add that could be placed.
     - medium
     - The pass is dropped, the stale entries are drained, and the command runs again, as for blocks in grace.
     - Model runs messages_no_stale_retry (fails) and messages_page (passes). Top-level test update_pool_empty: an add meets stale recycle entries.
   * - f
     - The scrubber reads a word's pending entry and writes it back in an idle slot before write slot A. A lookup then sees the new leaf word with the old action word, and a failed update leaves the word behind, pointing into a block that went back to the allocator.
     - high
     - The scrubber reads memory only. A write-back is dropped when a write slot, a table write or a new pending entry touched the word after the read.
     - Model run pipeline_scrub_writes_pending fails with the original rule. The scrubber and fixed_level unit tests, arl_scrubber_checker and top-level test update_scrub_pending.
   * - g
     - Software writes CTRL.resume as soon as it sees a failed completion. A delete or a release still in the ring then runs, although the command before it never took effect.
     - high
     - Software writes CTRL.resume only when STATUS.idle is set.
     - Model run messages_early_resume fails with the early resume. Every top-level test resumes only at STATUS.idle.
   * - h
     - A commit that detaches a leaf is skipped, and after the resume a release-only commit names a block under that leaf. The tag still matches and a block in use is freed.
     - high
     - A release list names only blocks under leaves detached by a commit that completed done or is still ahead in the ring.
     - Found by model run messages_ring. The cmd_proc unit test and top-level test update_skipped_commit: a skipped detaching commit leaves its block owned.
   * - 11
     - Add A of 10.1.0.0/16 fails with rebuild needed, and the ring still holds delete D of the same route, whose bounds are shared with other stored routes. The ring fetch of D gets SLVERR, so the processor halts with CMD_CONS at D and STATUS.idle clear. Only CTRL.resume clears the halt, and it clears the skipping state too, so D is fetched again and executed. It decrements the counters of the shared bounds and removes another route's bound. A completion write error behind a failed add ends the same way, and in both cases the rule of row g (resume only when idle) cannot be kept.
     - high
     - CTRL.resume always clears the halt, and it clears skipping only when STATUS.idle is set as the write takes effect. The command processor qualifies the resume strobe with STATUS.idle before the executor's skipping flag sees it. A resume written while halted therefore leaves skipping set, the queued delete completes skipped, and a second resume at idle ends skipping. The interface's CTRL register, AXI error and skipping rule sections state it.
     - The cmd_proc unit test and top-level test add_fail_fetch_error: SLVERR on the fetch of a delete queued behind a failed add. No model run covers it.
   * - 12
     - After init, software bulk-loads a level 1 spare node at node 0, sets page 0's owner entry (table 0x72) to level 1 and commits a leaf whose spare_block[0] is 0 with occupancy bit 0 set. The allocator never sees table writes and still holds page 0 in its pool. The first add that needs a level 1 block takes the lowest pool page, which is page 0, and writes block 0 whole, so lookups under the committed leaf read the add's node. A later delete frees block 0 while the leaf still points to it.
     - high
     - Software takes pages out of the pool. SPARE_POOL_SIZE (0x254), written during init, fixes the pool at pages 0 to size_in_effect - 1 when init ends, and the allocator never grants in or writes the owner of the pages above. A bulk-load entry of tables 0x70 to 0x72 in a pool page stops the load with bad command, and commit targets never name a spare table. Software changes the owner of one of its pages only while no pointer reaches it and after reading the completion of the command that removed the last pointer, which covers the early owner visibility of up to 14 slots.
     - The spare_alloc, cmd_proc and regs unit tests. Top-level test update_software_spare_page: a software page above the pool under a committed leaf.
   * - 13
     - A bulk load's list read has 16 beats outstanding when rst_n is asserted for the block alone, and the host memory, which is not reset, keeps the remaining beats queued. After init the block fetches the ring and then a new bulk load's list with the same read ID, takes the stale beats as list entries and writes them into the tables. A register write accepted by the AXI4-Lite port just before the reset never gets its response either. The interface does not say what a reset does to transfers still outstanding on either port.
     - high
     - The interface's reset section now states that rst_n is also the ARESETn of both AXI ports and must be asserted together with the interconnect's reset on both, so an outstanding transfer is dropped on both sides, and that a reset of the block alone with a transfer outstanding is not supported. The RTL was checked against that section and needed no change: the AXI4-Lite readies and valids are low while rst_n is low, the first register transfer completes at the fourth rising edge with rst_n high (the third cycle after release), the AXI4 manager's valids are flops cleared by the reset, and no fetch starts before STATUS.init_done.
     - Top-level tests reset_mid_bulk_load (reset with list bursts queued) and reset_first_cycle (accesses as rst_n rises).
   * - 14
     - Adding 10.0.0.0/22 gives children c0 to c3 of one node slot 0. Adding 10.0.2.0/23 moves c2 and c3 to slot 1, and deleting it with replacement 10.0.0.0/22 gives c2 and c3 a new slot holding the /22's action, so two slots hold it. An add of the /22 with the replace flag then rewrites, as the update semantics state it, the action entry of each matching child's slot, but an entry holds one action write per node, so c2 and c3 keep the old action. A builder-loaded node whose routes share a slot by action value is changed for every route on that slot.
     - medium
     - The update semantics now give the replace rule of an add: every child of the update set whose stored length is len(p) is repointed to one new slot from the first-zero encoder, and the new action is written there. The fixed walk stages (arl_walk_stage) and the spare node edit (arl_spare_node_edit) already did this, with no length or counter change, so the RTL is unchanged.
     - Top-level test update_replace_two_slots at a fixed and a spare level, and the spare_level unit test.
   * - 15
     - A block is owned under a stable route for days, and its allocator state word is never read because no scrub slot names the allocator's RAMs. After two upsets the delete that frees it reads the word uncorrectable and ignores the free, so the block stays live and its page never returns to the pool. A waiting recycle FIFO entry that reads back uncorrectable is dropped, but its page number is in the lost word, so that page's count of waiting entries never reaches zero and it is parked for good after 255 further returns. The two statistics copies are missing from the scrub order as well, although the interface says every SECDED word is scrubbed.
     - low
     - The block state RAM (0x90), the three recycle FIFO rings (0x91 to 0x93) and both statistics copies (0xA0, 0xA1) follow the resolver in the scrub order, with the write-back dropped after any owner write of the word. The statistics copies are scrubbed only in cycles that counting leaves free. Each page keeps, per FIFO, the push number of its newest entry and stops waiting at the pop with that number, so a dropped entry clears its page without its data. An uncorrectable FIFO entry loses its block until the page next returns to the pool.
     - The spare_alloc and vrf_stats unit tests and top-level test scrub_alloc_stats: planted errors scrubbed under traffic. Planned: top-level test update_ecc_allocator.
   * - 16
     - An add's token low slot wins at fixed level 5, and its action read is uncorrectable. The error is merged into the slot at spare level 1, whose walk stage checks only its own node read, and a spare level's action error is merged at the next spare level or in the resolver, which no stage checks. The add completes done, although an uncorrectable read anywhere in the read pass must give ECC abort. The walker uses no action value that it reads, so no table word is wrong.
     - low
     - The fixed stages already set ecc_abort for a token slot that leaves with its error flag set, which catches the action errors of fixed levels 0 to 4. Each spare walk stage (arl_spare_walk) now does the same, which catches fixed level 5's action error at spare level 1 and the action errors of spare levels 1 and 2 one level down. The walker head repeats the resolver's merge for both token slots from spare level 3's slot and action error flags, which catches spare level 3's action error at H+3, before the verdict at H+8.
     - Top-level test update_ecc_abort_action, and the update_walker and spare_level unit tests.
   * - 17
     - SCRUB_INTERVAL is 0 and every slot is a lookup apart from token slots. Snapshot 1 of VRF 5 takes its read at once and parks a lookup of VRF 9. Snapshot 2 of VRF 7 then takes the next token slot, so the parked count is not added there. The interface says the buffer empties at that slot and that the first snapshot after it never waits, but snapshot 3 waits for the next slot that is not a lookup.
     - low
     - The interface now says that the buffer empties at the next slot that is not a lookup and is not taken by a snapshot, and gives this case as its example. The counts stay exact.
     - The vrf_stats unit test: rounds of snapshots at full rate with one free slot in 16.
   * - 18
     - A level 1 FIFO entry of page 4 waits while no add needs a level 1 block, and page 4 returns to the pool 255 times through level 2, so it is parked. With every other page owned, an add that needs a new level 2 page completes rebuild needed, although draining one stale entry would free 128 blocks.
     - low
     - A request that finds only parked pages in the pool is answered stale, and the allocator reclaims the lowest parked page from the lowest FIFO that holds an entry of it. The reclaim drops the stale entries and moves the current ones to the tail until the page's last entry there has left, so a current entry ahead of the parked page's entries cannot stop it. The command runs again once the reclaim has ended, with one retry per FIFO that holds the page. Row 27 replaces the reclaim by the purge of every returned page.
     - The spare_alloc unit test parks a page through a loaded return count, and the retry takes it after the purge. Top-level test update_parked_page: a page that returns in every round is never parked.
   * - 19
     - A reset is released, and the driver's write of 62 to SPARE_POOL_SIZE reaches the block after STATUS.init_done has risen, about 2,050 cycles (3.8 µs) later. The write sets size to 62 and size_in_effect stays 64. Software that reads it back can only reset the block again, into the same window. Software that does not sends its bulk load of a software subtree, which stops with bad command at its first entry in page 62. A bulk load does not start skipping, so the commit behind it runs and points leaf L at node 63,488. Lookups under L end with error while page 62 has no owner, and once the allocator takes page 62 for spare level 1 they read the nodes that adds in other VRFs write there, which is the failure of row 12.
     - medium
     - arl_regs loads size_in_effect together with size on every write until the first cycle after reset in which STATUS.init_done and CTRL.enable are both 1, and holds it from then on until the next reset. No command runs before that cycle, so neither the allocator's pool mask nor the bulk-load check sees the pool move once a block can be granted. A bulk load that stops with bad command starts skipping like a failed add, so the commit queued behind it completes skipped (row 20 does the same for a commit).
     - The regs and cmd_proc unit tests and top-level test bulk_load_stop_skip: a commit behind a stopped bulk load completes skipped.
   * - 20
     - Commit C1 replaces a level 3 subtree whose leaves hold 1,500 spare blocks. It releases 1,024 of them, the most one commit may, and one of its release entries names a parent beyond the fixed level 5 depth. Release-only commit C2, queued behind it, releases the other 476, which the release rule allows because C1 is still ahead in the ring. C1 completes with bad command and writes nothing, and a commit does not start skipping. C2 then runs, the owner tags still match, and its blocks go back to their recycle FIFOs while the old leaves still point to them. The next add in another VRF is granted one of them and writes it whole, and lookups under the old leaf return that VRF's routes. Software cannot keep the release rule here, because it learns of the failure only after C2 is in the ring.
     - medium
     - The command executor (arl_cmd_exec) starts skipping when a bulk load or a commit completes with bad command, whichever check failed: its ring entry, a list entry, its targets or a release entry. C2 and every other command queued behind C1 then complete skipped. A fence has no check to fail, and an unknown opcode that completes with bad command still does not start skipping.
     - The cmd_proc unit test and top-level test commit_fail_release: this sequence on a smaller subtree.
   * - 21
     - The engine of slice 2 is reset while the engine of slice 1, on the same AXI4 interconnect to host memory, has a ring fetch outstanding, and while the control CPU has a STATUS read outstanding at the AXI4-Lite port of slice 2. The interface requires both interconnects to be reset with rst_n. The read of slice 1 is then dropped, and slice 1, which is not in reset, waits for its beats forever, as the CPU waits for its STATUS data. Resetting slice 2 without the interconnect instead leaves a read in flight that slice 2 takes after init as a beat of its new fetch with the same ID (row 13). One engine therefore cannot be reset in service, and no test shows it because the testbench's host memory and register master follow rst_n.
     - medium
     - STATUS[4] quiet (reset value 1) is set while CTRL.enable is 0, the executor is idle with every table-write slot done, the completion queue is empty with its writer idle, and the AXI manager has no client request offered, no request being cut into bursts and no burst outstanding or partly sent (an AR or AW still valid, a read without its last R beat, a write without its last W beat or its B). A reset of the block alone is supported once quiet is set and software has no register access to the block outstanding, and the interconnects then stay out of reset. The present rule, with both interconnects reset, remains for a block that never reaches quiet.
     - The axi_manager and cmd_proc unit tests and top-level test reset_alone_quiet: a reset of the block alone once quiet is set.
   * - 22
     - VRF 7 counts a lookup whose read finds an uncorrectable word in copy 0, which gives the one event that the interface allows. The word is written back as decoded into copy 1, and VRF 7 then sees no traffic. The bad word stays in copy 0, which no count reads, and the scrubber reads it in every pass, so ECC_UNCORRECTABLE, IRQ_STATUS.ecc and an error-log entry for table 0xA0 come back every pass until reset. A snapshot with clear cannot be relied on to rewrite copy 0, because its write goes to whichever copy is not read in that cycle, and tables 0x90 to 0xA1 cannot be named in a table write. The same holds for the state word of a block in a software page, which the allocator never writes, and for a ring position behind the read pointer, which is written again only when the write pointer comes round to it.
     - low
     - After an uncorrectable scrub read of a word that holds no live data, the port writes back the cleared word (zero data with its check bits), and the event is logged once. Such words are a counter word in the copy that copy_current_q does not name, a ring position outside the ram_count_q positions from read_ptr_q on, and the state word of a block in a software page or in a page that no level holds, each judged in the cycle of the read. A state word of a page that no level holds is dead because such a page has no owned block and keeps its generation outside the word. A touch between the read and the write-back drops it as for any other write-back.
     - The vrf_stats, spare_alloc and scrubber unit tests: uncorrectable words left in dead and live positions.
   * - 23
     - The lookup port is idle with SCRUB_INTERVAL[8] set, so every cycle is a scrub slot, and the walk is at the start of table 0x90. A commit then releases 1,024 blocks, one per cycle, and each release reads the state RAM. The target of a state word is held only until the scrub slot of the next word two cycles later, so about 512 state words go unread, and SCRUB_PASSES still counts the pass. With SCRUB_INTERVAL = 16 the same commit skips 32 words, and a stale drain, which reads its FIFO ring in every cycle, skips ring positions in the same way. A word skipped in one pass collects upsets over two passes, so the rule that a state word needs two upsets within one pass to be lost does not hold.
     - low
     - One scrub hold in front of the allocator and the statistics queues the reads of tables 0x90 to 0xA1 in walk order, and each unit reports when it takes the oldest one. The scrubber keeps at most 32 such reads outstanding and otherwise launches scrub slots that name no table, which covers the round trip of a quiet block, and after a seek it waits until they are all taken. SCRUB_PASSES counts a pass when the read of the last word of table 0xA1 is taken. Bursts of releases or pops then lengthen the pass, and every word is still read once in it.
     - The spare_alloc and scrubber unit tests: release bursts and a purge during the scrub walk, every word read once.
   * - 24
     - Software node 63,500 in page 62 (spare level 1) is full, and an add is granted pool block 40 at spare level 2 under it, which the completion reports with parent 63,500. Software then rewrites node 63,500 with a bulk load whose child_block names a block of its own, which the ordering rule for software pages counts as removing a pointer. Block 40 is now unreachable but still owned. The release rule lets a release list name only blocks below leaf words that a commit detached, so no release of block 40 is allowed, and it stays owned, with its page kept from the pool, until reset.
     - low
     - A release list may also name a pool block whose parent is a software node that a bulk load has rewritten, once software has read that bulk load's completion with done. A bulk load still ahead in the ring is not enough, because it can stop part way with bad command. No hardware change is needed: the allocator accepts a release on the owned flag and the whole tag, and the command processor checks only that a level 2 or 3 parent is a node number below 65,536, so neither compares the parent with the pool.
     - The spare_alloc unit test and top-level test update_software_parent_release.
   * - 25
     - The interface specifies rst_n as an asynchronous reset that the block releases through its own synchronizer, so rst_n may rise anywhere in a clock cycle. As the ARESETn of both AXI ports it must be deasserted synchronously with clk, as the AXI protocol requires. When rst_n rises 20 ps before an edge, the flops of the interconnect and of the host memory can leave reset one edge apart from each other and from the block, and the interconnect's own state after reset is then undefined.
     - low
     - The interface requires rst_n to be deasserted synchronously with clk, with recovery and removal met at the block and at the interconnects, and keeps the block's synchronizer for its internal release. Its overview and its reset section say the same.
     - Planned: make pnr times rst_n as a synchronous input. No simulation shows the fault.
   * - 26
     - The lookup port is idle with SCRUB_INTERVAL[8] set, so every cycle is a scrub slot and the scrubber names a word in every second one. The walk reaches word 0 of table 0x90, and the allocator leaves both RAM ports free. The state RAM's scrub port is built with ``WaitForWriteBack``, so after each read it takes no other until the word has been decoded, and it takes one read in every four cycles. Reads reach the hold twice as fast as they are taken, 32 are outstanding 80 cycles after the walk enters the table, and from then on the scrubber names no table in every other read slot. Each of the 40,960 words of tables 0x90 to 0xA1 then costs four scrub slots instead of two, so a pass takes about 14,626,816 slots and not the 14,544,896 that the interface gives. The interface's sentence that a block with free RAM ports is never held back and the microarchitecture's round-trip argument (26 reads in 51 cycles, so 32 never hold a quiet block back) count only the launch rate. The scrubber unit test cannot see it, because its units take every read at once. A bench of arl_scrubber, arl_scrub_hold and arl_vrf_stats behind a 48-cycle slot chain with no lookups, run for this review and not kept, counted the pass 32,813 cycles after a seek to word 0 of table 0xA0, for 8,192 reads, and arl_scrubbed_1r1w of table 0x90 on the same chain took 32,815 cycles for its 8,192 words. The pass was counted 127 cycles after the last read of 0xA1 was launched, where the interface says a few tens of cycles.
     - low
     - The interface and the microarchitecture now give four scrub slots for each word of tables 0x90 to 0xA1 whenever scrub slots come more often than one in two cycles, the pass of the shipped build as 14,626,816 slots (27 ms at 533 MHz) with every slot given to the scrubber, and the pass count up to about 130 cycles after the last launch. The 32 credits still cover the round trip at that rate. Keeping the old pass length would need ports that take a read in every second cycle with room for two corrected words, which costs more than the 0.6 % it saves.
     - Top-level test scrub_rate: scrub slots per word of the held tables with every slot a scrub slot.
   * - 27
     - An add is answered stale for a parked page, which starts a reclaim through a level FIFO of up to 8,192 entries, and the same pass reads an uncorrectable word, so it completes with ECC abort. Software resumes at STATUS.idle and writes the next add while the reclaim runs, and that pass must wait for it. The documents gave instead a case that cannot happen (two grants returned after rebuild needed, the next command handed over at once), because the failure starts skipping and the grants are back in their FIFOs within a few cycles.
     - low
     - The walker's wait is right and unchanged. The microarchitecture and the update rules now give this case, and the README's known issues say why no top-level test reaches it.
     - The update_walker unit test: ready low for 8,300 cycles after a retry and after a failed retry, the next command at once. No top-level test.
   * - 28
     - The host returns the last beat of a four-beat ring fetch with RID 4, whose low bits name the ring. The manager drops it and sets ERR_STATUS.unknown_rid, the fetch never completes and the command processor waits without a halt, and without an interrupt before this fix. The interface said that only a reset recovers, but a reset of the block alone needs STATUS.quiet, which the open read keeps clear.
     - medium
     - A dropped beat now also sets IRQ_STATUS.error. The interface and the README say that software then reads ERR_STATUS and resets the block together with the interconnect.
     - The axi_manager unit test: the last beat of a four-beat read returned with RID 4 is reported once, client 0 gets the first three beats, and quiet stays clear for 300 cycles. The regs unit test: the report sets the error cause and raises irq.
   * - 29
     - A ring fetch error and a write of 0x30F to ERR_STATUS meet in one cycle while unknown_rid is set. The interface said that the write is ignored, but it still clears unknown_rid, and a clear that meets an unknown RID report still clears the other bits. No event is lost, since each bit keeps its own new event.
     - low
     - The interface now gives the rule per field and the cycles in which a clear loses to a dropped beat.
     - The regs unit test: both meetings, each on one cycle.
   * - 30
     - The update_walker unit test's case of a failed pass followed at once by the next command plans a rebuild on a random command. With a /0 route the missing-root status fails nothing, the pass completes done, the next command is not held, and the case fails with seeds 46, 66, 71, 96, 102 and 120.
     - low
     - A planned rebuild now gets a prefix of length 1 or more. The walker is unchanged.
     - The update_walker unit test passes seeds 1 to 140 except 78, which has fewer than five token-only ECC aborts of one kind (main fails the same check with seeds 38 and 43).
   * - 31
     - Stale and current entries alternate in a recycle FIFO after a page goes back to the pool. A stale answer drains only the stale heads in front of the next current entry, so an add is answered stale once per run, up to 128 times for one page. With seed 4 the spare_alloc unit test needed 45 passes for 18 level 1 blocks. Each retried pass costs lookup slots, and one update per 533 cycles leaves no margin for retries at 528 M lookups/s.
     - medium
     - A return purges the page's entries from every FIFO that holds some, in the background. Stale heads are dropped and current ones move to the tail until the page's newest entry at the return has left. The retry waits until every purge and drain has ended and no block in grace or on its way to a FIFO and no page return is left, so a command is answered stale at most once, plus once per entry that reads back uncorrectable. The parked-page reclaim is now part of the purge.
     - The spare_alloc unit test: stale and current entries alternating over a whole page in every level, with pages that return after the stale answer, one stale answer per command. Its checker asserts the bound and that a FIFO holds a stale entry only while its purge runs.
   * - 32
     - Level 1 gives back all 8,192 of its blocks, its current page first, so its FIFO holds 8,192 entries when the purge starts. A level 1 add that meets a stale head while the purge drops the entries of the old pages is answered stale, and its retry waits 6,681 cycles (12.5 µs) for the purge to end, which is about 12 update periods at one update per 533 cycles. A page return during the wait can extend the purge further. No document gives the longest wait, and the checker's limit of 65,536 cycles per purge is not derived from the design.
     - low
     - Open. The wait costs no lookup slot, and the drain that the purge replaces cost a whole pass for each run of stale entries. The longest wait still has to be stated, together with whether one update every 533 cycles can be kept up when commands meet long purges.
     - The spare_alloc unit test, case purge full: one stale answer for the command, and the wait is printed. No limit on the wait is checked.
   * - 33
     - The equivalence proof of mutant m24 assumes that a prefetch queue sees a restart before its limit leaves zero. Since the window stage, the list and release queues take their restart and limit from ``list_restart_q``, ``list_limit_q``, ``release_restart_q`` and ``release_limit_q``, but the checker still asserted the rule on the executor's signals a cycle earlier. The rule holds because the stage is a plain delay that resets to zero. A copy with ``list_limit_q`` reset to 1 requests a list entry at address 0 before any restart, and the old assertions cannot see it.
     - low
     - The checker asserts the rule on the staged restart and limit as well. It also asserts that STATUS.idle and STATUS.quiet are clear whenever a window with a non-zero limit opens in the stage, because a start moves the executor out of its idle state in the same cycle.
     - The cmd_proc unit test and the top-level tests through the bound checker. The copy above fails the new assertion right after reset.
   * - 34
     - Each prefetch queue now requests the size it registered in the cycle before (``chunk_q``). That is safe only if the registered size never exceeds what the window and the free space allow in the cycle of the request, and no assertion checked it. For example, a list queue that holds six free places and a full window at restart R would, without the restart term of ``chunk_valid_q``, request six entries of a new list of one entry at R + 1. No such fault was found, and the unit test had no case in which a command starts while the stop of the window before it still waits in the stage.
     - low
     - A bound checker on every queue (``arl_cmd_fetch_checker``) asserts that a request never takes more than the current size, that no request is loaded in the cycle after a restart, and that queued and reserved entries stay within the depth. The unit test runs bulk loads of 1, 6 and 12 entries back to back with commits, release-only commits and fences, and it fails unless a list window reopens behind a stop and a release window opens behind one.
     - The cmd_proc unit test (seeds 1 to 5 reopen the list window behind a stop 31 to 36 times) and the top-level tests. A copy without the restart term fails ``no_request_after_restart`` with seed 1, and a copy without the request term passes, because ``req_valid_q`` already blocks the cycle after a request.
   * - 35
     - No test reached a spare scrub access that a write of another level blocks, and with the late block the bound arl_scrubber_checker follows only the write-backs that took effect. A write-back that the port issues and then cancels still reaches the page, where only the page port's priority of the write over the scrub access keeps the new word, and no assertion checks that. In the spare_level unit test a copy of ``arl_spare_page_port`` with the scrub access ahead of the write, and a copy of ``arl_scrub_port`` that keeps a blocked read, raise no checker assertion.
     - low
     - The spare_level unit test now hands page 1 to level 3 for one node table write and back to level 1 before the write reaches level 3, so level 1's node scrub port meets it with a write-back of the written word, a write-back of another word of the page, and a read. The scrubber unit test runs a port built with LateBlock against its model, with blocking writes on pages of eight words and pending entries whose writes land a few cycles after their touch. An assertion on the page port's priority is open.
     - The spare_level unit test, seeds 1 and 2 (one blocked read and two blocked write-backs each). Both copies above fail it with seed 1. The scrubber unit test, seeds 1 and 2 (1,952 and 2,036 blocked reads, 107 and 130 blocked write-backs, 16 and 17 old words written with an entry on them). A copy of ``arl_scrub_port`` that keeps a blocked read and one that takes a blocked write-back as done both fail it with seed 1. The action ports, the ports of levels 2 and 3 and the top-level tests are not covered.
   * - 36
     - The microarchitecture said that a blocked write-back keeps its word, but a write to the held word itself drops it (page 1, row 1020 of the new case). It also said that nothing moves an access in time right after giving a write-back that waits behind a blocked read, and that a write-back issued with a new pending entry on its word is dropped, while the corrected old word is in fact written to the page.
     - low
     - The text now gives the drop on a write to the held word, the old word landing before the entry's write, and the two exceptions to the timing. The RTL is unchanged.
     - The spare_level unit test: the blocked write-backs of the written word and of another word of the page.
