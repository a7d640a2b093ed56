==========================================
Stilton-LB Interface Specification
==========================================

1 Design
========

Stilton-LB is a layer-4 load balancer for a 400 Gb/s DPU datapath. It takes
one lookup per clock on an AXI4-Stream, keeps a flow affinity table of 65,536
entries, and returns one decision per lookup in acceptance order a fixed number
of clocks later. A lookup of a known flow returns the member that the flow was
given before. A new flow gets the best of ``d`` sampled members (P2C policy)
or the least-loaded member of its pool as kept by a winner tree (least-loaded
policy). Queue-depth telemetry enters on a second stream and moves the load
figures that both policies compare. Sources can also report the ECN mark rate
of the path to a member, and a pool can key its selections on depth, on that
rate or on their sum. Events (flow evicted, flow rehomed, ECC corrected, ECC
lost, pool empty, pool full) leave on a third stream. The host
configures the block over AXI4-Lite through a command queue. A member can be
given a connection limit, the number of flows the table may hold for it, and a
slow-start ramp that raises that limit in steps after the member joins. Two
blocks can run as an active-standby pair, in which the active sends every
change of its flow table to the standby over two more streams, so the
standby can take over its flows (section 14).

There is one clock (``clk``, 575 MHz) and one synchronous, active-high reset
(``rst``). Every figure below is given for the default build at full size
(4,096 member slots, 256 pools, 65,536 table entries) unless a build is named.

2 Ports
=======

2.1 Port list
-------------

The top module is ``stl_top``. All ports are synchronous to ``clk``.

=====================  ======  ======  ==========================================
Port                   Dir     Width   Description
=====================  ======  ======  ==========================================
clk                    in      1       clock
rst                    in      1       synchronous reset, active high
s_axil_aw*             in/out          AXI4-Lite write address (12-bit address)
s_axil_w*              in/out          AXI4-Lite write data (32-bit, strobes ignored)
s_axil_b*              in/out          AXI4-Lite write response
s_axil_ar*             in/out          AXI4-Lite read address
s_axil_r*              in/out          AXI4-Lite read data
s_lookup_tvalid        in      1       lookup valid
s_lookup_tready        out     1       lookup ready
s_lookup_tdata         in      320     lookup key (3.1)
m_decision_tvalid      out     1       decision valid
m_decision_tready      in      1       decision ready
m_decision_tdata       out     64      decision (3.2)
s_tel_tvalid           in      1       telemetry valid
s_tel_tready           out     1       telemetry ready
s_tel_tdata            in      64      telemetry record (3.3)
m_event_tvalid         out     1       event valid
m_event_tready         in      1       event ready
m_event_tdata          out     128     event (3.4)
m_sync_tvalid          out     1       sync record valid
m_sync_tready          in      1       sync record ready
m_sync_tdata           out     192     sync record sent to the peer (14.2)
s_sync_tvalid          in      1       sync record valid
s_sync_tready          out     1       sync record ready
s_sync_tdata           in      192     sync record from the peer (14.2)
=====================  ======  ======  ==========================================

The AXI4-Lite port carries the usual ``awvalid``, ``awready``, ``awaddr``,
``awprot``, ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``,
``bready``, ``bresp``, ``arvalid``, ``arready``, ``araddr``, ``arprot``,
``rvalid``, ``rready``, ``rdata`` and ``rresp`` signals. Streams follow
AXI4-Stream rules. Each transfer is one complete item, so there is no
``tlast``.

2.2 Build parameters
--------------------

The top level takes the parameters below. The file lists choose them by define
(``STL_MINIMAL`` for the minimal build, ``STL_LAYOUT`` for the layout size).

==========  =======  =======  ==============================================
Parameter   Default  Minimal  Meaning
==========  =======  =======  ==============================================
HAS_TREE    1        0        winner tree and least-loaded policy
HAS_WEIGHT  1        0        member weights and weighted pools
HAS_ECC     1        0        SECDED on flow table entries
HAS_FTAB    1        0        flow table, aging and affinity
SLOT_W      12       12       member slots = 2^SLOT_W (8 in the layout build)
POOL_W      8        8        pools = 2^POOL_W
BKT_W       13       13       buckets per subtable = 2^BKT_W, 3 to 13 (9 in layout)
==========  =======  =======  ==============================================

3 Stream formats
================

3.1 Lookup
----------

The lookup key fields are listed below. IPv4 flows are given as IPv4-mapped
IPv6 addresses. The TCP flags are used only when the protocol is 6 (TCP) and
are treated as zero otherwise.

=========  ========  ==============================================
Bits       Field     Description
=========  ========  ==============================================
7:0        pool      pool number
135:8      src       source address
263:136    dst       destination address
279:264    sport     source port
295:280    dport     destination port
303:296    proto     IP protocol
311:304    flags     TCP flags (bit 0 FIN, bit 1 SYN, bit 2 RST)
319:312    reserved  ignored
=========  ========  ==============================================

3.2 Decision
------------

Every accepted lookup produces exactly one decision, in acceptance order. The
decision fields are listed below. Reserved bits are zero.

=======  ========  ====================================================
Bits     Field     Description
=======  ========  ====================================================
11:0     member    chosen member slot (zero for EMPTY, NOPOOL and LIMIT)
12       hit       member taken from the flow table
15:13    status    0 HIT, 1 P2C, 2 ROOT, 3 FALLBACK, 4 EMPTY, 5 NOPOOL, 6 LIMIT
23:16    epoch     pool epoch the lookup was resolved under (0 for NOPOOL)
31:24    pool      pool number of the lookup
47:32    seq       acceptance sequence number, modulo 2^16, from 0 after reset
48       rehome    the flow's member was down, absent or out of range and was replaced
49       insert    a new table entry was written for the flow
50       delete    the flow's entry was deleted (RST)
51       closing   this packet carries FIN and the flow's entry is kept
52       flowlet   the flow started a new flowlet on a newly selected member (6.10)
63:53    reserved  zero
=======  ========  ====================================================

Status gives the source of the member. P2C is the sampler's winner, ROOT the
pool's tree root, FALLBACK the consistent-hash ring, EMPTY a pool with no up
member in the lookup's epoch, NOPOOL a pool that has never been committed,
and LIMIT a pool whose up members are all full (6.11).
A new flowlet (6.10) reports the status of its selection with ``hit=0`` and
``flowlet=1``.

3.3 Telemetry record
--------------------

A telemetry record reports one figure of one telemetry source, either the
queue depth of its member (kind 0) or the ECN mark rate of the path to it
(kind 1). The record fields are listed below.

=======  ========  ===================================================
Bits     Field     Description
=======  ========  ===================================================
11:0     source    telemetry source
13:12    kind      0 depth, 1 ECN, 2 and 3 dropped
15:14    reserved  ignored
31:16    seq       record sequence number, counted per source and kind
63:32    depth     kind 0: queue depth in bytes
47:32    rate      kind 1: packets marked per 65,536 over the source's
                   report interval (0xFFFF when all were marked)
63:48    unused    kind 1: ignored
=======  ========  ===================================================

A depth record must carry zeros in bits 13:12. These bits were reserved in the
first record format, so a depth record from a source written for it that sets
bit 12 or 13 is now read as an ECN record or dropped. Records of kind 2 or 3
are dropped and counted in TEL_KIND (8.1).

3.4 Event
---------

Events are listed below with the fields each one fills. Fields that an event
does not use are zero.

=======  ==========  ==================================================
Bits     Field       Description
=======  ==========  ==================================================
3:0      type        1 EVICTED, 2 REHOMED, 3 ECC_CORR, 4 ECC_LOST, 5 POOL_EMPTY,
                     6 POOL_FULL, 7 SYNC
15:8     pool        pool of the lookup (zero for events of scan ops)
27:16    slot        EVICTED: victim's member; REHOMED: old member
39:28    slot2       EVICTED: new flow's member; REHOMED: new member
40       loc_stash   zero (events name only ways)
41       loc_sub     location is in subtable B
43:42    loc_way     way within the bucket
56:44    loc_index   bucket index
127:64   fp          EVICTED and REHOMED: fingerprint of the flow named
71:64    syndrome    ECC_CORR and ECC_LOST: SECDED syndrome (8 bits)
19:16    cause       SYNC: cause of the event (14.8)
21:20    role        SYNC: role of the block after the event (14.1)
23:22    state       SYNC: protocol state after the event (14.9)
31:24    gen         SYNC: walk generation after the event
47:32    seq         SYNC: sequence number (14.8)
51:48    kind        SYNC: kind of the record concerned, 0 for none
=======  ==========  ==================================================

EVICTED, ECC_CORR and ECC_LOST fill the location fields. POOL_EMPTY and
POOL_FULL fill only the type and pool, and SYNC fills the type and its own
fields. An event type is sent only when its bit in EVENT_MASK is
set, and a masked event is neither sent nor counted as dropped.

Every event is raised when its operation is decided, so events leave in
acceptance order of their operations. An operation raises at most one ECC
event and at most one other event, and its ECC event goes first. SYNC events
belong to no operation. They leave in the order in which they are raised and
are not ordered against the events of operations.

4 Registers
===========

4.1 Register map
----------------

The register map is listed below. Addresses are byte addresses, and bits 1:0
of an address are ignored. Every write writes all 32 bits. An address that is
not listed reads zero and ignores writes, with an OKAY response. The only
error response is SLVERR to a write of CMD_HI while the command queue is full.

=======  ===================  ====  ===========  ========================================
Offset   Name                 Type  Reset        Description
=======  ===================  ====  ===========  ========================================
0x000    ID                   RO    0x53544C42   block identifier
0x004    BUILD                RO    build        features and sizes (4.2)
0x008    STATUS               RO    0            status (4.2)
0x00C    CMD_LO               RW    0            command bits 31:0
0x010    CMD_HI               RW    0            command bits 63:32, a write pushes the command
0x014    ERR_INFO             RO    0            first failing command (4.2)
0x018    ERR_COUNT            RO    0            failed commands, saturating
0x01C    ERR_CLEAR            WO    -            any write clears ERR_INFO, ERR_CMD and ERR_COUNT
0x020    DONE_COUNT           RO    0            completed commands (passed or failed), wrapping
0x024    ERR_CMD_LO           RO    0            bits 31:0 of the first failing command
0x028    ERR_CMD_HI           RO    0            bits 63:32 of the first failing command
0x040    TICK_PERIOD          RW    0x00010000   clocks per aging tick, bits 31:0 (0 stops the tick)
0x044    IDLE_TMO             RW    0x40         idle timeout in ticks, bits 7:0 (0 disables)
0x048    CLOSE_TMO            RW    0x02         closing timeout in ticks, bits 7:0
0x04C    SCAN_INTVL           RW    0x0010       least clocks between scan ops, bits 15:0 (0 stops)
0x050    TEL_SCALE            RW    0            depth right shift, bits 4:0
0x054    PEND_SHIFT           RW    0x8          sampler pending left shift, bits 3:0
0x058    TPEND_SHIFT          RW    0x2          tree pending right shift, bits 3:0
0x05C    STALE_RATE           RW    0x0010       least clocks between sweep steps, bits 15:0 (0 stops)
0x060    EVENT_MASK           RW    0xFE         bit t enables event type t, bits 7:0
0x064    ECC_INJECT           RW    0            error injection (4.2)
0x068    FLOWLET_TICK_PERIOD  RW    0            clocks per flowlet tick, bits 31:0 (0 stops it)
0x06C    SCAN_FORCE           RW    0            forced scan slot interval, bits 15:0 (0 never forces)
0x070    RAMP_PERIOD          RW    0x00010000   clocks per ramp unit, bits 31:0 (0 ends every ramp, 6.11)
0x074    CONN_SELECT          RW    0            slot of the connection window, bits 11:0
0x078    CONN_COUNT           RO    0            live flow count of the selected slot, bits 16:0
0x07C    CONN_LIMIT           RO    0            effective limits of the selected slot (4.2)
0x080    GCNT[0..15]          RO    0            global counters at 0x080 + 4 x index (10.1)
0x0C0    CNT_SELECT           RW    0            counter window select (10.2)
0x0C4    CNT_DATA             RO    0            selected counter of the frozen bank
0x0C8    SNAP_COUNT           RO    0            completed snapshots
0x0CC    SCAN_PASSES          RO    0            completed scanner passes
0x0D0    TICK                 RO    0            current aging tick, bits 7:0
0x0D4    FTICK                RO    0            current flowlet tick, bits 15:0
0x0D8    CONN_STATE           RO    0x4          ramp state of the selected slot (4.2)
0x0DC    RAMP_TIME            RO    0            current ramp time, bits 15:0
0x0E0    TEL_KIND             RO    0            telemetry records dropped for kind 2 or 3 (10.1)
0x100    SYNC_ROLE            RW    0            role of the block, bits 1:0 (14.1)
0x104    SYNC_CTRL            WO    -            sync control (4.2)
0x108    SYNC_HB              RW    0x0100       heartbeat interval in clocks, bits 15:0 (0 sends none)
0x10C    SYNC_STATUS_PERIOD   RW    0x0400       standby STATUS period in clocks, bits 15:0 (0 on change only)
0x110    SYNC_TIMEOUT         RW    0x1000       standby timeout in clocks, bits 15:0 (0 never)
0x114    WALK_INTVL           RW    0x0009       least clocks between walk ops, bits 15:0 (below 9 acts as 9)
0x118    SYNC_STATUS          RO    0            sync state (4.2)
0x11C    SYNC_SEQ             RO    0            sequence numbers (4.2)
0x120    SYNC_PEER            RO    0            geometry word of the last refused record
0x140    SYNC_SENT            RO    0            records sent on m_sync (14.8)
0x144    SYNC_DROPPED         RO    0            records dropped by the active
0x148    SYNC_APPLIED         RO    0            DATA records applied as sync ops
0x14C    SYNC_BAD_CRC         RO    0            records discarded for their CRC
0x150    SYNC_BAD_KIND        RO    0            records discarded for their kind
0x154    SYNC_BAD_RANGE       RO    0            DATA records discarded for their location or member
0x158    SYNC_UNEXPECTED      RO    0            records discarded as unexpected
0x15C    SYNC_GAPS            RO    0            sequence gaps seen by the standby
0x160    SYNC_WALKS           RO    0            walks sent (active) or completed (standby)
0x164    SYNC_ADDED           RO    0            sync ops that wrote a flow over an empty location
0x168    SYNC_REMOVED         RO    0            sync ops that removed a flow
0x16C    SYNC_TIMEOUTS        RO    0            standby timeouts
0x170    SYNC_STALLS          RO    0            walks abandoned for a stall (14.4)
=======  ===================  ====  ===========  ========================================

Register widths narrower than 32 bits read zero in their unused bits. The
sync counters at 0x140 to 0x170 are 32 bits, saturating and live, and are
cleared only by reset. The register header ``sw/stl_regs.h`` holds the same
map for software, with the sync counters also as indices from 0 (SYNC_SENT)
to 12 (SYNC_STALLS) at 0x140 + 4 x index.

4.2 Register fields
-------------------

The fields of the status and control registers are listed below.

===========  ======  ==========================================================
Register     Bits    Field
===========  ======  ==========================================================
BUILD        0       HAS_TREE
BUILD        1       HAS_WEIGHT
BUILD        2       HAS_ECC
BUILD        3       HAS_FTAB
BUILD        11:8    SLOT_W
BUILD        19:16   BKT_W
BUILD        27:24   POOL_W
STATUS       0       INIT_DONE, the initialization sweep has ended
STATUS       1       BUSY, the command engine is executing or the queue is not empty
STATUS       2       QUEUE_FULL
STATUS       12:8    QUEUE_LEVEL, commands waiting (0 to 16)
ERR_INFO     7:0     error code of the first failing command (5.3)
ERR_INFO     11:8    opcode of the first failing command
ERR_INFO     31      VALID, a failing command has been recorded
ECC_INJECT   0       ARM, self-clearing when the injection has been applied
ECC_INJECT   14:8    first bit position to invert (0 to 110)
ECC_INJECT   22:16   second bit position to invert
ECC_INJECT   24      DOUBLE, invert the second bit as well (one bit if both are equal)
CONN_LIMIT   15:0    effective limit in copy 0 (0 when the copy's limit is 0)
CONN_LIMIT   31:16   effective limit in copy 1 (0 when the copy's limit is 0)
CONN_STATE   2:0     STAGE, ramp stage (0 to 4)
CONN_STATE   3       RAMPING, the ramp has started and not ended
CONN_STATE   4       FULL0, the slot is full in copy 0
CONN_STATE   5       FULL1, the slot is full in copy 1
CONN_STATE   10:8    RAMP, ramp code of the slot's last MEMBER_ADD
CONN_STATE   12      ARMED, the ramp waits for the commit that makes the slot up
SYNC_CTRL    0       WALK, a write of one starts a walk at an ACTIVE block (14.4)
SYNC_STATUS  1:0     ROLE, the role, as SYNC_ROLE reads it
SYNC_STATUS  5:4     STATE, the protocol state (14.9), 0 at ALONE
SYNC_STATUS  15:8    GEN, walk generation (14.9)
SYNC_STATUS  17:16   PROMO_STATE, standby state at the last promotion (14.10)
SYNC_STATUS  20      PROMOTED, the block has been promoted since reset
SYNC_STATUS  21      REFUSED, a record of the peer was refused for its geometry
SYNC_STATUS  22      WALKING, the active is sending a walk
SYNC_STATUS  23      DRAINING, the takeover drain has not ended (14.10)
SYNC_STATUS  24      ROLE_REFUSED, the last write of SYNC_ROLE was refused
SYNC_STATUS  25      STALLED, STATUS records start no walk until a transfer (14.4)
SYNC_SEQ     15:0    SENT, sequence number of the last record sent as active
SYNC_SEQ     31:16   ACCEPTED, sequence number of the last record accepted as standby
===========  ======  ==========================================================

While ARM is set, the next flow-table way write that stores a new or rehomed
flow is written with the chosen code-word bits inverted, and ARM then clears.
The rewrite of a new flowlet (6.10) does not take the injection. Bit positions
111 to 127 are reserved and must not be written while ARM is set.
Stash writes are not affected. In a build without the flow table ECC_INJECT
has no effect. Its bit positions and DOUBLE read back as written, and ARM
clears in the clock after the write. In a build without the flow table
FLOWLET_TICK_PERIOD, SCAN_FORCE, FTICK, RAMP_PERIOD, CONN_SELECT, CONN_COUNT,
CONN_LIMIT, CONN_STATE, RAMP_TIME, SYNC_HB, SYNC_STATUS_PERIOD, SYNC_TIMEOUT
and WALK_INTVL read zero and ignore writes. SYNC_ROLE reads 0 there (14.15).

A write of SYNC_HB, SYNC_STATUS_PERIOD, SYNC_TIMEOUT or WALK_INTVL takes
effect within four clocks of the edge at which its write response rises.

A read of CONN_COUNT, CONN_LIMIT or CONN_STATE returns the values of the slot
named by CONN_SELECT as they stand at one clock edge between the read address
handshake and the rise of ``rvalid``. Each of the three reads takes its own
sample. A read made during the initialization sweep is answered when the sweep
has ended.

5 Commands
==========

5.1 Queue
---------

A command is 64 bits. The host writes bits 31:0 to CMD_LO and then bits 63:32
to CMD_HI, and the CMD_HI write pushes the pair into a 16-entry queue. A push
to a full queue gets SLVERR and the command is discarded. The engine executes
commands in order, one at a time, and never before INIT_DONE. Each command,
passed or failed, increments DONE_COUNT when its execution has ended. A failed
command has no effect, increments ERR_COUNT, and is recorded in ERR_INFO and
ERR_CMD if no failure is recorded yet.

5.2 Encoding
------------

Bits 63:60 hold the opcode. The fields of each command are listed below. Bits
not listed must be zero and are ignored.

==============  ======  =========  ==================================================
Command         Opcode  Bits       Field
==============  ======  =========  ==================================================
POOL_SET        1       7:0        pool
                        19:8       base slot
                        23:20      size_log, pool size 2^size_log (0 to SLOT_W)
                        24         policy, 0 P2C, 1 least-loaded
                        26:25      d code, 0 for 2, 1 for 4, 2 for 8 candidates
                        27         weighted
                        31:28      alpha, EWMA shift
                        35:32      hyst, hysteresis 2^hyst
                        51:36      stale limit in units of 64 clocks (0 disables)
                        59:52      flowlet gap in flowlet ticks (0 for normal mode, 6.10)
MEMBER_ADD      2       11:0       slot
                        19:12      pool
                        27:20      weight (1 to 255)
                        39:28      telemetry source
                        40         source valid
                        56:41      connection limit (0 for none, 6.11)
                        59:57      ramp code (0 for no slow-start, 6.11)
MEMBER_DRAIN    3       11:0       slot
MEMBER_DOWN     4       11:0       slot
EPOCH_COMMIT    5       7:0        pool
SNAPSHOT        6       -          none
POOL_KEY        7       7:0        pool
                        8          depth enable, depth load in the key
                        9          ECN enable, ECN load in the key
                        15:12      gain g of the ECN load (7.3)
                        19:16      ecn_alpha, ECN EWMA shift
                        23:20      ecn_hyst, ECN hysteresis 2^ecn_hyst
==============  ======  =========  ==================================================

POOL_SET writes the shadow descriptor of a pool. MEMBER_ADD, MEMBER_DRAIN and
MEMBER_DOWN edit the shadow state of one slot. Shadow changes take effect for
lookups only at the pool's next EPOCH_COMMIT. MEMBER_ADD also clears the
slot's depth and ECN loads, both EWMAs, both generations of its pending count
and its pending-clear flag (7.2), sets both seed bits (8.3), and stamps its
report time, at once. The telemetry source mapping of MEMBER_ADD and its
removal by MEMBER_DOWN or EPOCH_COMMIT take effect when the command ends,
whatever the epoch (8.1). In an unweighted pool the weight is kept but
not used. MEMBER_ADD writes the limit and ramp code into the slot's shadow
state like the weight, and they take effect at the pool's next EPOCH_COMMIT
(6.11).

POOL_KEY writes the key settings of a pool's shadow state and nothing else.
It needs no shadow descriptor, and POOL_SET leaves the key settings as they
are. EPOCH_COMMIT makes them active together with the shadow descriptor. After
reset the shadow and the active key settings of every pool have the depth
enable set, the ECN enable clear and g, ecn_alpha and ecn_hyst zero, so a
pool that has never taken a POOL_KEY keys on depth alone. POOL_KEY is taken
in every build.

5.3 Errors
----------

A command is checked in full before it changes anything. The error codes are
listed below, in the order the checks are made.

====  ============  ===========================================================
Code  Name          Condition
====  ============  ===========================================================
1     OPCODE        opcode 0 or 8 to 15
2     POOL          pool number not below 2^POOL_W, or EPOCH_COMMIT of a pool
                    that has no shadow descriptor
3     ALIGN         size_log above SLOT_W, base not a multiple of the size,
                    or a range that runs past slot 2^SLOT_W - 1
4     OVERLAP       the range overlaps the shadow or active range of another
                    pool
5     UNSUPPORTED   least-loaded policy without the tree, weighted without
                    weighting, d code 3, stale limit above 32,767, or a
                    flowlet gap, connection limit or ramp code other than
                    zero without the flow table
6     SLOT_RANGE    slot not below 2^SLOT_W, or (MEMBER_ADD) slot outside the
                    named pool's shadow range
7     WEIGHT        MEMBER_ADD with weight 0
12    RAMP          MEMBER_ADD with a ramp code other than zero and a
                    connection limit of zero
8     SOURCE_FULL   MEMBER_ADD with a source that already maps four slots,
                    whether or not the named slot is one of them
9     NOT_MEMBER    MEMBER_DRAIN or MEMBER_DOWN of a slot that is absent or
                    already down in the shadow state
10    RETIRING      MEMBER_ADD of a slot that is down and still retiring (6.9)
11    EXISTS        MEMBER_ADD of a slot that is up or draining in the
                    shadow state, or in the active state of the pool whose
                    range holds it
13    KEY           POOL_KEY with both enables clear
====  ============  ===========================================================

A POOL_KEY is checked for POOL and then for KEY, and for nothing else, so it
is never refused as UNSUPPORTED.

5.4 Execution time
------------------

The execution time is counted from the clock the engine takes the command to
the clock DONE_COUNT increments. The bounds below hold when nothing else is
queued.

==============  ==================================================
Command         Clocks, at most
==============  ==================================================
POOL_SET        16
MEMBER_ADD      32
MEMBER_DRAIN    32
MEMBER_DOWN     32
EPOCH_COMMIT    4 x 2^size_log + 128 (size of the larger of the old
                and new range), or 6 x 2^size_log + 128 when the
                new range does not meet the old one, plus 3 for
                each source mapping that the commit removes
SNAPSHOT        2^SLOT_W + 128
POOL_KEY        16
failed command  16
==============  ==================================================

5.5 Epochs
----------

Every pool has an 8-bit epoch, zero until its first EPOCH_COMMIT. Each commit
makes the shadow descriptor and the shadow member states of that pool active
at once and increments the epoch, modulo 256. Each lookup
reads its pool's active state once, when it is accepted, and is resolved
entirely under that epoch, so it sees its pool wholly before or wholly after a
commit. Per pool, the epochs of decisions never decrease in acceptance order.
Every lookup accepted after DONE_COUNT has counted an EPOCH_COMMIT carries
that commit's epoch or a later one.

A commit that changes the pool's range leaves every slot that has left the
range absent and removes its source mapping (8.1), and the slots of the new
range take part in the pool as their shadow state says. A slot of the new
range that another pool holds only in its shadow state, because that pool's
range moved before it committed, is taken over as absent, and its source
mapping is removed as well. A later commit of the other pool does not bring
it back. After a commit, the pool's tree root is brought up to date
for every slot of its range within the bound of 9.1, whether or not a slot's
load changed. A commit that changes the key settings therefore re-keys the
whole pool (7.4).

6 Lookup processing
===================

6.1 Hashes and fingerprint
--------------------------

The flow key ``K`` is bits 303:0 of the lookup (pool, addresses, ports and
protocol), without the flags. Three cyclic redundancy checks of ``K`` are
formed, each with an initial value of zero, no reflection and no final
inversion, taking the bits of ``K`` from bit 303 down to bit 0. For each bit
``b`` the register is shifted left by one, and the polynomial is added when
the bit shifted out differs from ``b``.

===========  =====  ==================  ======================================
Value        Width  Polynomial          Use
===========  =====  ==================  ======================================
fingerprint  64     0x42F0E1EBA9EA3693  entry tag, sampler seed, ring offset
bucket A     32     0x1EDC6F41          bits BKT_W-1:0 index subtable A
bucket B     32     0x04C11DB7          bits BKT_W-1:0 index subtable B
===========  =====  ==================  ======================================

A Python equivalent of one check is ``for b in bits: top = (crc >> (w - 1)) & 1;
crc = (crc << 1) & mask; crc ^= poly if top ^ b else 0``.

6.2 Latency
-----------

A lookup accepted at clock edge ``n`` (``s_lookup_tvalid`` and
``s_lookup_tready`` both high) has its decision transferred at edge ``n + L``
when ``m_decision_tready`` is high and no older decision is waiting, and later
only because of that backpressure. ``L`` is the same for hits, misses and
every status.

========  ==========
Build     L (clocks)
========  ==========
default   19
minimal   15
layout    19
========  ==========

``s_lookup_tready`` is high when the block is out of reset, the
initialization sweep has ended, its role takes lookups, fewer than 32
accepted lookups are in flight or waiting in the 32-entry decision queue, and
no forced scan slot (6.7, 14.4) falls in the clock. The decision output
register (13) is one place more, so up to 33 decisions can be owed. The role holds the port low in STANDBY,
during the takeover drain and from a demotion on (14.10). With
``m_decision_tready`` held high, SCAN_FORCE at zero, and the block ALONE or
ACTIVE with no walk running, the lookup port never stalls. While a walk runs
it costs at most one lookup slot in ``max(9, WALK_INTVL)`` clocks (14.4).
Lookups never stall for telemetry, commands or the sync link.

6.3 Decision rules
------------------

Each lookup is resolved under the epoch it was tagged with, by the first rule
that applies. The hit of these rules is the entry at the first matching
location in the order of 6.4, as every older operation has left the table.
When a flow is held at more than one location (14.10), its member, marks and
ages are taken from that entry alone, and only that location is rewritten or
deleted.

1. The pool has no active descriptor: status NOPOOL, no member, no table
   change.
2. Hit, and the entry's member lies in the pool's range and is up or draining
   in the lookup's epoch: that member, ``hit=1``, status HIT, unless the pool
   is in flowlet mode in the lookup's epoch and the rules of 6.10 start a new
   flowlet. A RST deletes the entry (``delete=1``). A FIN marks the entry
   closing (``closing=1``). A SYN without FIN clears the closing mark. In a
   pool in normal mode the entry is rewritten when its closing mark changes,
   when its last-seen tick differs from the lookup's tick, or when it carries
   the flowlet mark (6.10). The rewrite stores the lookup's tick and clears
   the flowlet mark.
3. Hit on a member that is down, absent or out of range: a member is selected
   (6.5). The entry is rewritten in place with the new member and the lookup's
   ticks (6.10), ``rehome=1``, and one REHOMED event names the old and new member. A
   RST instead deletes the entry, with no event. The closing mark of the
   rewritten entry follows rule 2 (set by FIN, cleared by SYN without FIN,
   otherwise kept).
4. Miss: a member is selected (6.5). Unless the packet carries FIN or RST, the
   flow is inserted (6.4) with the lookup's ticks (``insert=1``).

Rules 3 and 4 report EMPTY instead, with no member, no table change and no
pending change, when the pool's up count in the lookup's epoch is zero. The
first EMPTY decision of a pool after a decision of that pool with a member, or
after reset, sends one POOL_EMPTY event. When the up count is not zero but the
selection finds no eligible member because every up member is full (6.11),
rules 3 and 4 report LIMIT in the same way: no member, no table change, no
pending change, and a RST deletes nothing. The first LIMIT decision of a pool
after a decision of that pool with a member, or after reset, sends one
POOL_FULL event. The two events keep separate episodes, so a pool can send
both in turn. A decision with a member is a hit whose member is kept or a
selection that gives a member. Every selection (rules 3 and 4 with a
member, and the start of a new flowlet) raises the young generation of the
chosen member's pending count by one (7.2). In the build without the flow
table every lookup takes rule 1 or rule 4 without the insert.

Every operation, lookup or scan op, carries the aging tick and the flowlet tick
as they stand when it is accepted or issued, and uses those two values for
every age it computes and every stamp it writes, however far the ticks move
before it is decided. The lookup's tick and flowlet tick named in these rules
are those values.

6.4 Flow table
--------------

The table holds two subtables, A and B, of 2^BKT_W buckets with four ways.
Bucket A of a lookup indexes subtable A and bucket B indexes subtable B. An
entry holds a valid bit, a closing bit, the 64-bit fingerprint, the member
slot (12 bits), the last-seen tick (8 bits), the flowlet stamp (16 bits) and
the flowlet mark (6.10). An eight-entry stash holds
entries of the same form. A lookup matches a valid entry with an equal
fingerprint among its eight ways and the stash, looked for in the order A
ways 0 to 3, B ways 0 to 3, stash entries 0 to 7.

An insert goes to the bucket with fewer valid ways (subtable A on a tie) at
its lowest free way. When both buckets are full, it goes to the lowest free
stash entry. When the stash is full too, the way of the eight whose entry has
the greatest age, ``(tick - last_seen) mod 256``, is evicted (subtable A before
B, then the lower way, on a tie). The new flow takes its place, and one
EVICTED event names the victim.

Way entries are protected by a SECDED code of 8 check bits over 103 data bits.
The 111-bit code word holds the data in bits 102:0 (tick 7:0, slot 19:8,
fingerprint 83:20, closing 84, valid 85, flowlet stamp 101:86, flowlet mark
102), seven Hamming check bits in bits 109:103 and the overall parity in bit
110. Data bit ``i`` takes the ``(i+1)``-th Hamming
position, counting from 3, that is not a power of two, and check bit ``c``
covers the data bits whose position has bit ``c`` set. The syndrome is the
overall parity error in bit 7 and the Hamming position of the error in bits
6:0. A single-bit error is corrected in flight and counted (ECC_CORR). A way
with an uncorrectable error is treated as empty, so the lookup misses and
selects. It is reported (an ECC_LOST event) and invalidated by the operation
that read it, whether that operation is a scan op or a lookup resolved by rule
2, 3 or 4 (an EMPTY decision included). A NOPOOL lookup changes nothing. It
counts as a lost flow (ECC_LOST, and no longer LIVE) when its stored valid bit
reads one, and otherwise it held no flow and no flow counter changes. A
single-bit or double-bit error sends at most one ECC event per operation,
ECC_LOST before ECC_CORR and otherwise in the match order above. Every read of
a corrected way counts once. A way that an operation rewrites for any reason
is written with corrected data, and a scan op writes back every corrected way
it reads. Stash entries are kept in flip-flops and carry no code, so an ECC
event always names a way.

6.5 Selection
-------------

Selection picks a member that is eligible for new flows, which means up in the
lookup's epoch, not stale and not full in the lookup's epoch copy (6.11).

* P2C policy: the sampler draws its candidates (7.1). The best eligible
  candidate wins (status P2C). If no candidate is eligible, the pool root
  decides.
* Least-loaded policy: the pool root decides.
* The pool root decides by its slot (status ROOT) when the tree holds that
  slot with class 0 (7.3), and the slot lies in the lookup's pool range and is
  up in the lookup's epoch, not stale and not full. The class is the one the tree last
  received for the slot, so it lags a change by the bounds of 9.1. Otherwise,
  and always in a build without the tree, the ring decides.
* Ring (status FALLBACK): the pool's range is taken as a ring, and the first
  slot that is up in the lookup's epoch and not full at or after
  ``base + (fp mod size)`` is chosen, whether or not it is stale. If the ring
  holds no such slot, the decision is EMPTY when the pool's up count is zero
  and LIMIT otherwise.

A full candidate is compared with class 2, like a draining one. Every full
bit that a lookup uses, for its candidates, its root check and both levels of
its ring, is taken from one version of the full maps (6.11).

6.6 Ordering
------------

Lookups, scan ops and sync ops (14.6) take effect as if they were processed
one at a time in acceptance order, each seeing the flow table as left by every
earlier one. The
places where requests meet on one resource are listed below with the outcome.

============================================  ==========================================
Requests                                      Outcome
============================================  ==========================================
same key, any distance                        sequential: the second sees the first's
                                              insert, rehome, delete or closing mark
two new flows in one bucket                   sequential: the second takes the next free way
lookup and scan op on one bucket or stash     sequential in acceptance order
entry
insert found through a newer epoch            the member is checked under the reading
                                              lookup's own epoch (rule 2 or 3)
EPOCH_COMMIT and lookups in flight            each lookup uses the epoch of its acceptance
same key at a flowlet boundary, any distance  sequential: the first starts the flowlet and
                                              rewrites the stamps, and the second sees the
                                              new member and keeps it
tick or flowlet tick moving while a lookup    the lookup uses the ticks of its acceptance
is in flight                                  (6.3)
EPOCH_COMMIT switching flowlet mode with      each lookup uses the mode and gap of its own
lookups in flight                             epoch, and a write under normal mode clears
                                              the flowlet mark (6.10)
POOL_KEY with lookups or records in flight    no effect on them, because POOL_KEY changes
                                              only the shadow key settings
EPOCH_COMMIT changing the key settings with   the sampler forms the keys of each lookup
lookups in flight                             with exactly one key setting, that of the
                                              lookup's epoch (7.3), and the tree root can
                                              mix both settings for a bounded time (7.4)
EPOCH_COMMIT changing the key settings while  each slot of the record is updated wholly
a telemetry record is applied                 with the active settings from before the
                                              commit or wholly with those from after it,
                                              either one
two selections of one slot                    both raise pending, in decision order
selection and retiring record of one slot     a selection by a lookup accepted before the
                                              record is moved to the old generation by
                                              the record, and one accepted in the same
                                              clock or later counts in the new young
                                              generation (7.2)
telemetry record and configuration write of   applied in arrival order
one slot
two telemetry records of one slot, of either  applied in acceptance order, and the second
kind, at any distance                         sees the EWMAs, seed bits, pending
                                              generations and stale mark that the first
                                              left (8.3)
stale sweep step and MEMBER_ADD of one slot   applied in the order the telemetry unit
                                              takes them. A sweep step taken before
                                              the slot reset of MEMBER_ADD is undone
                                              by it, and one taken after it sees the
                                              new stamp, so the slot is not stale
                                              after MEMBER_ADD and its first retiring
                                              record retires one generation (7.2)
candidate reads of one lookup                 never meet (one bank each)
two tree updates on one node                  the later one sees the earlier one's value
selection and removal of one slot one to      each count change takes effect at its own
three clocks apart, or a lookup's and a scan  edge (6.11) and none is lost; changes of one
op's changes of one slot at one edge          slot at one edge are applied together
burst of new flows reaching a limit           a lookup sees the count changes of lookups
                                              accepted at least 11 clocks before it, so
                                              the count can pass the effective limit by
                                              at most 10 (6.11)
EPOCH_COMMIT adding a limited member with     lookups of the old epoch never select it,
lookups in flight                             and lookups of the new epoch see its full
                                              bit, which MEMBER_ADD has set before it ended
slot filled while the ring searches           both ring levels use the full maps of the
                                              lookup's one version, so the ring never
                                              reports LIMIT while a slot of that version
                                              is free
ramp stage change and count change of one     both apply, and the full bits follow the
slot at one edge                              count and the stage of that edge
sync op and lookup or scan op on one bucket   sequential in acceptance order
or stash entry
two DATA records of one location, any         applied in record order, so the location
distance                                      holds the flow state of the later one
walk op and a later change of one of its      the record of the change follows the walk
locations                                     op's record of that location (14.4)
promotion with sync ops in flight             every sync op accepted before the drain
                                              ends is decided before the first lookup
                                              is accepted (14.10)
============================================  ==========================================

6.7 Aging and closing
---------------------

A global 8-bit tick advances every TICK_PERIOD clocks. The scanner walks the
bucket indices in order, from 0 after reset, and issues one scan op in a clock
in which no lookup is accepted, at most one every ``max(SCAN_INTVL, 9)``
clocks. A scan op is issued at the first edge, at least ``max(SCAN_INTVL, 9)``
edges after the previous scan op, at which no lookup is accepted. The floor of
nine clocks lets the count decrements of one scan op (6.11) end before those
of the next begin. A scan op
of index ``i`` covers bucket ``i`` of both subtables and stash entry ``i mod
8``, takes a place in acceptance order like a lookup, and produces no
decision. It invalidates each valid entry it covers that meets one of the
conditions below, checked in this order and counted as shown.

================================================================  ========
Condition                                                         Counter
================================================================  ========
member absent or down in its active and its shadow state (6.9)    PURGED
closing and age at least CLOSE_TMO                                CLOSED
age at least IDLE_TMO, when IDLE_TMO is not zero                  AGED
================================================================  ========

A command that runs while a scan op is in flight may or may not be seen by
that op's PURGED check.

A RST deletion counts as RESET and an eviction as EVICTED. Age is computed
modulo 256, so an entry missed for a whole tick wrap looks young and is kept.
SCAN_PASSES increments once every index has been covered and the last scan op
of the pass has been decided.

With SCAN_FORCE at zero, its reset value, a lookup in every clock leaves the
scanner no slot, and aging, closing and purging stop. SCAN_FORCE bounds that.
Let ``M = max(SCAN_INTVL, SCAN_FORCE, 9)``, so at least eight clocks in nine
are left to lookups. A forced slot falls at edge ``e``
when SCAN_INTVL and SCAN_FORCE are both not zero, the initialization sweep has
ended, and no scan op was issued at the ``M - 1`` edges before ``e``. At a
forced slot ``s_lookup_tready`` is low, whether or not a lookup is offered,
and a scan op is issued. It is low for that one clock only, unless the
decision queue holds it low as well. A write of SCAN_INTVL or SCAN_FORCE takes
effect within four clocks of the edge at which its write response rises, and
forcing starts within four clocks of the end of the initialization sweep.

The figures below follow for a lookup offered at every edge.

==========================  ===================================================
Item                        Bound
==========================  ===================================================
lookup stall rate           exactly one clock in ``M``
scan op spacing             exactly ``M`` clocks
scanner pass                ``2^BKT_W x M`` clocks
retirement (6.9)            SCAN_PASSES advances by two within
                            ``(2 x 2^BKT_W + 1) x M + 2 x L`` clocks of the
                            end of the commit (L of 6.2)
==========================  ===================================================

At full size with ``M = 64`` a pass takes 524,288 clocks (0.91 ms at 575 MHz),
and at the floor ``M = 9`` it takes 73,728 clocks.
A stream of 400 GbE at 72-byte frames (92 bytes on the wire) needs 543.5 M
lookups a second, 94.5% of the clocks at 575 MHz, so it leaves about one clock
in 18.3 idle. Scan ops take those clocks first. A SCAN_FORCE below 19 can
force slots more often than the stream leaves idle, and then costs line rate.

State sync adds three kinds of scan op, listed below with what each removes.
A walk op (14.4) is paced by WALK_INTVL instead of the rules above, and while
a walk waits for room in the record queue no scan op is issued. A walk that
has waited SYNC_TIMEOUT clocks is abandoned (14.4), and while the link is
stuck at most one walk starts for each transfer on ``m_sync`` or host write.
The pass and retirement bounds above therefore grow by at most SYNC_TIMEOUT +
4 clocks for each walk started, when SYNC_TIMEOUT is not zero. Every kind
scrubs corrected ways and invalidates uncorrectable ones, counts in SCAN_OPS
and takes the next index.

=====================================  ======  ======  ====  =========
Scan op                                PURGED  CLOSED  AGED  Stamps
=====================================  ======  ======  ====  =========
normal                                 yes     yes     yes   kept
walk op, SCAN_INTVL not zero           yes     yes     yes   kept
walk op, SCAN_INTVL zero               yes     no      no    kept
restamp pass after promotion (14.10)   yes     no      no    rewritten
at a STANDBY block (14.7)              no      no      no    kept
=====================================  ======  ======  ====  =========

6.8 Flow count invariant
------------------------

The global counters satisfy INSERTED + SYNC_ADDED = LIVE + AGED + CLOSED +
RESET + EVICTED + ECC_LOST + PURGED + SYNC_REMOVED at every clock at which no
operation is in flight. SYNC_ADDED and SYNC_REMOVED count the flows that sync
ops write and remove at a standby (14.6), and stay zero in a block that has
never been STANDBY.

6.9 Retiring slots
------------------

A slot taken down keeps no flows. From the commit that takes it down, its
entries rehome on their next packet, and scan ops remove the rest (PURGED). A
MEMBER_ADD of that slot is refused with RETIRING from the MEMBER_DOWN on,
until SCAN_PASSES has advanced by two since that commit ended, so a replacement server never
receives a flow of the old one. In the build without the flow table a slot
never retires.

6.10 Flowlet mode
-----------------

A pool in flowlet mode keeps each burst of a flow (a flowlet) on one member
and selects a member again once the flow has been idle for longer than the
pool's gap. A path selector can then move long flows without reordering the
packets of a burst, as long as the gap exceeds the largest difference in path
delay. A pool is in flowlet mode in an epoch when its descriptor in that epoch
has a gap (POOL_SET bits 59:52) other than zero, and each lookup uses the mode
and gap of its own epoch. Flowlet mode needs the flow table.

The flowlet tick is a 16-bit count that advances every FLOWLET_TICK_PERIOD
clocks, and stops while that register is zero. A write of FLOWLET_TICK_PERIOD
restarts its period, and a write of zero stops the tick at the edge at which
its write response rises. When the write response of a write of value ``P``, not
zero, rises at edge ``w``, an operation accepted at edge ``n >= w`` carries
the flowlet tick ``(F + floor((n - w) / P)) mod 65536``, where ``F`` is the
flowlet tick that an operation accepted at edge ``w`` carries, until the
next write of the register. FTICK reads the flowlet tick. The flowlet tick is
zero after reset.

Every entry holds a flowlet stamp and a flowlet mark. A write of an entry by a
lookup in a pool in flowlet mode stores the lookup's flowlet tick as the
stamp and sets the mark. Any other write of an entry by a lookup stores the
lookup's flowlet tick and clears the mark. A scan op writes back corrected
entries as they were. The flowlet age of an entry is ``(ftick - stamp) mod
65536`` and its coarse age ``(tick - last_seen) mod 256``, with the lookup's
ticks.

A lookup in a pool in flowlet mode that hits an entry whose member passes rule
2 (in range, up or draining in the lookup's epoch) is resolved by the first
rule below that applies.

1. The packet carries RST: the entry is deleted as in rule 2.
2. The entry has no flowlet mark: the member is kept (``hit=1``, status HIT),
   and the entry is rewritten with both ticks and the mark.
3. The packet carries no FIN, and the flowlet age is greater than the gap or
   the coarse age is at least 2 (a boundary): a member is selected (6.5). When the selection gives a
   member, the lookup starts a new flowlet. The decision has that member,
   ``hit=0``, ``flowlet=1`` and the status of the selection (P2C, ROOT or
   FALLBACK). The entry is rewritten in place with that member, both ticks and
   the mark, and the closing mark follows rule 2. The member's pending count
   is raised, POOL_FLOWLT counts the decision, and no event is sent. The
   member may be the old one.
4. At a boundary whose selection gives EMPTY or LIMIT, the member is kept as
   in rule 5, so a pool drained of every member, or whose members are all
   full, never strands its flows. No POOL_EMPTY or POOL_FULL event is sent,
   and POOL_LIMIT does not count the decision.
5. Otherwise the member is kept (``hit=1``, status HIT). The entry is
   rewritten with both ticks and the mark when its closing mark changes, when
   its last-seen tick differs from the tick, or when its stamp differs from
   the flowlet tick.

In every rewrite the closing mark follows rule 2 of 6.3 (set by FIN, cleared
by SYN without FIN, otherwise kept), and ``closing=1`` is reported for a FIN
whose entry is kept. A FIN therefore never starts a flowlet. A packet with
both FIN and RST is handled as a RST and reports ``closing=0``.

Rule 3 of 6.3 (member down, absent or out of range) applies as in normal mode,
with its REHOMED event, whatever the flowlet age. A draining member keeps a
flowlet in progress and never receives a new one.

With a flowlet tick period ``P`` and a gap ``g``, a packet that follows the
previous packet of its flow by at most ``g x P`` clocks (between acceptance
edges) is always kept, and one that follows it by at least ``(g + 1) x P``
clocks always reaches a boundary (rule 3). Between the two the outcome
depends on the phase of the flowlet tick and is given exactly by the flowlet
age. The coarse-age condition
catches a flow that was idle for a whole wrap of the flowlet tick. It is exact
when TICK_PERIOD lies between ``(g + 1) x P`` and ``32767 x P`` for every pool
in flowlet mode. The block does not check this limit, and outside it a flow
can be kept past a wrap or moved after an idle time shorter than the gap.

A new flowlet neither inserts nor deletes a flow, so the flow count invariant
(6.8) is unchanged. Per-slot counters count the decision in SLOT_DEC and not
in SLOT_NEW.

6.11 Connection limits and slow-start
-------------------------------------

A member added with a connection limit takes no new flow while the table
holds as many flows for it as its effective limit allows. A member added with a
ramp code as well starts at one sixteenth of its limit and doubles it in four
stages, so a new member with an empty queue and late telemetry cannot take
every new flow of its pool. Both settings need the flow table.

Live counts. Every slot has a 17-bit live count, the number of table entries
(ways and stash) whose member is that slot. Each decided lookup makes at most
one increment and one decrement, as listed below. When both name one slot they
cancel, and the count does not change.

==========================================  =====================  =====================
Decision                                    Increment              Decrement
==========================================  =====================  =====================
insert (rule 4)                             new member             evicted flow's member,
                                                                   when it evicts
rehome (rule 3 without RST)                 new member             old member
RST deletion (rule 2, or rule 3 when the    none                   old member
selection gives a member)
new flowlet (6.10 rule 3)                   new member             old member
any other decision                          none                   none
==========================================  =====================  =====================

A scan op decrements the member of every entry it removes as PURGED, CLOSED
or AGED, up to nine entries, one decrement a clock in the location order A
ways 0 to 3, B ways 0 to 3, stash entry. A way invalidated as ECC_LOST names
no member that can be trusted, so no count is decremented, and that member's
count stays one high until it is cleared. A MEMBER_ADD of a slot whose shadow
state is down clears its count, because such a slot has retired (6.9) and no
entry names it. A MEMBER_ADD of an absent slot keeps the count, because
entries made before a range change can still name it. Reset clears every
count.

Effective limit and full bits. A slot holds a limit ``l`` (16 bits, zero for
none) in each configuration copy, and one ramp stage ``k`` from 0 to 4. Its
effective limit in a copy is ``max(1, l >> (4 - k))``, and the slot is full in
that copy when ``l`` is not zero and its live count is at least the effective
limit. The full bits of every slot are kept for both copies, and a lookup
reads those of its epoch parity. A full member keeps its flows and takes hits,
because a hit never checks the limit.

Timing. The count changes of a lookup accepted at edge ``n``, and the full
bits that follow from them, take effect at edge ``n + 20``. The ``j``-th
decrement of a scan op issued at edge ``n`` (``j`` from 0) takes effect at
edge ``n + 20 + j``. Changes of one slot that take effect at one edge are
applied together. A lookup accepted at edge ``m`` uses the full bits as they
stand just after edge ``m + 9`` for every check it makes. It therefore sees
the count changes of lookups accepted up to ``m - 11`` and none of later
ones, and a burst of new flows can take a member past its effective limit.
While the effective limit does not change, selections never raise a live count
above the effective limit plus 10. A lower limit made active by a commit, or a
count that is one high after an ECC loss, is not an overshoot, and the count
then stays where it is until flows leave.

Slow-start. MEMBER_ADD writes the limit and ramp code ``r`` into the shadow
copy (5.2). With ``r`` other than zero and RAMP_PERIOD other than zero it sets
the stage to 0 and arms the ramp, and otherwise it sets the stage to 4. The
slot's full bit in the shadow copy is in force before DONE_COUNT counts the
command, so the first lookup after the commit sees it. The ramp starts at the
commit that makes the slot up, which stamps it with the ramp time of an edge
between the start of the commit and the edge at which DONE_COUNT counts it.
The ramp time is a 16-bit count that advances every RAMP_PERIOD clocks and is
zero after reset. A write of RAMP_PERIOD restarts its period at the edge at
which its write response rises, by the rule that 6.10 gives for
FLOWLET_TICK_PERIOD, and a write of zero stops the ramp time. The stage due at
ramp time ``T`` is ``min(4, ((T - stamp) mod 65536) >> (r - 1))``, so the
stage rises by one every ``2^(r-1)`` ramp units and the ramp lasts ``4 x
2^(r-1)`` units. With RAMP_PERIOD at zero the stage due is 4.

A walker steps the stages. Its index is zero after reset and advances by one
slot every clock, modulo 2^SLOT_W. While any slot is ramping it reads the
state of the slot at its index and, for a ramping slot, sets the stage due,
recomputes both full bits with the current count, and ends the ramp when the
stage reaches 4. A stage change therefore takes effect at one edge from the
edge at which it becomes due to ``2^SLOT_W + 8`` edges after it, and lookups
see it by the rule of the timing paragraph. At full size the walker delays a
stage by at most 4,104 clocks (7.1 us at 575 MHz).

The limit and ramp code of a slot follow its configuration copies like its
weight. MEMBER_DRAIN, MEMBER_DOWN and a range change keep them. A new
MEMBER_ADD replaces them and starts a new ramp at the next commit.

Window. CONN_SELECT names a slot. CONN_COUNT reads its live count, CONN_LIMIT
its effective limits of both copies, and CONN_STATE its stage, ramp flags and
full bits (4.2).

Invariants. The sum of the live counts equals LIVE at every edge at which no
operation is in flight, no count change is pending and no entry has been lost
to an uncorrectable error since the counts were last equal. A member never
takes a new flow while its live count, as the lookup sees it by the timing
rule above, is at or above its effective limit.

In a build without the flow table there are no live counts, MEMBER_ADD refuses
a limit or ramp code (UNSUPPORTED), and the registers of the window read zero.

7 Member state and selection
============================

7.1 Sampler
-----------

A pool's up members of one epoch are kept as eight lists, one per bank, where
slot ``s`` belongs to bank ``s mod 8``. Each list holds its bank's up members
of the pool's range in ascending slot order, because every commit rebuilds the
lists of the new copy by walking the range upward. ``n_j`` is the length of
bank ``j``'s list. The sampler is seeded by a 64-bit seed ``s``, which is the
fingerprint ``fp`` in a pool in normal mode. In a pool in flowlet mode it is
``fp XOR {ftick[4:0], ftick[15:5], ftick, ftick, ftick}`` for every selection
of the pool (new flow, rehome and new flowlet alike), with the lookup's
flowlet tick, so successive flowlets of one flow draw other candidates. The
ring offset of 6.5 always uses ``fp``.

1. The bank order is row ``p = s[63:59]`` of the table below.
2. The candidate banks are the first ``min(d, k)`` banks in that order whose
   list is not empty, where ``k`` is the number of such banks.
3. Candidate ``i`` (counted from 0 in that order) takes entry ``(seed_i x n) >>
   16`` of its bank's list, where ``n`` is the list length and ``seed_i`` is
   bits 15:0 of the 64-bit ``s`` rotated right by ``8 x i`` bits, that is
   ``((s >> 8i) | (s << (64 - 8i)))[15:0]``.

The 32 bank orders are listed below.

== ========  == ========  == ========  == ========
p  order     p  order     p  order     p  order
== ========  == ========  == ========  == ========
0  01234567  8  13456702  16 26701345  24 47012356
1  20134567  9  41235670  17 72345601  25 65701234
2  03456712  10 15670234  18 34567012  26 57012346
3  40123567  11 61234570  19 53467012  27 76012345
4  05671234  12 17023456  20 36701245  28 16702345
5  60123457  13 32456701  21 73456012  29 34567012
6  07123456  14 24567013  22 45670123  30 52346701
7  21345670  15 52346701  23 64570123  31 70123456
== ========  == ========  == ========  == ========

The candidates of a lookup therefore depend only on its fingerprint, the up
members of its epoch and, in flowlet mode, its flowlet tick, so a replay of
the same commands and lookups with the same timing draws the same candidates.

7.2 Pending count
-----------------

The pending count of a slot holds the new flows it was given that its
telemetry may not show yet. It is kept as two generations. The young
generation counts the selections of the slot since its last retiring record,
and the old generation holds the count that was young when that record was
accepted. Each generation is eight bits and saturates at 255. Where a key
uses ``pend``, it is ``min(255, young + old)``.

A retiring record is an accepted record whose kind shows the flows just sent
to the slot. That is a depth record when the key of the slot's pool holds
depth, and an ECN record when the key holds ECN alone (8.3). A mark rate does
not show new flows, so in a pool keyed on both only depth records retire, and
a selection stays in the key until depth records can show it. Each slot
also holds a pending-clear flag. The stale mark sets it (8.2), and MEMBER_ADD,
reset and every retiring record clear it.

The generations change only as listed below.

=========================================  ========================  ==========
Event                                      young                     old
=========================================  ========================  ==========
selection of the slot (6.3)                ``min(255, young + 1)``   unchanged
retiring record, pending-clear flag clear  0                         young
retiring record, pending-clear flag set    0                         0
MEMBER_ADD of the slot (5.2)               0                         0
reset                                      0                         0
=========================================  ========================  ==========

Selections and retiring records are ordered by the acceptance edges of their
lookups and records. A selection by a lookup accepted at the same edge as a
retiring record, or later, is counted in the young generation that the record
opens. A selection by a lookup accepted earlier is in the generation that the
record moves to old. A retiring record therefore removes only the selections
made before the previous retiring record of the slot. It follows that
``pend`` equals the number of selections of the slot by lookups accepted at
or after its second most recent retiring record, saturated at 255, where a
MEMBER_ADD, a reset or a retiring record that finds the pending-clear flag set
counts as two records at once. With fewer than two retiring records since
then, every selection since then counts.

Two retiring records of one slot in quick succession each retire a
generation. With such records accepted at edges ``t1`` and ``t2``, and none
between, ``old`` holds the selections of lookups accepted from ``t1`` to
``t2 - 1`` and ``young`` those from ``t2`` on. Every earlier selection is
gone. Because the telemetry port accepts at most one record every four
clocks, ``t2`` is at least ``t1 + 4``.

Whether a record retires is decided for each slot it is applied to, by the
active key settings of that slot's pool, and a retiring record changes the generations
whatever the slot's state. The first retiring record after a stale mark
clears both generations, as MEMBER_ADD does. It normally re-seeds its EWMA as
well (8.3), and the re-seeded value already shows nearly all of the decisions
that the slot took while it was stale. A record that does not retire, a record
dropped for its kind or as old or unmapped, the stale mark, MEMBER_DRAIN,
MEMBER_DOWN and EPOCH_COMMIT leave both generations as they are.

A record carries no sample time, so the rule cannot tell which selections its
value already shows. ``pend`` covers every selection that the value does not
show only when the period of the slot's retiring records is at least the
delay of its telemetry. With a shorter period a record can remove selections
that are newer than its value.

7.3 Keys and classes
--------------------

Candidates and tree nodes are compared as ``{class, key, slot}``, and the
lowest value wins, so ties on key go to the lower slot.

=====  ==========================================
Class  Meaning
=====  ==========================================
0      up in the epoch and not stale (eligible)
1      up in the epoch and stale
2      draining, down, absent, outside any pool, or full (6.11)
=====  ==========================================

The load ``C`` of a slot combines its published depth load ``L`` (8.1) and
its published ECN load ``E`` (8.3) under the key settings of its pool (5.2).
The ECN term and ``C`` are formed as below, with ``g`` the gain:

* ``ecn_term = min(65535, (E x 2^g) >> 8)``,
* ``C = min(65535, (depth enable ? L : 0) + (ECN enable ? ecn_term : 0))``.

A gain of 8 adds ``E`` as it is, and each step of ``g`` doubles or halves it.
``pend`` is the saturated sum of the slot's two pending generations (7.2). The
keys are listed below, each saturated to 16 bits before weighting. The tree
key shifts the sum, not each generation.

=======================  ==============================================
Key                      Value
=======================  ==============================================
sampler                  C + (pend << PEND_SHIFT)
tree, least-loaded pool  C + (pend >> TPEND_SHIFT)
tree, P2C pool           C
=======================  ==============================================

The sampler forms ``C`` with the key settings of the lookup's epoch, which the
lookup carries from its acceptance. The tree feeder forms it with the pool's
active key settings when it sends the slot's update (7.4). Every term is
non-negative, so saturating ``C`` and then the key gives exactly the sum of
the enabled loads and the pending term saturated once, which is how the
sampler forms its key.

In a weighted pool a key ``k`` becomes ``(k x R[w]) >> 16``, where ``w`` is the
slot's weight in the epoch and ``R[w] = floor(65536 / w)``.

7.4 Tree
--------

Each pool of size ``2^k`` at base ``b`` is one subtree, and its root holds the
lowest ``{class, key, slot}`` over slots ``b`` to ``b + 2^k - 1`` under the
pool's active epoch.

A slot is queued for a tree update by every in-key record of the slot (8.3),
by every command that writes its state, and by a selection only when the
selection changes ``pend >> TPEND_SHIFT``. A slot that is queued again
before its update has been sent is updated once.

A write of TPEND_SHIFT queues no slot. Each slot's tree key takes the new
shift at the slot's next update, so until then a root can compare keys formed
under the old and the new shift. A commit updates every slot of its new range
(5.5), which brings the whole pool to the new shift.

A commit that changes the key settings re-keys the whole pool in the same way,
one slot update at a time. Until the last of them has reached the root, the
root can compare keys formed under the old and the new settings. A
least-loaded lookup in that time still takes its member by the rules of 6.5,
because the class of a slot does not depend on its key, but that member need
not be the lowest under either setting. Once the commit has ended, every root
is its pool's eligible argmin of the new key within the tree root bound of
9.1, counted from the later of the edge at which DONE_COUNT counts the commit
and the last change of any other slot state.

8 Telemetry
===========

8.1 Records
-----------

A source maps to up to four slots (MEMBER_ADD with a source). The mapping of
a slot is removed by MEMBER_DOWN and by every EPOCH_COMMIT that leaves the slot
absent, which happens when the slot leaves the pool's range or is taken over
from the shadow state of another pool (5.5). The source can
then serve a new slot, so a server can be moved to new slots under the same
source once the commit that moves its pool has ended. A removal takes effect
before DONE_COUNT counts its command. A record accepted after that never
updates the slot, and a record accepted while the command runs may or may not
update it. Each record is applied either to the old mapping or to the new one,
never to a mix of both.

A record of kind 2 or 3 is dropped before any other check, whatever its
source, and counted in TEL_KIND (10.1). It changes no sequence state and no
other counter. A record from a source that maps no slot is dropped
(TEL_UNMAPPED). A record whose sequence is not newer than the last accepted
one of its source and kind, by 16-bit serial-number comparison (``(seq -
last) mod 65536`` in 1 to 32,767), is dropped (TEL_OLD). The first record of
each kind after any change of a source's mapping is accepted (8.3). Accepted
records are counted (TEL_ACCEPT) and applied to every mapped slot in turn. A
depth record is applied in the steps below, and an ECN record in those of
8.3.

1. The sample is ``min(65535, depth >> TEL_SCALE)``.
2. The slot's depth EWMA, a 24-bit value with 8 fraction bits, becomes
   ``sample << 8`` when the slot's depth seed bit is set (8.3), and otherwise
   moves by ``((sample << 8) - ewma) >>> alpha`` (arithmetic shift) with the
   alpha of its pool's active descriptor. Hysteresis and the stale limit are
   also taken from the active descriptor.
3. The published depth load ``L`` becomes ``ewma >> 8`` when it was re-seeded
   in step 2, or when ``|(ewma >> 8) - L|`` is at least ``2^hyst``, and
   otherwise stays.
4. The depth seed bit clears, and the record has the effects that 8.3 gives
   for a depth record under the key of the slot's pool.

A slot whose pool has no active descriptor takes alpha and hyst as zero and
has the reset key settings of 5.2.

``s_tel_tready`` is low during reset and initialization. The port accepts at
most one record every four clocks, whatever its fan-out and the mix of kinds,
and sustains that rate when no stale limit is set. A stale sweep step or a
slot reset from a command can hold the next record off for a few clocks.

8.2 Stale marks
---------------

Time is counted in units of 64 clocks from reset. MEMBER_ADD stamps the slot
and clears its stale mark. Every in-key record (8.3) stamps the slot as well,
and nothing else does.
A sweep visits one slot every STALE_RATE clocks, in slot order, and marks the
slot stale when its pool's stale limit is not zero and more than that many
units have passed since its stamp. The sweep runs only while the active
descriptor of some pool has a nonzero stale limit, and a visit can be held off
for a few clocks while a record or a slot reset is applied. A stale limit must
stay below 32,768 units, and a slot must be visited before 65,536 units have
passed since its stamp, so ``2^SLOT_W x STALE_RATE`` must be below
``(65536 - limit) x 64`` clocks.

A visit marks only a slot that is not stale yet, and the visit that marks it
also sets both of its seed bits and its pending-clear flag. The next record
of each kind then re-seeds that kind's EWMA (8.3), and the next retiring
record clears both pending generations (7.2). Because only in-key records
stamp a slot, a slot of a pool keyed on ECN alone whose source sends only
depth records is marked stale, and so is a slot of a pool keyed on depth
alone whose source sends only ECN records.

A mark is cleared only by an in-key record of the slot (8.3), by MEMBER_ADD
and by reset. A commit that changes the pool's stale limit or key settings
clears no mark. Visits after the commit mark the slot under the new limit,
and a visit may keep or clear a mark that the new limit does not call for. A slot
marked under an old limit can therefore stay stale under a larger limit, or a
limit of zero, until its next in-key record.

8.3 ECN records
---------------

An ECN record carries the fraction of packets that its source marked with
ECN on the path to the member, so a pool can key on congestion that the
member's own queue does not show. The source is typically the member's NIC
or the switch in front of it, and it sends ECN records under the same source
number as the member's depth records.

Each source entry holds a last sequence number and a valid bit for each
kind, because the depth and the ECN records of one source can come from two
devices whose sequence numbers are unrelated. A record is compared (8.1) only
with the last sequence number of its own kind, and only while that kind's
valid bit is set. MEMBER_ADD with the source, and the removal of the source's
mapping by MEMBER_DOWN or EPOCH_COMMIT, clear both valid bits. An accepted
record sets the valid bit and the last sequence number of its own kind and
leaves those of the other kind as they are.

Beside its depth EWMA and ``L``, each slot holds an ECN EWMA (24 bits with 8
fraction bits), a published ECN load ``E`` (16 bits), a seed bit for each
kind and the pending-clear flag of 7.2. MEMBER_ADD and the stale mark
(8.2) set both seed bits. The next accepted record of each kind re-seeds that
kind's EWMA with its sample and clears its seed bit, so a slot that returns
from silence keeps no old value of either kind. An accepted ECN record is
applied to every mapped slot in turn, in the steps below.

1. The sample is the rate, with no shift by TEL_SCALE.
2. The ECN EWMA becomes ``sample << 8`` when the ECN seed bit is set, and
   otherwise moves by ``((sample << 8) - ewma) >>> ecn_alpha``.
3. ``E`` becomes ``ewma >> 8`` when it was re-seeded in step 2, or when
   ``|(ewma >> 8) - E|`` is at least ``2^ecn_hyst``, and otherwise stays.
4. The ECN seed bit clears, and the record has the effects of the table
   below for an ECN record under the key of the slot's pool.

The values of ecn_alpha and ecn_hyst are those of the active key settings of
the slot's pool.

A record is in key for a slot when the active key settings of the slot's pool
enable its kind. Each slot of a record's fan-out is judged by its own pool.
An in-key record clears the slot's stale mark, stamps its report time (8.2)
and queues the slot for a tree update (7.4). A record out of key changes only
the EWMA, the published load and the seed bit of its own kind, so a pool whose
key is switched later starts from a current value of both kinds. A record
retires pending generations (7.2) only when it is in key, and an ECN record
only in a pool keyed on ECN alone. The outcomes are listed below.

=======  ==============  ======  =======
Kind     Pool key        In key  Retires
=======  ==============  ======  =======
depth    depth alone     yes     yes
depth    depth and ECN   yes     yes
depth    ECN alone       no      no
ECN      depth alone     no      no
ECN      depth and ECN   yes     no
ECN      ECN alone       yes     yes
=======  ==============  ======  =======

Records of either kind on one slot are applied in acceptance order, and each
sees what the one before it left (6.6).

9 Visibility
============

9.1 Bounds
----------

The bounds below say when a state change is seen. A model treats a value as
uncertain between the lower and the upper bound.

==============================  =======================================================
Change                          Seen
==============================  =======================================================
selection at acceptance edge n  by the sampler of lookups accepted at n + 12 or later,
                                and never of lookups accepted at n or earlier
telemetry record accepted at t  depth load or ECN load, and the pending generations
                                that the record retires or clears, of each mapped
                                slot by the sampler of lookups accepted at t + 40 or
                                later, for records of either kind
record out of key (8.3)         changes no decision while the pool's key settings,
                                active and in the epochs of lookups in flight, stay
                                those it was applied under
stale mark                      set at a sweep visit, seen by the sampler 8 clocks
                                later
EPOCH_COMMIT                    see 5.5
count change of a lookup        by lookups accepted at n + 11 or later, and by none
accepted at edge n              accepted earlier (6.11)
ramp stage due at edge t        in effect at one edge from t to t + 2^SLOT_W + 8,
                                then seen as a count change is (6.11)
full bit in the tree            a slot that becomes full or not full is queued for
                                a tree update like a state change (7.4)
tree root                       after the last change of any slot state, every root is
                                exact within 2 x 2^SLOT_W + 256 clocks
single change                   a change of one slot's tree key with no other slot
                                pending reaches the root within 96 clocks of the
                                bank update
single record                   a record accepted at t that changes the tree key of
                                the one slot its source maps reaches the root for
                                lookups accepted at t + 2 x SLOT_W + 32 - L or later
                                (L of 6.2), and for none accepted earlier. This
                                holds when the key's pending term is zero and no
                                other tree update is queued (7.4) until the root
                                changes. An ECN record counts as such a record in a
                                pool whose key holds ECN.
==============================  =======================================================

The ``2 x SLOT_W`` term of the single-record row comes from the tree, which
takes two stages per level and passes every update through all ``SLOT_W``
levels, whatever the size of its pool. The record therefore reaches lookups
accepted at t + 37 in the default build and at t + 29 in the layout build.

10 Counters
===========

10.1 Global counters
--------------------

Global counters are 32 bits, saturating, and live. They are listed below by
index.

=====  ==============  ===================================================
Index  Name            Counts
=====  ==============  ===================================================
0      INSERTED        flows written as new entries
1      LIVE            valid entries (inserted minus removed)
2      AGED            entries removed for idleness
3      CLOSED          closing entries removed
4      RESET           entries deleted by RST
5      EVICTED         entries evicted
6      ECC_LOST        entries lost to uncorrectable errors
7      ECC_CORR        corrected reads
8      PURGED          entries of retired slots removed
9      TEL_ACCEPT      accepted telemetry records
10     TEL_OLD         records dropped as old
11     TEL_UNMAPPED    records dropped as unmapped
12     EVENT_DROP      events dropped because the event queue or the queue
                       of the sync unit was full (14.8)
13     LOOKUPS         accepted lookups
14     DECISIONS       decisions transferred
15     SCAN_OPS        scan ops decided
=====  ==============  ===================================================

TEL_ACCEPT, TEL_OLD and TEL_UNMAPPED count records of kinds 0 and 1 only.
Records of kind 2 or 3 are counted in TEL_KIND (4.1), which is 32 bits,
saturating and live like the global counters and is cleared only by reset.
TEL_KIND is not a GCNT index, and CNT_SELECT does not reach it.

10.2 Snapshot counters
----------------------

Per-slot and per-pool counters are 32 bits and saturating. They count into the
active bank. SNAPSHOT clears the frozen bank, then swaps the two banks at one
clock edge, and increments SNAP_COUNT. CNT_SELECT bits 15:12 choose a group
and bits 11:0 an index, and CNT_DATA returns that counter of the frozen bank.
A group above 9 or an index past the size of its group reads zero. A decision
is counted in the interval in which it is decided, so the frozen bank holds
every decision made before the swap. The groups are listed below.

=====  ===========  ======  ====================================
Group  Name         Index   Counts decisions with
=====  ===========  ======  ====================================
0      SLOT_DEC     slot    that member (HIT, P2C, ROOT, FALLBACK)
1      SLOT_NEW     slot    ``insert=1`` for that member
2      POOL_LOOKUP  pool    any status
3      POOL_HIT     pool    ``hit=1``
4      POOL_NEW     pool    ``insert=1``
5      POOL_REHOME  pool    ``rehome=1``
6      POOL_FALLBK  pool    status FALLBACK
7      POOL_EMPTY   pool    status EMPTY
8      POOL_FLOWLT  pool    ``flowlet=1``
9      POOL_LIMIT   pool    status LIMIT
=====  ===========  ======  ====================================

The event queue holds 32 events and takes up to two per clock. When it is
full, events are dropped and counted (EVENT_DROP), and lookups never wait.

11 Reset and initialization
===========================

``rst`` is synchronous and must be held for at least one clock. It clears
every register, the command queue, the streams in flight and all counters.
While ``rst`` is high every ready and valid output of the block is low. After
``rst`` falls an initialization sweep writes every RAM row that matters, which
takes at most 2^max(BKT_W, SLOT_W) + 64 clocks. STATUS.INIT_DONE is zero during
the sweep, ``s_lookup_tready``, ``s_tel_tready`` and ``s_sync_tready`` stay
low, ``m_sync_tvalid`` stays low, and queued commands wait. The AXI4-Lite port is served from the first clock after
``rst`` falls. After the sweep no pool is active, every slot is absent with
both loads, both EWMAs, both pending generations and the live count zero,
both seed bits set, the pending-clear flag clear, no limit and stage 4, every
pool's key settings hold their reset values (5.2), no source has a valid
sequence number of either kind, the table and stash are empty, the ramp time
is zero, and every register holds its reset value, so the block is ALONE.
A reset in mid-traffic drops every lookup, record, command and event in
flight, and the host must configure the block again.

A reset of one block of an active-standby pair leaves the other block
running. The pair recovers as 14.14 describes.

12 Observation points
=====================

The power test counts three enables by hierarchical name, and prints two more
of the connection limits and three of the state sync. Each is high in a clock
in which its unit does work.

================================  ==========================================
Signal                            High when
================================  ==========================================
u_p2c.sample_start                the sampler starts a lookup that needs
                                  selection
g_tree.u_ttree.update_accept      the tree accepts an update
g_ftab.u_ftab.way_write_any       any flow-table way is written
g_conn.u_conn.count_write_any     any live count is written
g_conn.u_conn.walker_active       the ramp walker reads or writes a slot
u_sync.g_ftab.u_queue.enqueue     the record queue takes an operation's
                                  records into its lanes and mask FIFO
u_sync.sent                       a record is transferred on ``m_sync``
u_sync.sop_push                   a received DATA record becomes a sync op
================================  ==========================================

13 Port timing
==============

Every port is timed at a period of 1.739 ns (575 MHz) against a neighbouring
block whose registers are clocked from the same clock tree as those of
Stilton-LB. A budget therefore counts from the clock edge at the registers,
not from the edge at the ``clk`` port. The budgets below are those the block
is synthesized and laid out against.

=====================  ================================================
Item                   Budget
=====================  ================================================
input arrival          at most 0.348 ns (20% of the period) after the
                       clock edge at the registers, and at least
                       0.020 ns after it
output required        0.348 ns before the next edge at the registers
                       at most, and held 0.020 ns after the edge
input drive            a BUFx2 cell of the library
output load            2 fF
clock uncertainty      0.030 ns
=====================  ================================================

The constraints place the clock edge at the registers at the insertion delay
of the clock tree at each corner, given below, and model it with the virtual
clocks listed there. The layout must build a tree whose registers lie around
these figures (Stilton-LB Layout and Sign-off gives the tree of each run). One
constraint file serves both corners, so a port can be given only one of the
two insertion delays. An input is closest to its limit in setup at WC and is
timed against the WC figure. An output leaves a register and is closest to
its limit in hold at BC, so it is timed against the BC figure.

=========  ============  ===============  ======
Ports      Clock         Insertion delay  Corner
=========  ============  ===============  ======
inputs     ``clk_in``    0.520 ns         WC
outputs    ``clk_out``   0.320 ns         BC
=========  ============  ===============  ======

The sign-off also times every port at each corner with both virtual clocks at
the insertion delay of that corner (Stilton-LB Layout and Sign-off, section
2).

``rst`` is a data input with the same budget and is timed like the others.
Its net reaches every control register, so synthesis leaves its buffering to
placement.

``m_decision_tdata``, ``m_event_tdata`` and ``m_sync_tdata`` are driven
straight from output registers. ``m_decision_tvalid``, ``m_event_tvalid`` and
``m_sync_tvalid`` are the valid bits of those registers, held low while
``rst`` is high (section 11). The event output register is one of the 32
places of the event queue.

14 State sync
=============

14.1 Roles
----------

Two blocks, each on its own DPU, can run as a pair. The active block takes
the lookups and sends every change of flow state in its table to the standby,
which applies it to its own table and so keeps a replica. When the active
fails, the host promotes the standby, and the flows keep their members. The
flow state of a location (a way or a stash entry) is its valid bit, closing
mark, fingerprint and member. Stamps and the flowlet mark are not sent,
because a stamp moves on nearly every hit after a tick. Configuration,
telemetry, pending counts, counters and events are not replicated, so the host
writes every command and register to both blocks and telemetry reaches both.
State sync needs the flow table.

The role of a block is held in SYNC_ROLE. The roles are listed below.

=======  =====  ===============================================================
Role     Value  Behaviour
=======  =====  ===============================================================
ALONE    0      takes lookups, sends nothing and discards every record (reset
                value)
ACTIVE   1      takes lookups, sends its changes, walks and heartbeats, and
                takes STATUS records
STANDBY  2      holds ``s_lookup_tready`` low, applies the active's records
                and sends STATUS records
=======  =====  ===============================================================

A write of 3, or of ACTIVE or STANDBY in a build without the flow table, is
refused. The role is then unchanged and SYNC_STATUS.ROLE_REFUSED is set until
the next write that is taken. Every write that is taken clears ROLE_REFUSED
and REFUSED (14.5), and every write, taken or refused, clears STALLED (14.4).
A write of the role that the block already has changes nothing else, except
that a write of STANDBY at a STANDBY block starts it again in OUT_OF_SYNC
(14.9). A write made during the initialization sweep
takes effect, and the sync ports start work when the sweep ends. Telemetry
and commands work in every role.

A record accepted on ``s_sync`` before the write data handshake of a
SYNC_ROLE write is handled under the old role, one accepted from the edge at
which the write response rises under the new role, and one accepted between
the two under either.

14.2 Records
------------

``m_sync`` and ``s_sync`` carry one 192-bit record per transfer. ``m_sync``
of each block is connected to ``s_sync`` of the other through a transport
that lies outside the block. The transport must deliver records in order,
and it may lose or corrupt them. The active sends DATA, WALK_START, WALK_END
and HEARTBEAT records, and the standby sends only STATUS records. The fields
that every kind carries are listed below.

=======  ========  ============================================================
Bits     Field     Description
=======  ========  ============================================================
3:0      kind      1 DATA, 2 WALK_START, 3 WALK_END, 4 HEARTBEAT, 5 STATUS,
                   other values unknown
5:4      state     protocol state of the sender as the record leaves (14.9)
7:6      reserved  zero when sent, ignored when received
23:8     seq       records of the active: sequence number. STATUS: sequence
                   number of the last record the standby accepted
31:24    gen       records of the active: generation of the current or last
                   walk (0 before any walk). STATUS: generation of the standby
175:128  reserved  zero when sent, ignored when received
191:176  crc       CRC-16 of bits 175:0
=======  ========  ============================================================

Bits 127:32 depend on the kind, as listed below.

=======  =========  ===========  ==============================================
Bits     Field      Kinds        Description
=======  =========  ===========  ==============================================
32       loc_stash  DATA         the location is a stash entry
33       loc_sub    DATA         the location is in subtable B
35:34    loc_way    DATA         way within the bucket
48:36    loc_index  DATA         bucket index, or stash entry number (0 to 7)
49       valid      DATA         the location holds a flow
50       closing    DATA         closing mark
62:51    member     DATA         member slot
63       reserved   DATA         zero when sent, ignored when received
127:64   fp         DATA         fingerprint
63:32    geom       other kinds  geometry word of the sender
127:64   reserved   other kinds  zero when sent, ignored when received
=======  =========  ===========  ==============================================

A DATA record of a stash entry carries zero in loc_sub and loc_way, and one
with valid clear carries zero in closing, member and fp. The geometry word is
the BUILD value (4.2) with bits 31:28 set to the protocol version, 1. It is
0x180D0C0F in the default build and 0x1809080F in the layout build.

The CRC has the polynomial 0x1021 and the initial value 0xFFFF, with no
reflection and no final inversion. It takes bits 175 down to 0 of the record
by the rule of 6.1, which makes it CRC-16/IBM-3740 over the 22 bytes of bits
175:0, most significant byte first. A Python equivalent is ``crc = 0xFFFF;
for i in range(175, -1, -1): top = crc >> 15; crc = (crc << 1) & 0xFFFF;
crc ^= 0x1021 if top ^ ((body >> i) & 1) else 0``. A HEARTBEAT of the default
build with state 0, seq 1 and gen 0 has bits 175:0 equal to
0x180D0C0F00000104 and the CRC 0x4B7F.

Each record that an ACTIVE block sends carries a sequence number one above
that of the record it sent before, modulo 2^16, except for the skip after a
drop (14.3). SYNC_SEQ.SENT holds the last one sent. It is zero after reset,
so the first record carries 1, and it keeps its value across role writes.
STATUS records take no sequence number.

14.3 Record queue
-----------------

At the selector's write-back, each operation decided at an ACTIVE block
queues one DATA record for every location whose flow state it changes,
carrying the flow state that the operation leaves there. The records that
each kind of operation can queue are listed below.

=============================================  ================================
Operation                                      Records
=============================================  ================================
lookup that inserts, with or without eviction  1, the location written
lookup that rehomes, or starts a flowlet on    1
another member
RST deletion                                   1
FIN or SYN that changes the closing mark       1
rewrite of the stamps or flowlet mark only     none
invalidation of a way lost to an               1 for each such way whose
uncorrectable error, by a lookup or scan op    stored valid bit reads one
scan op deletion (PURGED, CLOSED, AGED)        1 for each entry deleted
scrub of a corrected way                       none
walk op (14.4)                                 9, every location it covers
=============================================  ================================

An operation therefore queues at most nine records, at most one in each
lane. The queue has nine lanes, one for each of ways 0 to 3 of subtable A,
ways 0 to 3 of subtable B and the stash, and each lane holds 64 records. A
mask FIFO of 64 places holds the lanes and walk markers of each operation
that queues a record. The records of an operation enter in one clock. They
leave one per transfer on ``m_sync``, in operation order, and the records of
one operation in the lane order A ways 0 to 3, B ways 0 to 3, stash. A
WALK_START leaves before the records of the first op of its walk, and a
WALK_END after those of the last op.

Up to six records that have left their lanes wait in the output stages, the
offered record included, and the operation whose records are being read
waits in a register beside the mask FIFO. They take no place in a lane or in
the mask FIFO, so a lane can hold 70 records in all, and 65 operations can
still have records to read, before a drop.

When the records of an operation do not all fit, because a lane that it
needs or the mask FIFO is full, all of them are dropped and counted in
SYNC_DROPPED. The walk that is running is abandoned, and the active goes to
OUT_OF_SYNC. The first record offered on ``m_sync`` after the drop, whichever
operation queued it, carries a sequence number two above that of the record
before it, so the standby sees a gap. A record that is already offered when
the drop occurs keeps its number and leaves first. One number is skipped
however many operations are dropped before a record is offered. The lookup
path never waits for the link.

When SYNC_HB clocks have passed without a transfer on ``m_sync`` and the
queue is empty, the active offers a HEARTBEAT within four clocks, so the
standby sees a loss on a quiet link within a bounded time. SYNC_HB at zero
sends no heartbeat.

14.4 Walks
----------

A walk copies the flow state of every location to the standby. An ACTIVE
block starts a walk on a write of SYNC_CTRL.WALK, which abandons any walk
that is running, and on a STATUS record that asks for one (14.9). Each new
walk increments the generation ``g`` modulo 256. The next scan op that the
scanner issues is the first walk op, and the walk ends with the 2^BKT_W-th
walk op, so it covers every bucket index of both subtables and every stash
entry. A walk op reads and merges its locations like any scan op and queues
all nine of them with the flow state that it leaves there. WALK_START(g)
leaves ahead of the records of the first walk op and WALK_END(g) after those
of the last one. Records leave in operation order, so every location is sent
after WALK_START(g) and before the record of any later change of it.

While a walk runs, the scanner is paced by ``W = max(9, WALK_INTVL)``
instead of SCAN_INTVL and SCAN_FORCE. A walk op is issued at the first edge,
at least ``W`` edges after the previous scan op, at which no lookup is
accepted and the queue gate is open. A forced slot falls at edge ``e`` when a
walk runs, the gate is open, and no scan op was issued at the ``W - 1`` edges
before ``e``. At a forced slot ``s_lookup_tready`` is low and a walk op is
issued, as in 6.7. The gate is open while every lane and the mask FIFO have
at least 25 free places, which is room for the nine records of the walk op
and for the most that the operations in flight can add. A walk therefore
never overflows the queue, and it advances at the rate that the link leaves
free. While the gate is closed no scan op is issued, forced or not. A forced
slot is decided one clock ahead, and it falls only when every lane and the
mask FIFO had at least 26 free places at the clock before ``e``, so that the
gate is still open at ``e`` and the slot always carries its walk op. Walk ops
age and close only when SCAN_INTVL is not zero (6.7). When the walk ends,
the scanner goes back to SCAN_INTVL and SCAN_FORCE.

WALK_INTVL can be written while a walk runs, and the write takes effect as
4.2 gives. Let ``E`` be the edge at which its write response rises. A walk
op or forced slot at edge ``E + 4`` or later follows the new ``W``, counted
from the previous scan op even when that op was issued before the write. At
edges ``E + 1`` to ``E + 3`` it follows either the old or the new ``W``.
After a decrease an op can therefore come before the old spacing has passed,
and after an increase the op that was due can still come at the old spacing.

A walk takes ``2^BKT_W x W`` clocks when the link has room, which is 73,728
clocks at full size and 4,608 in the layout build with ``W`` at 9. Its cost
in lookup slots is given in 6.2.

A walk is abandoned by a drop (14.3) or a stall, and replaced by a new walk
(14.9). Walk ops issued before that still queue their records, which then
leave as DATA records outside any walk. A WALK_START or WALK_END of an
abandoned or replaced walk that has not left the queue is not sent and takes
no sequence number. SYNC_STATUS.WALKING is set from the start of a walk until
its WALK_END has left or a drop or a stall has abandoned it.

A walk that waits for room holds the scanner, so a stuck link would stop
aging, closing and purging. A walk is therefore bounded by a stall. While a
walk runs, the active counts the clocks in which the gate is closed, and the
count restarts at every walk op issued and at every new walk. When it
reaches SYNC_TIMEOUT, the walk is abandoned within four clocks, the active
goes to OUT_OF_SYNC with a STALL event, and SYNC_STALLS counts the stall.
Nothing is dropped, so no sequence number is skipped. The scanner then goes
back to SCAN_INTVL and SCAN_FORCE at once, so aging, closing and purging
resume, and the records of their changes are queued or dropped as in 14.3.
SYNC_TIMEOUT at zero never stalls a walk.

After a stall SYNC_STATUS.STALLED is set, and a STATUS record that would
start a walk (14.9) changes nothing. It raises no event and is not counted.
STALLED clears at the first transfer on ``m_sync`` at an edge after the
stall, at every write of SYNC_ROLE and at reset. A write of SYNC_CTRL.WALK
starts a walk in any case. While the link is stuck, each walk therefore holds
the scanner for at most SYNC_TIMEOUT + 4 clocks, and at most one walk starts
for each transfer on ``m_sync`` or host write, which bounds the growth of the
figures of 6.7.

14.5 Receiver
-------------

The receiver checks each record as it is accepted, and records take their
protocol effect in acceptance order within a few clocks. Only the sync op of
a DATA record waits, in a receiver FIFO of eight places. ``s_sync_tready`` is
high from the end of the initialization sweep, except in a clock in which
that FIFO is full or a forced scan slot of a standby falls (14.7).

At an ALONE block, and at a block that has refused its peer, every record is
discarded and counted in SYNC_UNEXPECTED with no other check. At an ACTIVE or
STANDBY block the checks below are made in order. A record that fails check
1 to 5 or check 7 is discarded and counted, and check 6 counts a gap and
keeps the record.

=====  ========  ==============================================  ===============
Order  Check     Fails when                                      Counter
=====  ========  ==============================================  ===============
1      CRC       crc is not the CRC of bits 175:0                SYNC_BAD_CRC
2      kind      kind is not 1 to 5                              SYNC_BAD_KIND
3      range     a DATA record of a way has loc_index at or      SYNC_BAD_RANGE
                 above 2^BKT_W, one of the stash has loc_index
                 at or above 8 or loc_sub or loc_way not zero,
                 or member is at or above 2^SLOT_W
4      role      a record other than STATUS reaches an ACTIVE    SYNC_UNEXPECTED
                 block, or a STATUS reaches a STANDBY block
5      geometry  a marker, HEARTBEAT or STATUS carries a geom    SYNC_UNEXPECTED
                 other than the block's own
6      sequence  at a STANDBY block, seq is not the expected     SYNC_GAPS
                 number (14.9)
7      protocol  at a STANDBY block, a WALK_END does not end     SYNC_UNEXPECTED
                 the walk being followed (14.9)
=====  ========  ==============================================  ===============

A record discarded by check 1, 2 or 3 is treated as lost, so the next good
record of the active shows a gap at the standby. A record that fails check 5
is refused. Its geometry word is kept in SYNC_PEER, SYNC_STATUS.REFUSED is
set, and a standby goes to OUT_OF_SYNC. From then on the block discards every
record until SYNC_ROLE is written. It still sends its own records, so the
peer refuses it as well.

14.6 Sync ops
-------------

At a STANDBY block each DATA record that passes the checks becomes a sync op,
in every protocol state, and is counted in SYNC_APPLIED. A sync op takes the
place of a lookup at L0, one per clock, and passes the pipeline and the
hazard merge as a standby scan op (14.7) of index loc_index, which covers
bucket loc_index of both subtables and stash entry loc_index mod 8. It
produces no decision and counts in neither LOOKUPS nor SCAN_OPS. At its
write-back it writes its location with the record's flow state, the aging
tick and flowlet tick of its own acceptance as stamps, and the flowlet mark
clear. A record with valid clear leaves the location empty. A way that reads
uncorrectable is taken as empty, and its loss is counted and reported as in
6.4. At a STANDBY block ECC_INJECT applies to the next way write of a sync op
that stores a flow.

LIVE, two sync counters and the live counts of 6.11 follow the entry that the
sync op replaces, as listed below.

=======  ==============  ====  ============  =====================================
Record   Entry replaced  LIVE  Counter       Live counts (6.11)
=======  ==============  ====  ============  =====================================
valid    empty           +1    SYNC_ADDED    +1 for the record's member
valid    valid           0     none          -1 for the old member and +1 for the
                                             record's, none when they are equal
invalid  valid           -1    SYNC_REMOVED  -1 for the old member
invalid  empty           0     none          none
=======  ==============  ====  ============  =====================================

14.7 Standby scanner
--------------------

At a STANDBY block scan ops only scrub corrected ways and invalidate
uncorrectable ones. They neither age, close nor purge, because the active's
records carry those deletions and the standby's configuration can lag behind
the active's. The scanner issues its scan ops by the rules of 6.7 with sync
ops in place of lookups, so it takes clocks in which no sync op enters L0. At
a forced slot ``s_sync_tready`` is low for that clock, no sync op enters L0,
and a scan op is issued. With SCAN_FORCE at zero, a record in every clock
leaves the scanner of a standby no slot. An entry that a standby loses to an
uncorrectable error takes it to OUT_OF_SYNC (14.9), so that a walk restores
the entry.

14.8 Events and counters
------------------------

A SYNC event (type 7, fields in 3.4) reports each discarded record and each
change of protocol state, with one of the causes listed below. A record can
raise two events, a GAP event first and then the event of its own effect. A
drop raises an event only when it takes the active to OUT_OF_SYNC, and later
drops are only counted. SYNC events pass through the event queue, and when it
is full they are dropped and counted in EVENT_DROP like any event. Before
that, a SYNC event waits in a queue of four places in the sync unit, which
the event queue empties in every clock in which the flow table and the
selector do not both raise an event. A SYNC event that finds those four
places full is lost there and counted in EVENT_DROP as well, unless
EVENT_MASK disables type 7. The two events that a record can raise in one
clock are both counted when both are lost, and every lost event counts once.

=====  ==========  ============================================================
Cause  Name        Raised when
=====  ==========  ============================================================
1      WALK        the active starts a walk on SYNC_CTRL.WALK or sends a
                   WALK_END, or the standby accepts a WALK_START or goes to
                   IN_SYNC on a WALK_END
2      BAD_CRC     a record fails check 1 (14.5)
3      BAD_KIND    a record fails check 2
4      BAD_RANGE   a record fails check 3
5      UNEXPECTED  a record fails check 4 or 7, or reaches an ALONE block or
                   a block that has refused its peer
6      GAP         a gap takes the standby to OUT_OF_SYNC
7      REFUSED     a record fails check 5
8      DROP        a drop takes the active to OUT_OF_SYNC
9      TIMEOUT     a timeout takes the standby to OUT_OF_SYNC
10     PEER_STATE  the state field of a record takes the standby to
                   OUT_OF_SYNC
11     ECC_LOST    an uncorrectable error takes the standby to OUT_OF_SYNC
12     ROLE        a write of SYNC_ROLE changes the role, or restarts a
                   STANDBY block
13     STATUS      a STATUS record starts a walk or takes the active to
                   IN_SYNC
14     STALL       a stall abandons the walk of the active (14.4)
=====  ==========  ============================================================

The role, state and gen fields hold the values of the block after the event.
The seq and kind fields hold those of the record that raised the event,
received or sent, except that a GAP event carries the sequence number that
the standby expected. An event that no record raised carries kind 0 and
SYNC_SEQ.SENT, or SYNC_SEQ.ACCEPTED at a STANDBY block.

The sync counters (4.1) count the items listed below.

===============  ==============================================================
Counter          Counts
===============  ==============================================================
SYNC_SENT        records transferred on ``m_sync``, of every kind
SYNC_DROPPED     records dropped at the queue (14.3), and records discarded
                 from the queue when the block leaves ACTIVE (14.10)
SYNC_APPLIED     DATA records that became sync ops
SYNC_BAD_CRC     records that failed check 1
SYNC_BAD_KIND    records that failed check 2
SYNC_BAD_RANGE   records that failed check 3
SYNC_UNEXPECTED  records that failed check 4, 5 or 7, records that reached an
                 ALONE block, and records that reached a block after it
                 refused its peer
SYNC_GAPS        gaps found by check 6, in every protocol state
SYNC_WALKS       WALK_END records sent by an ACTIVE block, and WALK_END
                 records that took a STANDBY block to IN_SYNC
SYNC_ADDED       sync ops that wrote a flow over an empty location (14.6)
SYNC_REMOVED     sync ops that left a location empty over a flow
SYNC_TIMEOUTS    timeouts of the standby (14.9)
SYNC_STALLS      walks of the active abandoned for a stall (14.4)
===============  ==============================================================

14.9 Protocol states
--------------------

Each block has a protocol state, which SYNC_STATUS.STATE reads and every
record carries. The states are OUT_OF_SYNC (0), WALK (1), WAIT (2, active
only) and IN_SYNC (3). The active holds the generation ``g`` of its current
or last walk. The standby holds its own generation ``gs``, an expected
sequence number with a valid bit, and a timer. After reset the state is
OUT_OF_SYNC with no walk running, both generations are zero and the expected
number is not valid. The generations are kept across role writes.

The transitions of an ACTIVE block are listed below. A new walk increments
``g``, abandons the walk that is running, if any, and starts at the scanner's
next op (14.4). A STATUS that no row names changes nothing. It is not counted
in SYNC_UNEXPECTED and raises no event.

===================  ============================================  =============  ======
From                 Cause                                         To             Event
===================  ============================================  =============  ======
any                  a write of ACTIVE at another role             OUT_OF_SYNC,   ROLE
                                                                   no walk
any                  SYNC_CTRL.WALK                                WALK, new      WALK
                                                                   walk
OUT_OF_SYNC, WAIT,   STATUS with state OUT_OF_SYNC                 WALK, new      STATUS
IN_SYNC                                                            walk
WALK                 STATUS with state OUT_OF_SYNC and gen ``g``   WALK, new      STATUS
                                                                   walk
WALK                 STATUS with state OUT_OF_SYNC and another     no change      none
                     gen
WALK                 WALK_END of the walk leaves                   WAIT           WALK
WAIT                 STATUS with state IN_SYNC and gen ``g``       IN_SYNC        STATUS
WALK, WAIT, IN_SYNC  drop (14.3)                                   OUT_OF_SYNC    DROP
WALK                 stall (14.4)                                  OUT_OF_SYNC    STALL
OUT_OF_SYNC          drop                                          no change      none
===================  ============================================  =============  ======

A STATUS that asks for a walk with another generation while a walk runs was
sent before the standby saw WALK_START(g), so it does not restart the walk.
While SYNC_STATUS.STALLED is set, a STATUS with state OUT_OF_SYNC changes
nothing in any state (14.4). A drop and a stall in the same clock are taken
as a drop, and a new walk in that clock wins over both.
The state field of a record is the state of the active when the record is
first offered on ``m_sync``, so records queued before a walk started and
offered after it carry WALK, and so does WALK_END. An offered record keeps
every field until it is transferred, as AXI4-Stream requires, so a record
held by ``m_sync_tready`` can carry a state that the active has since left.

At a STANDBY block every record that passes checks 1 to 5 first meets the
sequence check. When the expected number is valid and the record's seq
differs from it, the gap is counted, and a standby in WALK or IN_SYNC goes to
OUT_OF_SYNC with a GAP event. The expected number then becomes seq + 1 and
valid, SYNC_SEQ.ACCEPTED takes seq, and the timer restarts. The record then
has the effect listed below, and a DATA record is applied (14.6) in every
state.

===============  ============================================  ================  ==========
From             Cause                                         To                Event
===============  ============================================  ================  ==========
any              a write of STANDBY                            OUT_OF_SYNC,      ROLE
                                                               expected number
                                                               not valid
any              WALK_START(g), with or without a gap          WALK, ``gs = g``  WALK
WALK             WALK_END(g) with ``g = gs``                   IN_SYNC           WALK
any              any other WALK_END                            no change,        UNEXPECTED
                                                               discarded
WALK             DATA or HEARTBEAT whose state is not WALK     OUT_OF_SYNC       PEER_STATE
IN_SYNC          DATA or HEARTBEAT whose state is OUT_OF_SYNC  OUT_OF_SYNC       PEER_STATE
                 or WALK
WALK, IN_SYNC    the timer runs out                            OUT_OF_SYNC       TIMEOUT
WALK, IN_SYNC    a way lost to an uncorrectable error whose    OUT_OF_SYNC       ECC_LOST
                 stored valid bit reads one (6.4)
any              a record refused for its geometry (14.5)      OUT_OF_SYNC       REFUSED
===============  ============================================  ================  ==========

A DATA or HEARTBEAT stamped WALK reaches an IN_SYNC standby ahead of the
WALK_START of a new walk, or after that WALK_START was lost, and by then the
active's table can differ from the replica with no gap in the sequence,
because a reset or a discarded queue since the last walk sent no record. A
walk that the host starts while the pair is IN_SYNC therefore takes the
standby to OUT_OF_SYNC until its WALK_START arrives, which is safe.

The timer restarts at every record that passes checks 1 to 5 and at a write
of STANDBY. It runs out SYNC_TIMEOUT clocks later, within four clocks, once
for each silence, and SYNC_TIMEOUTS counts that in every state. SYNC_TIMEOUT
at zero never runs out.

A STANDBY block sends a STATUS when it becomes STANDBY, at every change of its
protocol state, and when SYNC_STATUS_PERIOD clocks have passed since it last
offered one. With SYNC_STATUS_PERIOD at zero it sends one only on a change. A
STATUS is offered within four clocks of its cause and carries the state,
``gs``, SYNC_SEQ.ACCEPTED and the geometry word as they stand when it is
offered. A STATUS that falls due while another is offered is sent after it.

14.10 Takeover
--------------

The host promotes a standby by writing ACTIVE to SYNC_ROLE. SYNC_STATUS
takes the standby's protocol state into PROMO_STATE and sets PROMOTED, and
both keep their values until the next promotion or reset. Records follow the
rule of 14.1, so DATA records accepted from the edge at which the write
response rises are discarded as unexpected. The sync ops already in the
receiver FIFO and in the pipeline are decided first, while
SYNC_STATUS.DRAINING is set, and only then can ``s_lookup_tready`` rise. It
rises within 40 clocks of the edge at which the write response rises, unless
another condition of 6.2 holds it low. The block is then ACTIVE in
OUT_OF_SYNC with no walk running, and ``g`` takes the value of ``gs``. A
write of ALONE at a STANDBY block is a promotion as well, after which the
block runs alone.

The first pass of the scanner after a promotion, the next 2^BKT_W scan ops,
walk ops included, is a restamp pass. Each of its ops rewrites both stamps of
every valid entry that it covers with the op's ticks and clears its flowlet
mark, and it neither ages nor closes. A flow whose stamps were written by sync
ops is therefore not aged before IDLE_TMO ticks after the pass has reached
it. The pass
follows the pacing of 6.7, or of 14.4 while a walk runs, so it does not
advance while SCAN_INTVL is zero and no walk runs. Entries written by sync
ops carry no flowlet mark, so the first hit of a flow in a flowlet pool
keeps its member (6.10, rule 2).

A standby promoted in a state other than IN_SYNC can hold one flow at two or
more locations (14.12). A lookup of such a flow is decided on the first
matching location in the order A ways 0 to 3, B ways 0 to 3, stash entries 0
to 7, and rule 2 or 3 of 6.3 applies to that entry alone. The other copies are
left in place, so the scanner ages them as usual and the next lookup decides
on the first copy again. At an ACTIVE block a record is queued only when the
flow state at the first location changes. The promise of 14.12 on members is
made only for a promotion in IN_SYNC.

A write of STANDBY at an ACTIVE block demotes it. ``s_lookup_tready`` is low
from the edge after the one at which the write response rises. The lookups
accepted up to that edge are decided, and the changes decided after the write
response are not queued. The record
queue is discarded, except for a record that is already offered on
``m_sync``, which stays until it is transferred, and the discarded records
count in SYNC_DROPPED. The block is then a standby in OUT_OF_SYNC and sends a
STATUS, so the new active walks to it. A write of ALONE at an ACTIVE block
discards the queue in the same way and keeps taking lookups. A write of
STANDBY at an ALONE block stops the lookups as a demotion does.

14.11 Host procedures
---------------------

To start a pair, the host configures both blocks, writes ACTIVE to the
active and then STANDBY to the standby. The standby's first STATUS starts a
walk, and the standby is IN_SYNC once the walk has been applied. Records that
the active sends before the write of STANDBY reach an ALONE block and count
as unexpected there. In the other order the first STATUS reaches an ALONE
block and is lost, so the walk waits for the next periodic STATUS, or for a
write of SYNC_CTRL.WALK at the active.

Every command and register write goes to the active first and then to the
standby. Retirement (6.9) follows the scan passes of each block, and the scan
ops of a standby never purge, so a standby can take a MEMBER_ADD of a slot
whose old entries the active's purge records have not yet removed there. A
standby promoted while such records are still in the active's queue or on
the link holds those entries. While the slot stays down their flows rehome on
their next packet and the scanner of the new active purges the rest, but once
the slot has been added again on the standby they hit the new member. To
avoid this, the host writes a MEMBER_ADD of a retired slot to the standby
only when the standby is IN_SYNC and its SYNC_SEQ.ACCEPTED has reached, by
serial-number comparison, the SYNC_SEQ.SENT that the active reads after its
own MEMBER_ADD has ended.

The protocol stays live and sees every loss only with the settings below.

* SYNC_HB is not zero and, with the link's delay, well below SYNC_TIMEOUT.
  Otherwise a quiet link runs the standby's timer out and starts walk after
  walk.
* SYNC_TIMEOUT is not zero. The active sends at most one record per clock,
  so a run of 65,536 lost records, which the 16-bit sequence numbers cannot
  show, lasts longer than the largest timeout. With SYNC_HB and SYNC_TIMEOUT
  both zero the loss of the last records before a quiet spell is never seen,
  and the standby can stay IN_SYNC while the tables differ. With SYNC_TIMEOUT
  at zero a walk also never stalls (14.4), so a stuck link stops the
  active's aging, closing and purging for as long as it stays stuck.
* SYNC_STATUS_PERIOD is not zero on a link that can lose records. A lost
  STATUS is sent again only by the period, so with a period of zero a lost
  STATUS, or a lost WALK_START whose WALK_END the standby then discards,
  leaves the pair out of sync until the host writes SYNC_CTRL.WALK.

When the active fails, the host reads SYNC_STATUS of the standby, promotes it
and sends the lookups to it. The promise of 14.12 holds only when PROMO_STATE
reads IN_SYNC. A block that was reset must not return as ACTIVE while its peer holds
the replica, because its table is empty after the sweep and a walk would copy
that to the peer. It returns as STANDBY under the new active.

14.12 Invariants
----------------

The pair keeps the invariants below.

1. While the standby is IN_SYNC and the active is WAIT or IN_SYNC, at every
   clock at which no operation is in flight in either block, the active's
   queue is empty and every record that it sent has been applied, both
   tables hold the same flow state at every location.
2. Every record that the active queues is sent once, in operation order, or
   counted in SYNC_DROPPED. A drop at the queue is followed by a gap in the
   sequence numbers (14.3). Records discarded at a role write are followed,
   if the block becomes ACTIVE again, by records whose state is OUT_OF_SYNC.
3. A standby promoted in IN_SYNC gives every flow whose changes were all
   applied the member that the active gave it, while that member stays up,
   both blocks hold the same configuration, and no purge record of a retired
   slot was in flight (14.11).
4. The flow count invariant of 6.8 holds in each block.

A standby promoted in another state can hold an old entry of a flow beside a
newer one, so it makes no such promise. For example, a flow in way 1 of its
bucket in subtable A is deleted by a RST whose record is lost, and it is then
inserted again in way 0 of its bucket in subtable B, whose record is applied.
After the promotion both entries match, and the flow is decided on the old
entry in subtable A (14.10). The host reads PROMO_STATE to know which case holds.

14.13 Rates and power
---------------------

The link carries at most one record per clock in each direction, and a
standby applies up to one DATA record per clock, less its forced scan slots.
The active sends at most one record per clock in all, walks included, and a
walk takes the rate that the changes leave. The mission's mix (a lookup in
every clock, one new flow in four, each aged later) makes two records for
each new flow, one for its insert and one for its deletion, or about one
record in two clocks. A walk in that mix has about half of the link, so it
issues about one walk op in 18 clocks and takes about ``2^BKT_W x 18``
clocks (147,456 at full size), within the slot cost of 6.2.

In ALONE no register of the sync logic changes while no record arrives. An
ACTIVE block writes its queue only for changes of flow state and for walk
ops, and a STANDBY block writes its table only for sync ops and its own scan
ops.

14.14 Reset of one block
------------------------

A reset of one block returns it to ALONE, clears its queue, receiver,
protocol state, generation, sequence numbers and sync counters, and empties
its table (section 11). Records already on the link still reach the other
block, which sees the reset only as a loss or a silence.

When the active is reset, in mid-traffic or in mid-walk, the standby applies
every record that left the active before the reset and then receives none.
It goes to OUT_OF_SYNC when its timer runs out, unless it already was, and
the host promotes it (14.11). If the host instead makes the reset block
ACTIVE again and gives up the replica, every record of that block carries
OUT_OF_SYNC until its next walk and WALK during it, so the standby leaves
IN_SYNC at the first one even when its sequence number is the expected one. The standby's STATUS
then starts a walk of generation 1, and the standby is IN_SYNC once that walk
has been applied. A STATUS sent by the standby before it saw the new
WALK_START can carry an old generation equal to that of the new walk, and
then restarts the walk once.

When the standby is reset, the active's records meet ``s_sync_tready`` low
during the reset and the sweep, so the link holds or loses them, and the
active's queue can fill and drop. Once the host has written STANDBY to the
reset block, its STATUS in OUT_OF_SYNC with generation 0 starts a walk at
once, unless a walk that it has not seen is running. That walk then ends, the
standby discards its WALK_END as unexpected, and the next periodic STATUS
starts a new walk. Without losses the standby is IN_SYNC within two walks,
one SYNC_STATUS_PERIOD and the link's delays after the write of STANDBY.

14.15 Minimal build
-------------------

A build without the flow table has both sync ports. SYNC_ROLE reads 0, the
block stays ALONE, and writes of ACTIVE and STANDBY are refused (14.1). Every
record on ``s_sync`` is accepted from the end of the initialization sweep,
discarded and counted in SYNC_UNEXPECTED with a SYNC event, and
``m_sync_tvalid`` is never high.

14.16 Model check
-----------------

The protocol rules above were model-checked in Murphi, and the results and
the rules decided by the models are given in Stilton-LB Formal Proofs.
