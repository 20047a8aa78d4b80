Update semantics
================

An add or a delete runs as one update token. The token takes two read slots
in consecutive cycles, the low bound ``lb`` first and the high bound ``hb``
next, and after its verdict two write slots (write A, then write B). A token
never stalls and never passes a lookup. Every table word that the update
changes is parked as a pending write in its level controller during the read
pass and is written to memory when write slot A passes that memory's own
access point. A lookup ahead of write slot A therefore reads the old table at
every level, and a lookup behind it reads the new table at every level.

The rules below are what the walker, the allocator and the command processor
must do. The route of an update is ``p = [lb, hb)`` with length ``len(p)``,
and ``hb = 2^W`` is carried as a flag that sends that bound down the rightmost
path. The algorithm follows *Longest Prefix Match and Incremental Updates for
Range Tries*, sections 3.4 to 3.6, with the changes stated here.

Read pass
---------

Each bound descends like a lookup. At a spare level, and from a fixed leaf
into spare level 1, a bound follows a child only when the child's occupancy
bit is set. Other nodes of a block can hold stale words from the block's
earlier life, so they are never read for an update either. A bound that
arrives at a clear occupancy bit stops there, and that position is where a
new node is created if the bound has to be inserted.

The two bounds are judged as a pair. Whenever the high bound touches the same
node (level and address) as the low bound, or the same parent pointer (a leaf
``spare_block`` entry or a spare ``child_block``), it is judged against the
low bound's tentative image rather than against memory:

* a block granted to the low bound for that pointer is reused, never
  requested again;
* the occupancy changes of both bounds are combined into one mask;
* a node's capacity is judged with both insertions;
* one merged pending write per word results.

The high bound takes this image from the level controller's pending entry.
This is the one bypass in the update path.

Above the split node (both bounds in the same child) no length or action
slot changes, although a spare pointer or an occupancy mask may change. At the
split node the update set is the children strictly between the two branches.
Below the split, the low bound's update set is the children to the right of
its branch, and the high bound's is the children to the left of its branch.
The low bound's own child joins its update set when that child starts exactly
at ``lb``, because it then lies inside the route. A child that starts at
``hb`` lies outside the route.

Storing rule
------------

Each bound carries the remembered length ``r``: the longest length matched on
its path so far, including lengths that this token itself is writing at the
levels above. A child ``c`` of the update set has the stored length ``s(c)``.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Command
     - Condition on child ``c``
     - Change
   * - add
     - ``s(c) <= len(p)`` and ``r < len(p)``
     - length ``len(p)``, action slot of the new action
   * - add with replace flag
     - ``s(c) = len(p)``
     - action slot of the new action, with no length or counter change
   * - delete with replacement ``q``
     - ``s(c) = len(p)`` and ``r < len(q)``
     - length ``len(q)``, action slot of ``q``'s action
   * - delete without replacement, or ``r >= len(q)``
     - ``s(c) = len(p)``
     - length 0

Every other child is left alone. This keeps each route stored only where the
rule puts it, so a later delete finds every copy.

A replace follows the same pattern as an add. The children of the update set
that hold the route, that is whose stored length is ``len(p)``, are repointed
to the one new action slot of their node (see `Free action slot`_), and the
new action is written there. The old action entries are never rewritten in
place, because the children of one node can reach the route's action through
more than one slot. For example, adding 10.0.0.0/22 gives children c0 to c3 of
one node slot 0. Adding 10.0.2.0/23 moves c2 and c3 to slot 1, and deleting it
with replacement 10.0.0.0/22 gives c2 and c3 a new slot holding the /22's
action, so two slots hold it. A replace of the /22 then repoints all four
children to one new slot, and every address under the /22 that no more
specific route covers returns the new action. An add of a route that is
already stored must carry the replace flag, or its spare bounds are counted
twice. A delete must name a stored route. When either of its bounds is not
found as an existing bound, the delete writes nothing and completes with bad
command. An add with the replace flag inserts no bound either, so it is
treated the same way: a bound of it that reaches the end of its path without
being found gives bad command.

Free action slot
----------------

All children of one node that an update repoints share one new action slot,
and the action is written once, at ``action_base + slot`` (fixed levels) or
``node * 8 + slot`` (spare levels). The slot is the first zero, below the
node's child count, of the slot indices decoded from every child whose entry
survives the write. Those are the children outside the update set and the
children inside it that keep a longer route, because a child left alone still
points at its slot. Children with length 0 reserve no slot, as their action is
never read. A free slot always exists: a node has as many slots as children,
and at least one child is repointed.

For example, four /24 children of 10.0.0.0/22 share slot 0. Adding
10.0.3.0/24 gives c3 slot 1. Adding 10.0.2.0/23 next has the update set
{c2, c3}. Child c3 keeps its /24, so slot 1 survives, and the /23 must take
slot 2. Taking slot 1 again would send 10.0.3.5 to the /23's action.

Spare insertion
---------------

A bound that found no equal bound on its path is new. It is inserted, in
sorted position, into the first node on its path that is not full and has no
child block. When a bound splits child range ``c`` of a node, both halves
start with ``c``'s length and slot. A node created at a clear occupancy bit is
written whole (bounds, counters, lengths, slots, child pointer and mask), with
every length 0, before the storing rule is applied to it. A full node (7 IPv4
or 2 IPv6 bounds) sends the bound to its child range at the next spare level,
and a full node without a child block first gets one from the allocator. A
node with a child block never changes its bounds, because its children could
not move with them.

When both bounds of one update are new at one node without a child block and
the node has room for only one of them, neither is inserted there. The node
gets a child block and both bounds go down.

A low bound of 0 is the start of space. Like the top of space, it is found on
every path, so it is never inserted and has no counter.

An add completes with rebuild needed when a bound reaches a full node at
spare level 3, when a counter would pass 1,023, or when the allocator has no
block and none is in grace.

Counters and removal
--------------------

Every spare bound has a 10-bit counter of the stored routes that start or end
on it. A new bound starts at 1, and an add whose bound equals an existing spare
bound only increments that counter. Bounds of the fixed part have no counter
and are never removed by a delete.

A delete decrements the counter of each of its spare bounds. At zero the bound
is removed if its node has no child block, and the two child entries it
separated merge (by then they are equal, and the left one is kept). Otherwise
the bound stays with a zero count until software rebuilds that range. A delete
that finds a counter already at zero completes with bad command. A node left
with no bounds clears its bit in the parent's occupancy mask. When the mask
becomes zero, the parent's pointer is cleared and the block is freed. This is
the one case in which a level amends the pending write of the level above, so
the write slots are requested only after the high bound has left the last
spare level.

Verdicts and write slots
------------------------

The walker has the verdict when the high bound has left spare level 3.

=================  ======  ===============================================================
Verdict            Status  Meaning
=================  ======  ===============================================================
done               0x00    grants and frees settled, write slots requested
rebuild needed     0x01    no place for a bound, no block, or a counter at its limit
ECC abort          0x02    an uncorrectable read anywhere in the read pass
bad command        0x03    malformed command, or a delete whose bounds are not stored
=================  ======  ===============================================================

On done the walker first settles the pass with the allocator (tentative grants
become owned, freed blocks enter grace), and only then requests write slot A
and write slot B. A free is therefore registered before its write slot can
leave the pipeline. On any other verdict every pending write of the token is
dropped and every tentative grant is returned, so a failed update writes
nothing and loses no block. The returned grants are still on their way into
their FIFOs when the command completes, and a reclaim that the pass started
can run for thousands of cycles. The failure starts skipping (see below), so
the next token comes only after a resume, and it then waits, like a retry,
until the allocator reports that it is ready again. The next token also
starts only after write slot B of the previous one has been launched, so a
token never reads a word on which another token's write is pending. An add
or delete for a VRF and family with no root completes with rebuild needed.

Default route
-------------

A route of length 0 lives in the default fields of the VRF's root entry. Its
token runs the read pass like any other, with ``lb`` = 0 and ``hb`` at the top
of space, and no level changes anything, so a missing root does not fail it.
The stages still report ECC abort. On done the front end rewrites the root
entry that the token low slot read when write slot A passes the root table's
access point, and keeps the root fields as they were read. The default fields
become:

=========================================  ==============  ==========================
Command                                    default_valid   default_action
=========================================  ==============  ==========================
add, with or without replace               1               the command's action
delete with a valid replacement of len 0   1               the replacement's action
any other delete                           0               0
=========================================  ==============  ==========================

Clearing ``default_action`` on a delete matters because a miss returns the
field whether or not ``default_valid`` is set. A lookup that matches nothing
after the /0 route was deleted therefore returns action 0 rather than the
action of a route that no longer exists.


Scrubbing
---------

The scrubber walks every RAM word. It reads a word in a slot in which that
memory is idle, and writes the corrected word back in a later idle slot. An
uncorrectable scrub read is logged and not written back, unless the word holds
no live data (see the interface), and then the cleared word is written back
under the same rule as a corrected one. The scrubber reads
memory only, never a pending entry of a level controller, so it cannot publish
a word of an update before write slot A. A write-back is dropped when a write
slot, a table-write slot or a new pending entry touched the word after the
scrub read, so it never puts an older word over a newer one.

The allocator's block state RAM and recycle FIFO rings and the two statistics
copies are scrubbed by the same rule. Their owners write them outside any
slot, so every write of the owner counts as a touch: a state write of a
settle, free or release, a push into the FIFO ring, and the write of a
counter word. A scrub read takes the RAM's read port only in a cycle in which
the owner does not read, and a write-back takes the write port only in a
cycle in which the owner does not write, so the allocator never waits for
the scrubber. The FIFO rings are cleared after reset like the state RAM,
because the scrubber also reads the ring positions that hold no entry.

Skipping after a failed update
------------------------------

After an add, a delete, a bulk load or a commit completes with any status
other than done, every later command completes with status skipped (0x05) and
executes nothing, until software writes ``CTRL.resume``. This holds for fences
too. A bulk load that stops part way or a commit that fails its checks leaves
the tables in a state that the commands behind it were not written for, for
example a release-only commit whose blocks the failed commit still points to.
The reason is a delete that software queued behind an add of the same route:
if the add failed and the delete ran, the delete would decrement a counter
that belongs to another route with the same bound, and remove that route's
bound.

Skipping ends only at a ``CTRL.resume`` written while ``STATUS.idle`` is set,
that is when every command that software wrote has completed. A resume
written as soon as the failed completion is seen would let a delete or a
release that is still in the ring run, although the command before it never
took effect, so the block keeps skipping then and clears only a halt. The
halt of an AXI error response needs such a resume before the queued commands
can complete at all (see the interface's skipping rule). After the resume at
idle, software writes again the commands that it still wants.

Spare block allocation
----------------------

The spare pool is 64 pages of 1K nodes, which is 128 blocks of 8 nodes per
page. The allocator manages pages 0 to ``size_in_effect`` - 1 of
SPARE_POOL_SIZE, all 64 unless software wrote a smaller size before enabling the block, and
each of them belongs to the shared pool or to one spare level. A block request
names the level and the parent pointer, and the allocator answers within two
cycles, trying in this order:

1. the head of the level's recycle FIFO, if its entry is current;
2. the next unused block of the level's current page;
3. a page from the pool, which becomes the level's current page.

A level takes a new page only when its recycle FIFO is empty, so a FIFO of
8K entries never overflows. Every page counts its live blocks (tentative,
owned or in grace). A page other than its level's current page returns to the
pool when that count reaches zero, and its generation is incremented. Each
FIFO entry carries the generation of its page when it was pushed, and an entry
whose generation no longer matches is stale.

When a page goes back to the pool, the allocator purges its entries in the
background, starting in the next cycle. In every FIFO that holds an entry of
the page, it takes entries off the head until the newest entry that the page
had there at the start has left. A stale entry is dropped, and a current one
is put back at the tail with its generation, so the FIFO loses no current
entry and no live count changes. Grants, frees, releases and scrub reads go on
meanwhile. A stale head is dropped in any cycle. A current one is picked in a
cycle in which no request is decided and moved in the next, if no block is
pushed and no request is decided then either. A request therefore meets a
stale head only while a purge runs or is about to start, or when the head
reads back uncorrectable.

When the request finds no block in any of the three places but some block is
in grace or on its way to a FIFO, or some page is due to go back to the pool,
the answer is wait. When the FIFO head is stale, the answer is
stale, and the allocator also pops stale heads from that FIFO, one per cycle,
until the head is current or the FIFO is empty. In both cases the walker drops
the pass, returns any tentative grant, and runs the same command again from
its first read slot once the allocator is ready for the retry. It is ready
when no block is in grace or on its way to a FIFO, no page is due to go back
to the pool or went back in the cycle before, and no drain or purge runs. Rebuild needed is given only when no current FIFO entry, no unused
block of the current page, no pool page (parked or not), no page due back and
no block in grace exists. A page is due back from the cycle after the push of
its last live block until the allocator returns it, which happens in the first
cycle without a decision. For example, level 1 gives back the last block of
page 5 while every other page is owned, and a level 2 request is decided in
the next cycle. Page 5 is not in the pool yet, so the request is answered
wait, and the retry takes page 5.

A command is answered stale at most once for stale entries. Its retry starts
with no stale entry in any FIFO, and nothing in the retried pass can return a
page with entries in a FIFO before the pass's verdict, because a grant pushes
nothing and a release never falls inside a command. One grant can make a page
due back: a grant that takes a pool page makes the level's old current page
due back at once if its live count is 0. That happens only when every block of
the old page was freed and its FIFO entry then read back uncorrectable,
because a level takes a pool page only with an empty FIFO and every block of
its current page used. The old page then has no entry in any FIFO, so its
return gives no stale answer, but a later request of the same pass is answered
wait until the page is back, and the pass runs again. The pushes that the
retry waits for can still return a page, and then the purge of that page must
end first. There are two such pushes: the block of a grace end that comes
after the stale answer, and a tentative grant of the dropped pass that its
cancel gives back. Only an entry that reads back uncorrectable can cost the
same command another stale answer, one per such entry.

A command runs here from its first walker start to its completion, retries
included. ``arl_alloc_neighbour_checker`` asserts in every top-level test that
no release falls in that span (``release_between_commands``). The rule also
follows from two older assertions: the command processor's checker keeps
releases out of the span from the hand-over of a command to its completion
(``release_without_walker``), and the walker's checker starts no pass outside
that span (``one_pass``).

For example, a level 1 FIFO holds the 128 entries of page 3 and 127 entries of
page 7 in turn, and page 3 goes back to the pool. A drain alone would stop at
every page 7 entry, and an add that needs level 1 blocks would run once for
every page 3 entry. With the purge, an add that comes while the purge runs
can be granted a page 7 entry at the head and then be answered stale for the
page 3 entry behind it. It runs again once the purge has passed over the 255
entries, one per cycle in which nothing else holds the FIFO, and takes six
page 7 entries.

The retry can wait for a long purge, and we bound that wait as follows. A
purge drops a stale head in the cycle it reaches the head. A current head is
picked in one cycle and moved in the next, and while it moves, the entry
behind it can be picked, so a run of k current entries takes k + 1 cycles.
One entry is picked per cycle over all three FIFOs, the lowest level first.
No request is decided while the walker waits, so in every cycle of the wait
either an entry is picked or every FIFO under purge pops its head. The retry
is therefore ready at most

    W = M + E + D + 3

cycles after the cancel. E is the most entries that one purge still has to
pass over, its end included, and M is the number of current entries among
them in all FIFOs, each of which must be moved. D is the number of blocks
pushed during the wait, because a push takes the cycle of a move and the move
is picked again. The 3 cycles cover a purge that starts one cycle after its
return and a drain that ends one cycle after the last pop.

A page that goes back to the pool during the wait can move the end of a purge
out to the tail of its FIFO, and the count then starts again from the cycle
after that return. Such a return needs a push that leaves a page without a
live block. Releases never fall in a wait, because a release list belongs to
a commit, which is a command of its own, and the previous command's grace end
comes with its completion, before the next command starts. The only pushes
of a wait are therefore the grants of the dropped pass that the cancel gives
back, five at most, pushed one per cycle right after the cancel.

A FIFO holds each block at most once, and a block is current in one FIFO at
most, so at the shipped sizes E and M are at most 8,192 each and D is at most
5. A wait is then at most 16,392 cycles (30.8 µs at 533 MHz) after the cancel
or after the last return in it. In one FIFO alone a current entry costs an
extra cycle only at the start of a run, and at most 4,096 runs fit into 8,192
entries, so a purge of one FIFO keeps a retry waiting for at most 12,296
cycles. The larger figure needs purges in two FIFOs whose current entries
compete for the picks, and no test builds that case.

For example, level 1 holds all 8,192 blocks and gives back 32 whole pages,
its current page, and all but one block of each of its other 31 pages, a
block of a returning page and a block of a kept page in turn. Its FIFO then
holds 8,161 entries in which stale and current ones alternate, and
the release pushes hold off every move until the last one. A level 1 add that
meets a stale head right after the releases is cancelled with E = 8,153 and
M = 4,061, and its retry is ready 12,214 cycles (22.9 µs) after the cancel,
which is about 23 update periods of 533 cycles.

The bound rests on the allocator's present timing: a stale head dropped in
every cycle, a move in the cycle after its pick, and a purge that starts one
cycle after its return. A step that takes one cycle more changes the terms,
for example to 2E + M when a stale drop takes two cycles.

Grants are tentative until the verdict. A block freed by a token enters its
level's recycle FIFO only after that token's write slot B has left the last
stage, and only then does it stop counting as live. No lookup that read the old
pointer can still reach it, and the page cannot change hands under a lookup
that still holds a pointer into it.

A cancelled grant goes straight back into its level's recycle FIFO, because
no lookup can have seen it. A tentative free counts only when the block is
owned and its level, parent and position match the owner tag. Any other free
is ignored and not reported. The walker's sequence number in a free is not
compared, since the allocator reports the sequence number of the grant.

The page generation is 8 bits wide. An entry would be taken for current after
its page had gone back to the pool 256 times while the entry waited, so the
allocator keeps that from happening. For every page it knows whether any FIFO
entry names the page, and it counts the pool returns since that was last not
the case, the return right after the push of the first waiting entry
included. A page that has been returned 255 times in that span stays in the
pool and is not handed to any level until the last such entry has left its
FIFO. A parked page counts as a pool page in SPARE_FREE_PAGES.

The purge removes a page's entries within one pass over each FIFO that holds
them, so a page is parked only if it goes back to the pool 255 times while
entries of it wait without a break. Every such return needs the page to be
taken again by a level whose FIFO is empty and all of its blocks to be handed
out, and we know of no command sequence that parks a page. We have not shown
that none exists, so the guard stays. A parked page is in the pool, so all of
its entries are stale and a purge is already removing them. A request that
finds its level's FIFO empty, no unused block in its current page and no pool
page other than parked ones is answered stale, and the allocator starts
nothing more. The retry waits for the purges like any other, and by then the
page's return count has started again from zero, so the retry takes the page.
A parked page is considered before the answer wait, because the retry waits
for the blocks in grace as well.

For example, a level 2 FIFO holds one current entry of page 1 and, behind
it, the entries of page 4, which level 2 holds. Page 4 has gone back to the
pool 254 times with entries of it waiting, and every other page is owned.
Page 4 goes back once more and is parked. An add that needs a new level 3
page is answered stale. The purge moves the page 1 entry to the tail and drops
the page 4 entries, and the add runs again and takes page 4.

A purge ends at the pop of the newest entry that its page had in the FIFO
when the purge started, one cycle after the return. It cannot wait for the page's waiting flag to clear, because a
current entry of the page would keep the flag set once the page has been
taken again, and so would an entry that the purge itself has put back at the
tail. Each FIFO has one purge, and a later return whose entry lies further
back moves the end of a running purge out to that entry.

Whether a page has waiting entries must not depend on the data of an entry
that is dropped, because that data read back wrong. Each FIFO therefore
numbers its pushes and its pops, and a page keeps, per FIFO, the push number
of its newest entry there. The page stops waiting in that FIFO at the pop
with the same number, whether the entry was granted, drained as stale or
dropped as uncorrectable. For example, page 4 pushes entries 17 and 30 into
the level 1 FIFO and keeps number 30. Entry 30 reads back uncorrectable and
is dropped, and pop 30 still clears page 4's flag, so the page is not parked.

An uncorrectable allocator word costs at most one block, for a while:

* A FIFO entry that reads back uncorrectable is dropped at the head like a
  stale one. Its block is no longer live and is in no FIFO, so it is not
  granted until its page goes back to the pool, which happens as soon as
  the page's other blocks are free and it is not its level's current page.
  The page then starts again from block 0 and hands out the lost block.
* A state word that reads back uncorrectable refuses the release that reads
  it (reported as refused) or ignores the free that reads it. The block stays
  live under its owner, and its page cannot go back to the pool, until a
  reset. The scrubber finds the first error of such a word in its next pass
  and corrects it, so a word needs two upsets within one pass to be lost.

Software pages
--------------

Pages at and above ``size_in_effect`` belong to software. The allocator never
grants a block there, never writes their owner entries and leaves them out of
SPARE_FREE_PAGES. Software fills them with bulk loads and points committed
leaves at them, and the interface's ordering rule says when it may change
their owner entries.

An update token walks through a software subtree like through any other. It
edits software nodes in place, creates nodes at clear occupancy bits of
software blocks, and takes a block from the pool when a full software node
needs a child block, so a software subtree can hold pool blocks below it. A
delete that empties a software node clears its pointer as usual, and the
allocator ignores the free, because it never granted the block, so no report
names it. The block stays with software, which tracks it from its own routes.
A release of a software block is refused and reported like any release whose
tag does not match.

With ``size_in_effect`` at 0 the allocator has no page, every request is
answered empty, and an add that needs a block completes with rebuild needed.

Owner tags and releases
-----------------------

Every owned block has an owner tag: the parent's level, the parent word's
address, the pointer position within that word, and the sequence number of
the command that was granted the block. Completions report each block granted
or freed with its tag, and software takes the sequence number from the
completion of the command that was granted the block.

A commit checks every entry of its release list, writes its target word, waits
until that table-write slot and every earlier one have left the last stage, and
then releases its list. Released blocks therefore enter
the recycle FIFO directly. A release is accepted only when the block is owned
and its whole tag matches, and any other release is refused and reported. A
stale release list can leak a block but never free one that is in use. For
example, a release list names block B granted to leaf L, position 2, by
command 10. Command 12 frees B, and command 15 is granted it again for the same
position of L. Without the sequence number the release of B would match and
free a block that L points to.

A release list may name only blocks below leaf words that a commit has
detached, where that commit completed done or is still ahead in the ring. A
skipped commit detached nothing. Its blocks are still in use and their tags
still match, so no check in the allocator can catch such a release. A commit
ahead in the ring that fails starts skipping, so a release-only commit queued
behind it completes skipped and releases nothing.

A release list may also name a pool block whose parent is a software node that
a bulk load has rewritten without the block's pointer, once software has read
that bulk load's completion with status done. A bulk load still ahead in the
ring is not enough, because it can stop part way with bad command. For example,
an add is granted pool block 40 at spare level 2 under software node 63,500,
and software later bulk-loads node 63,500 with a child block of its own. After
that bulk load completes done, a release-only commit naming block 40 with
parent 63,500 frees it.

Level sizing
------------

Each fixed level's node and action depths are sized by the trie builder
(``make sizing``) on synthetic tables of 1M IPv4 and 256K IPv6 routes, each
drawn once skewed like a BGP table and once uniform. Every table is built
twice, once in one VRF and once spread over all 4,096 VRFs, because many small
tries fill their nodes less well and start deeper. A level's depth is the
largest IPv4 figure plus the largest IPv6 figure, with 25 % more for the
shadow copies of subtree replacement, rounded up to 2,048. The results are
FixedNodeDepth and FixedActionDepth in the package.

Per-VRF statistics
------------------

The statistics word of a VRF holds its lookup and default-hit counters and is
read and written once per lookup. The table is built from the PDK's one-port
SRAM macros, so it is kept in two copies, with one flop per VRF (4,096 flops, reset to
copy 0) that marks the copy holding the VRF's current word. In every cycle the
read goes to the marked copy of the VRF being read, and the write of an
earlier read-modify-write goes to the other copy, the one not read in that
cycle. The writer then sets the VRF's flop to the copy it wrote. A read and a
write never meet on one copy. A read of a VRF whose update is still between
its read and its write takes the in-flight value (same-VRF forwarding). Host
and scrub reads use a cycle in which no lookup read is due. The coalescing
buffer provides such a cycle by parking one increment, which is added with
the next lookup of its VRF or in the next cycle without a lookup that no
snapshot takes. A snapshot with clear is one read-modify-write, so no lookup
falls between the read and the clear. The interface specification states
what is counted and how long a snapshot waits.

The scrubber uses the cycles that the counting leaves. A copy is free in a
cycle when neither the read nor the write of that cycle goes to it. In a cycle
without a read the write may go to either copy, so it goes to the copy that
the scrubber does not want. One copy is therefore free in the cycle after a
slot entering the resolver that is not a lookup, unless a parked count or a
snapshot takes that slot. Under full traffic with SCRUB_INTERVAL = N this is
one cycle in N. A scrub read of a copy is taken at the first such cycle of
that copy, and the corrected word goes back in a later one, normally that of
the following empty scrub slot, unless a count of the VRF wrote that copy in
between. Every count is made exactly as without the scrubber. A pass over the
statistics, the 8,192 words of both copies, takes 16,384 scrub slots, which is
16,384 N cycles under full traffic (262,144 cycles, 0.49 ms at 533 MHz, for N
= 16), once in every scrub pass of the block. With SCRUB_INTERVAL = 0 and a
lookup offered in every cycle nothing is scrubbed, the statistics included.

Protocol models
---------------

Two Murphi models check these rules at the smallest sizes where requests
collide, and ``make model`` runs them (outside CI). Each model's header states
what it covers and what it leaves out. Each rule that a model checks is
cleared once in a further run, and that run must fail. This shows that the
check can fail.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Run
     - Contents
     - Result
   * - ``messages_ring``
     - messages between command processor, walker and allocator, five commands from a host that builds its release lists from completions, two blocks, one position
     - passes
   * - ``messages_page``
     - the same with two spare levels sharing two one-block pages
     - passes
   * - ``pipeline``
     - slots cycle by cycle through a leaf word, its action word, one spare level and a last stage, four commands
     - passes
   * - ``messages_no_skip``
     - no skip state, so a queued delete runs after a failed add
     - fails
   * - ``messages_early_resume``
     - resume as soon as the failure is seen, so a queued delete or release runs although the command before it never took effect
     - fails
   * - ``messages_no_owner_seq``
     - owner tag without the sequence number, so a stale release frees a block in use
     - fails
   * - ``messages_no_stale_retry``
     - a stale FIFO head answers rebuild needed, so an add fails although a block could be had
     - fails
   * - ``messages_no_page_gen``
     - no page generation, so a stale entry grants a block that the other level owns
     - fails
   * - ``pipeline_no_forward``
     - the high bound reads memory instead of the pending entry, so one pointer gets two grants and a block is lost
     - fails
   * - ``pipeline_no_grace``
     - a freed block enters the FIFO at the verdict, so a lookup ahead of the write slots reaches a page that another level took
     - fails
   * - ``pipeline_no_command_order``
     - a commit's table write starts during an add's read pass, and the add's parked word overwrites it
     - fails
   * - ``pipeline_scrub_writes_pending``
     - the scrubber reads pending entries, and its write-back publishes one word of an update before the write slots
     - fails

Each failing pipeline run has a directed top-level test of the same
sequence, with every lookup checked: ``update_pair_forward``
(``pipeline_no_forward``), ``update_free_grace`` (``pipeline_no_grace``),
``update_commit_order`` (``pipeline_no_command_order``) and
``update_scrub_pending`` (``pipeline_scrub_writes_pending``).

The models found three cases that the first plan did not handle,
and the rules above include their fixes:

* The scrubber was first planned to read pending entries instead of memory. A
  scrub read that meets a pending entry and writes back in an idle slot before
  write slot A publishes one word of the update early, so a lookup can see the new
  leaf word with the old action word. If the update then fails, the word is
  never undone, and lookups follow its pointer into a block that went back to
  the allocator. The scrubber therefore reads memory only, as `Scrubbing`_
  states.
* Resuming as soon as the failed completion is seen lets a queued delete run,
  so resume is written only when the block is idle.
* A release list that names a block below a skipped commit frees a block in
  use, so release lists follow the rule in the previous section.

Writing the models required these decisions, which the rules above state:
the pass is settled with the allocator before the write slots, a rerun after
a wait starts only once no block is in grace, and a page stops counting a
block as live only when the block enters the recycle FIFO.

The models leave out keys and compares, spare levels below the second,
bulk loads, fences, ECMP, AXI errors, bound counters in the pipeline model,
and runs longer than five commands. Each page holds one block. The page
generation is compared in full and does not wrap in these runs. In the
hardware it can wrap only if one page returns to the pool once per
generation value while an entry of that page waits in a FIFO. The allocator
prevents it by keeping such a page in the pool (see `Spare block
allocation`_), and no model covers that rule.

The hardware follows further rules of this document that neither model
contains, so only the unit and top-level tests check them:

* skipping after a bulk load or a commit that fails (in the models every
  commit completes done), and a resume written before idle that clears only
  a halt;
* the replace rule and the free action slot, which depend on the action slots
  inside a node;
* the default route in the root entry;
* software pages, with the pool size, the refusal of bulk loads into pool
  pages and the release of a pool block below a rewritten software node;
* parked pages, the purge of returned pages, the push and pop numbers of the
  recycle FIFOs, and the handling of uncorrectable allocator words;
* the scrubbing of the allocator RAMs and the statistics copies, with the
  limit of 32 reads held for their units and the clearing of dead words (the
  pipeline model scrubs the leaf node word only);
* the two statistics copies and their scrub cycles.
