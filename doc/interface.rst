=====================================
Annecy-LPM interface specification
=====================================

Annecy-LPM is a longest-prefix-match route lookup engine for a forwarding ASIC. It holds up to 1M
IPv4 and 256K IPv6 routes spread over 4,096 VRFs in on-chip SRAM, takes one lookup per clock at
533 MHz, and returns each result exactly 61 cycles after the request was accepted, whatever the
key or the family. The tables are range tries as described in *Longest Prefix Match and
Incremental Updates for Range Tries*. Software builds them and loads them through a command ring
in host memory, and it swaps in a replacement subtree with a single committed word while lookups
keep running at full rate.

The block has one clock (``clk``) and one active-low reset (``rst_n``), asserted asynchronously
and deasserted synchronously with ``clk``. Both AXI ports run on ``clk``.

=========================== ==========================================
Figure                      Value
=========================== ==========================================
Clock                       533 MHz (period 1876 ps)
Lookup rate                 one per cycle, 533 M/s
Lookup latency              61 cycles, constant
Routes (sizing target)      1M IPv4 and 256K IPv6
VRFs                        4,096, each with its own IPv4 and IPv6 trie
Trie levels                 6 fixed levels, then 3 spare levels
ECMP                        4,096 groups of up to 64 weighted members
Next-hop records            65,536 of 32 bits
=========================== ==========================================


Ports
=====

Clock and reset
---------------

========== === ===== ================================================================
Port       Dir Width Meaning
========== === ===== ================================================================
clk        in  1     533 MHz clock
rst_n      in  1     Reset, active low. Asserted asynchronously and deasserted
                     synchronously with clk. Also the ARESETn of both AXI ports (see
                     `AXI ports at reset`_)
========== === ===== ================================================================

The Reset column of the port tables below gives the value of each output while ``rst_n`` is low
and until the output first changes after reset. An output marked "not reset" keeps whatever it
held before the reset (unknown after power-up) and carries meaning only while its valid is high.

Lookup request
--------------

========== === ===== ===== ===========================================================
Port       Dir Width Reset Meaning
========== === ===== ===== ===========================================================
req_valid  in  1           A request is offered
req_ready  out 1     0     The block takes a request in this cycle
req_vrf    in  12          VRF
req_family in  1           0 for IPv4, 1 for IPv6
req_addr   in  128         Destination address, IPv4 in [127:96] ([95:0] ignored)
                           (see `Keys and routes`_)
req_hash   in  16          Flow hash, used to pick an ECMP member
req_tag    in  16          Opaque, returned with the result
========== === ===== ===== ===========================================================

A request transfers on a rising edge at which ``req_valid`` and ``req_ready`` are both high.
``req_ready`` is computed from registered state only, so it never depends on ``req_valid`` in the
same cycle. The requester may raise, drop or change a request in any cycle. Nothing is held
for it, and a request that is not accepted leaves no trace.

``req_ready`` is high exactly in the cycles that the slot scheduler gives to a lookup while a
result credit is free (see `Result credits and throughput`_). It is low during reset, during
init and in cycles taken by table writes, update slots or reserved scrub slots. For IPv4 the low
96 bits of ``req_addr`` are ignored (see `Keys and routes`_).

Lookup result
-------------

============ === ===== ========= ===========================================================
Port         Dir Width Reset     Meaning
============ === ===== ========= ===========================================================
res_valid    out 1     0         A result is offered
res_ready    in  1               The consumer takes the result in this cycle
res_tag      out 16    not reset ``req_tag`` of the request
res_status   out 3     not reset Result status, see below
res_len      out 8     not reset Length of the matched prefix, 0 for the default route or no
                                 match
res_action   out 20    not reset Action of the matched prefix or of the default route
res_next_hop out 32    not reset Next-hop record, 0 unless the status is forward
============ === ===== ========= ===========================================================

A result transfers on a rising edge at which ``res_valid`` and ``res_ready`` are both high. Once
raised, ``res_valid`` stays high and the other ``res_*`` outputs stay stable until the result
transfers. Results come out in the order in which their requests were accepted.

===== ======== ==================================================================
Code  Status   Meaning
===== ======== ==================================================================
0     forward  The action resolved to a next hop, given in ``res_next_hop``
1     miss     No prefix matched and the VRF has no default route
2     drop     The matched action is drop
3     trap     The matched action is trap
4     error    An uncorrectable ECC error hit a read of this lookup, or an ECMP
                group had a member count of 0 or above 64
5..7           Never produced
===== ======== ==================================================================

For a miss, ``res_action`` carries the default-action field of the VRF's root entry. The field is
zero unless software wrote it or an add of a /0 route set it. A delete of the /0 route without a
replacement of length 0 clears it together with ``default_valid``, and a miss after that delete
returns action 0. For an error, ``res_len`` and ``res_action`` carry whatever the lookup had
matched before the error and must not be used.

Latency
-------

Latency is counted in clock edges from the request transfer to the result transfer. A request
accepted at edge E loads the front end's request register at E. Its result is loaded into the
output register of the result FIFO at E+60 when the FIFO is empty, so ``res_valid`` rises in the
cycle after E+60, and with ``res_ready`` high the result transfers at edge E+61. The latency is
therefore 61 for every key, VRF and family. When the consumer has stalled and the FIFO holds
older results, a result waits behind them, and the latency grows by the stall.

Result credits and throughput
-----------------------------

The pipeline never stalls. Instead the front end holds one credit per entry of the result FIFO
(80 entries), takes one for every lookup it launches and gets one back for every result that
transfers. With no credit left ``req_ready`` stays low, so a lookup is never launched without room
for its result. The credit of a result that transfers at edge T can be taken by a request
accepted at edge T+2, so a full round trip is 63 cycles. Eighty entries cover it, and a consumer
that holds ``res_ready`` high sees one result per cycle for as long as requests arrive and no
other slot kind is scheduled.

AXI4 manager
------------

The command processor reads the command ring and the lists, and writes completions, through a
128-bit AXI4 manager port. Its signals follow the AXI4 specification. Signals not listed (cache,
protection, QoS, region, user, lock) are not present, and the host side must treat them as zero.

============== === ===== ========= ======================================
Port           Dir Width Reset     Meaning
============== === ===== ========= ======================================
m_axi_awid     out 4     0         Write address channel, always 0
m_axi_awaddr   out 64    0
m_axi_awlen    out 8     0
m_axi_awsize   out 3     4         Always 4 (16-byte beats)
m_axi_awburst  out 2     1         Always 1 (INCR)
m_axi_awvalid  out 1     0
m_axi_awready  in  1
m_axi_wdata    out 128   not reset Write data channel
m_axi_wstrb    out 16    0xFFFF    Always all ones
m_axi_wlast    out 1     0
m_axi_wvalid   out 1     0
m_axi_wready   in  1
m_axi_bid      in  4               Write response channel
m_axi_bresp    in  2
m_axi_bvalid   in  1
m_axi_bready   out 1     1         Always 1
m_axi_arid     out 4     0         Read address channel
m_axi_araddr   out 64    0
m_axi_arlen    out 8     0
m_axi_arsize   out 3     4         Always 4 (16-byte beats)
m_axi_arburst  out 2     1         Always 1 (INCR)
m_axi_arvalid  out 1     0
m_axi_arready  in  1
m_axi_rid      in  4               Read data channel
m_axi_rdata    in  128
m_axi_rresp    in  2
m_axi_rlast    in  1
m_axi_rvalid   in  1
m_axi_rready   out 1     1         Always 1
============== === ===== ========= ======================================

The block uses one read ID per kind of host read and a single write ID. It keeps room for every
beat that it has asked for, so ``m_axi_rready`` and ``m_axi_bready`` are always high.

======================== ================================================================
Property                 Value
======================== ================================================================
Read ID 0                Command ring fetches
Read ID 1                Table-write lists of bulk loads and target lists of commits
Read ID 2                Release lists of commits
Write ID                 0, completion ring writes (completions and block reports)
Burst length             1 to 16 beats (``arlen`` and ``awlen`` 0 to 15)
Reads outstanding        Up to 8 bursts per read ID, 24 in all
Writes outstanding       Up to 8 bursts
Write data               A burst's beats start only after its write address has
                         transferred, and bursts send their data in address order
======================== ================================================================

Every burst is INCR with 16-byte beats, starts 16-byte aligned and never crosses a 4 KB boundary.
Several reads can be outstanding, and the host may return them in any order that AXI4 allows.
Completion writes carry whole 16-byte entries with every strobe set. A response of SLVERR (2) or
DECERR (3) is an error and is handled as described in `AXI error responses`_. EXOKAY is treated
as OKAY.

AXI4-Lite subordinate
---------------------

================ === ===== ===== ======================================
Port             Dir Width Reset Meaning
================ === ===== ===== ======================================
s_axil_awaddr    in  16          Write address, byte address
s_axil_awvalid   in  1
s_axil_awready   out 1     0
s_axil_wdata     in  32          Write data
s_axil_wstrb     in  4
s_axil_wvalid    in  1
s_axil_wready    out 1     0
s_axil_bresp     out 2     0     Write response, always OKAY
s_axil_bvalid    out 1     0
s_axil_bready    in  1
s_axil_araddr    in  16          Read address, byte address
s_axil_arvalid   in  1
s_axil_arready   out 1     0
s_axil_rdata     out 32    0     Read data
s_axil_rresp     out 2     0     Read response, always OKAY
s_axil_rvalid    out 1     0
s_axil_rready    in  1
================ === ===== ===== ======================================

The write address and write data may arrive in either order. The block raises ``awready`` and
``wready`` together in a cycle in which both valids are high, and it handles one write and one read
at a time: a new write is taken only after the previous write response has transferred, and a new
read only after the previous read data. Registers are 32 bits wide at 4-byte aligned addresses, and
the two low address bits are ignored. Byte strobes are honoured, so a byte whose strobe is low keeps
its old value. A read of an unmapped address returns 0, a write to one is dropped, and both respond
OKAY.

Interrupt
---------

===== === ===== ===== =====================================================
Port  Dir Width Reset Meaning
===== === ===== ===== =====================================================
irq   out 1     0     Level interrupt, the OR of IRQ_STATUS & IRQ_ENABLE
===== === ===== ===== =====================================================


Lookup
======

Keys and routes
---------------

Keys are 128 bits. An IPv4 address sits in key[127:96], and key[95:0] are zero. A route is an
address and a length (0 to 32 for IPv4, 0 to 128 for IPv6) in one VRF and family. We treat route
p as the half-open range [lb, hb) of keys, where lb is its address with the bits below the length
cleared and hb = lb + 2^(W - length), with W = 32 for IPv4 and 128 for IPv6, computed in the
family's own width. The top of space, hb = 2^W, is allowed.

The key front end clears key[95:0] of an IPv4 lookup before the walk, so nonzero low bits are
ignored and the result is that of key[127:96] alone. The update walker does the same for the
address of an IPv4 add or delete, and it also clears the address bits below the route's length.
An IPv6 key uses all 128 bits.

A lookup of key K returns the longest route of its VRF and family that contains K. Routes of
length 0 are the VRF's default route and are held in its root entry rather than in the trie. The
remaining routes are encoded into the trie by the software builder: each route's length and
action are stored at every child range that the storing rule of *Longest Prefix Match and
Incremental Updates for Range Tries* (section 3.2) assigns to it. When the tables are built
correctly, the walk below returns exactly the longest match. The walk is what the hardware
does, and it decides the result for any table contents that keep the rules of the table formats.

Walk
----

Every lookup carries a remembered match: a length (``match_len``), an action, a matched flag and
an error flag. The front end reads the root entry at address family * 4096 + vrf and starts the
walk with match length 0, the default action, matched set to ``default_valid``, and the first
read at ``root_level`` and ``root_addr``. When ``root_valid`` is 0 nothing further is read.

A lookup passes every fixed level from 0 to 5 but reads only where its next read points, so a
trie rooted at level 3 costs the same latency as one rooted at level 0. At a fixed level the node,
length and pointer words at the node address are read, and the node compare (see `Fixed node`_)
gives the branch j. Then:

#. len = length word element j. When len is greater than the remembered length, the level wins.
   The remembered length becomes len, matched is set, and the action is read from the level's
   action table at ``action_base`` + pointer word element j.
#. At levels 0 to 4 the next read is level L+1 at ``child_base`` + j.
#. At level 5 the next read is spare level 1, node ``spare_block[j div 8]`` * 8 + (j mod 8), when
   ``spare_occupancy[j div 8]`` bit (j mod 8) is set. Otherwise the walk ends.

At spare level S (1 to 3) the node word is read at the node number named by the level above. The
page owner entry of the node's page (node number bits [15:10]) must be valid with level S, or the
lookup ends with error. The same check applies to the action read of a win, and a failed check there
sets the error flag like an uncorrectable read. The spare compare gives branch j (see `Spare
node`_), and then:

#. len = ``length[j]``. On a win as above, the action is read from the spare action table at
   address node * 8 + ``slot[j]``.
#. When S < 3 and ``child_occupancy`` bit j is set, the next read is spare level S+1 at node
   ``child_block`` * 8 + j. Otherwise the walk ends.

The last win's action is the matched action. An uncorrectable ECC error on a root, node, length or
pointer read sets the error flag and ends the walk, and a read that errs never wins. An
uncorrectable error on the action read of a win also sets the error flag. The win's length is kept,
and the walk goes on, but the result is error whatever follows.

Result
------

After the walk, the status is taken from the first row that applies:

======================================= ======== ===============================================
Condition                               Status   ``res_next_hop``
======================================= ======== ===============================================
error flag set                          error    0
matched clear                           miss     0
kind next hop                           forward  next-hop table [value]
kind ECMP, member count 0 or above 64   error    0
kind ECMP, member count 1 to 64         forward  next-hop table [member table [group * 64 + m]]
kind drop                               drop     0
kind trap                               trap     0
======================================= ======== ===============================================

For ECMP the group is action value bits [11:0], n is the group's member count, and the member m
is the number of thresholds i in 0 to n-2 with ``req_hash`` >= ``threshold[i]``. Software stores
thresholds already scaled to the 16-bit hash range and ascending, so member m takes the hashes
from ``threshold[m-1]`` up to ``threshold[m]`` - 1. An uncorrectable ECC error on a group,
member or next-hop read gives status error. ``res_len`` is the remembered length, which is 0 when
only the default route matched.


Registers
=========

Registers are 32 bits wide. Reserved bits read 0 and ignore writes. The reset value applies after
every reset of ``rst_n``.

A write to a read-only (RO) register is ignored, except where the access column names what a
write does. The port takes a read and a write independently, and when both transfer at the same
edge, the read returns the value from before the write. ``sw/arl_lpm.h`` gives the same offsets
and fields for software.

====== ================= ================ ============ =========================================
Offset Name              Access           Reset        Contents
====== ================= ================ ============ =========================================
0x000  ID                RO               0x41524C01   Block identifier
0x004  PARAMS            RO               0x00003D36   Build parameters
0x008  CTRL              RW               0            Command processor control
0x00C  STATUS            RO               see fields   Block state
0x010  IRQ_STATUS        W1C              0            Interrupt causes
0x014  IRQ_ENABLE        RW               0            Interrupt enables, same bits as IRQ_STATUS
0x018  TW_BUDGET         RW               4            Table-write slots in flight
0x01C  SCRUB_INTERVAL    RW               0            Scrub slot reservation
0x020  CMD_BASE_LO       RW               0            Command ring base [31:0]
0x024  CMD_BASE_HI       RW               0            Command ring base [63:32]
0x028  CMD_SIZE          RW               0            Command ring entries, a power of two
0x02C  CMD_PROD          RW               0            Command producer index
0x030  CMD_CONS          RO               0            Command consumer index
0x040  CPL_BASE_LO       RW               0            Completion ring base [31:0]
0x044  CPL_BASE_HI       RW               0            Completion ring base [63:32]
0x048  CPL_SIZE          RW               0            Completion ring entries, a power of two
0x04C  CPL_PROD          RO               0            Completion producer index
0x050  CPL_CONS          RW               0            Completion consumer index
0x060  ERR_STATUS        W1C              0            Host access error log, refused ring sizes
0x064  ERR_ADDR_LO       RO               0            Address of the failed access [31:0]
0x068  ERR_ADDR_HI       RO               0            Address of the failed access [63:32]
0x070  ECC_CORRECTED     RO, write clears 0            Corrected ECC events
0x074  ECC_UNCORRECTABLE RO, write clears 0            Uncorrectable ECC events
0x100  SCRUB_PASSES      RO               0            Completed scrub passes
0x104  SCRUB_POSITION    RW               0            Next word the scrubber reads
0x110  ELOG_STATUS       RO, write clears 0            Error log fill and overflow
0x140  ELOG_INFO(n)      RO               0            Error log entry n, kind, source and table,
                                                       at 0x140 + 8n for n from 0 to 7
0x144  ELOG_ADDR(n)      RO               0            Error log entry n, word address, at
                                                       0x144 + 8n
0x200  STATS_CTRL        RW               0            Statistics snapshot request and state
0x204  STATS_LOOKUPS_LO  RO               0            Snapshot lookup count [31:0]
0x208  STATS_LOOKUPS_HI  RO               0            Snapshot lookup count [63:32]
0x20C  STATS_DEFAULT_LO  RO               0            Snapshot default-hit count [31:0]
0x210  STATS_DEFAULT_HI  RO               0            Snapshot default-hit count [63:32]
0x240  SPARE_LEVEL1      RO, write resets 0            Spare level 1 blocks and high-water mark
0x244  SPARE_LEVEL2      RO, write resets 0            Spare level 2 blocks and high-water mark
0x248  SPARE_LEVEL3      RO, write resets 0            Spare level 3 blocks and high-water mark
0x24C  SPARE_TOTAL       RO, write resets 0            Blocks of all spare levels and mark
0x250  SPARE_FREE_PAGES  RO               0            Pages in the shared pool
0x254  SPARE_POOL_SIZE   RW               0x00400040   Pages of the pool, written and in effect
====== ================= ================ ============ =========================================

PARAMS
------

====== ============== =================================
Bits   Field          Value
====== ============== =================================
[3:0]  fixed_levels   6
[7:4]  spare_levels   3
[15:8] lookup_latency 61
====== ============== =================================

CTRL
----

===== ====== ================================================================================
Bits  Field  Meaning
===== ====== ================================================================================
[0]   enable The command processor fetches and executes commands while this bit is 1 and
              both ring sizes are supported (see `Ring registers`_). Clearing it stops the
              processor before the next command, and a command already executing runs to its
              completion.
[1]   resume Writing 1 clears the halt. It clears the skipping state only when STATUS.idle
              is set (see `Skipping rule`_). Reads 0.
===== ====== ================================================================================

STATUS
------

===== ========= ===================================================================================
Bits  Field     Meaning
===== ========= ===================================================================================
[0]   init_done Every RAM has been cleared, lookups and commands are accepted. 0 at reset.
[1]   halted    The command processor stopped on an AXI error response. 0 at reset.
[2]   skipping  A failed add, delete, bulk load or commit makes later commands complete as
                skipped. 0 at reset.
[3]   idle      CMD_PROD equals CMD_CONS and no command or completion is in flight. 1 at reset.
[4]   quiet     CTRL.enable is 0, no command is executing or waiting for its completion write,
                no AXI4 read or write is outstanding or partly sent, and the AXI4 manager has
                no read or write fault (see `Host protocol errors`_). 1 at reset.
===== ========= ===================================================================================

IRQ_STATUS and IRQ_ENABLE
-------------------------

===== ========== ========================================================================
Bits  Field      Set when
===== ========== ========================================================================
[0]   completion A completion entry has been written and CPL_PROD advanced
[1]   error      The command processor halted on an AXI error response, a read beat or write
                 response that fits none of the block's bursts was dropped
                 (ERR_STATUS.unknown_rid), or CTRL.enable is 1 with an unsupported ring size
                 (ERR_STATUS.ring_size)
[2]   ecc        An uncorrectable ECC event occurred on any read
===== ========== ========================================================================

A cause bit is set by its event whatever the enable, and cleared by writing 1 to it. When an
event and a clearing write meet in one cycle, the bit stays set. ``irq`` is a register, and it is
high one cycle after any bit is set in both IRQ_STATUS and IRQ_ENABLE, until no such bit is left.

TW_BUDGET and SCRUB_INTERVAL
----------------------------

================ ===== ======== ===== ===========================================================
Register         Bits  Field    Reset Meaning
================ ===== ======== ===== ===========================================================
TW_BUDGET        [2:0] budget   4     Table-write slots granted and not yet out of the pipeline
SCRUB_INTERVAL   [7:0] interval 0     One slot in every N reserved for the scrubber, 0 for none
SCRUB_INTERVAL   [8]   idle     0     Unused lookup cycles go to the scrubber
================ ===== ======== ===== ===========================================================

The budget ranges from 1 to 4. A written 0 is stored as 1 and a value above 4 as 4, and the
register reads back the value in use. A new value applies from the next table-write slot that the
block starts. A bulk-load slot starts with its request and a commit's slot with its first target
word, up to two cycles before its request, so a slot already started is granted under the old
value.

With ``interval`` at N (not zero), the reserved slot takes the place of a lookup, so lookup
throughput drops by 1/N. With ``idle`` set, the scrubber also gets every cycle that was planned
for a lookup but in which no request transferred, either because ``req_valid`` was low or because
no result credit was left. These cycles cost the requester nothing. Both fields reset to 0, so the
scrubber is off until software turns it on.

Ring registers
--------------

CMD_BASE must be 64-byte aligned and CPL_BASE 16-byte aligned. CMD_SIZE and CPL_SIZE are powers of
two from 2 to 65,536, because the block takes an index modulo the size by masking it with
size - 1. Other sizes, the reset value 0 included, are not supported. While CTRL.enable is 1 and
either size is unsupported, the command processor stays stopped as it does with CTRL.enable at 0,
and ERR_STATUS.ring_size and IRQ_STATUS.error are set. The completion writer also starts no burst
while CPL_SIZE is unsupported, so completions that were waiting stay in the block. The block
therefore never reads or writes host memory with an unsupported size. Such an enable changes no
STATUS bit (quiet stays 0, since CTRL.enable is 1), and it still fixes the spare pool size (see
`SPARE_POOL_SIZE`_). Once both sizes are supported, the processor starts as after any enable.

The four index registers are free-running 32-bit counts that wrap at 2^32. Software writes
CMD_BASE and CMD_SIZE only while CTRL.enable is 0, and CPL_BASE and CPL_SIZE only while
STATUS.quiet is 1. CMD_PROD and CPL_CONS can be written at any time.

The block checks neither index that software writes. It takes every index from CMD_CONS up to
CMD_PROD as a command to fetch, so CMD_PROD - CMD_CONS must never exceed CMD_SIZE, and CMD_PROD
only moves forward. Entries that were fetched while CMD_PROD was higher are still executed, and a
CMD_PROD moved back below the block's fetch position makes the block fetch far beyond it. The
block takes CPL_SIZE - (CPL_PROD - CPL_CONS) as the free room of the completion ring, so CPL_CONS
must never pass CPL_PROD.

**Base or size written with commands in flight.** The base and size registers read back what was
written at once, but the two rings take them at different times.

* The ring fetch takes CMD_BASE and CMD_SIZE when it starts over, which it does in every cycle in
  which no command is executing and the command processor is stopped (CTRL.enable 0, STATUS.halted
  1, STATUS.init_done 0 or a ring size unsupported). While the processor runs, a write has no
  effect on the fetch. It goes on with the base and size taken at its last start, and the block
  executes the entries already fetched. Once the processor is stopped and no command is executing,
  the fetch drops every entry fetched ahead and every ring read still in flight, and from then on
  command n is read at the new CMD_BASE + (n mod CMD_SIZE) * 64. A command that is executing keeps
  its entry until it completes, so it is never affected. CMD_CONS keeps its value.
* The completion writer sizes its next burst from CPL_SIZE and CPL_CONS in every cycle and takes
  CPL_BASE when a burst starts, whatever CTRL.enable is, but it starts no burst while CPL_SIZE is
  unsupported. A burst that has started is written where it started. Completions and reports that
  still wait in the block when the registers change are written to the new ring, entry n at the
  new CPL_BASE + (n mod CPL_SIZE) * 16. CPL_PROD keeps its value. A new CPL_SIZE below
  CPL_PROD - CPL_CONS makes the free room wrap, and the block then writes over entries that
  software has not yet consumed.

With supported sizes neither case changes a table or stops the block, but completions can be lost
to software. To move the rings, software clears CTRL.enable, waits until STATUS.quiet reads 1,
writes the new bases and sizes, and sets CTRL.enable again. Command n then sits in entry n mod
CMD_SIZE of the new command ring from n = CMD_CONS on, commands not yet executed included, and the
next completion goes to entry CPL_PROD mod CPL_SIZE of the new completion ring. For example, with
CMD_CONS and CMD_PROD both at 37, a new command ring of 16 entries takes the next command in entry
5 (37 mod 16), and software then writes CMD_PROD as 38.

ERR_STATUS and ERR_ADDR
-----------------------

====== =========== ======================================================
Bits   Field       Meaning
====== =========== ======================================================
[0]    ring_fetch  An error response to a command ring read
[1]    list_fetch  An error response to a table-write, target or release list read
[2]    cpl_write   An error response to a completion write
[3]    unknown_rid A read beat or write response that fits none of the block's bursts was dropped
[4]    ring_size   CTRL.enable is 1 while CMD_SIZE or CPL_SIZE is unsupported
[9:8]  resp        The AXI response code (2 SLVERR, 3 DECERR)
====== =========== ======================================================

Every bit of ERR_STATUS is cleared by writing 1 to it. A new error sets its source bit and
overwrites resp and ERR_ADDR. When a new error and a clearing write meet in one cycle, the error is
logged and the write leaves the source bits and resp as they were, but it still clears
unknown_rid. ERR_ADDR holds the address of the read beat that carried the error
response, or the start address of the write burst whose response was an error.

A beat or response that sets unknown_rid also sets IRQ_STATUS.error and leaves resp, ERR_ADDR and
the halt alone (see `Host protocol errors`_). ERR_STATUS shows the bit from the second cycle after
the beat, and a clearing write that takes effect in the beat's cycle or in the next one leaves it
set. A clearing write of the other bits that meets the report still clears them.

ring_size is set in every cycle in which CTRL.enable is 1 and a ring size is unsupported, so a
clearing write takes effect only after software clears CTRL.enable or writes supported sizes.
The bit leaves resp, ERR_ADDR and the halt alone. For example, software that sets CTRL.enable
right after reset, before it writes the ring registers, reads ERR_STATUS as 0x10. It then clears
CTRL.enable, writes the ring registers, clears ERR_STATUS.ring_size and IRQ_STATUS.error, and sets
CTRL.enable again.

ECC counters
------------

ECC_CORRECTED and ECC_UNCORRECTABLE count read events from every unit of the block, one per unit
and cycle in which a correction or an uncorrectable error was seen. The scrub reads of a unit
are counted apart from its lookup and update reads, so a unit can add one event of each in a
cycle. They saturate at 0xFFFFFFFF. Any write to a counter clears it, whatever the data and
strobes, and events that arrive in the cycle of the write are counted after the clear.

Scrubber
--------

The scrubber reads every SECDED word of the block in the order of the table below, each table
from address 0 to its last word, and then starts again. A word with a correctable error is
written back corrected. An uncorrectable word is logged and left, and the next lookup that reads
it ends with status error as before. A word that holds no live data is the exception. After an
uncorrectable scrub read of such a word the scrubber writes back the cleared word (zero data with
its check bits), so the event is logged once and later passes read it clean. A write that touches
the word between the read and the write-back cancels the write-back, as for any other write-back.
Whether a word holds live data is decided in the cycle of the scrub read:

* a statistics counter word is dead when the other copy holds the VRF's counts;
* a recycle FIFO ring position is dead when it is not one of the positions from the read pointer
  on that hold the ring's waiting entries, so the positions of the entries already moved to the
  head buffer are dead too;
* an allocator state word is dead when its block is in a software page (at or above
  SPARE_POOL_SIZE.size_in_effect) or in a pool page that no spare level holds.

The last rule does not depend on the block itself. A pool page goes back to the pool only when
none of its blocks is live, so every state word of a page that no level holds says not owned, and
only a settle, which writes the word, makes a block owned again. The cleared word says not owned
as well, so a release or free of such a block is refused either way. The page generation, which
decides whether a recycle FIFO entry is stale, is not kept in the state word. The state word of
a free block in a page that a level holds stays live, and an uncorrectable one there is left. The
page owner table has no SECDED and is not scrubbed.

======= ================================ ========================================
Order   Tables                           Words
======= ================================ ========================================
1       0x00 root and default            8,192
2 to 25 fixed level L from 0 to 5, node, FixedNodeDepth[L] for node, length and
        length, pointer and action       pointer, FixedActionDepth[L] for action
        (table ids 0x10 to 0x63)
26      0x70 spare node                  65,536
27      0x71 spare action                524,288
28      0x80 ECMP member count           4,096
29      0x83 thresholds 0-31             4,096
30      0x84 thresholds 32-63            4,096
31      0x81 ECMP member                 262,144
32      0x82 next hop                    65,536
33      0x90 allocator block state       8,192
34      0x91 recycle FIFO, spare level 1 8,192
35      0x92 recycle FIFO, spare level 2 8,192
36      0x93 recycle FIFO, spare level 3 8,192
37      0xA0 statistics copy 0           4,096
38      0xA1 statistics copy 1           4,096
======= ================================ ========================================

Every scrub read takes two scrub slots, one for the read and one that leaves the memories free
for a write-back. A word of tables 0x90 to 0xA1 takes four slots when scrub slots come in every
cycle, because the port of such a table takes no read until the previous one is decoded and its
write-back has gone. A pass of the shipped build therefore takes 14,626,816 scrub slots (27 ms at
533 MHz) with every slot given to the scrubber.

The allocator RAMs and the statistics copies are not on the lookup path. They are read when the
scrub slot naming them enters the resolver, as soon as their owner leaves the RAM port free. Such
reads wait in a queue in front of the two units, so the scrubber keeps at most 32 reads of tables
0x90 to 0xA1 that their unit has not yet taken. When 32 are outstanding, a scrub slot that would
read one of these tables names no table instead, and the scrubber stays at the word until a read has
been taken. Bursts of releases, FIFO pops or counts therefore lengthen the pass, and every word is
still read once in it. After a write of SCRUB_POSITION the scrubber names no word of tables 0x90 to
0xA1 until every read of these tables that it launched before the write has been taken. The
statistics copies are read and written back only in cycles that no lookup count and no snapshot
needs, so scrubbing never delays or loses a count. The statistics section below gives the pass time
of the copies under full traffic.

SCRUB_PASSES counts the completed passes and wraps at 2^32. A pass is counted when the read of the
last word of table 0xA1 (address 0xFFF) has been taken, which is up to about 130 cycles after its
scrub slot was launched. SCRUB_POSITION holds the table id in [31:24] and the word address in [23:0]
of the next word the scrubber names. A write moves the scrubber there, after the byte strobes are
applied to the current value. A table id that is not in the order above leaves the position
unchanged, and an address beyond the table's last word starts the table at address 0. Software can
use this to scrub a region at once, for example after a correctable event in the log. The walk ends
with the last word of table 0xA1 (address 0xFFF), so a write of 0xA1000FF0 makes the scrubber
complete a pass after 16 more reads.

ECC error log
-------------

The error log keeps the eight newest ECC events with the table, the word address, the kind and
the source. Each cycle at most one event is logged: the first uncorrectable event if there is
any, otherwise the first corrected one. Lookup and update reads come before scrub reads, and
within each the units are taken in pipeline order (front end, fixed levels 0 to 5, spare pool,
resolver, then the allocator and the statistics table). Entry 0 is the newest. The counters
above still count every event.

====== ========== =========================================================================
Bits   Field      Meaning
====== ========== =========================================================================
[3:0]  count      ELOG_STATUS: number of valid entries, 0 to 8
[8]    overflow   ELOG_STATUS: an event was lost since the last clear, because several
                  arrived in one cycle or because a new event pushed out the oldest entry
====== ========== =========================================================================

Any write to ELOG_STATUS empties the log and clears overflow, whatever the data and strobes. An
event that arrives in the cycle of the write is logged after the clear.

====== ============= =====================================================================
Bits   Field         Meaning
====== ============= =====================================================================
[0]    uncorrectable ELOG_INFO: 1 for an uncorrectable event, 0 for a corrected one
[5:4]  source        ELOG_INFO: 0 lookup, 1 update read pass, 2 scrubber
[15:8] table         ELOG_INFO: table id of the word (see `Tables`_)
[31]   valid         ELOG_INFO: the entry holds an event (n below count)
[23:0] address       ELOG_ADDR: word address within the table
====== ============= =====================================================================

An invalid entry reads 0. When a word of an ECMP group errs, the table is the one of the three
group tables (0x80, 0x83, 0x84) whose word erred, the uncorrectable one first. For example, a
lookup that corrects one bit in level 3's action at address 0x1234 gives ELOG_INFO = 0x80004300
and ELOG_ADDR = 0x00001234.

The allocator logs its own reads (releases, frees and FIFO refills) with source update and its
table id from `Scrubbed RAMs`_, with the block number or the ring position as address. A counter
read of a lookup or a snapshot is logged with source lookup, table 0xA0 or 0xA1 for the copy it
read and the VRF as address. When the allocator sees several errors in one cycle, the entry is
the uncorrectable one if any, and the counters still count one event.

Per-VRF statistics
------------------

Every VRF has a 64-bit lookup counter and a 64-bit default-hit counter. A lookup is counted when
its slot reaches the next-hop resolver, that is once its walk has ended, whatever its status, so
lookups that end with error are counted too. A default hit is a lookup whose walk ended with the
VRF's default route as its only match: the root entry had ``default_valid`` set, no trie level
won, and no uncorrectable read flagged the walk. Its status can still be error when the default
action is an ECMP group that fails in the resolver. The counters wrap at 2^64 and are zero after
init.

Software reads the two counters of one VRF as a snapshot:

#. Wait until STATS_CTRL.busy reads 0.
#. Write STATS_CTRL with the VRF in [11:0], and with clear set to restart the counters from zero.
#. Poll STATS_CTRL until busy reads 0, then read the four count registers.

====== ====== =============================================================================
Bits   Field  Meaning
====== ====== =============================================================================
[11:0] vrf    VRF of the snapshot. Reads back the last value written.
[16]   clear  The snapshot also sets both counters of the VRF to zero.
[30]   error  The counter word read for the last snapshot had an uncorrectable ECC error, so
              its counts are not valid. Cleared when a new snapshot starts.
[31]   busy   A snapshot is in progress. Set by the write, cleared when the four count
              registers have been loaded. Read-only.
====== ====== =============================================================================

A write to STATS_CTRL while busy is 1 is ignored. Any other write starts a snapshot, whatever its
strobes. Byte strobes apply to the value that the register reads, so a write with ``wstrb[2]``
low keeps clear as the last snapshot had it. The four count registers are loaded together
from one read of the counter word, so they always belong to the same snapshot and keep it until
the next snapshot completes.

A snapshot holds every lookup of its VRF that reached the resolver before the cycle in which the
snapshot took its read. With clear, the counters restart from zero in that same cycle, so each
lookup is counted either in the snapshot or in the counters after it, never in both and never in
neither.

At the ports, a snapshot whose read is taken at once holds exactly the lookups of its VRF that were
accepted 50 or more cycles before the edge at which its STATS_CTRL write transfers. A wait for the
read moves that point later by the length of the wait.

The counter table is read and written once per lookup, so a snapshot needs a cycle in which no
lookup needs the read. A coalescing buffer of one entry provides it: when a snapshot takes the
read, the lookup counted in that cycle is parked in the buffer and added later. The snapshot takes
the read in the first cycle in which one of these holds:

* the buffer is empty;
* the slot reaching the resolver is not a lookup;
* the parked lookup belongs to the snapshot's VRF (the snapshot then includes it).

The buffer empties at the next slot that is not a lookup and is not taken by a snapshot, or at
the next lookup of the parked VRF, whichever comes first. Busy clears 6 cycles after the
STATS_CTRL write is accepted when the read is taken at once, and the wait above comes on top.
With SCRUB_INTERVAL = N (not zero), at least one slot in every N is not a lookup, so busy clears
within N + 6 cycles. The first snapshot after the buffer has emptied never waits. With
SCRUB_INTERVAL = 0 and a lookup in every slot, every read cycle of the table is needed for
counting, and a snapshot that finds the buffer full waits for the first slot that is not a
lookup.

For example, with every slot a lookup apart from token slots, snapshot 1 of VRF 5 takes its read
at once and parks a lookup of VRF 9. Snapshot 2 of VRF 7 then waits for the next token slot and
takes it, so the parked count stays in the buffer. Snapshot 3 waits for the token slot after
that, and only a slot that is neither a lookup nor taken by a snapshot empties the buffer. The
counts stay exact throughout.

A correctable ECC error in a counter word is corrected and counted in ECC_CORRECTED, and the
corrected word is written back by the same read-modify-write. An uncorrectable error is counted
in ECC_UNCORRECTABLE and sets IRQ_STATUS.ecc. The word is then written back as decoded, so the
counters of that VRF stay wrong until software clears them with a snapshot.

An erroneous word gives one event, at the read-modify-write that reads it. Lookups and snapshots
of the same VRF in the next three cycles take the word in flight instead of the table, so they
report no event. A snapshot among them has error clear, and after an uncorrectable word its
counts are wrong like any later snapshot before the clear.

The scrubber reads both copies of the counter word, including the copy that no longer holds the
VRF's current counts. A scrub read waits for a cycle in which no lookup count, parked count or
snapshot reads or writes that copy, so it never delays a count. Under full traffic such a cycle
comes with each scrub slot, and the 8,192 words of both copies take 16,384 scrub slots of a
pass. With SCRUB_INTERVAL = 16 that part of the pass lasts 262,144 cycles (0.49 ms at 533 MHz),
and the copies are read again one full pass later.

Spare occupancy
---------------

The spare allocator reports its live blocks (tentative, owned or in grace) per spare level and in
total. The registers sample them one cycle late and keep a high-water mark of each.

======= ========== =========================================================================
Bits    Field      Meaning
======= ========== =========================================================================
[13:0]  blocks     Live blocks of the level (SPARE_LEVEL1 to 3) or of all levels (SPARE_TOTAL)
[29:16] high_water Largest blocks value since reset or since the last write to this register
======= ========== =========================================================================

Any write to SPARE_LEVEL1 to 3 or SPARE_TOTAL sets its high_water to the current blocks value,
whatever the data and strobes. SPARE_FREE_PAGES[6:0] is the number of pool pages that no spare
level holds. It reads 0 for the first three cycles after reset, and from then on, before the
pool is fixed, SPARE_POOL_SIZE.size_in_effect (64 after reset). Software pages (see below) are never counted, and neither are their nodes in the
block counts.

SPARE_POOL_SIZE
---------------

The allocator hands out spare blocks from a shared pool of pages, which holds all 64 pages by
default. Software that builds spare subtrees of its own takes pages out of the pool with this
register. Pages ``size_in_effect`` to 63 then belong to software.

======= ============== =========================================================================
Bits    Field          Meaning
======= ============== =========================================================================
[6:0]   size           Pool pages to take when the pool is next fixed, 0 to 64. A write above
                       64 is stored as 64. Reset 64.
[22:16] size_in_effect Pool pages now, read-only. Reset 64.
======= ============== =========================================================================

The pool is fixed in the first cycle after reset in which STATUS.init_done and CTRL.enable are
both 1. Until then ``size_in_effect`` follows ``size``, and from then on it holds, so the pool is
pages 0 to ``size_in_effect`` - 1 until the next reset. A later write changes ``size`` only. No
command runs before the pool is fixed, so no block is granted and no bulk load is checked against
a pool that could still change. Because a reset sets ``size`` back to 64, software writes the
register after every reset and before it sets CTRL.enable, and can read ``size_in_effect`` back
to see the value taken.

The allocator never grants a block in a software page and never writes its owner entry. Bulk loads
may write the spare tables in software pages only (see `Command checks`_), and software sets their
owner entries as `Ordering`_ describes. With ``size`` at 0, every add that needs a spare block
completes with rebuild needed.

For example, software that writes 62 before it enables the block owns pages 62 and 63, which are
nodes 63,488 to 65,535 and spare action addresses 507,904 to 524,287. SPARE_FREE_PAGES then reads
62 once the pool is fixed, and a bulk load that writes spare node 63,487 stops with bad command.


Command and completion rings
============================

Software drives the block through two rings in host memory. It writes 64-byte commands into the
command ring and advances CMD_PROD. The block executes them in ring order and writes one 16-byte
completion per command into the completion ring, followed by the command's block reports, if
any. Every host structure is little-endian. In a 64-byte entry E, byte j is E[8j+7:8j], and the
same convention holds for the other entries below.

A simple session looks like this: after STATUS.init_done, software programs the ring registers,
sets CTRL.enable, bulk-loads the tables of a VRF, commits the VRF's root entry and waits for the
commit's completion. From then on lookups in that VRF see the new trie.

Rings
-----

Command n is at CMD_BASE + (n mod CMD_SIZE) * 64. The ring is empty when CMD_PROD equals
CMD_CONS. CMD_CONS counts the commands whose ring entries the block no longer needs, so software
can reuse entry n once CMD_CONS has passed n. The block may read entries ahead of execution.

The completion ring is an array of 16-byte entries, each a completion or a block report. Entry n
is written at CPL_BASE + (n mod CPL_SIZE) * 16, after which CPL_PROD is incremented and
IRQ_STATUS.completion is set. CPL_PROD counts every entry, reports included. The ring is full when
CPL_PROD - CPL_CONS equals CPL_SIZE, and the block then waits until software advances CPL_CONS.
This holds per entry, so a completion and its reports can be written in two or more steps, and
CPL_PROD may stop between a completion and its reports. Software reads a report only once
CPL_PROD has passed it. Later commands may execute while a completion waits, but completions are
always written in ring order.

Command entry
-------------

=========== ====================== ===========================================================
Bits        Field                  Use
=========== ====================== ===========================================================
E[7:0]      opcode                 0x01 add, 0x02 delete, 0x03 bulk load, 0x04 commit,
                                    0x05 fence
E[8]        replace                Add: the route exists and gets a new action
E[9]        replacement_valid      Delete: the replacement route below is valid
E[10]       release_only           Commit with no target entry
E[27:16]    vrf                    Add, delete
E[31]       family                 Add, delete (0 IPv4, 1 IPv6)
E[39:32]    length                 Add, delete: prefix length
E[47:40]    replacement_length     Delete
E[191:64]   address                Add, delete: prefix address in the key layout
E[211:192]  action                 Add
E[243:224]  replacement_action     Delete
E[319:256]  list_address           Bulk load: table-write list. Commit: target list
E[351:320]  count                  Bulk load: entries (1 to 2^20). Commit: target entries
                                    (0 to 3)
E[447:384]  release_address        Commit: release list
E[463:448]  release_count          Commit: release entries (0 to 1,024)
=========== ====================== ===========================================================

All other bits are reserved. Software should write them as zero, and the block ignores them,
as it ignores fields that the opcode does not use.

The opcodes do the following:

add
   Adds route (vrf, family, address, length) with the given action, or with ``replace`` set,
   gives an existing route a new action. The update walker carries it out (see
   ``doc/update_rules.rst``).
delete
   Removes the route. ``replacement_valid`` with ``replacement_length`` and
   ``replacement_action`` name the longest remaining route that contains it, which takes over the
   deleted route's ranges. Software deletes only routes that are stored: it names the
   replacement, so it keeps the list of stored routes anyway. The block refuses a delete with bad
   command when a spare bound of the route is missing or its counter is already zero (see
   ``doc/update_rules.rst``, Counters and removal), but it cannot tell a route that is not stored
   when both its bounds are stored bounds of other routes. Such a delete completes done, lowers
   the counters of those bounds and can remove them, after which lookups in and next to the
   ranges of those other routes may return wrong answers until software deletes and adds them
   again. For example, with 66.0.0.0/16 and 66.1.0.0/16 stored in spare levels and nothing else
   on their outer bounds, a delete of 66.0.0.0/15 completes done, and lookups from 66.0.0.0 up
   then answer as if bounds 66.0.0.0 and 66.2.0.0 had been removed (top-level test
   ``delete_unstored_route``).
bulk load
   Fetches ``count`` table-write list entries from ``list_address`` and writes each to its table,
   in list order, one table-write slot per entry.
commit
   Fetches ``count`` target entries from ``list_address`` (table-write list entries) and writes
   them with a single table-write slot, so a lookup sees either all of them or none. The
   targets are one VRF root entry (table 0x00), one to three of the node, length and pointer
   words of one fixed level at one address, or one to three of the member count and threshold
   words of one ECMP group (tables 0x80, 0x83 and 0x84 at one group address), each table at
   most once. The commit then
   releases the spare blocks named in its release list. With ``count`` 0 and ``release_only``
   set, it only releases. With ``count`` above 0, ``release_only`` is ignored.
fence
   Completes when every earlier command has completed. Because commands already execute in
   order, a fence does nothing else.

Command checks
--------------

A command that fails any of these checks completes with status bad command, and nothing of it is
written or released:

* the opcode is not 0x01 to 0x05;
* an add or delete has a length above 32 (IPv4) or 128 (IPv6);
* a bulk load has a count of 0 or above 2^20;
* a commit has a count above 3, or a count of 0 without ``release_only``;
* a commit has a release count above 1,024;
* a list address that the opcode uses with a count above 0 (``list_address`` of a bulk load or
  commit, ``release_address`` of a commit) is not 16-byte aligned;
* a commit target entry has a table id or address outside the rules above, or an address beyond
  its table's depth (the block fetches and checks every target entry before it issues the slot);
* a commit release entry is malformed (see `Release list entry`_).

A bulk-load entry with an unknown table id or an address beyond its table's depth stops the bulk
load. The entries before it are written, the rest are not, and the command completes with bad
command. The same holds for an entry of a spare table (0x70, 0x71 or 0x72) whose address lies in a
pool page, that is a page below SPARE_POOL_SIZE.size_in_effect. The page of a spare node is its
node number divided by 1,024, the page of a spare action address is the address divided by 8,192,
and an owner entry's address is its page. A commit target never names a spare table, so a commit
cannot write a pool page either.

Table-write list entry
----------------------

Bulk-load lists and commit target lists are arrays of 80-byte entries, the first one 16-byte
aligned. Bytes 0 to 15 are the header H and bytes 16 to 79 the data D.

=========== ========== ===============================================================
Bits        Field      Meaning
=========== ========== ===============================================================
H[7:0]      table_id   See `Tables`_
H[55:32]    address    Word address in that table
D[511:0]    data       The table word in D[W-1:0] for a table of W-bit words, with
                        the packed struct's last field at D[0]. D[511:W] are ignored.
=========== ========== ===============================================================

The other header bits are reserved.

Release list entry
------------------

A commit's release list is an array of 16-byte entries. Each names one spare block and the owner
tag that software expects the block to have. The tag is the parent word and pointer position that
point to the block, and the sequence number of the command whose completion reported the grant.

=========== ============== ============================================================
Bits        Field          Meaning
=========== ============== ============================================================
L[12:0]     block          Spare block number (0 to 8,191)
L[17:16]    level          Spare level of the block (1 to 3)
L[51:32]    parent         Fixed level 5 node address for a level 1 block, spare node
                            number for a level 2 or 3 block
L[57:56]    position       Leaf spare pointer (0 to 3) for a level 1 block, else 0
L[95:64]    grant_seq      Sequence number of the command that was granted the block
=========== ============== ============================================================

An entry is malformed when its level is 0 or its parent lies beyond the fixed level 5 depth (level
1) or the spare pool (levels 2 and 3). A well-formed entry whose tag does not match the block's
current owner is refused and leaves the block alone. Other bits of the entry are ignored.

The block reads the release list twice. The first read checks every entry before the commit's
target is written, so a malformed entry anywhere fails the whole commit with nothing written or
released. After the target's table-write slot, and every earlier slot, has left the last stage,
the second read hands the entries to the allocator in list order. A release-only commit waits for
earlier slots in the same way. An AXI error response on either read halts the command processor
as a list fetch error, and after resume the whole commit runs again. Releases that were accepted
before the halt are then refused and reported.

Completion entry
----------------

=========== ============= ============================================================
Bits        Field         Meaning
=========== ============= ============================================================
C[31:0]     seq           Ring index of the command (its value of CMD_CONS)
C[39:32]    status        See below
C[47:40]    opcode        E[7:0] of the command, as fetched
C[63:48]    report_count  Number of report entries that follow this completion
C[64]       reports_lost  Some refused releases of a commit were not reported
C[127:65]   reserved      Zero
=========== ============= ============================================================

====== ================ ===============================================================
Code   Status           Meaning
====== ================ ===============================================================
0x00   done             The command took full effect
0x01   rebuild needed   An add or delete found no room in the spare levels, no block, a
                        counter at its limit, or no trie for its VRF and family (any route
                        but /0). Nothing written.
0x02   ECC abort        An update read hit an uncorrectable error, nothing written
0x03   bad command      The command failed a check (see `Command checks`_), or a delete
                        named a route with a spare bound missing or at a zero counter
                        (a route that is not stored is not always found, see delete)
0x04   not supported    Reserved. This build executes every valid command.
0x05   skipped          Not executed because of the skipping rule below
====== ================ ===============================================================

Report entry
------------

A report names one spare block whose owner changed, or a release that was refused, and belongs to
the command whose completion it follows. An add or delete that completes done reports every block
granted to it and every block it freed. A commit reports every release that the allocator
refused. A report has the layout of a release list entry, with the kind above it:

=========== ============== ============================================================
Bits        Field          Meaning
=========== ============== ============================================================
R[12:0]     block          Spare block number
R[17:16]    level          Spare level of the block
R[51:32]    parent         Parent word of the pointer, as in the release list entry
R[57:56]    position       Leaf spare pointer for a level 1 block, else 0
R[95:64]    grant_seq      Sequence number of the command that was granted the block
R[103:96]   kind           1 grant, 2 free, 3 refused release
=========== ============== ============================================================

All other bits are zero. Software builds its release lists from these reports. For a grant,
grant_seq is the seq of the completion that carries the report.

The completion queue holds 32 entries. A command starts only when 16 of them are free, which
covers every report of an add or delete. A commit with many refused releases can fill the queue
with its own reports. A refusal that finds no room is not reported and sets reports_lost, and
with an empty queue a commit still reports its first 31 refusals. A refused release changed
nothing, so a lost report costs no block.

Skipping rule
-------------

When an add, delete, bulk load or commit completes with any status other than done,
STATUS.skipping is set, and every later command (fence included) completes with skipped and is
not executed. An unknown opcode that completes with bad command does not start skipping, and a
fence has no check that it can fail. The reason for the rule is given in `Skipping after a failed update`_.

Skipping ends when CTRL.resume is written while STATUS.idle is set, that is when every command
that software wrote has completed. The block samples STATUS.idle in the cycle after the CTRL
write transfers, which is the cycle in which the write takes effect. A resume written while
STATUS.idle is clear still clears a halt, but skipping stays set, so the commands that are still
queued behind the failed command complete skipped. Software then writes CTRL.resume again
once STATUS.idle is set.

For example, add A fails with rebuild needed, and the ring still holds delete D of the same
route. The ring fetch of D gets SLVERR, so the block halts with CMD_CONS at D and STATUS.idle
clear. Software clears ERR_STATUS and writes CTRL.resume. D is fetched again and completes
skipped, and STATUS then reads halted 0, skipping 1, idle 1. A second CTRL.resume ends skipping,
and software writes D again if it still wants it. A completion-write error behind a failed add
ends the same way.


Tables
======

Every table is written only through table-write list entries (bulk load or commit) or by the
update walker. A table id is the memory's unit in bits [7:4] and its memory in bits [3:0].
Table words in RAM are stored with SECDED, which software never sees. An address at or beyond a
table's depth is a bad command, and so is a spare table address in a pool page.

=========== ====================== ======================== ======== ================================
Table id    Table                  Address                  Word     Layout
=========== ====================== ======================== ======== ================================
0x00        VRF root and default   {family, vrf}, 0..8191   46 bits  `Root entry`_
0x10..0x60  fixed level L node     0 .. node depth - 1      388 bits `Fixed node`_, level 5: 472 bits
0x11..0x61  fixed level L length   0 .. node depth - 1      232 bits `Length and pointer words`_
0x12..0x62  fixed level L pointer  0 .. node depth - 1      145 bits `Length and pointer words`_
0x13..0x63  fixed level L action   0 .. action depth - 1    20 bits  `Action`_
0x70        spare node             node 0..65535            438 bits `Spare node`_
0x71        spare action           node * 8 + slot          20 bits  `Action`_
0x72        spare page owner       page 0..63               3 bits   `Page owner`_
0x80        ECMP member count      group 0..4095            7 bits   `ECMP and next hop`_
0x81        ECMP member            group * 64 + member      16 bits  `ECMP and next hop`_
0x82        next hop               0..65535                 32 bits  `ECMP and next hop`_
0x83        ECMP thresholds 0-31   group 0..4095            512 bits `ECMP and next hop`_
0x84        ECMP thresholds 32-63  group 0..4095            512 bits `ECMP and next hop`_
=========== ====================== ======================== ======== ================================

The table id of fixed level L is 0x10 * (L + 1) plus 0 (node), 1 (length), 2 (pointer) or
3 (action). The depths of the fixed levels are build parameters, set from the builder's sizing
run. In this build they are:

===== ========== ============== ============ ================
Level Node depth Last node      Action depth Last action
===== ========== ============== ============ ================
0     2,048      0x7FF          2,048        0x7FF
1     2,048      0x7FF          2,048        0x7FF
2     2,048      0x7FF          2,048        0x7FF
3     10,240     0x27FF         38,912       0x97FF
4     38,912     0x97FF         571,392      0x8B7FF
5     571,392    0x8B7FF        3,796,992    0x39EFFF
===== ========== ============== ============ ================

A node's ``child_base`` + count and its ``action_base`` + count must stay below the next level's
node depth and its own level's action depth.

Scrubbed RAMs
-------------

Some SECDED RAMs hold state of the block rather than tables. Their ids appear only in
SCRUB_POSITION and ELOG_INFO. A bulk-load entry or a commit target that names one of them is a
bad command, like any other unknown id.

=========== ================================ ================================= ========
Table id    RAM                              Address                           Depth
=========== ================================ ================================= ========
0x90        spare allocator block state      block 0..8191 (page * 128 + n)    8,192
0x91..0x93  recycle FIFO of spare level 1..3 ring position 0..8191             8,192
0xA0, 0xA1  statistics counter copy 0, 1     VRF 0..4095                       4,096
=========== ================================ ================================= ========

Root entry
----------

=========== ============== =================================================
Bits        Field          Meaning
=========== ============== =================================================
[45]        root_valid     The VRF and family have a trie
[44:41]     root_level     Fixed level of the root node (0 to 5)
[40:21]     root_addr      Node address of the root at that level
[20]        default_valid  The VRF and family have a default route
[19:0]      default_action Action of the default route
=========== ============== =================================================

Action
------

=========== ======== =================================================================
Bits        Field    Meaning
=========== ======== =================================================================
[19:18]     kind     0 next hop, 1 ECMP, 2 drop, 3 trap
[17:16]     reserved Written as zero, ignored
[15:0]      value    Next hop: next-hop index. ECMP: group in [11:0], [15:12] ignored.
                      Drop and trap: ignored.
=========== ======== =================================================================

``res_action`` returns all 20 bits as stored.

Fixed node
----------

A fixed node holds up to 28 bounds in a 224-bit compare block of 28 byte lanes, compressed by
all five rules of *Longest Prefix Match and Incremental Updates for Range Tries* (section 2.2.1).
The bounds split the node's range into count + 1 children.

=========== ============== ====================================================================
Bits        Field          Meaning
=========== ============== ====================================================================
[387:164]   lane           28 byte lanes, lane[n] at [164+8n+7:164+8n]
[163:132]   shared         Shared prefix in the top cp bits, shared suffix in the low cs bits
[131:127]   count          Number of bounds k (0 to 28)
[126:123]   part_bytes_m1  g - 1, where g (1 to 16) is the bytes per bound part
[122:115]   window_top     t (0 to 128). Key bits at and above t are common to the node.
[114:83]    align          A, subtracted from the window's top 32 bits
[82:77]     prefix_len     cp (0 to 32)
[76:71]     suffix_len     cs (0 to 32), with cp + cs <= 32
[70:43]     suffix_shared  Bit i set: bound i carries the shared suffix
[42:23]     child_base     Next-level node address of child 0
[22:0]      action_base    This level's action address of slot 0
=========== ============== ====================================================================

The builder must keep k * g <= 28 and cp + 8g + cs <= 128. Bound i uses lanes i*g to i*g+g-1.

**Compare.** All arithmetic is on 128-bit unsigned values modulo 2^128. For key K:

#. Window (rule 1): X = K << (128 - t), and X = 0 for t = 0. The bits at and above t are
   dropped because every key that reaches the node has the same ones.
#. Alignment (rule 5): V = X - (A << 96). Only V[127:96] can differ from X.
#. Split V from the top into the prefix field CP (cp bits), the part field P (8g bits), the
   suffix field S (cs bits) and the rest R (all bits below).
#. Shared prefix (rule 3): cp_gt = CP > shared[31:32-cp], cp_eq = CP == shared[31:32-cp]. With
   cp = 0, cp_gt = 0 and cp_eq = 1.
#. Parts: B_i = {lane[i*g], lane[i*g+1], ..., lane[i*g+g-1]}, with lane[i*g] the most
   significant byte. part_gt_i = P > B_i and part_eq_i = P == B_i.
#. Shared suffix (rule 4) and zero suffix (rule 2): cs_ge = S >= shared[cs-1:0], cs_eq =
   S == shared[cs-1:0]. With cs = 0, both are 1. A bound with ``suffix_shared[i]`` = 1 has the
   shared suffix after its part and zeros below. Otherwise it has zeros from the suffix field
   down.
#. ge_i = cp_gt | cp_eq & (part_gt_i | part_eq_i & (``suffix_shared[i]`` ? cs_ge : 1)).
#. Bounds must be stored ascending, so ge is a thermometer code. A node whose bounds are out of
   order has no defined branch. The branch j is the number of bounds i < k with ge_i, from 0 to
   k.

The update walker also needs exact equality with a bound, and the same fields give it:
eq_i = cp_eq & part_eq_i & (``suffix_shared[i]`` ? cs_eq : S == 0) & (R == 0).

**Full bound value.** Let Vb_i be the 128-bit value whose top cp bits are the shared prefix,
whose next 8g bits are B_i, whose next cs bits are the shared suffix when ``suffix_shared[i]``
is set (else zero), and whose other bits are zero. Let Khigh be any key of the node's range with
the bits below t cleared. Then bound i stands for

   Bfull_i = Khigh + ((Vb_i + (A << 96)) >> (128 - t)),

and K >= Bfull_i exactly when ge_i holds. This holds when the builder picks t, A, cp, g and cs
such that Vb_i + (A << 96) does not overflow, every key of the node's range has the same Khigh
and gives X >= A << 96, and, for t < 32, the low 32 - t bits of A are zero. Separators in internal
nodes are picked with the fewest significant bits so that g stays small.

**Example.** Take a level 4 node covering 10.1.24.0 to 10.1.39.255 with five bounds. Every key
in the range starts with 10.1, so t = 112. The range crosses 10.1.32.0, which would leave the
top bits of the window different, so we align it by its low end, A = 0x18000000 (10.1.24.0 in the
window). The offsets from 10.1.24.0 then fit in 12 bits, the top 4 bits of the window are always
0 and become the shared prefix (cp = 4), a one-byte part (g = 1) follows, and the low four bits
are either 0 or the shared suffix 4 (cs = 4).

===== ============ ============= ====== ====== ================
Bound Full value   V[127:96]     P      S      suffix_shared
===== ============ ============= ====== ====== ================
0     10.1.25.4    0x01040000    0x10   4      1
1     10.1.26.0    0x02000000    0x20   0      0
2     10.1.26.4    0x02040000    0x20   4      1
3     10.1.28.0    0x04000000    0x40   0      0
4     10.1.32.4    0x08040000    0x80   4      1
===== ============ ============= ====== ====== ================

The node word then has lane[0..4] = 0x10, 0x20, 0x20, 0x40, 0x80, shared = 0x00000004, count = 5,
part_bytes_m1 = 0, window_top = 112, align = 0x18000000, prefix_len = 4, suffix_len = 4 and
suffix_shared = 0x15. With child_base = 0x400 and action_base = 0x1200 the 388-bit word is::

   0000000000000000000000000000000000000000000000804
   02020100000000428380c000000082000000a80200001200

This is one hex number of 97 digits, most significant first, split over two lines. Three keys go
through the compare like this:

============ ============ ==== ==== === ================= ========
Key          V[127:96]    CP   P    S   ge_0..ge_4        Branch j
============ ============ ==== ==== === ================= ========
10.1.25.3    0x01030000   0    0x10 3   0 0 0 0 0         0
10.1.26.2    0x02020000   0    0x20 2   1 1 0 0 0         2
10.1.33.9    0x09090000   0    0x90 9   1 1 1 1 1         5
============ ============ ==== ==== === ================= ========

For 10.1.25.3 the part equals bound 0, but bound 0 carries the suffix and 3 < 4, so ge_0 is 0.
For 10.1.26.2, bound 1 has no suffix and its part is equal, so ge_1 is 1, while bound 2 needs
S >= 4. Key 10.1.26.4 gives eq_2 = 1. Key 10.1.26.2 goes on to level 5 node 0x402, and when it
wins, its action is read at level 4 action address 0x1200 + pointer word element 2.

**IPv6 limit.** The same 28 lanes serve IPv6, so an IPv6 node holds floor(28 / g) bounds:

====================== == == == == == ==== ==== ====== =======
Part bytes g           1  2  3  4  5  6, 7 8, 9 10..14 15, 16
====================== == == == == == ==== ==== ====== =======
Bounds at most         28 14 9  7  5  4    3    2      1
====================== == == == == == ==== ==== ====== =======

For example, two bounds of 104-bit parts (g = 13) or 28 bounds of 8-bit parts.

**Leaf extension.** Level 5 node words carry the leaf extension above the node fields, 472 bits
in all:

=========== ================ ==========================================================
Bits        Field            Meaning
=========== ================ ==========================================================
[471:420]   spare_block      Four 13-bit block numbers, spare_block[n] at
                              [420+13n+12:420+13n]
[419:388]   spare_occupancy  Four 8-bit masks, spare_occupancy[n] at [388+8n+7:388+8n]
[387:0]     node             The fixed node fields above
=========== ================ ==========================================================

Child j (0 to 28) of a leaf has its spare subtree root at spare node number
``spare_block[j div 8]`` * 8 + (j mod 8), and that node exists only while bit j mod 8 of
``spare_occupancy[j div 8]`` is set.
At level 5, ``child_base`` is not used.

Length and pointer words
------------------------

Each fixed node has a length word and a pointer word at the same address in the level's length
and pointer tables, with one element per child j (0 to 28):

============ ========== =========================================================
Word         Element j  Meaning
============ ========== =========================================================
length       [8j+7:8j]  Prefix length stored for child j, 0 when none is stored
pointer      [5j+4:5j]  Action slot of child j, its action at action_base + slot
============ ========== =========================================================

Elements beyond the node's count are not read by lookups.

Spare node
----------

A spare node holds its bounds at full width, sorted ascending: up to 7 IPv4 bounds of 32 bits or
2 IPv6 bounds of 128 bits. Its up to 8 children's next nodes form one block at the next spare
level.

=========== ================ ===============================================================
Bits        Field            Meaning
=========== ================ ===============================================================
[437:182]   bounds           IPv4 bound i at [182+32i+31:182+32i], IPv6 bound i at
                              [182+128i+127:182+128i]
[181:179]   count            Number of bounds (0 to 7 for IPv4, 0 to 2 for IPv6)
[178:109]   counter          Seven 10-bit route counters, counter[i] at [109+10i+9:109+10i]
[108:96]    child_block      Block of the children at the next spare level
[95:88]     child_occupancy  Bit j set: child j's node exists
[87:24]     length           Eight lengths, length[j] at [24+8j+7:24+8j]
[23:0]      slot             Eight 3-bit action slots, slot[j] at [3j+2:3j]
=========== ================ ===============================================================

The compare takes key[127:96] against the IPv4 bounds and the whole key against the IPv6 bounds.
ge_i = key >= bound_i, and the branch j is the number of i < count with ge_i. An IPv6 lookup
compares at most two bounds, whatever the count says. The family of a spare node is the family of
the lookup that reaches it. The child j's action is at spare action address node * 8 + ``slot[j]``.
The counters are used by the update walker only.

Page owner
----------

The spare pool is 64 pages of 1,024 nodes, and node n belongs to page n[15:10]. A page is read by
one spare level at a time, named by its owner entry.

=========== ======= ==============================================
Bits        Field   Meaning
=========== ======= ==============================================
[2]         valid   The page belongs to a spare level
[1:0]       level   That spare level, 1 to 3
=========== ======= ==============================================

An entry with valid clear, or with level 0, gives the page no owner, and no level can read it.
The owner table is held in flops, is cleared by reset and has no SECDED. `Ordering`_ describes
when an owner change takes effect.

The allocator writes the owner entries of the pool pages (below SPARE_POOL_SIZE.size_in_effect)
itself, when a level takes a page from the pool and when the page goes back. Software writes the
owner entries of its own pages with bulk loads, and a bulk load that names a pool page stops with
bad command. After reset no page has an owner, so software sets the owner of each of its pages
again after every init.

ECMP and next hop
-----------------

An ECMP group is 1,031 bits, wider than one table write, so it is written as three tables that
share the group address (0x80, 0x83 and 0x84). The member and next-hop tables complete the
resolver's state.

========== ================ ================ =========================================
Table id   Bits             Field            Meaning
========== ================ ================ =========================================
0x80       [6:0]            member_count     n, valid from 1 to 64
0x81       [15:0]           index            Next-hop index of member (address mod 64)
0x82       [31:0]           record           Next-hop record returned on ``res_next_hop``
0x83       [16i+15:16i]     threshold[i]     Threshold i, for i from 0 to 31
0x84       [16i+15:16i]     threshold[32+i]  Threshold 32 + i, for i from 0 to 31
========== ================ ================ =========================================

A group with n members uses thresholds 0 to n-2. The member and next-hop tables can be rewritten
while lookups run, one entry per table write.

**Changing a group in service.** The resolver applies every target of one commit in the same
slot, so a commit of a group's member count and threshold words changes them together: a lookup
ahead of the commit's slot reads the old count and thresholds, and a lookup behind it the new
ones. Separate table writes of these words (a bulk load) are not atomic, and a lookup between
them can combine a new count with old thresholds. Software changes the weights or the members of
a live group like this:

#. Write each new member into a position that the current thresholds never select, that is a
   position at or above the member count, or a position m whose range from threshold[m-1] to
   threshold[m] is empty.
#. Commit the member count and the threshold words that change, with the group address.

Commands run in ring order, so the commit's slot follows the member writes and no wait is
needed between them. A lookup between the two steps sees the old group, because it never selects
a position being written, and a lookup behind the commit sees the new group with its new members.
Positions that only the old thresholds selected are free once the commit has completed. Replacing
one member without a weight change is also a single member write: a lookup reads one member
entry, so it gets the old or the new next-hop index.

For example, group 7 has two members, next hops 10 at position 0 and 11 at position 1, with
threshold[0] = 0x8000. To replace 11 by 12 and give 12 one third of the flows, software writes 12
into position 2, which a count of 2 never selects. It then commits member_count = 3 with
threshold[0] = threshold[1] = 0xAAAB, which leaves position 1 with an empty range for the next
change. A group that uses all 64 positions first commits thresholds that empty one range.

.. include:: update_rules.rst


Ordering
========

Lookups, commands and table writes meet in a single pipeline of slots that never stalls and
never reorders. Every memory is read and written at its own access point, the cycle in which a
lookup in the writing slot's position would read it. A lookup that enters behind a table-write
slot therefore sees the new word at every level, and a lookup ahead of it sees the old word at
every level.

The spare pool keeps this rule with one exception. Its page owner table is written when the
table-write slot reaches spare level 1. A spare node or spare action write is applied when the
slot reaches the access point of the spare level that owns the node's page, as the owner table
reads after that slot's own owner write. A page with no owner is written at spare level 1's point.
Because each page is read only by its owner level, node and action writes are seen in slot order.

The exception is the owner entry itself. An owner-table write changes which level may read a
page, and every level sees the change from the cycle after the slot passes spare level 1. A lookup
1 to 4 slots ahead of the table-write slot then reads spare levels 2 and 3 with the new owner
entry, and one 5 to 9 slots ahead reads spare level 3 with it. The owner check also guards the
action read of a win, which follows the node read of its level, so a lookup up to 5 x S - 1 slots
ahead can see the new owner entry in the action read of spare level S (for example a lookup 1 to 4
slots ahead that wins at spare level 1). Such a lookup can fail the owner check and end with
error, or read a page that was not yet its level's. The early entry is harmless as long as no
lookup that can reach the page is within 14 slots ahead of the owner write, and the owner rule
below guarantees it.

The allocator changes the owner of a pool page only when a level takes the page, and then no
pointer to it exists yet, or when the page returns to the pool, which happens only after the write
slot B of the token that freed its last block has left the last stage. Software follows the same
discipline for its own pages:

#. A page gets its owner before any lookup can reach it. Ring order is enough here, with no wait:
   the owner entry and the node and action words go in a bulk load, and the commit of the leaf
   above the new subtree follows it. A lookup that sees the owner write early holds no pointer
   into the page, so it never reads the page.
#. Software changes or clears the owner of one of its pages only while no committed word points
   into it (a leaf ``spare_block`` entry or a spare ``child_block`` with an occupancy bit set),
   and only after it has read the completion of the command that removed the last such pointer,
   whether a commit, a bulk load of a software node or a delete carried out by the update walker.
   Only then does it write the bulk load of the new owner entry into the command ring.

The wait for the completion is what makes the rule exact. The completion of a commit or bulk load
becomes ready only when the resolver has reported done for every table-write slot granted so far,
which it does for each slot in the cycle after the slot has left the last stage, and an add or
delete completes only after its write slot B has left the resolver. Slots never pass each other, so every lookup accepted before that slot
has left the pipeline as well. A lookup that still holds the old pointer is therefore gone by the
time software reads the completion, and any lookup within 14 slots ahead of the later owner write
entered behind the command's last slot and finds no pointer into the page.

Ring order alone is not enough for a change of owner. If the bulk load of the owner entry runs
right behind the commit that removed the last pointer, a lookup two slots ahead of the commit can
still follow the old pointer into a level 2 page and meet the new owner entry there. A fence is no
substitute for the wait either, because the executor does not hold later commands back behind a
fence, so their slots can be issued before the fence completes.

For example, software retires page 63, which holds a level 1 subtree under leaf L. It commits L
without the spare pointer, reads that commit's completion, and only then sends a bulk load that
clears page 63's owner entry. To use the page again for spare level 2, it bulk-loads the new owner
entry together with a new subtree whose level 1 nodes point into page 63, and then commits the leaf
above that subtree.

The table below gives the outcome wherever two requests can meet on one address or resource.

========================================= ==============================================================
Requests that meet                        Outcome
========================================= ==============================================================
Lookup and command (window rule)          A lookup accepted before the command is fetched sees the
                                          tables without the command. A lookup accepted after the
                                          command's completion has been written sees its effect. A
                                          lookup accepted in between sees one or the other for an add,
                                          delete or commit, never a mix.
Lookup and bulk load                      A bulk load is not atomic. A lookup in its window sees each
                                          entry either old or new, in any mix. Software loads memory
                                          that no lookup reaches and then commits.
Lookup and table-write slot               Slot order decides. A lookup that enters the pipeline ahead
                                          of the slot sees the old word at every level, and one that
                                          enters behind it sees the new word, apart from a page-owner
                                          entry, which is seen early as described above.
Lookup and lookup                         Never reorder. Results leave in acceptance order.
Two commands                              Executed in ring order. A command's first slot is issued
                                          after the previous command's last slot, and completions are
                                          written in ring order.
Commit and update of the same range       Ring order decides. An update ahead of the commit changes the
                                          old subtree and is lost unless the new image holds it. An
                                          update behind the commit acts on the new subtree.
Two table writes to one address           Applied in list and ring order, the later one wins.
Table write and update token              Cannot overlap. The token's read pass and write slots belong
                                          to one command, and no other command's slot comes between
                                          them.
Table write and scrub write-back          The scrubber reads memory only, never a pending entry. Its
                                          write-back is dropped when a table-write slot, a write slot
                                          or a new pending entry touched the word after the scrub read.
Commit release and add or delete          A commit's releases reach the allocator only while no add or
                                          delete is executing and every table-write slot granted so far
                                          is done, so a release never falls inside an update's pass.
Release list and block grants             A release acts only when its owner tag, grant sequence number
                                          included, matches the block's owner. Otherwise it is refused,
                                          so a stale list can leak a block but never free a block twice.
                                          A released or freed block is granted again only after the
                                          freeing slot has left the last stage.
Resume and a failed command               CTRL.resume re-fetches the command at CMD_CONS after a fetch
                                          error (a bulk load then starts again from its first entry)
                                          or retries the failed completion write. It ends skipping
                                          only when STATUS.idle is set.
Completion write and CPL_CONS             The block compares against CPL_CONS as last written. A write
                                          that frees room lets the waiting completion proceed.
Register write and command in flight      A register write never changes a command that is executing.
                                          Clearing CTRL.enable lets it complete and starts no later
                                          command, TW_BUDGET applies from the next table-write slot
                                          started, SPARE_POOL_SIZE no longer changes the pool once
                                          it is fixed, and the ring registers act as `Ring registers`_
                                          describes.
Ring registers and waiting completions    Completions that wait in the block go to the ring that
                                          CPL_BASE and CPL_SIZE name when their burst starts (see
                                          `Ring registers`_).
========================================= ==============================================================

A commit needs no more than one slot, so its node, length and pointer words change together for
every lookup. Software builds replacement subtrees in memory that no live word points to, commits
them with one word, and reuses the old nodes only after the commit's completion.


Reset and init
==============

The block has a single clock domain and a single reset. ``rst_n`` resets asynchronously and is
deasserted synchronously with ``clk`` (see `AXI ports at reset`_). The block's reset synchronizer
then holds the logic for two more edges, so the logic leaves reset a few cycles after ``rst_n``
rises. A reset clears every piece of control state:

* lookups and table writes in flight are dropped, and their results never appear;
* all credits return to the front end, and the result FIFO is emptied;
* the command processor forgets every command and completion in flight, and the registers take
  their reset values (CMD_CONS and CPL_PROD included, so software sets the rings up again);
* a bulk load in progress is abandoned, and its entries not yet written are never written;
* the halted and skipping states, the AXI4 manager's read and write faults and the error log are
  cleared;
* the page owner table is cleared, so no spare page has an owner;
* the allocator holds no block and every pool page is back in the pool, once init has cleared its
  RAMs, and the occupancy registers and their high-water marks restart from 0;
* the scrubber starts again from table 0x00 address 0, with SCRUB_PASSES at 0;
* a statistics snapshot in progress is abandoned (STATS_CTRL reads 0), and the per-VRF counters
  read zero once init has cleared them, like every other RAM;
* ECC_CORRECTED, ECC_UNCORRECTABLE, IRQ_STATUS and ERR_STATUS restart from 0, and ``irq`` is low.

No port accepts a transfer while the logic behind it is in reset. During reset ``req_ready``,
``res_valid``, ``irq``, every AXI4 manager valid and every AXI4-Lite ready and valid are low.

After reset every memory owner clears its RAMs to the all-zero codeword, which is a valid SECDED
codeword of zero data. All tiles of a RAM are cleared at once, one row per cycle. In this build
STATUS.init_done rises about 2,050 cycles after ``rst_n`` is released (2,048 rows, the reset
synchronizer and a few cycles of handshake), and in any build it must rise within 4,096 cycles.
The command processor fetches nothing before STATUS.init_done, and ``req_ready`` first rises two
cycles after it. Because the AXI4-Lite port accepts transfers from the third cycle after ``rst_n``
is released (see `AXI ports at reset`_), software can program the rings during init and poll
STATUS.init_done. Cycles are counted from the first rising edge of ``clk`` at which ``rst_n`` is
high, which starts cycle 1, so a register access offered as ``rst_n`` rises transfers at the
fourth rising edge.

Because every table is zero after init, every lookup then returns miss with ``res_len``,
``res_action`` and ``res_next_hop`` zero, until software loads tables. The contents of the RAMs
are not reset otherwise, and a simulation starts RAMs and flops from random values.

AXI ports at reset
------------------

``rst_n`` is also the reset (ARESETn) of the AXI4 manager port and of the AXI4-Lite port. As the
AXI protocol requires, it is deasserted synchronously with ``clk``, with recovery and removal met
at the block and at both interconnects, so every flop on either side leaves reset at the same
edge. The block's own synchronizer then delays the release of its internal logic as described
below.

There are two ways to reset the block. The first resets it together with the interconnect on both
ports, so a transfer that is outstanding when the reset comes is dropped on both sides. The block
forgets the reads and writes it has issued and the register access it has taken, and the
interconnect returns no beat or response for them after the reset.

The second resets the block alone, for example one engine of several on a shared interconnect, and
is allowed only while STATUS.quiet is set and software has no register access to the block
outstanding. Software clears CTRL.enable, waits until a STATUS read returns quiet at 1, and then
asserts ``rst_n`` with the interconnects left running. Because nothing is outstanding on either
port, no beat or response for the block is lost or arrives after the reset, and the other
managers and subordinates of the interconnects never see it. Note that quiet does not wait for
lookups. Lookups in flight are dropped by the reset as above. A completion write that got an
error response keeps quiet at 0, because its completion still waits to be written, so software
writes CTRL.resume with CTRL.enable left at 0 and then waits for quiet.

Resetting the block alone while STATUS.quiet is clear is not supported. The host side would still
hold the outstanding beats, and the block would take a read beat that arrives after init for a
beat of a new fetch with the same read ID, for example a stale list entry of the bulk load that
the reset cut short. A register access taken just before the reset would never get its response
either.

After ``rst_n`` rises, the ports open in this order. Take edge 1 as the first rising edge of
``clk`` at which ``rst_n`` is high. The reset synchronizer releases the logic after edge 2, and
the AXI4-Lite port holds ``awready``, ``wready`` and ``arready`` low up to edge 3. A register
access offered in the first cycle after ``rst_n`` rises is therefore taken at edge 4 at the
earliest, at the end of the third cycle after release, and it then takes effect like any other
access. The AXI4 manager issues no read and no write before STATUS.init_done is set, and a
lookup offered in the first cycle after release is accepted only after STATUS.init_done.


Errors
======

ECC
---

Every RAM word is protected by SECDED in granules of up to 64 data bits with 8 check bits each.
A correctable error is corrected on the fly, counted in ECC_CORRECTED, logged in the error log,
and changes nothing else. The stored word is not rewritten except by the scrubber. An
uncorrectable error is counted in ECC_UNCORRECTABLE, logged, and sets IRQ_STATUS.ecc. On a
lookup read, the lookup still leaves at its fixed latency, with status error. On an update read,
the update is aborted before any write and completes with ECC abort.

AXI error responses
-------------------

An SLVERR or DECERR response halts the command processor:

================= ======================================================================
Failed access     Effect
================= ======================================================================
Ring fetch        The command is not executed. CMD_CONS stays at its index.
List fetch        The command is not completed. A bulk load keeps the entries it has
                  already written. CMD_CONS stays at the command's index.
Completion write  The completions of that write are not counted, and CPL_PROD does not
                  advance.
================= ======================================================================

In each case ERR_STATUS and ERR_ADDR record the access, STATUS.halted and IRQ_STATUS.error are
set, and lookups continue as before. Writing CTRL.resume clears the halt, and the block then
fetches the command at CMD_CONS again, or retries the completion write. Software should clear
ERR_STATUS before it resumes. A halt leaves STATUS.idle clear, so a resume written while halted
never clears the skipping state (see `Skipping rule`_).

Host protocol errors
--------------------

The block checks every read beat and write response against the bursts it has issued. A read beat
fits when its RID is that of one of the block's reads (0 to 2), the host has accepted the address
of a burst of that read whose last beat has not yet come, and RLAST is set exactly on the beat
that the burst's ``arlen`` makes the last one. A write response fits when its BID is 0 and the
last write beat of a burst still waiting for its response has transferred. A beat or response
that does not fit breaks AXI4. The block still takes it, because RREADY and BREADY stay high so
that the bus keeps moving, but it gives it to no unit and changes no burst count. It sets
ERR_STATUS.unknown_rid and IRQ_STATUS.error.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Host error
     - Beat or response
   * - Read beat with RID 3 to 15
     - Dropped and reported
   * - Read beat for a read with no burst open, for example one after the RLAST of its last burst
     - Dropped and reported
   * - RLAST before the last beat of the burst
     - That beat is dropped and reported, and the burst stays open
   * - No RLAST on the last beat of the burst
     - That beat is dropped and reported, and the burst stays open
   * - Read beat with the RID of another of the block's reads, with RLAST where that read's open
       burst does not expect it
     - Dropped and reported
   * - Write response with a BID other than 0, or before the last write beat of its burst
     - Dropped and reported

A read beat that does not fit may still have been one of the block's own beats, sent with a
damaged ID or cut from its burst. Every later beat of that read would then land one place off,
and a list entry put together from them could write a wrong word into a table. So a read beat
that does not fit, taken while any read burst of the block is open, puts the AXI4 manager into a
read fault, which only a reset clears. From then on the manager takes no read data from the host,
and every beat is dropped and reported. An address already waiting on the AR channel, or loaded
in the cycle of the beat that caused the fault, still goes out, but no later one does. Instead it
ends every read burst that it has issued, and every one it is asked for later, with beats of its
own at the addresses those beats would have had, with SLVERR and zero data. The command
processor then halts at the first ring, list or release entry that holds one of them, as on an
SLVERR response (see `AXI error responses`_). ERR_STATUS shows ring_fetch or list_fetch with resp 2 next to unknown_rid,
and ERR_ADDR holds the address of the first such beat of that entry. Entries that were complete
before the fault came only from beats that fitted, so a bulk load keeps and writes them as usual.
A read beat that does not fit while no read burst is open leaves the reads alone, and they go on
as usual.

A write response that does not fit may likewise have been the response of one of the block's
writes, sent with a damaged BID or before its last write beat, and that write would then wait for
ever. So a write response that does not fit, taken while any write
burst of the block is open, puts the manager into a write fault, which only a reset clears. A
write burst counts as open from the first cycle in which its address is valid on the AW channel
until its response, so a response that comes before the address handshake also causes the fault.
From then on the manager takes no write response from the host, and every response is dropped
and reported. An address already waiting on the AW channel, or loaded in the cycle of the
response that caused the fault, still goes out, and every burst whose address goes out still
sends all its beats. No later address goes out. The beats of those later bursts are taken from the
completion writer and dropped. The manager answers every write burst that it has issued, and
every one it is asked for later, with an SLVERR response of its own once the last beat of that
burst has been sent or dropped. The completion writer then halts the command processor as on an
SLVERR response to a completion write (see `AXI error responses`_). Once STATUS.halted is set,
ERR_STATUS reads 0x20C (cpl_write and unknown_rid, resp 2), ERR_ADDR holds the start address of
the oldest burst that still waited for its response at the fault, and CPL_PROD does not advance
past the entries of that completion write. A completion write that crosses a 4 KB boundary is
sent as two bursts, and if the host has already answered the first of them with SLVERR or DECERR,
resp and ERR_ADDR are those of that first burst instead, as for any write whose first error
response is kept. A write response that does not fit while no write burst is open leaves the
writes alone. The two faults are independent, so reads go on as usual during a write fault and
writes during a read fault.

For example, the completion writer sends two completions in one burst of two beats, and the host
returns its response with BID 2. The response is dropped, unknown_rid and IRQ_STATUS.error are
set, and the manager answers the burst itself with SLVERR in the next cycle. The block halts with
ERR_STATUS 0x20C and ERR_ADDR at the first of the two ring slots. The two entries are already in
host memory, because the host wrote them, but CPL_PROD does not count them.

Software that sees unknown_rid must reset the block together with the interconnect (see
`AXI ports at reset`_), because the host has broken AXI4 and the block cannot tell which beat or
response was lost. STATUS.quiet stays clear during a read or write fault, because the host may
still hold beats or responses of the block's bursts, so the block cannot be reset alone. Writing
CTRL.resume after the halt fetches again or retries the completion write, but every read or write
then ends the same way, so the command processor halts again. After a read fault it halts at the
command's ring entry with ERR_STATUS 0x201, and after a write fault at the retried completion
write with ERR_STATUS 0x204, in both cases without an address on the bus. A beat or response
that the host still owes for a burst that went out sets unknown_rid again whenever it comes, and
ERR_STATUS then reads 0x209 or 0x20C.

Three cases are not caught. The first is a read beat with the RID of another of the block's reads,
sent while that read has a burst open and exactly where that burst expects it, that is, with
RLAST on that burst's last beat or without RLAST on any earlier beat. It fits that read and is
taken as its data with the response the host gave, and no check can tell it from the read's own
beat. The beats that follow are then one place off, and in time a beat of one of the two reads
fits no burst and causes a read fault, but the entries completed before that are used as usual.
A ring or list entry that holds the wrong beat can therefore be executed, or a bulk load entry
written into a table. For example, the release read has a one-beat burst open whose beat the
host has not sent yet, and the last beat of a four-beat ring burst comes back with RID 2. The
release read takes it as its entry. The release read's own beat, which comes later while no other
release burst is open, fits no burst, and the read fault follows, with the ring burst's last beat
made an SLVERR beat. Ring bursts carry whole 64-byte entries, so they have 4, 8, 12 or 16 beats,
and a ring read never has a one-beat burst open.

The second is a beat that comes in the cycle of its burst's address handshake, or earlier. It is
dropped as one for a read with no burst open. When no other read is open and the burst has one
beat, that read never completes. Only list and release reads have one-beat bursts. A longer burst
still ends in a read fault, because its RLAST then comes one beat early.

The third is a write response with BID 0 that comes while a burst of the block waits for its
response, but is not that burst's own, for example a second response to a burst already answered.
It fits the oldest waiting burst and is taken as its response. The host's own response to that
burst then comes later. It is taken for the next burst that waits for its response, or causes a
write fault if a burst is open but none waits, and with no write open it is only dropped and
reported. In that last case every write has ended, possibly with a response that was not its
own, and STATUS.quiet can be set while the host still owes that response. For example, a one-beat
completion write is answered first with an OKAY that belongs to no burst and then with its own
DECERR. The completion writer takes the OKAY and advances CPL_PROD, although the host did not
write the entry, and the DECERR is only dropped and reported through unknown_rid.

A read or write that the host never answers is waited for without limit.
