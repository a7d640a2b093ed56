===================================
Stilton-LB Top-Level Verification
===================================

1 Testbench
===========

The top-level tests drive ``stl_top`` through its ports only and compare every
output with a transaction-level model written from the Stilton-LB Interface
Specification. The model (``dv/model``) holds the commands and their error
checks, the shadow and active pool state of every epoch, the flow table with
exact placement, stash and eviction, SECDED error injection, the decision
rules, the sampler's candidates, the tree root as an argmin, telemetry
with EWMA, hysteresis and stale marks, events and all counters. Its own unit
checks (``dv/model/test_model.py``, run with pytest) compare the hashes with
the published check values of CRC-64/ECMA-182 and CRC-32/POSIX, and try the
command errors, placement, the sampler, EWMA and hysteresis and the pending
generations on small cases.

The environment (``dv/env``) drives AXI4-Lite with the cocotbext-axi
``AxiLiteMaster`` and the four streams with ``AxiStreamSource`` and
``AxiStreamSink``, so backpressure on ``m_decision`` and ``m_event`` comes from
their pause generators. A monitor samples every port at each clock edge and
feeds the scoreboard in acceptance order: telemetry ahead of a lookup of the
same edge, commands at the clock their CMD_HI write started, and each lookup
once its decision has left. Commands are written by a routine that encodes them
as in the specification and waits on DONE_COUNT. Every test sets SCAN_INTVL and
TICK_PERIOD to zero after the initialization sweep, so scan ops and tick moves
happen only where a test asks for them.

1.1 Checks on every decision
----------------------------

The scoreboard checks the fields below on every decision.

==================  ==========================================================
Field               Check
==================  ==========================================================
order and seq       one decision per accepted lookup, seq counts from 0
latency             transferred at the first edge at or after acceptance + L
                    (and after the previous transfer) with tready high
epoch               among the epochs possible at acceptance, never decreasing
pool, flags         exact (hit, rehome, insert, delete, closing, flowlet,
                    reserved)
member, status      exact from the table for HIT, otherwise among the possible
                    winners of 1.2
events              the model's events in operation order, free within one
                    operation, with drops matched against EVENT_DROP, and
                    the syndrome of ECC events exact
counters            global counters at quiet points, the flow count invariant
==================  ==========================================================

1.2 Uncertainty
---------------

The model cannot see internal timing, so it treats a value as uncertain
between the bounds of the specification and accepts any winner that some
choice within those bounds allows. For a lookup accepted at clock ``c`` the
sampler windows are listed below. The tree uses 2 x 2^SLOT_W + 392 clocks for
both in place of 40 and 12.

==========================  ==========================  ===========================
Change                      Certain                     Uncertain
==========================  ==========================  ===========================
record accepted at t        t <= c - 40                 c - 40 < t < c + L
selection accepted at n     n <= c - 12                 c - 12 < n < c
==========================  ==========================  ===========================

A record accepted after the lookup but before its decision leaves the block
can still reach the sampler, so the scoreboard hands those records to the
model, which runs them on copies of the slot state. Within the windows every
change may be applied or not, in any combination. Retires and increments
otherwise take effect in acceptance order, and a selection in the clock of a
record counts in the young generation that the record opens. The pending sum
therefore lies between the certain selections after the second latest retire
of any kind and every selection after the second latest certain retire. A
record that may find its slot stale is taken as one retire for the upper
bound and as a clear of both generations for the lower one. A stale mark is
certain only from the stale limit plus one full sweep after the last stamp,
and only while one stale limit has held since that stamp. A mark is possible
under every limit of an epoch that may have been active since the stamp,
because a commit clears no mark. The sweep keeps its place when STALE_RATE
changes, so a full sweep is timed at the slowest rate in effect since the
stamp. The tree key of a slot may be formed with any TPEND_SHIFT in effect
since its last record or commit that has surely reached the root.
A slot that a commit moves out
of its pool's range takes its stale limit from the epoch of the lookup while
that epoch is still possible. A commit is possible from the start of its
CMD_HI write and certain once DONE_COUNT has counted it. The candidates
themselves are exact. The model draws each one from its bank's list with the
bank order and seed bits of the sampler (Stilton-LB Interface Specification,
section 7.1), taking the lists in ascending slot order, so only the keys and
stale marks of the candidates are uncertain. A decision of status P2C whose
member is not a candidate fails, and so does one that is not the winner where
every candidate's key and class are settled. The scoreboard logs how many
selections had exactly one possible outcome. While the scanner runs, an entry
that a scan op could remove is taken as removed when the
decision shows a miss, and a whole pass is applied when the scanner stops.

Where a test needs a scan op at an exact place, it streams lookups in every
clock and leaves single idle clocks (``Bench.stream_with_gaps``). The scanner
can only work in a clock without a lookup, so each idle clock holds one scan
op, of index SCAN_OPS mod 2^BKT_W, and the model applies it at that place in
acceptance order. The test checks that SCAN_OPS moved by the number of idle
clocks.

Under a full stream the scan ops come from forced slots (Stilton-LB Interface
Specification, section 6.7). The scan stream (``env.ScanStream``) offers a
lookup in every clock and applies a scan op of the next index at every edge
that takes no lookup and lies at least SCAN_INTVL edges after the previous
scan op, whether the clock was idle, forced or held by the decision queue.
The edge M clocks after a scan op must take no lookup. Any other stall must
come with at least 28 lookups in flight, where the decision queue can be the
cause. The first clock without a lookup after SCAN_INTVL is written holds
the first scan op. The stream stops by letting its lookups drain before
SCAN_INTVL is written to zero, so the scan ops that may still fall before
the write takes effect lie in idle clocks behind the last lookup, and their
number is read from SCAN_OPS. SCAN_OPS must then match the scan ops placed.
The model counts a scanner pass at the scan op of the last index.
1.3 Flowlet mode
----------------

The model holds the flowlet stamp and mark of every entry as bits 101:86 and
102 of the code word, so injected errors on them are decoded like any other
bit. Each lookup is resolved with the aging tick and the flowlet tick of its
acceptance edge, whatever the ticks do before its decision leaves.

The flowlet tick is never read from the block to predict a decision. The
monitor records the edge at which the write response of each
FLOWLET_TICK_PERIOD write rises, together with the written value, and the
model derives the tick of any edge from that list (Stilton-LB Interface
Specification, section 6.10). A write of zero holds the tick, and a write in
the build without the flow table is dropped. FTICK is compared with the model
only while the period is zero, because a bus read has no exact edge. Tests
that aim a lookup at one flowlet tick send it a few clocks into the period of
that tick and fail when the model gives its acceptance edge another one.

A hit on a member that passes rule 2 in a pool in flowlet mode is resolved in
the order of section 6.10: RST deletes, an unmarked entry keeps its member and
takes the mark, and a boundary without FIN selects. A boundary is a flowlet age
above the gap or a coarse age of at least 2, both taken with the lookup's
ticks. A selection at a boundary has the same possible winners as the
selection of a new flow, and when the pool's up count is zero the member is
kept with no event. Every other hit keeps its member and rewrites the entry
when the closing mark, the last-seen tick or the stamp would change. Lookup
writes in a pool in normal mode store the flowlet tick and clear the mark, and
inserts and rehomes in flowlet mode set it. The rewrite of a new flowlet does
not take an armed injection.

In a pool in flowlet mode every selection (new flow, rehome and new flowlet)
draws its candidates with the fingerprint mixed with the flowlet tick, and the
ring keeps the bare fingerprint. Tests that predict a winner build the seed
with the model's ``flowlet_seed``. While the scanner runs unseen, a decision
with ``flowlet=1`` is taken as proof that its entry was still present.

1.4 Invariants
--------------

The requirements rest on three invariants. Connection limits add two more,
I4 and I5, the ECN load key adds I6 to I8, and state sync adds I9 to I11. The
tests that check them carry their names in the test tables of section 3.

====  ========================================================================
Name  Invariant
====  ========================================================================
I1    A flow that hits keeps its member until that member goes down, absent
      or out of range, same-key packets in flight included. In a pool in
      flowlet mode a flow also moves when one of its packets reaches a
      flowlet boundary (Stilton-LB Interface Specification, section 6.10),
      which needs more than the gap in idle flowlet ticks or a coarse age of
      at least 2, and never happens to a packet that follows the previous
      packet of its flow by at most the gap times the flowlet tick period.
I2    After updates quiesce, each pool root is the eligible minimum of its
      pool within the bounds of section 9.1 of the specification.
I3    No draining, down or absent member takes a new flow or a new flowlet,
      and INSERTED equals LIVE plus every removal counter (section 6.8).
I4    The sum of the live counts equals LIVE at every quiet point, plus one
      for each entry lost to an uncorrectable error whose member's count
      has not been cleared since (section 6.11).
I5    A member never takes a new flow while its live count, as the lookup
      sees it (the full maps just after the lookup's acceptance edge plus
      9), is at or above its effective limit, so selections never raise a
      count above the effective limit plus 10 (section 6.11).
I6    A record is checked for age only against the last accepted record of
      its own source and kind, so a record of one kind never makes one of
      the other kind old, and the first record of each kind after a change
      of the source's mapping is accepted (sections 8.1 and 8.3).
I7    A record out of the key of its slot's pool changes only the average,
      the published load and the seed bit of its own kind, and no decision
      while the pool's key settings, active and in the epochs of lookups in
      flight, stay those it was applied under (sections 8.3 and 9.1).
I8    Every lookup's sampler key is formed with exactly one key setting,
      that of the lookup's epoch, whatever commits run while it is in
      flight (sections 6.6 and 7.3).
I9    While the standby is IN_SYNC and the active is WAIT or IN_SYNC, both
      tables hold the same flow state at every location at every quiet point
      at which every record sent has been applied (section 14.12).
I10   Every record that the active queues is sent once, in operation order,
      or counted in SYNC_DROPPED, and a drop at the queue is followed by a
      gap in the sequence numbers (section 14.3).
I11   A standby promoted in IN_SYNC gives every flow whose changes were all
      applied the member that the active gave it, while that member stays up
      (section 14.12).
====  ========================================================================

1.5 Two-block testbench
-----------------------

The state sync tests run two blocks, A and B, of one build in a testbench
wrapper that holds two ``stl_top`` instances and brings out every port of
both. Each block has its own environment, scoreboard and model, as in 1.1.
The sync ports do not meet in the wrapper. A Python link model takes every
record transferred on one block's ``m_sync`` and offers it on the other
block's ``s_sync`` in order, after a delay set for each direction. Each
direction holds a set number of records and holds ``m_sync_tready`` low while
it is full, so a receiver that stalls backs up into the sender's queue, and a
test can also hold ``m_sync_tready`` low itself. The link drops, corrupts or
alters records on a schedule that the test gives by record number, or at
random on a fixed seed. A corrupted record has one bit inverted, so its CRC
fails. An altered record has its kind, location, member or geometry word
rewritten and its CRC computed again, so it reaches the later checks. The
link logs each record with the edges at which it was sent and accepted and
what was done to it.

The model of each block has a sync part written from the Stilton-LB Interface
Specification, section 14. For an ACTIVE block it forms the expected record
stream from the operations that the scoreboard applies: the records of each
operation in lane order with the flow state that it leaves, the markers of
each walk, and the state, generation and sequence number of every record,
whose CRC it computes with its own implementation. It follows the queue
occupancy from the operations and the transfers that it sees, so it predicts
each drop and the skip after it. Every record on ``m_sync`` is compared with
the next expected one in every field. Heartbeats are checked against
SYNC_HB, and STATUS records against their causes and SYNC_STATUS_PERIOD,
within the four clocks that the specification allows. For a STANDBY block
the model runs the checks and transitions of the specification on every
record that the link delivers, keeps a replica of the table that the sync ops
write, and predicts the sync counters, the SYNC events, SYNC_STATUS,
SYNC_SEQ, LIVE and the live counts. Walk ops are placed in acceptance order
like the scan ops of the scan stream (1.2), at the edges that take no lookup
while a walk runs, and each covers index SCAN_OPS mod 2^BKT_W.

The table of a block cannot be read at the ports, so a test compares it with
the model by a dump. With lookups held off, the block is made ACTIVE if it is
not, SYNC_CTRL.WALK is written, and the nine records of each walk op give the
flow state of every location, which must equal the model's. The link keeps
these records from the other block. A dump of a standby is a promotion, so it
comes at the end of a test or as the takeover that the test checks. After a
promotion the model takes the replica as the table of the new active, so
every later decision checks the replica too, and a hit on a flow whose
changes were all applied must keep the member that the old active gave it
(I11).

Where the specification allows a window, the model accepts every outcome that
the window allows and logs the one taken. The windows are a record accepted
between the write data handshake and the write response of a SYNC_ROLE write,
the takeover drain of up to 40 clocks, the four clocks of the timers, and
whether an operation decided within a few clocks of a lane filling or
emptying finds room, because the specification does not give the clock at
which the records of an operation reach the queue.

2 Running
=========

``make test`` runs every line of ``dv/tests/list.txt``, each module in its own
simulator run from a random two-state start. The smoke test also runs from a
four-state start with every register at X (``start=x``) in both builds.
Modules that need the tree, the flow table or SECDED run in the default build
only. The smoke, power and soak tests also run in the layout build (256 slots
and 4,096 table entries), because that build is the one laid out. Tests
whose checks wait for scanner passes and do not depend on the table size run
there instead of the default build, because a pass of 512 indices is short.
These are the forced scan slot (also run in the minimal build), connection limit, scanner pace, closed-loop
join and design review tests, and test_csr_rules (3.8, 3.9, 2.1).
``TEST_FILTER`` selects
lines by name, for example ``make test TEST_FILTER=default.test_smoke``.
The model's own checks run under pytest from a list line whose toplevel is
``pytest``, and their results count in the closing line like any other run.

2.1 Runs in CI
--------------

``make ci`` runs its targets side by side, and each simulation, model build
and proof holds one run slot of a core while it runs. Nearly all of its CPU
time is simulation, so a run is made only in the target that needs its
result. The targets and what they share are listed below.

=========  ===============================================  ==========================================
Target     Runs                                             Taken from ``make test``
=========  ===============================================  ==========================================
test       every line of the test list                      none
coverage   the top-level lines of the default and minimal   the cover points of the lines marked
           builds that are not marked ``coverage=no``       ``coverage=no``
mutants    the line of each row on its mutated copy, up to  the run of each named line on the
           its first failed test or assertion, and the      unchanged design
           proof of each proof row
formal     the tasks of Stilton-LB Formal Proofs, section   none
           1, with the window gaps 4 to 16 in one task
=========  ===============================================  ==========================================

The lines that ``make coverage`` runs were chosen from the selection run,
a run under coverage of the 34 top-level lines that reached every line and
branch point reached by all top-level lines of both builds. Together those 34
lines reached 854 of 880 line points (97.0%) and 1,879 of 1,938 branch points
(97.0%) in 1,949 s of CPU time, with the two model builds taking 659 s more.
From their data the cheapest set of lines that reaches at least 95% of each
kind of point was taken, which leaves five points of margin over the goal
for later changes of the RTL. The eight lines below reached 95.1% of the
line points and 95.0% of the branch points in 387 s of CPU time in the
selection run. Every other top-level line of the two builds is marked
``coverage=no``, runs in ``make test`` only and gives its cover points from
that run. The 34 lines themselves had been chosen from a run under coverage
of all 61 top-level lines at an earlier commit of this release, in which
they reached every point that the 61 reached. Whether the marked lines reach
further points at this release was not measured.

==================================  ==========================================
Line                                CPU time in the selection run (s)
==================================  ==========================================
default test_soak, seed 12          185
default test_commands               92
minimal test_registers              41
default test_conn_config            18
default test_evict_distances        15
minimal test_csr_rules              14
default test_flowlet_config         12
default test_event_order            11
==================================  ==========================================

Verilator compiles a line with a parameter of its own as a model of its own,
and the modules of that model carry the parameter in their names, so their
points would be counted apart from those of the plain build. The minimal
build at ``POOL_W`` 7 of ``test_ecn_cmd`` would add 1,042 such points and a
third model build, so it is marked ``coverage=no`` as well.

Some runs were shortened or moved where their stimulus was longer than their
checks need. A scanner pass of the default build covers 8,192 buckets at the
scan op spacing of 9, which takes 73,728 clocks, and one of the layout build
covers 512. The runs are listed below with the clocks they simulate.

================================  =======  =======  =======  ==========================================
Test                              Build    Clocks   Clocks   Stimulus that the checks need
                                           before   after
================================  =======  =======  =======  ==========================================
test_fin_until_close_timeout      layout   304,958  20,634   each closing flow scanned before and after
                                                             its timeout, at any table size
test_readd_after_down             layout   230,740  15,836   SCAN_PASSES moved by two after the commit
test_refresh_burst_and_scan       layout   157,184  11,180   scan ops on one bucket pair
test_stash_hit_scan_delete        layout   156,994  10,990   scan ops on the stash entries
test_review, other nine tests     layout   147,702  40,148   no pass, a shorter initialization sweep
test_add_of_live_slot             layout   157,580  11,576   two passes for the retirement of two slots
test_csr_rules, other three       layout   37,556   13,480   a sweep visit 7,000 clocks after the stamp
test_flow_invariant               default  160,382  86,538   one scan op on every bucket after the tick
test_soak, seeds 11 to 13         default  252,367  179,043  the same in round 1 (seed 11 shown, 12 and
                                                             13 alike), the rest of the run unchanged
test_soak, seed 15                layout   139,210  116,962  the same in each round with the scanner
================================  =======  =======  =======  ==========================================

Three lines repeat another build's line and add nothing beyond size, so they
were taken out of the list. The throughput tests of the layout build repeat
the three 50,000-lookup runs of the default build with a smaller table, the
forced scan slot tests of the default build repeat those of the layout build
at the same ``M`` of 9 with 16 times longer passes, and the connection limit
tests of the default build repeat those of the layout build, which the
mutant table names. The throughput target is measured in the default and
minimal builds, both at 50,000 lookups.

3 Tests
=======

The top-level tests are listed below with what each checks and what it
covers. Requirement items are named as in the requirements (corner cases C1
to C6 in their order there, invariants I1 to I3), and review findings as R1
to R22 and F1 to F7 as in the Stilton-LB Design Review Findings.

===============================  =======  ==============================================  ==============
Test                             Builds   Checks                                          Covers
===============================  =======  ==============================================  ==============
test_smoke                       both     two pools over commands, 1,800 lookups at one   I1, latency
                                          per clock with hits, misses and NOPOOL, random
                                          backpressure, also from an X start
test_sparse_pool                 both     5 members in 64 slots never report EMPTY        R4
test_first_run                   both     64 new flows of one pool under a cycle          hang
                                          watchdog, so a hang fails the test
test_second_run                  both     the same after a second reset, with its own     hang
                                          seed
test_closing_flags               both     new flows each followed at once by a FIN or     hang, closing
                                          RST packet and then a plain packet, under the
                                          watchdog
test_one_clock_reset             both     two resets of one clock in mid-traffic, with    reset, hang
                                          deletes, new flows and full, ramping members
                                          in flight, then a fresh pool
test_same_new_key                default  same new key on consecutive clocks, keys that   C1, R2
                                          share both buckets, FIN and RST right behind
test_tree_paths_meet             default  a record moves two slots in the two halves of   C2, R7
                                          a 32-slot pool, so the second update reads the
                                          root child that the first writes, exact root
                                          after the bound
test_no_eligible_member          default  all draining, all down, re-added members,       C3, I3
                                          whole pool stale (FALLBACK), one member fresh
                                          again
test_commit_in_flight            default  four commits during 3,000 lookups               C4
test_buckets_and_stash_full      default  eight ways and eight stash entries full,        C5
                                          eviction by age, victim location and RST
test_ecc_errors                  default  double-bit error on a hit entry (ECC_LOST,      C6
                                          reselect, counted), single-bit error counted
                                          on every read
test_ecc_syndromes               default  syndromes of 13 single-bit and six double-bit   C6, 6.4
                                          errors of the (111,103) word, on data, check
                                          and parity bits, against values worked out
                                          from the code-word layout
test_syndrome_near_write         default  a new flow written with an injected single-bit  C6, 6.4
                                          or double-bit error and read again 1 to 16
                                          clocks later, event syndrome from the model
test_lost_count_needs_valid      default  a double-bit error that inverts the valid bit   6.4
                                          leaves ECC_LOST unchanged, one on two
                                          fingerprint bits counts once
test_ecc_before_rehome           default  single-bit errors on flows of a member taken    events
                                          down, ECC_CORR leaves ahead of REHOMED for
                                          each lookup
test_write_then_same_flow        layout   FIN and RST followed by the same flow at        R1
                                          distances 1 to 16, the same for each flow that
                                          rehomes off a downed member, and each evicted
                                          flow looked up again after its eviction has
                                          ended
test_age_delete_then_same_flow   layout   scan op deleting an aged flow, then the same    R1
                                          flow at measured distances 1 to 16
test_refresh_burst_and_scan      layout   tick move, 14 refreshing hits, scan deletes     R3
                                          six ways of one bucket pair
test_refresh_burst_with_scan     layout   the same burst and a scan op deleting six ways  R3
                                          fill the 15 clocks ahead of lookups of the
                                          deleted flows
test_commit_between_packets      layout   packet pairs of new flows across a commit that  R6
                                          takes a member down
test_root_convergence            layout   lookups on every clock after a record see the   R7, 9.1
                                          old root up to the clock before
                                          2 x SLOT_W + 32 - L and the new root from it
test_fin_until_close_timeout     layout   closing flows stay on their member until        R9
                                          CLOSE_TMO, then CLOSED
test_readd_after_down            layout   MEMBER_ADD refused with RETIRING after the      R10
                                          commit and taken after three scanner passes,
                                          no old flow returns to the slot
test_stash_hit_scan_delete       layout   stash hits of a down member while scan ops      R12
                                          purge, every reselection eligible
test_stash_purge_before_hit      layout   scan op purging a stash entry exactly one       R12
                                          clock before the entry's lookup
test_descriptor_only_commit      layout   range shrink and weighted change move the root  R13
test_slots_left_by_commit        layout   slots that a shrinking commit leaves out,       R13, 8.1
                                          under P2C and least-loaded: their flows
                                          rehome into the range with one REHOMED each,
                                          new flows stay in the range while a slot
                                          outside is lightest, a source left without a
                                          slot is unmapped, and the slots take flows
                                          of another pool
test_busy_flows_sampler          layout   eight flows at 95% hits, sampler enable < 10%   R14
test_error_codes                 both     every error code of 5.3, no effect, ERR_INFO,   commands
                                          ERR_CMD, ERR_COUNT and ERR_CLEAR
test_queue_full                  both     SLVERR on a full queue, QUEUE_FULL and          commands
                                          QUEUE_LEVEL, the refused command has no effect
test_many_commits                both     300 commits, one member untouched keeps flows   R5
test_drain_commit_down           both     DRAIN, commit, DOWN, commit with lookups in     R5, I3
                                          flight
test_sequence                    both     old, unmapped and wrapped sequence numbers      telemetry
test_ewma_hysteresis             both     EWMA and hysteresis seen through the winner     telemetry
test_fan_out                     both     one source on four slots, SOURCE_FULL           telemetry
test_source_moves                both     a server moved to new slots under its source,   8.1
                                          records reach only its current slots
test_stale_sweep                 both     silent member turns stale, a record clears it   telemetry
test_sample_saturates            minimal  depths past 16 bits after the scale shift lose  telemetry
                                          to any load below 65,535, winners from the
                                          test's own telemetry reference
test_falling_hysteresis          minimal  a falling load is published only once it is     telemetry
                                          2^hyst below the last published value, winners
                                          from the same reference
test_stale_pool_fallback         both     whole pool stale, removing one member moves     R4
                                          only its flows
test_one_bank_pool               both     one bank at one selection per clock still       R11
                                          accepts telemetry and commands
test_pending_around_record       both     one record, or eight in a row, and one          9.1, R16
                                          selection at every distance from -50 to 50,
                                          members rested with two records each, probe
                                          member from the model's pending sum
test_load_around_record          both     a raised load seen by every lookup from 40      9.1
                                          clocks after its record
test_selection_seen              both     a selection seen by probes 1 to 24 clocks       9.1
                                          later, then two members at one lookup per
                                          clock
test_tree_root_under_busy_pool   both     records every 8 clocks move the loads of slots  9.1
                                          0 to 3, while two records at the top slots
                                          change the least-loaded member of a pool
                                          there, and probes one tree window later go
                                          to the new root (in the minimal build the
                                          least-loaded pool is refused)
test_root_after_single_change    both     a record at slot 1024, and 200 clocks later     9.1
                                          one that changes the least-loaded member of
                                          a pool at slots 8 to 15, probe exactly 136
                                          clocks after it against the model's root one
                                          tree window later, twice (in the minimal
                                          build the least-loaded pool is refused)
test_records_in_succession       both     three selections, two records 4 clocks apart,   7.2, R17
                                          one selection, pending sum 1
test_record_meets_selection      both     selections at -1, 0 and 1 clocks from a         7.2, R15
                                          record, then a second record
test_member_add_clears           both     both generations hold selections, DOWN and      7.2, 5.2
                                          MEMBER_ADD again, pending sum 0
test_stale_member_reports        both     a silent member with both generations set       7.2, R20
                                          reports again, pending sum 0
test_tree_pending_term           default  two selections in each generation of a          7.4, R21
                                          least-loaded pool move the root at
                                          TPEND_SHIFT 2
test_pending_saturates           both     300 selections, a record and ten more keep      7.2, R22
                                          the sum at 255
test_snapshot_counters           both     snapshot counters quiet and while counting      counters
                                          (frozen bank is one prefix of the decisions)
test_flow_invariant              both     mixed FIN, RST, rehome, aging and purge, event  I3
                                          backpressure with drops
test_reset_mid_traffic           both     reset with lookups, records and commands in     reset, 7.2
                                          flight, read and write on the bus at the first
                                          edge after reset, taken in that clock, then
                                          slots 0 to 2 added again to a P2C pool, where
                                          24 spaced probes each go to the candidate with
                                          fewer selections since the reset, and 600 new
                                          flows
test_outputs_quiet_in_reset      both     ready and valid outputs low in reset, sweep     reset
                                          length
test_throughput                  both     50,000 lookups, a quarter new, one record per   throughput,
                                          four clocks, the scanner on with SCAN_FORCE at  latency, F3
                                          zero, no stall, rate printed
test_replay                      both     one random stream of commands, records and      replay
                                          lookups run twice, each after a reset, with
                                          identical decisions and events cycle for
                                          cycle, both runs checked by the model
test_closed_loop                 default  32 queues with rates up to 4:1, telemetry       balance
                                          1,000 clocks late, deepest queue within 2x the
                                          mean (3.1), least-loaded herding printed
test_closed_loop_conn            default  the loop of 3.1 fed by connections, one new     balance
                                          flow in four lookups, deepest queue within 2x
                                          the mean (3.2), least-loaded and references
                                          printed
test_closed_loop_join            layout   a member joins the loop of 3.2 in a             6.11
                                          least-loaded and a P2C pool, with and without
                                          slow-start, live count within the effective
                                          limit plus 10 at every decision and window
                                          read, each early stage filled in the
                                          least-loaded run (3.8)
test_scan_pace                   layout   a lookup in every clock, one new flow in four,  6.7, 6.11
                                          M 20, limits on every member: LIVE below the
                                          table size, no eviction and aging at the pace
                                          of inserts after the warm-up, live counts
                                          against the model (3.9)
test_power                       default  95% hits, one record per 64 clocks at fan-out   power, R8,
                                          four, P2C and least-loaded pools, each enable   14.13
                                          at most 10%, then both pools again at an
                                          ACTIVE block with no standby, ``m_sync``
                                          always ready and ``s_sync`` idle, its
                                          records checked by the model and none
                                          dropped, the sync enables printed
                                          (``test_power_active``)
test_soak                        all      constrained-random mix of commands, refused     I1, I3, C1,
                                          commands, telemetry, FIN, RST, aging, ECC       C4, C5, C6,
                                          injection and backpressure with a reset in      reset
                                          mid-traffic, on fixed seeds (3.3)
test_register_readback           both     reset value, every field of every RW register   registers,
                                          and the command words read back, unlisted       4.1, 4.2
                                          addresses read zero, FLOWLET_TICK_PERIOD and
                                          SCAN_FORCE zero and inert without the flow
                                          table, FTICK read-only and 16 bits wide across
                                          a wrap
test_forced_scan_slots           both     a lookup in every clock with SCAN_FORCE above   6.2, 6.7
                                          and below SCAN_INTVL, stalls exactly M clocks
                                          apart and each a scan op, none without the
                                          flow table, and no forced slot more than four
                                          clocks after a write that ends forcing, at
                                          every phase
test_counter_window_limits       both     CNT_DATA of groups above 7 and of indices past  counters
                                          the pool group reads zero
test_commit_to_disjoint_range    both     commit to a range that does not meet the old    5.5
                                          one with lookups in flight, and back again
test_source_remaps               both     MEMBER_DOWN unmaps a source, a slot that left   telemetry
                                          its range is added again with its own source
test_wide_ring                   both     FALLBACK over 1,024 slots with six members,     6.5
                                          including a wrap to the base
test_saturated_keys              both     sampler and tree keys saturated at 16 bits,     7.2
                                          ties to the lower slot
test_rehome_every_distance       default  rehome, then the same flow at distances 1 to    R1
                                          16, each one a hit on the new member
test_evict_every_distance        default  an insert evicts the oldest way, the evicted    R1
                                          flow follows at distances 1 to 16 and misses,
                                          selects and inserts, victim fields of every
                                          EVICTED event, EVICTED count and flow count
test_lost_way_behind_write       default  double-bit error on a new flow, the same flow   6.4
                                          1 to 16 clocks later, syndrome of the event
test_boundary_ages               default  flowlet ages of gap, gap + 1 and gap + 2, each  F4, 6.10
                                          followed at once by the same key, POOL_FLOWLT
                                          after a SNAPSHOT
test_same_key_at_boundary        default  the same key on three consecutive clocks at a   F6, 6.6
                                          boundary and 1 to 4 clocks behind its first
                                          packet, every later packet on the new member
test_unmarked_then_same_key      default  entries written in normal mode, then flowlet    F2, F6
                                          mode at one flowlet tick per clock, an
                                          unmarked first hit that keeps its member and
                                          the same key 1 to 16 clocks behind it, at a
                                          boundary from 2 clocks on
test_tick_moves_in_flight        default  eight flows every 7 to 16 clocks while the      F4, 6.3
                                          period changes from 2 to 3, a flowlet exactly
                                          where the tick moved by more than the gap
test_idle_past_wrap              default  a flow idle for a whole wrap of the flowlet     F4, 6.10
                                          tick, kept at coarse age 1 and moved at coarse
                                          age 2, FTICK after the wrap
test_draining_member             default  a drained member keeps the flowlets in          6.10
                                          progress and gets none of three rounds of
                                          boundaries
test_pool_drained                default  every member drained, two rounds of boundaries  F1, 6.10
                                          keep every flow with no event, then one EMPTY
                                          with its POOL_EMPTY
test_member_down_in_flowlet      default  flows of a member taken down inside their       6.3, 6.10
                                          flowlet rehome with one REHOMED each and stay
                                          on the new member
test_fin_rst_at_boundary         default  FIN at a boundary keeps the member, RST         6.10
                                          deletes, SYN starts a flowlet, and a closing
                                          flow moves at the next boundary
test_many_flowlets               default  40 flowlets of one flow in a 32-member P2C      F5, 7.1
                                          pool, each winner the candidate of its flowlet
                                          seed with the fewest selections, more than two
                                          members
test_flowlet_registers           both     FLOWLET_TICK_PERIOD and SCAN_FORCE read back,   4.1, 5.3
                                          zero without the flow table, FTICK after a run
                                          at period 8, a gap refused with UNSUPPORTED
                                          without the flow table
test_flowlet_mode_switch         default  flowlet mode switched on and off by commits     6.3, 6.10
                                          under busy flows, marks cleared by writes in
                                          normal mode (3.5)
test_flowlet_stash               default  flowlet boundaries of way and stash entries     6.4, 6.10
                                          with both buckets full, the same key 1 to 14
                                          clocks behind (3.5)
test_flowlet_ecc                 default  single-bit and double-bit errors on the stamp   6.4, 6.10
                                          and mark of a new flow, read by its next
                                          packet (3.5)
test_fabric                      default  flowlet and normal mode over eight paths of     6.10
                                          different delays, packets of every flow in
                                          order (3.6)
test_flowlet_throughput          both     50,000 lookups to a flowlet pool, no stall      throughput
                                          (3.7)
test_limit_throughput            both     50,000 lookups to a pool whose members fill     throughput,
                                          their limits, LIMIT decisions, no stall         6.11
                                          (3.10)
test_scan_force_register         layout   SCAN_FORCE reset value and bits 15:0, then      6.7, F3
                                          2,000 lookups at SCAN_INTVL 3 and SCAN_FORCE
                                          16 stall in the forced slots only, 16 clocks
                                          apart
test_forced_slot_under_load      layout   a lookup in every clock at M 9 (the floor,      6.7, 6.9, F3
                                          layout build) with bursts of decision
                                          backpressure: aged, closing and purged entries
                                          all removed within one pass of 2^BKT_W x M
                                          clocks, a slot taken down under load refused
                                          with RETIRING, then added again once
                                          SCAN_PASSES has moved by two, within
                                          (2 x 2^BKT_W + 1) x M + 2L clocks of its
                                          commit
test_forced_slot_spacing         layout   SCAN_INTVL and SCAN_FORCE of 12 and 5, 7 and    6.7, F3
                                          7, 3 and 10, scan ops exactly M apart, one
                                          aged flow per bucket the scanner reaches
                                          looked up within M clocks of its scan op,
                                          some kept and some inserted again
test_interval_zero               layout   SCAN_FORCE 5 at SCAN_INTVL 0 gives no stall     6.2, 6.7, F3
                                          and no scan op in 3,000 lookups, SCAN_FORCE 0
                                          with the scanner on gives no stall and scan
                                          ops in idle clocks only
test_reset_in_forced_slot        layout   rst raised for the edge of a forced slot under  reset, 6.7
                                          backpressure, outputs quiet in reset, a read
                                          of SCAN_FORCE, a write and a lookup at the
                                          first edge after reset, no decision or event
                                          from before it, then forced slots again
test_limit_fields                all      limit and ramp code refused with UNSUPPORTED    5.3, S3
                                          in the minimal build, RAMP (12) for a ramp
                                          without a limit, in its place in the check
                                          order
test_window_registers            all      reset values of the window (CONN_STATE 0x4),    4.1, 4.2
                                          write masks of CONN_SELECT and RAMP_PERIOD,
                                          RAMP_TIME after a period write
test_limit_one_at_a_time         layout   flows one at a time until the pool takes        6.11, I5
                                          exactly its limits, then LIMIT and one
                                          POOL_FULL, a RST frees a place
test_limit_burst                 layout   new flows on consecutive clocks at limits 1, 4  6.11, I5
                                          and 16 take exactly the model's overshoot,
                                          never past limit + 10
test_own_member_eviction         layout   new flows that evict flows of their own         S4
                                          member, spaced and back to back, leave the
                                          count unchanged
test_same_slot_distances         layout   an increment and a decrement of one slot 1, 2   S4, 6.6
                                          and 3 clocks apart, and three in a row
test_scan_and_lookups_same_slot  layout   lookups and RSTs 2 clocks before and 1 to 3     S4, 6.6
                                          after a scan op that removes entries of the
                                          same slot
test_pool_full                   layout   every member full: LIMIT, one POOL_FULL,        6.3, 6.11
                                          POOL_LIMIT after SNAPSHOT, rehome and RST with
                                          LIMIT leave the entry, POOL_FULL masked
test_flowlet_boundary_limit      layout   a flowlet boundary whose selection gives LIMIT  6.10
                                          keeps the member with no event and no count
test_full_root                   layout   a full slot leaves the tree root, and the root  6.5, 6.11
                                          check uses the maps of the lookup's version at
                                          9, 10 and 11 clocks
test_full_and_empty_episodes     layout   POOL_FULL and POOL_EMPTY in turn keep separate  6.3
                                          episodes
test_commit_adds_limited_member  layout   a commit adds a limited member with lookups in  6.6, 6.11
                                          flight, one with a carried count above its
                                          limit
test_ring_between_levels         layout   the ring's slot filled or freed between its     S5
                                          two levels at distances 8 to 12, never LIMIT
                                          while a slot is free
test_decrement_kinds             layout   every decrement kind (eviction, RST, FIN and    6.11, I4
                                          close timeout, aging, purge after MEMBER_DOWN
                                          and after a range change, rehome, new
                                          flowlet), each count read back
test_scan_removes_nine           layout   one scan op removes eight ways and its stash    S1, 6.11
                                          entry, each slot freed at its own edge
test_ecc_lost_count              layout   a double-bit error leaves the count one high,   6.11, I4
                                          through a lookup and a scan op, until
                                          MEMBER_ADD after retirement clears it
test_ramp_stages                 both     every stage boundary by CONN_STATE, CONN_LIMIT  S2, S3
                                          and LIMIT decisions, with TICK_PERIOD zero and
                                          no stale limit
test_ramp_restart                both     a ramp goes on through MEMBER_DRAIN and a new   6.11
                                          MEMBER_ADD starts it again
test_stage_and_count_one_edge    both     RSTs from 16 clocks before to 15 after each of  6.6, 6.11
                                          32 walker writes
test_ramp_period_zero            both     RAMP_PERIOD zero ends a ramp at once            S3
test_ramp_period_one             both     a ramp at RAMP_PERIOD 1, its smallest value     S3
test_reset_mid_ramp              both     reset in mid-ramp and mid-traffic with counts   reset, 6.11
                                          nonzero, a window read in the first clock
                                          after reset answered after the sweep with zero
===============================  =======  ==============================================  ==============

In the minimal build SCAN_FORCE reads zero, so the forced scan slot tests
check there that it stays zero and that the same streams run with the
scanner on and no stall.

3.1 Closed-loop balance
-----------------------

The balance test closes the loop through a plant of backend queues
(``dv/env/plant.py``). Every decision that names a member adds one flow's bytes
to that member's queue, and every queue drains at its own service rate in every
clock. Each member's depth is sampled once per report period, with the members
spread evenly over the period, and the record enters ``s_tel`` 1,000 clocks
after its sample. From the end of the warm-up the plant takes, in every clock,
the deepest queue and the mean queue in bytes. The figure is the ratio of their
time averages, and it must not exceed 2.0. The same ratio of queue depth
divided by service rate (the queueing delay in clocks) is printed as well. It
is not checked, because the requirement speaks of queue depth, and weights
proportional to service rate aim at equal delay, which puts the fastest
member's queue at 1.6 times the mean in bytes even when the balance is
perfect.

The settings of the loop are listed below with the reason for each. The
members, the rate spread, the delay, the policy and ``d`` are fixed by the
requirement. The others are the choices a user of the block would make.

==============  ===============================  ==========================================
Setting         Value                            Reason
==============  ===============================  ==========================================
members         32 slots of one pool             requirement
service rates   64 to 256 bytes per clock,       4:1 spread of the requirement, with both
                uniform, seed 82                 ends present
weights         round(255 x rate / 256)          proportional to service rate
offered load    90% of the total service rate    upper end of a realistic load, where queues
                                                 hold more than one flow
new flows       one per clock                    every lookup is a new flow, the densest
                                                 arrival the port takes, so flows are as
                                                 small as the load allows
flow size       fixed, 4,547 bytes               the block cannot see a flow's size, so a
                                                 spread of sizes only adds noise that no
                                                 policy can remove
report period   1,024 clocks per member          per-queue telemetry every 1.8 µs, one
                                                 record every 32 clocks at the port
TEL_SCALE       3 (8 bytes per load unit)        depths stay far below 16-bit saturation,
                                                 and weighted keys keep a useful resolution
PEND_SHIFT      9 (512 load units)               nearest power of two to one flow in load
                                                 units (568)
alpha           0                                each sample is taken as it is, because the
                                                 records are already 1,000 clocks old
hyst            0                                every change of load is published
stale limit     0                                late records are normal here, and a stale
                                                 mark would hand the pool to the ring
TPEND_SHIFT     15                               the least-loaded run has no pending counts
warm-up         4,000 clocks, then 20,000        every member's first record has arrived
                measured                         by clock 2,024
==============  ===============================  ==========================================

The least-loaded run uses the same plant, rates and weights in a weighted
least-loaded pool. For each record interval (32 clocks) it also takes the share
of new flows that went to the single most chosen member, and prints the
average share. As a reference that does not involve the block, the test also
runs weighted P2C with ``d = 2`` in Python on the same plant, drawing
candidates from two banks as the block does but comparing exact current depths
with no pending count.

The figures measured in the simulator are listed below. The first row holds
the committed settings with the two-generation pending count (Stilton-LB
Interface Specification, section 7.2). The second attempt changes only TEL_SCALE to 4,
which leaves PEND_SHIFT at 9, so that a pending selection counts 8,192 bytes
(about two flows). It gains 0.02 in bytes but loses 0.06 in delay, and the
matching attempt of 3.2 loses 0.13 in bytes, so it was not kept. Before the
two-generation pending count the committed settings measured 2.52 in bytes and
3.39 in delay, and PEND_SHIFT 10 measured 2.47 and 3.46.

==========================================  =====  ======  =========  ===========
Run                                         Bytes  Delay   Top share  Mean depth
==========================================  =====  ======  =========  ===========
weighted P2C, TEL_SCALE 3, PEND_SHIFT 9     2.56   3.46    12.5%      18,993 B
weighted P2C, TEL_SCALE 4, PEND_SHIFT 9     2.54   3.52    12.5%      19,246 B
least-loaded, no pending count              5.45   11.50   99.9%      1,638,604 B
P2C on exact depths (reference)             2.42   2.71    9.9%       5,456 B
==========================================  =====  ======  =========  ===========

An earlier model left out records accepted on the lookup's own edge, and the
RTL of that time let a record's clear miss selections accepted up to seven
clocks before it, so 33 decisions fell outside the possible winners with
PEND_SHIFT 9. With both fixed the run with PEND_SHIFT 9 has none.

The target is missed for three reasons. First, even the exact reference
reaches only 2.42, because at 90% load a queue holds about one flow on
average while the deepest of 32 holds several. Second, candidates are drawn
uniformly, so a member is a candidate in about one lookup in 16, and the
fastest member (5% of the service rate) must win about 80% of its draws. It
does so only when its key is well below the others', so the slow members run
at longer delays, as the higher ratio in clocks shows. Third, the sampler key
has no term for the bytes that a member has served since its sample. A depth
is 1,000 to 2,024 clocks old when it is used, several times the mean queueing
delay (about 120 clocks), and the pending count adds the flows sent since the
sample without removing what was served. A member's key therefore grows with
the age of its record, and members whose record has just arrived are
favoured. The two-generation count keeps the flows that the depth does not
show, yet the figure went from 2.52 to 2.56, and the four settings measured
so far lie between 2.47 and 2.56, 0.05 to 0.14 above the exact reference. An
earlier version of the test (records every 128 clocks per member, TEL_SCALE 4,
PEND_SHIFT 8, alpha 2, 80% load) measured 4.33. Without pending counts, least-loaded sends nearly every
new flow of a record interval to one member while others run idle, so the
queues keep growing through the run.

3.2 Closed-loop balance with connections
----------------------------------------

The second balance test (``test_closed_loop_conn``) keeps the plant, the
members, the delay and the policy of 3.1, and changes the traffic to
connections as a DPU in front of an inference cluster sees them. A connection
carries requests toward its member and the acknowledgements of the member's
streamed responses. Its first packet is a new flow, which the block places,
and every later packet is a lookup that hits and adds its own bytes to that
member's queue. The plant follows each connection to the member that its first
decision named and fails the test when a hit names another member. The figure
and the target are those of 3.1, and the queueing delay ratio is printed as
well.

The traffic and loop settings are listed below with the reason for each.
Settings not listed are those of 3.1.

==================  ===============================  ==========================================
Setting             Value                            Reason
==================  ===============================  ==========================================
lookups             one per clock                    the rated 575 M lookups/s, so every record
                                                     is 1,000 lookups old when it arrives
new flows           one in every group of four       the highest new-flow share of the traffic
                    lookups, at a random place in    target, which places the most connections
                    the group                        on each old record
first packet        72 bytes (SYN)                   a connection opens with a minimum frame
later packets       half 72 bytes, half uniform      acknowledgements of the streamed response
                    from 72 to 1,518 bytes           in minimum frames, and request segments up
                                                     to a full standard frame
lifetime            exponential, mean 4,000 clocks   real connections last seconds, which no
                                                     simulation reaches. Four delays keep a
                                                     connection sending long after the record
                                                     it was placed on, and the run still holds
                                                     several lifetimes
sender              each later packet comes from a   every open connection sends at the same
                    connection drawn uniformly from  mean rate, so about 1,000 are open and a
                    the open ones                    connection sends four packets on average
offered load        90% of the total service rate    as 3.1, a cluster sized to keep its
                                                     accelerators busy
service rates       the rates of 3.1 scaled so that  the same 4:1 spread, matched to the bytes
                    their sum is the offered bytes   that the traffic offers
                    per clock over 0.9
weights             round(64 x rate / fastest        proportional to service rate, and small
                    rate), 16 to 64                  enough that a weighted key keeps its
                                                     resolution at queues of a few KB
TEL_SCALE           1 (2 bytes per load unit)        queues up to 131,070 bytes stay below
                                                     saturation
PEND_SHIFT          nearest power of two to the      a pending selection stands for one
                    mean bytes of a connection in    connection, about 1,370 bytes, so 9
                    load units
warm-up             12,000 clocks, then 24,000       three lifetimes bring the number of open
                    measured                         connections to its steady level
==================  ===============================  ==========================================

The least-loaded run uses the same traffic in a weighted least-loaded pool
without pending counts, as in 3.1. The reference is weighted P2C with ``d =
2`` in Python on the same arrivals, which places each new connection on exact
current depths with no delay and then sends that connection's packets to the
member it chose. A second reference places each new connection on a member
drawn in proportion to its service rate, with no knowledge of the queues.

The traffic has 9,000 connections in each run, 1,355 bytes per connection on
average and 338.9 bytes per clock offered, so the service rates run from 4.8
to 19.1 bytes per clock and PEND_SHIFT is 9. The figures measured in the
simulator are listed below. The first row holds the committed settings with
the two-generation pending count, and before that count the same settings
measured 3.97 in bytes and 3.96 in delay. The second attempt sets TEL_SCALE 2
and PEND_SHIFT 10, so that a pending selection counts 4,096 bytes (about three
connections). It lowers the delay ratio but raises the byte ratio, so it was
not kept.

==========================================  =====  =====  =========  ==========
Run                                         Bytes  Delay  Top share  Mean depth
==========================================  =====  =====  =========  ==========
weighted P2C, TEL_SCALE 1, PEND_SHIFT 9     3.53   3.96   23.5%      4,304 B
weighted P2C, TEL_SCALE 2, PEND_SHIFT 10    3.66   3.86   23.3%      5,024 B
least-loaded, no pending count              7.79   14.41  99.9%      185,876 B
P2C on exact depths (reference)             3.68   4.79   22.3%      3,499 B
random by service rate (reference)          6.29   7.24   22.0%      8,293 B
==========================================  =====  =====  =========  ==========

The target is missed, and the exact reference misses it as well. A
connection's packets reach its member through the whole lifetime, long after
the placement, and about 31 connections share a member. Each queue therefore
rises and falls with the packets of connections it already holds, and at 90%
load this keeps the deepest of 32 queues well above twice the mean even with
exact depths. A policy can only steer the next connections. With the committed
settings the block measures 0.15 below the exact reference and far below
random placement, so the late records and the pending counts still steer. Least-loaded without pending
counts sends nearly every new connection of a record interval to one member,
and its queues grow through the run.
3.3 Random soak
---------------

The soak test runs every kind of stimulus at once and checks it with the same
scoreboard as the directed tests, so every decision, event and global counter
is compared with the model. Four pools are placed in 64-slot regions drawn by
the seed, and a pool's range moves and resizes only inside its own region. The
sizes of the build are read from BUILD, so one module serves all three builds.

Each round streams 3,000 lookups while one routine executes a batch of
commands and another sends telemetry records. The stimulus of a round is
listed below.

==================  ==========================================================
Stimulus            Mix
==================  ==========================================================
lookups             60% known flows of a configured pool, otherwise new flows,
                    4% to pools that are never committed, flags none, SYN,
                    FIN, RST or SYN with FIN, one in ten UDP
bucket pair         9 to 13 keys with both buckets equal, so both buckets fill
                    and the stash and eviction are reached
commands            8 to 15 of POOL_SET, a range move with its EPOCH_COMMIT,
                    MEMBER_ADD with or without a source, MEMBER_DRAIN,
                    MEMBER_DOWN and EPOCH_COMMIT, one in five refused, then a
                    commit of every pool
refused commands    every error code the build can give, compared in ERR_INFO,
                    ERR_CMD and ERR_COUNT and then cleared, RAMP in builds
                    with the flow table and a MEMBER_ADD with a limit among
                    the UNSUPPORTED commands of the minimal build
telemetry           one record every 2 to 40 clocks, sources shared by up to
                    four slots, 8% from unmapped sources, repeated, old and
                    far-ahead sequence numbers
registers           PEND_SHIFT, TPEND_SHIFT, TEL_SCALE, STALE_RATE (1 to 3)
                    and EVENT_MASK between rounds, stale limits of 0, 20, 40
                    or 80 units, drawn again by half of the POOL_SET commands
backpressure        random or burst pauses on both master streams, idle
                    clocks on the lookup stream
ECC                 one armed injection in most rounds, single-bit or
                    double-bit at random positions, half of the double-bit
                    errors on the valid bit
aging               IDLE_TMO 0 to 3, CLOSE_TMO 1 or 2, one or two tick moves,
                    then one scan op on every bucket or 40 scan ops between
                    600 lookups, in idle clocks at least nine clocks apart
limits              in builds with the flow table, every MEMBER_ADD of a
                    limited pool carries a limit of 1 to 12, half of them
                    with a ramp code of 1 to 4, and one MEMBER_ADD in five of
                    the other pools a limit of 400, half with a ramp code.
                    Each pool is limited with a chance of 0.6, and at least
                    one is. RAMP_PERIOD is 0, 16, 64 or 256 between rounds,
                    and EVENT_MASK enables POOL_FULL in four writes of five
==================  ==========================================================

After each round the global counters, the flow count invariant, the error
registers and the events are compared at a quiet point, and a SNAPSHOT is
compared for every pool and twelve slots, POOL_LIMIT included. The connection
window of every slot of the four regions (256 slots, every slot a pool of the
run can hold) is read and checked against the model, and the sum of the live
counts must equal LIVE plus the counts still held by entries lost to
uncorrectable errors, which is the model's sum of live counts less its LIVE.
In the minimal build the window of each region's first slot must read zero.
The limits, ramp codes, RAMP_PERIOD and the RAMP refusal draw from a
generator of their own, so the commands, lookups and records of each seed
are drawn as before. A build with the flow table fails the test when no
lookup of the run was decided LIMIT. A refusal is planned in every round
for each error code not yet provoked. A code still missing after the last round
is provoked in a closing phase, with commands made from the model's shadow
state and, where the state holds no target, a passing MEMBER_ADD or MEMBER_DOWN
first (a slot taken down is refused with RETIRING at once). The closing phase
runs only after the last round, so every seed keeps the random sequence of its
rounds. The test fails if any error code of the build was never provoked. Once
per run, lookups, records and four commands are in flight when ``rst`` is
raised for one to five clocks. A read of ID, a write of PEND_SHIFT and a lookup
are driven for the first edge after ``rst`` falls. The read and the write must
be taken at that edge, and the lookup must wait for the sweep and return
NOPOOL. The pools are then configured again.

The full-size default build runs four rounds, with the scanner passes in the
second and the reset in the third. The minimal and layout builds run six
rounds with the reset in the fourth.

The soak changes TPEND_SHIFT while pools are active and stale limits while
marks are set, uses a source again after one of its slots has left a range,
names slots that a full source already maps in SOURCE_FULL commands, and
injects double-bit errors on the valid bit. One kind of stimulus is still held
back. Records of a source wait while a command that changes its mapping
executes, and records of a pool's slots wait while its commit executes. The
specification lets such a record use the old or the new mapping and
descriptor (Stilton-LB Interface Specification, section 8.1), while the model
applies the new ones from the start of the command. To accept both, the model
would have to carry two EWMA histories for every slot that the record may or
may not update, and two sequence states for its source, because the first
record after a change of mapping is accepted whatever its sequence number.

3.4 Replay
----------

The replay test builds one stream from a fixed seed and plays it twice, each
time from a reset of the block. The stream configures three P2C pools with
``d`` of 2, 4 and 8, weighted where the build has weights, a least-loaded pool
in the default build, and a pool of two members. Three phases of 4,000 lookups
follow, with about one idle clock in four and a record every 8 clocks to a
random source at a random depth. The first phase is 60% new flows and the
others 30%, and a few lookups go to a pool that is never configured. Between
the phases a member is drained and the two-member pool is emptied. During the
last phase a member goes down and two pools are committed while lookups flow,
so the flows of that member rehome and the emptied pool takes new flows again.

Every transfer on the four streams is recorded with its clock counted from the
first clock after reset. The lookups and records of the two runs must be equal,
which shows that the stimulus itself was replayed. The decisions and events
must then be equal in value and clock, and both runs must pass the
scoreboard.

3.5 Flowlet table
-----------------

The flowlet table tests use one P2C pool of eight slots, one in each bank,
with FLOWLET_TICK_PERIOD 16 and a gap of 4 ticks. A flow seen again within 64
clocks therefore never starts a flowlet, and a flow idle for 80 clocks or more
always starts one. TICK_PERIOD stays at zero, so the coarse age never starts a
flowlet, and the tests wait 160 clocks wherever they need a real idle gap.
Each test checks every decision, event and counter against the model and then
checks that its stimulus reached the outcomes listed below.

==========================  ====================================================
Test                        Stimulus and outcome
==========================  ====================================================
test_flowlet_mode_switch    24 flows are placed in normal mode. Twelve busy
                            flows are sent in turn at one lookup per clock
                            while EPOCH_COMMIT turns flowlet mode on, and no
                            flow moves, including the twelve idle flows looked
                            up once in the new epoch. After an idle gap every
                            busy flow starts a flowlet. A second commit turns
                            flowlet mode off under the busy flows, and six of
                            the idle flows are looked up in normal mode. With
                            flowlet mode on again and after an idle gap, only
                            the six flows that no normal-mode write reached
                            still carry the mark and start a flowlet. After a
                            second idle gap all 24 do.
test_flowlet_stash          14 flows of one bucket pair fill both buckets and
                            six stash entries. After an idle gap each starts a
                            flowlet, and the same key follows 1 to 14 clocks
                            later and keeps the new member. Two more flows
                            then take the last two stash entries and a third
                            evicts a way, which shows that every flowlet
                            rewrote its entry in place. FIN and RST at a
                            boundary start no flowlet. POOL_FLOWLT, POOL_HIT
                            and POOL_NEW are compared after a SNAPSHOT.
test_flowlet_ecc            A new flow is written with an injected error and
                            read by its next packet 1 or 6 clocks later, or
                            after an idle gap. Single-bit errors are placed on
                            stamp bits 86, 93 and 101 and on the mark bit 102.
                            Double-bit errors are placed on the pairs (86,
                            102), (94, 101), (102, 110) and (90, 106). Events
                            and syndromes of each case must equal the model's.
==========================  ====================================================

A single-bit error on the mark or a high stamp bit would change the decision
if it were not corrected, because a cleared mark keeps a flow past its gap and
a high stamp bit makes the flowlet age look far beyond the gap.

3.6 Fabric loop
---------------

The fabric test closes a loop through paths of a fabric
(``dv/env/plant.py``). Each member of one flowlet pool is a path. A packet
enters its path when the decision leaves the block, waits in the path's FIFO
server, and arrives after the path's fixed delay. Each path reports the depth
of its server as telemetry. The traffic is long flows that send bursts of
packets with idle gaps between them, so flowlet mode can move a flow at every
burst while normal mode keeps it on its first path.

The settings are listed below with the reason for each.

===================  ===================================  ==========================================
Setting              Value                                Reason
===================  ===================================  ==========================================
paths                8 slots of one P2C pool, ``d = 2``,  every draw compares two different paths
                     one slot in each bank
path delays          100 to 310 clocks in steps of 30     the largest difference in path delay is
                                                          210 clocks
path servers         one packet every 8 clocks            the eight paths carry one packet per clock
                                                          together, the rate of the lookup port
flows                32 long flows                        about ten bursts per flow in the measured
                                                          part
bursts               32 packets, 24 clocks apart          a burst takes a third of one path
idle gaps            uniform, 900 to 1,300 clocks         above the 576 clocks that always start a
                                                          flowlet, so every burst starts one
offered load         0.54 lookups per clock               follows from the flows, leaving the paths
                                                          room so that queues stay short
flowlet tick period  64 clocks                            the idle time that starts a flowlet is
                                                          known to within an eighth of the gap
gap                  8 ticks (512 to 576 clocks of idle   more than twice the largest difference in
                     time)                                path delay, leaving room for queueing
telemetry            server depth at 1,500 bytes per      one record every 16 clocks at the port,
                     packet, each path every 128 clocks,  late by less than one report period
                     100 clocks late
TEL_SCALE            4                                    one packet is about 94 load units
PEND_SHIFT           8                                    a pending selection counts as about three
                                                          packets
alpha, hyst          0, 0                                 every report is used as it is
TICK_PERIOD          0                                    the coarse age stays at zero and the
                                                          flowlet tick does not wrap in the run, so
                                                          the flowlet age alone starts flowlets
run                  4,000 clocks of warm-up and 20,000   once in flowlet mode and once in normal
                     measured                             mode (gap 0) on a second pool
===================  ===================================  ==========================================

The test fails when a packet of a flow arrives no later than an earlier packet
of the same flow. Packets on one path stay in order, so only a flow that moves
too early can be overtaken. The check holds only while the paths keep the
premise of flowlet mode, so the test also fails when the largest difference in
the time from entry to arrival, queueing included, is not below the 512 clocks
of the gap, and when fewer than 100 flows moved to another path in flowlet
mode. Normal mode must give no flowlet.

Two figures are printed for each mode. The busiest-path figure takes, in each
window of 256 clocks, the packets sent to the busiest path and the mean over
the paths, and divides the sum of the first by the sum of the second. The
deepest-queue figure is the time-averaged deepest server over the
time-averaged mean server depth.

The figures measured in the simulator on the merged flowlet RTL are listed
below, with depths in packets. Both runs carry 13,061 packets, and the shortest
idle time between two bursts of a flow was 899 clocks.

================  =======  =======  ==========  ==========  ========  =====  ============
Mode              Busiest  Deepest  Mean depth  Spread      Flowlets  Moves  Out of order
================  =======  =======  ==========  ==========  ========  =====  ============
flowlet (gap 8)   1.74     4.04     1.09        325 clocks  380       316    0
normal (gap 0)    1.70     3.90     0.95        235 clocks  0         0      0
================  =======  =======  ==========  ==========  ========  =====  ============

No packet arrived out of order, and the largest spread stayed below the gap.
Flowlet mode gains nothing in balance on this traffic. The likely reason is
that every flow sends at one rate with one duty cycle, so a placement made
once at the first packet of a flow is about as even as one made at every
burst, while each flowlet is placed on records up to 228 clocks old. Before the flowlet RTL was merged the test
failed as it should, with no flow moved and sampler candidates that differed
from the model's.

A second traffic set runs on the same fabric and settings, once in flowlet
mode and once in normal mode on two more pools. Four long flows send bursts of
128 packets 16 clocks apart, half the rate of one path for 2,048 clocks, and 24
short flows send bursts of 4 packets 24 clocks apart. Every flow idles for 700
to 900 clocks between bursts, still above the 576 clocks that always start a
flowlet. The long flows send most of the packets, so placing each flow once
leaves a path with two long flows busier than the rest for the whole run,
while flowlet mode places every burst again. The same checks of order,
premise, moves and normal mode apply to this set.

Both sets were measured again on the RTL with connection limits, with the
results below. The even set's normal run is unchanged and its flowlet run
moved a little. The long flows send 62% of the 6,841 packets of their set.

==========  ========  =======  =======  ==========  ==========  ========  =====  ============
Set         Mode      Busiest  Deepest  Mean depth  Spread      Flowlets  Moves  Out of order
==========  ========  =======  =======  ==========  ==========  ========  =====  ============
even        flowlet   1.72     3.77     0.95        400 clocks  380       315    0
even        normal    1.70     3.90     0.95        235 clocks  0         0      0
long flows  flowlet   2.54     5.08     0.48        251 clocks  664       615    0
long flows  normal    2.51     4.24     0.38        234 clocks  0         0      0
==========  ========  =======  =======  ==========  ==========  ========  =====  ============

Placing each flow once leaves the busiest path at 2.51 times the mean with
long flows, against 1.70 with even flows, so that placement is uneven as
intended. Placing every burst again in flowlet mode does not improve it and
leaves a deeper queue. The likely reason is that each burst is placed on two
candidates with records up to 228 clocks old, and a long burst lasts 2,048
clocks, so a burst that lands beside another long flow stays there for its
whole length, and flowlet mode draws again for every burst. Five other mixes
of long and short flows were tried on the RTL before connection limits. In
three of them normal mode was the more even as well. With eight long flows at
two thirds of a path flowlet mode did better (2.21 against 2.47), but the
largest spread reached 527 clocks, past the premise of the gap, and with four
long flows at four fifths of a path the spread reached 900 clocks and four
packets arrived out of order in flowlet mode.

3.7 Flowlet pools in the other tests
------------------------------------

Flowlet pools are also part of the random soak, the replay, the throughput and
the power tests. Each addition runs where the build has the flow table.

=======================  ======================================================
Test                     Flowlet pool
=======================  ======================================================
test_soak                The first pool of the run is a flowlet pool. The seed
                         draws FLOWLET_TICK_PERIOD from 2, 4 or 8 clocks and a
                         gap of 2 to 6 ticks, and one POOL_SET of the pool in
                         five gives gap 0, so its commits switch the mode under
                         traffic. Each round adds bursts of four to eight
                         packets for six flows of the pool. A packet of a burst
                         follows the one before it after 1 to 3 x gap x
                         FLOWLET_TICK_PERIOD lookups, so flows are both kept
                         and moved. POOL_FLOWLT of the pool is compared in each
                         snapshot. The addition draws from a generator of its
                         own, so the rest of each seed's stimulus is as before.
test_replay              A sixth pool, P2C with ten members in 16 slots, has a
                         gap of 8 ticks at FLOWLET_TICK_PERIOD 16. About one
                         lookup in nine goes to 16 hot flows of the pool, so
                         flows are both kept and moved, and its members receive
                         records as well. A member of the pool is drained
                         between the first two phases. The first run must give
                         flowlet decisions and kept hits in the pool.
test_flowlet_throughput  50,000 lookups to a flowlet pool of 64 slots with a gap
                         of 8 ticks at FLOWLET_TICK_PERIOD 8, a quarter new, a
                         quarter to 16 hot flows and half to 2,000 known flows,
                         with one record per four clocks. SCAN_FORCE is 0, and
                         the port must not stall. In the minimal build the test
                         checks that a gap is refused with UNSUPPORTED.
test_power               A third run on a flowlet P2C pool with a gap of 4 ticks
                         at FLOWLET_TICK_PERIOD 64 prints its enable rates
                         beside the P2C and least-loaded runs. Only the two
                         runs in normal mode are held to 10%.
=======================  ======================================================

3.8 Closed-loop join
--------------------

The join test (``test_closed_loop_join``) adds one member to a busy pool under
the loop of 3.2 and shows what the new member takes while its telemetry
catches up. Each run starts with 32 members of a 64-slot pool carrying the
connection traffic of 3.2. Once the number of open connections has settled,
slot ``base`` is added with its own source and committed while lookups flow.
The new member takes the lowest slot of the range, so it wins every tie on
key, which is the worst case for a member whose queue reads empty. The pair of runs is made once in a weighted least-loaded pool and once
in a weighted P2C pool with ``d = 2``, each once with slow-start and once
without. The test runs in the layout build, where the ramp walker visits every
slot once in 256 clocks, so a stage is in effect within 264 clocks of becoming
due, far inside a stage of 4,096 clocks. The 4,104 places of its table hold
the thousand open connections of the loop without eviction.

The settings are listed below with the reason for each. Settings not listed
are those of 3.2.

==================  ===============================  ==========================================
Setting             Value                            Reason
==================  ===============================  ==========================================
pools               64 slots, weighted, 32 members   the members and policies of 3.1 and 3.2,
                    at ``base + 1`` to ``base +      with room for one more member in bank 0
                    32``, least-loaded or P2C
                    ``d = 2``
new member          slot ``base``, service rate the  a server like the others, whose queue is
                    mean of the 32 rates, weight     empty when it joins
                    from its rate
service rates       the rates of 3.2 scaled to the   3.6 to 14.5 bytes per clock, load 90%
                    offered bytes of this traffic    before the join and 87% after it
traffic             the connections of 3.2, each     a RST removes the entry at once, so the
                    ending with a 72-byte RST        live counts follow the open connections
                    packet in the next clock that    without aging, and the table is empty
                    opens no connection, and every   after each run
                    connection still open closed
                    the same way after the run
PEND_SHIFT          9                                one connection in load units, as in 3.2
TPEND_SHIFT         15                               as 3.2, the tree has no pending term
telemetry           every queue sampled once in      as 3.1, with 33 queues in the period
                    1,023 clocks, 1,000 clocks late
join                MEMBER_ADD and EPOCH_COMMIT      three connection lifetimes of warm-up
                    issued 12,000 clocks into the
                    run, under traffic
slow-start          limit 64, ramp code 4,           effective limits 4, 8, 16, 32 and 64,
                    RAMP_PERIOD 512                  4,096 clocks each, so the new member has
                                                     its full limit 16,384 clocks after the
                                                     commit, about twice the fair share of 30
                                                     connections
without slow-start  limit 0, ramp code 0             the member as it joins today
run                 12,000 clocks of warm-up and     the whole ramp and 7,600 clocks at the
                    24,000 after the join            full limit
report interval     1,024 clocks from the start of   one record of every queue in each
                    the commit                       interval
==================  ===============================  ==========================================

The test prints, for every report interval after the join, the new member's new
flows, its live count at the end of the interval, its mean queue depth and the
mean depth of the other queues, and in the runs with slow-start the stage range
that the model gives for the end of the interval. For each run it prints the
time-averaged deepest queue over the mean from the join to the end of the run.
The herd of a new member without slow-start is printed and not checked.

With slow-start the test follows the new member's live count from the
decisions, an increment for each insert and a decrement for each RST deletion.
After each decision the count must not exceed the effective limit of the
highest stage that the model allows for the full bits the lookup used, plus
the overshoot bound of 10 (Stilton-LB Interface Specification, section 6.11).
The count is also read through the connection window every 256 clocks and held
to the same bound, and every read is checked against the model. In the
least-loaded run, where the new member is the lightest member for most of the
ramp, its count must reach the effective limit of each of stages 0, 1 and 2
while the model holds that stage certain, which shows that the ramp steps and
that the limit is what holds the member back. Every decision of the four runs
is checked by the scoreboard, and the window of every slot reads zero once
the connections are closed.

The figures measured in the simulator are listed below, over the 24,000 clocks
from the join. The new member's peak is its largest live count, and the herd
is its new flows in the first two report intervals.

==============================  =====  =====  =========  ============  =====  =====
Run                             Bytes  Delay  Top share  Mean depth    Peak   Herd
==============================  =====  =====  =========  ============  =====  =====
least-loaded, slow-start        8.82   16.33  97.0%      140,610 B     67     6
least-loaded, no slow-start     8.66   16.01  99.8%      139,429 B     252    285
P2C d=2, slow-start             3.85   4.29   23.9%      2,996 B       37     7
P2C d=2, no slow-start          4.17   4.23   23.5%      3,237 B       38     19
==============================  =====  =====  =========  ============  =====  =====

Without slow-start the new member of the least-loaded pool takes nearly every
new flow of the pool for about 1,100 clocks, 285 flows, until its own records
show its queue. The queue grows to 171 KB, and the member takes no new flow
for the rest of the run while it drains. With slow-start the member holds 4,
8, 16, 32 and 64 flows in turn, at most 3 above its effective limit, and its
mean queue in a report interval stays below 18 KB. The least-loaded pool herds with or without the new member, as in
3.2, so its queues grow through both runs and the two ratios are alike. In the
P2C pool the pending count already spreads the new member's flows, so
slow-start changes little: 19 flows in the first two intervals without it and
7 with it, and the ratio in bytes fell from 4.17 to 3.85.

3.9 Scanner pace
----------------

The scanner pace test (``test_scan_pace``) checks that aging removes flows as
fast as a full stream brings them, so the table settles below its size. It
runs in the layout build, whose table holds 4,096 ways and 8 stash entries and
whose pass covers 512 indices. A pool of 16 slots has a limit on every
member, 64 to 184 in steps of 8, and one member in four ramps with code 2 at
RAMP_PERIOD 512. Lookups come in every clock, one in four a new flow and the
rest packets of the 128 newest flows, so a flow is seen for about 512 clocks
and then idles. SCAN_INTVL and SCAN_FORCE are both 20, so a scan op falls in
every 20th clock, and IDLE_TMO is 2.

The stream runs in 40 chunks of 1,024 lookups through the scan stream of 1.2,
which places every scan op in the model. Between chunks the scanner is
stopped, the global counters are compared with the model, and the aging tick
is moved by one at a quiet point. A tick that moved under traffic would leave
the model unsure which tick a lookup stored, and with limits that decide
selections the model must know when each flow is removed. The first 20 chunks
are the warm-up, about two passes. Every fifth chunk the connection window of
every slot of the pool is compared with the model and the sum of the live
counts with LIVE, and the same is done at the end.

The test fails when LIVE reaches the 4,104 places of the table at any quiet
point, when any flow is evicted after the warm-up, or when fewer flows are aged
than 95% of those inserted after the warm-up. A scan op that removed at most
one entry would remove one every 20 clocks against about 0.24 new flows a
clock, and would fail all three.

In the simulator the run took 62,900 clocks. After the warm-up 5,120 flows
were inserted and 5,165 aged, LIVE went from 1,734 to 1,689 with a peak of
1,765, no flow was evicted in the whole run, and no lookup was decided LIMIT,
because the limits of the pool add up to more than the flows it holds.

3.10 Connection limits in the other tests
-----------------------------------------

Limits and ramps are also part of the random soak (3.3), the replay, the
throughput and the power tests. Each addition runs where the build has the
flow table.

=======================  ======================================================
Test                     Addition
=======================  ======================================================
test_replay              A seventh pool, P2C with four members in 16 slots, has
                         limits of 6, 8, 10 and 12. About one lookup in 18 goes
                         to it, new flows and packets of earlier ones, one in
                         seven of them with RST, so its members fill, free a
                         place and fill again. Before the second phase a fifth
                         member with a limit of 48 and ramp code 2 is added
                         and committed, at RAMP_PERIOD 128. The first run must
                         give LIMIT decisions and new flows on the ramping
                         member. The pool draws from a generator of its own.
test_limit_throughput    50,000 lookups to a pool of 16 slots whose limits run
                         from 24 to 80 in steps of 8, 832 flows in all. 600
                         known flows are placed first. A quarter of the stream
                         are new flows and the rest go to the known flows, with
                         one record per four clocks. The members fill and most
                         new flows are then decided LIMIT, and the port must
                         not stall. The live counts are compared with the
                         model at the end. In the minimal build the test
                         checks that a limit is refused with UNSUPPORTED.
test_power               The write enable of the count store and the walker's
                         active signal (Stilton-LB Interface Specification,
                         section 12) are printed beside the three enables of
                         each run. They are not held to 10%.
=======================  ======================================================

3.11 Closed-loop ECN test
-------------------------

The ECN test (``test_closed_loop_ecn``) puts a congested link in front of
some members of the plant of 3.1 and shows how each key setting steers new
flows around it. The 32 members of one pool sit behind four shared links of
eight members each, slots ``base`` to ``base + 7`` behind link 0 and so on, so
every link has one member in each bank. Link 0 forwards less than its members
can serve, so its queue builds while the queues of its members stay short
and their depth records show little load. Links 1 to 3 forward every byte in
the clock it arrives, so their members see the plant of 3.1. Every member
reports both its queue depth and the ECN mark rate of its link. The test runs
in the default build, which has the tree and weights.

A decision that names a member behind link 0 adds the flow's bytes to the
link queue. The link forwards up to its rate in bytes every clock, in arrival
order, into the member queues, and each member queue drains at its service
rate as in 3.1. A flow joins the link whole, so the plant takes it as one
packet, and the flow is marked when it finds the link queue above the
threshold. Every flow has one size, so the share of flows marked is also the
share of packets and of bytes marked. The ECN record of a member behind link
0 carries ``min(65535, 65536 x marked / joined)`` over the flows that joined
the link in the member's last report period, and 0 when none joined. Members
of links 1 to 3 report a rate of 0.

The settings were fixed before any run and are listed below with the reason
for each. Settings not listed are those of 3.1.

==================  ===============================  ==========================================
Setting             Value                            Reason
==================  ===============================  ==========================================
members             32 slots of one pool, 8 behind   four shared links, each with one member
                    each of links 0 to 3             in every bank
service rates       the rates of 3.1                 the 4:1 spread of 3.1, so link 0's
                                                     members serve 1,455 bytes per clock
                                                     together
link 0              60% of its members' service,     its queue builds while its members'
                    873 bytes per clock              queues stay short
links 1 to 3        no limit                         only link 0 is congested
offered load        90% of the 4,471 bytes per       the load of 3.1, taken against what the
                    clock that the plant can         plant can serve
                    deliver (link 0 and the 24
                    members of links 1 to 3)
new flows           one per clock, fixed size of     a fixed arrival rate, every lookup a new
                    4,024 bytes                      flow as in 3.1
threshold           16,384 bytes in the link queue   about four flows and 19 clocks of link
                                                     0's service, short against the queueing
                                                     delay of about 120 clocks in 3.1
ECN reports         every member once per 1,024      two records every 32 clocks at the port
                    clocks, 16 clocks after its
                    depth sample
telemetry delay     1,000 clocks for both kinds      the delay of the requirement
ECN sequence        a count of its own for each      a record checked against the other kind
                    member, started far from its     would be dropped as old
                    depth count
PEND_SHIFT          9 (512 load units)               nearest power of two to one flow in load
                                                     units (503)
key settings        depth alone, then depth and      g 5 makes a fully marked member count
                    ECN with g 5, then ECN alone     8,191 load units, 64 KB at TEL_SCALE 3
                    with g 5, ecn_alpha and          or about sixteen flows, more than the
                    ecn_hyst 0                       deepest queue of 3.1 holds on average.
                                                     Each rate is taken as it is, as alpha 0
                                                     does for depth
pools               weighted P2C with ``d = 2`` and  the policies of 3.1, six runs in all
                    weighted least-loaded, each
                    under every key setting
==================  ===============================  ==========================================

Two figures are printed for each run. The delay figure takes, in each
measured clock, the end-to-end delay of every member, its link queue over the
link rate (link 0 only) plus its member queue over its service rate, and
averages the worst of the 32 over the measured clocks. The share figure is
the share of the new flows of the measured part that were sent behind link
0. The test also prints the share of the deliverable service that link 0
carries (19.5%), which a perfect balance would send there. The requirements
set no target for this test, so the figures are printed and not checked.
Every decision is checked against the model as in every other test, the
records of both kinds included. The test also fails when link 0 marked no
flow in the depth-alone P2C run, because the plant would then not hold the
congestion that it is built to show.

The fabric test of 3.6 also runs in the minimal build, where the block is a
per-packet path selector. Without the flow table every lookup selects
(Stilton-LB Interface Specification, section 6.3, rule 4 without the insert),
so each packet is placed on its own. Every path marks the packets that find
its server busy and reports the marked share as ECN records beside its depth
records. The even set of 3.6 runs once under each key setting, each on a pool
of its own, in an unweighted P2C pool with ``d = 2``. Settings not listed
below are those of 3.6.

==================  ===============================  ==========================================
Setting             Value                            Reason
==================  ===============================  ==========================================
build               minimal, gap 0                   no flow table, so every packet is placed
                                                     on its own
traffic             the even set of 3.6              the set whose depth-only placement 3.6
                                                     already measures
marking             a packet that finds at least 2   a path marks as soon as a packet has to
                    packets in its path's server is  wait behind more than the one in service
                    marked
ECN reports         each path every 128 clocks, 8    as the depth reports of 3.6, one record
                    clocks after its depth sample    every 8 clocks at the port
                    and 100 clocks late, the marked
                    share of the packets that
                    entered the path since its last
                    ECN report (0 when none did)
key settings        depth alone, ECN alone, and      g 2 makes a fully marked path count
                    depth and ECN, with g 2,         1,023 load units, about eleven packets
                    ecn_alpha and ecn_hyst 0         of server queue at TEL_SCALE 4
run                 4,000 clocks of warm-up and      as 3.6, on three pools
                    20,000 measured for each key
                    setting
==================  ===============================  ==========================================

The three runs print the figures of 3.6 in one table, so the ECN runs stand
beside the depth-only run. Packets of one flow take different paths here, so
the order check of 3.6 does not apply. The candidates of a lookup depend on
its fingerprint (Stilton-LB Interface Specification, section 7.1), so a flow
is always placed on one of the same two paths, and the keys only choose
between them. Every decision is checked against the model, ECN records
included, and a gap is refused with UNSUPPORTED.

3.12 State sync tests
---------------------

The state sync tests run on the two-block testbench of 1.5, except for the
minimal build test and test_sync_cex, which need one block, and the unit test
of stl_sync.
They run in the layout build, where a walk takes 4,608 clocks, unless the
table names another build. Review findings are named H1 to H5 as in the
Stilton-LB Design Review Findings, and sections as in the Stilton-LB Interface
Specification. The modules are listed below with what each checks.

======================  =======  ==============================================  ==============
Module                  Builds   Checks                                          Covers
======================  =======  ==============================================  ==============
test_sync_walk          layout   walks of an empty, a half-full and a full       14.4, 14.6,
                                 table under lookups, every location sent once   I9, I10, H5,
                                 between WALK_START and WALK_END, generations    6.2
                                 and sequence numbers, walk ops exactly W
                                 clocks apart at WALK_INTVL 9 and 20 with
                                 forced slots (``test_walk_spacing``),
                                 WALK_INTVL written down and up in mid-walk
                                 from five edges before to five after a due
                                 op, each op at the old or new W for three
                                 edges after the response and at the new W
                                 from the fourth
                                 (``test_walk_interval_change``), a walk in
                                 the mission's mix completed with one
                                 forced slot for each walk op and none closer
                                 than ``max(9, WALK_INTVL)`` clocks, its time
                                 printed (``test_walk_under_load``), the first
                                 walk op at the scanner's next index, aging
                                 and closing only with SCAN_INTVL not zero and
                                 purging always, the gate with
                                 ``m_sync_tready`` held low and no drop, a
                                 restart on a STATUS of the running generation
                                 and none on an older one, sync ops over
                                 empty, valid and lost entries with LIVE,
                                 SYNC_ADDED, SYNC_REMOVED and live counts
test_sync_link          layout   each record kind lost once and followed by a    14.3, 14.5,
                                 gap, a walk and IN_SYNC again, records with a   14.8, 14.9,
                                 bad CRC, kind or range counted, reported and    14.14, reset
                                 treated as lost, the checks of 14.5 in their
                                 order, unexpected records in each role,
                                 heartbeats on a quiet link and none at SYNC_HB
                                 zero, a timeout with the link cut, a geometry
                                 refused and cleared by a role write, a queue
                                 overflow under a held ``m_sync_tready`` with
                                 SYNC_DROPPED, one DROP event and the skip,
                                 STATUS on every change and at its period, and
                                 a reset of either block alone in mid-traffic
                                 and in mid-walk with a register access at the
                                 first edge after it, the pair IN_SYNC again
                                 within the bound of 14.14
test_sync_takeover      layout   promotion in IN_SYNC under traffic,             14.10, I11,
                                 ``s_lookup_tready`` within 40 clocks of the     H4
                                 write response, DATA after it unexpected, sync
                                 ops in flight decided before the first lookup,
                                 every flow on its old member, PROMO_STATE and
                                 PROMOTED, no flow aged before IDLE_TMO ticks
                                 after the restamp pass reached it and flowlet
                                 pools keeping their members on the first hit
                                 (``test_no_early_aging``), no restamp op with
                                 SCAN_INTVL at zero and one op in 64 clocks at
                                 SCAN_INTVL 64 (``test_restamp_pace``),
                                 demotion of the old active with the port low
                                 at once, the queue counted in SYNC_DROPPED and
                                 the offered record kept, a walk back to it,
                                 and ALONE written at a standby as a
                                 promotion. Limited pools past
                                 their limits at the active, then the exact
                                 live count, limit and state of every slot on
                                 the new active and LIMIT decisions there
                                 (``test_takeover_conn_limits``)
test_sync_review        layout   H1: the standby's commit of a new member lags   H1, H2, H3,
                                 the active's across a scanner pass of the       H5
                                 standby, both tables equal by a dump
                                 (``test_h1_standby_commit_lag``). H2: ALONE
                                 and ACTIVE written with a rehome between, and
                                 a reset of the active, each with the next
                                 sequence number equal to the standby's
                                 expected one, the standby leaving IN_SYNC at
                                 the first record
                                 (``test_h2_alone_active_round_trip``,
                                 ``test_h2_active_reset_aligned``). H3: the
                                 lost RST and the insert in the other
                                 subtable, PROMO_STATE OUT_OF_SYNC after the
                                 promotion (``test_h3_promotion_out_of_sync``).
                                 H5: a record in every clock with SCAN_FORCE
                                 set, standby scan ops exactly M apart with
                                 ``s_sync_tready`` low at each
                                 (``test_h5_standby_scan_ops``). H6: copies
                                 of five flows on members of two pools,
                                 decided on the first copy, with rehomes,
                                 RST and FIN on it and no member outside the
                                 pool (``test_duplicate_first_copy``). H12:
                                 ALONE written at four phases of a record
                                 stream and of a walk, with only the offered
                                 record leaving
                                 (``test_demote_while_streaming``)
test_sync_ecc           layout   single-bit errors planted by ECC_INJECT in      6.4, 14.6,
                                 the standby's sync op writes, met by a sync     14.7, 14.9,
                                 op and by the standby's scanner, scrubbed,      H9
                                 the pair IN_SYNC
                                 (``test_standby_ecc_corrected``), and
                                 double-bit errors taking the standby to
                                 OUT_OF_SYNC with ECC_LOST and a walk restoring
                                 both entries (``test_standby_ecc_lost``)
test_sync_soak          layout   one seed (21) of the random soak at an active   14.10, 14.12,
                                 with the standby attached and the link 80%      H10
                                 ready, ECC injections at the active, a
                                 takeover at a seeded point and traffic on at
                                 the new active, the flow count invariant at
                                 both blocks and every replicated flow on its
                                 member
test_sync_cex           layout   the counterexamples of the state sync models    14.4, 14.9,
                                 replayed with forged records. At an ACTIVE      14.14
                                 block in each state, STATUS(WALK, g),
                                 STATUS(IN_SYNC, g - 1) and, outside WAIT,
                                 STATUS(IN_SYNC, g) change no state, count
                                 nothing and raise no event
                                 (``test_quiet_status``). A standby IN_SYNC
                                 after walk 1 leaves on a DATA or HEARTBEAT
                                 stamped WALK with PEER_STATE and STATUS(OUT),
                                 the DATA applied, stays on WAIT and IN_SYNC,
                                 and follows WALK_START(2)
                                 (``test_standby_walk_stamp``). The streams
                                 that a standby sees from a reset active whose
                                 walk 1 starts on a delayed STATUS, and after a
                                 lost WALK_START(2), with sequence numbers
                                 lined up (``test_reset_active_restarts_walk``,
                                 ``test_lost_walk_start``). Lookups that change
                                 stash entries fill the stash lane around walk
                                 ops with ``m_sync_tready`` held, at nine
                                 phases, with SYNC_DROPPED equal to the lookup
                                 records missing, then a walk with the link
                                 held in bursts sends all its walk ops
                                 (``test_walk_gate_stash``)
test_sync_traffic       default  the mission's mix of 50,000 lookups, one new    H4, 14.13
                                 flow in four and each aged later, with the
                                 pair IN_SYNC and the link always ready, no
                                 stall and no drop, one record for each insert
                                 and each deletion, the record rate printed
                                 and the tables equal by a dump
                                 (``test_record_rate``)
test_sync_regs          all      reset values and write masks of the sync        4.1, 4.2, 14.1
                                 registers, SYNC_ROLE 3 refused with
                                 ROLE_REFUSED, SYNC_CTRL ignored outside
                                 ACTIVE, EVENT_MASK bit 7, the sync counters
                                 at 0x140 + 4 x index, the fields of
                                 SYNC_STATUS and SYNC_SEQ, SYNC_PEER, and the
                                 registers that read zero without the flow
                                 table
test_sync_minimal       minimal  both sync ports present, the role kept ALONE,   14.15
                                 ACTIVE and STANDBY refused, every record on
                                 ``s_sync`` taken and counted in
                                 SYNC_UNEXPECTED with a SYNC event,
                                 ``m_sync_tvalid`` never high, lookups
                                 unchanged
test_sync_restamp       default  a standby of 40 flows of a P2C pool promoted    6.7, 14.10,
                                 after an empty walk, SCAN_OPS counted over      H13
                                 idle clocks. At SCAN_INTVL 64 the count before
                                 the promotion, at the standby and during the
                                 restamp pass stays within the bounds of one
                                 scan op every 64 clocks, the port rises within
                                 40 clocks and every flow keeps its member
                                 (``test_restamp_pace``). At SCAN_INTVL 0 no
                                 scan op is issued across an idle promotion
                                 and a promotion with a lookup offered at
                                 every edge, taken back to back
                                 (``test_restamp_stopped``)
======================  =======  ==============================================  ==============

The unit test ``dv/units/sync/test_stl_sync.py`` drives stl_sync alone, with
its expected values from a reference of its own written from section 14. It
checks the lane and mask FIFO order, the drop rule and the skip, the gate at
25 free places, the CRC against an independent implementation and the check
value of section 14.2, the checks of 14.5 in their order, every row of both
transition tables of 14.9, the heartbeat, STATUS and timeout timers, the
takeover drain and the demotion. It also checks the walk stall of 14.4 with
the gate closed in mid-walk, its STALL event, SYNC_STALLS and the hold-off
until a transfer, and that every SYNC event lost at the unit's own queue is
reported to the counter of EVENT_DROP, two in one clock included.

4 Cover points
==============

The cover points below are reached by the tests that name them. A test
records its point (``env.cover.reached``) only after it has checked that the
point was reached and its scoreboard has passed, and ``make coverage`` fails
when a point has no record from any passed run of ``make test`` or of its
own. The eviction by age is checked
through the victim of the EVICTED event, and the other points by an
assertion of the test.

========================================  ==============================================
Cover point                               Test
========================================  ==============================================
HIT directly behind an insert (1 clock)   test_same_new_key
eviction with ages that differ            test_buckets_and_stash_full
ECC_LOST and ECC_CORR events              test_ecc_errors
status ROOT with an exact root            test_tree_paths_meet, test_descriptor_only_commit
status FALLBACK                           test_no_eligible_member, test_stale_pool_fallback
status EMPTY and POOL_EMPTY               test_no_eligible_member
four or more epochs within one stream     test_commit_in_flight
epoch wrap past 255                       test_many_commits
SLVERR on CMD_HI                          test_queue_full
REHOMED at distances 1 to 16              test_rehome_every_distance
EVICTED at distances 1 to 16              test_evict_every_distance
age deletion at distances 1 to 16         test_age_delete_then_same_flow
scan ops between refreshing hits          test_refresh_burst_with_scan
stash purge one clock before its lookup   test_stash_purge_before_hit
record and selection at -50 to 50 clocks  test_pending_around_record
AGED removal                              test_refresh_burst_and_scan, test_flow_invariant
CLOSED removal                            test_fin_until_close_timeout
PURGED removal                            test_flow_invariant
frozen bank cut inside a stream           test_snapshot_counters
MEMBER_ADD of a slot live in its epoch    test_add_of_live_slot
sweep step just before MEMBER_ADD         test_stale_mark_after_add
OVERLAP with an active range              test_range_ownership
commit takeover of a shadow member        test_range_ownership
forced scan slots under backpressure      test_forced_slot_under_load
reset in a forced scan slot               test_reset_in_forced_slot
new flowlet                               test_boundary_ages
boundary with an empty selection          test_pool_drained
unmarked hit in a flowlet pool            test_unmarked_then_same_key
boundary by coarse age                    test_idle_past_wrap
same key across a boundary (1 clock)      test_same_key_at_boundary
flowlet mark cleared in normal mode       test_flowlet_mode_switch
flowlet boundary of a stash entry         test_flowlet_stash
corrected flowlet mark at a boundary      test_flowlet_ecc
RAMP error and its check order            test_limit_fields
connection window registers               test_window_registers
limit reached one flow at a time          test_limit_one_at_a_time
burst overshoot of a limit                test_limit_burst
eviction of a flow of its own member      test_own_member_eviction
one slot changed 1 to 3 clocks apart      test_same_slot_distances
scan op and lookups changing one slot     test_scan_and_lookups_same_slot
every member of a pool full               test_pool_full
POOL_FULL and POOL_EMPTY episodes         test_full_and_empty_episodes
flowlet boundary with LIMIT               test_flowlet_boundary_limit
full slot leaves the tree root            test_full_root
limited member added in flight            test_commit_adds_limited_member
ring slot filled between its levels       test_ring_between_levels
every ramp stage boundary                 test_ramp_stages
ramp started again by MEMBER_ADD          test_ramp_restart
stage and count change at one edge        test_stage_and_count_one_edge
RAMP_PERIOD zero ends a ramp              test_ramp_period_zero
ramp at RAMP_PERIOD 1                     test_ramp_period_one
reset in mid-ramp with live counts        test_reset_mid_ramp
depth and ECN records on one source       test_interleaved_kinds
records of kind 2 and kind 3 dropped      test_dropped_kinds
pools keyed on depth, ECN and both        test_pending_by_kind
ECN term saturated by its gain            test_sampler_exact_saturating
commit that switches a pool's key         test_key_switch_4096
walk completed under traffic              test_walk_under_load
sequence gap at the standby               test_sync_link
record with a bad CRC                     test_sync_link
record of an unknown kind                 test_sync_link
DATA record out of range                  test_sync_link
unexpected record at ALONE                test_sync_link, test_sync_minimal
unexpected record at ACTIVE               test_sync_link
unexpected record at STANDBY              test_sync_link
record queue overflow drop                test_sync_link
heartbeat on a quiet link                 test_sync_link
standby timeout                           test_sync_link
peer geometry refused                     test_sync_link
promotion in IN_SYNC                      test_sync_takeover
promotion out of sync                     test_h3_promotion_out_of_sync
demotion of the active                    test_sync_takeover
standby forced scan slot                  test_h5_standby_scan_ops
restamp pass ended                        test_no_early_aging
sync op replacing a valid entry           test_sync_walk
walk abandoned by a stall                 test_walk_stall
SYNC event lost at the sync unit's queue  test_sync_event_drop
========================================  ==============================================

4.1 Line and branch coverage
----------------------------

``make coverage`` runs the top-level lines of the default and minimal builds
in the test list under Verilator and merges the line and branch points of
both builds. The layout build is the default build at a smaller size, so its
lines are left out to save a third model build. A point counts as
covered when any run reaches it. The target fails when either figure is
below 90%, when a run fails other than by the known miss of its line, when an
exclusion no longer spans its function, or when a cover point of the table
above has no record.

A line marked ``coverage=no`` runs in ``make test`` only. In the selection
run of section 2.1 every line and branch point that such a line reached was
also reached by a line that ``make coverage`` runs. Its cover points are read
from its run of ``make test`` in the same build folder. ``make coverage``
waits for a ``make test`` that is still running and takes a record only from
a run of the current list that passed there. It fails when a marked line has
no run there, or failed there other than by the known miss of its line, so
``make test`` must run first when the target is run alone.

The exclusions of ``dv/coverage.vlt`` are listed below with their reasons.

========================================  =======  ==============================================
Exclusion                                 Build    Reason
========================================  =======  ==============================================
bound checkers (``dv/checkers``)          both     verification code, not design
constant functions                        both     ``crc_row``, ``data_position`` and
                                                   ``check_mask`` are called only to set
                                                   localparams, so they run during elaboration
                                                   and never in simulation
``stl_ftab_merge``                        minimal  the build has no flow table, so no table write
                                                   ever reaches the merge
========================================  =======  ==============================================

Verilator takes an exclusion by file and line range only, so each function
is named in a comment beside its range, and ``make coverage`` checks that the
range still starts at that function and ends at its ``endfunction``.

The figures of ``make coverage`` over the 29 top-level runs of both builds
were first taken before and after the exclusions above and the tests
test_register_readback to test_lost_way_behind_write of section 3. The last
rows before the last are the run of ``.ci/run`` at commit 42be0fe, with
flowlet mode, the forced scan slot and their tests, where 33 of the 33 cover
points of section 4 were reached. The last is the run at b4799f3, with
connection limits and their tests, where 52 of the 52 cover points were
reached.

======  ========================  ========================  ========================  ========================
Figure  Before                    After                     At 42be0fe                At b4799f3
======  ========================  ========================  ========================  ========================
line    83.5% (598 of 716)        99.0% (625 of 631)        98.8% (680 of 688)        97.2% (867 of 892)
branch  96.1% (1,188 of 1,236)    98.0% (1,197 of 1,222)    98.1% (1,307 of 1,332)    97.0% (1,779 of 1,834)
======  ========================  ========================  ========================  ========================

The points that no run reaches are listed below, and none of them is excluded.
The line points were read again from the annotated sources of the run at
42be0fe. The branch rows come from the earlier runs and were not checked
against it. The points left unreached by the run at b4799f3 in the connection
count unit and its neighbours were not read from its annotated sources.

==================================================  ==============================================
Point                                               Reason not reached
==================================================  ==============================================
ERR_COUNT set to one by an ERR_CLEAR write in the   needs a bus write in one exact clock, and the
clock a failing command ends (line)                 order of the two in that clock is not specified
last ``else`` of the command decision (line)        every opcode that passes the check has a state
                                                    of its own
32-bit saturation of the global counters and LIVE   needs 2^32 counted operations
held at zero (branches)
scanner and stale sweep timers held at 65,535       needs 65,535 clocks without a scan op or a
(branches)                                          sweep step
SNAPSHOT request while a snapshot runs (branch)     the engine takes no command before the running
                                                    SNAPSHOT has ended
same-source bypasses of the telemetry pipeline, a   need two operations on one entry in adjacent
forward of the load feeder, read during write of    clocks, which no test places on purpose
nine RAM instances (branches)
==================================================  ==============================================

5 Status
========

The latest ``.ci/run`` in a clean clone with an empty HOME, pinned to two
cores at commit 0951a60, ran 117 lines of the test list. 575 tests passed and
none failed, and the two closed-loop runs failed only on their balance ratios,
the known issues that the test runner excuses. A run pinned to six cores at
the same commit gave the same figures. ``make coverage`` reached 94.8% of
lines, 94.1% of branches and 77 of 77 cover points in both runs.

The table below is older. It lists the results of ``make test`` from one run
of ``.ci/run`` in a clean clone with an empty HOME at commit 42be0fe, before
the tests of connection limits, the ECN load key and the state sync. 288 tests passed and none
failed in 75 runs, and the two closed-loop runs failed as their known issues.
The model's own checks run under pytest. The closed-loop figures are
described in 3.1 and 3.2.

========================================  =======  ======  ======  ========================================
Run                                       Build    Passed  Failed  Notes
========================================  =======  ======  ======  ========================================
test_model                                model    23      0
test_stl_fifo                             default  4       0
test_stl_fifo WIDTH=8 DEPTH_W=2           default  4       0
test_stl_ingress                          default  8       0
test_stl_ingress BKT_W=9 HAS_FTAB=0       default  8       0
test_stl_port                             layout   2       0
test_stl_port                             minimal  2       0
test_stl_csr                              default  6       0
test_stl_csr                              minimal  6       0       every feature parameter 0
test_stl_csr SLOT_W=8 BKT_W=9             layout   6       0
test_stl_regs                             default  2       0
test_stl_ttree SLOT_W=5 POOL_W=3          default  4       0
test_stl_ttree                            default  4       0
test_stl_p2c                              default  7       0
test_stl_p2c                              minimal  7       0
test_stl_ftab BKT_W=5 SLOT_W=6            default  9       0
test_stl_ftab BKT_W=5 SLOT_W=6 HAS_ECC=0  default  9       0
test_stl_ram                              default  3       0
test_stl_ram WIDTH=9 ADDR_W=10            default  3       0
test_stl_ram WIDTH=22 ADDR_W=8            default  3       0
test_stl_ram WIDTH=146 ADDR_W=8           default  3       0
test_stl_ram WIDTH=16 ADDR_W=12           default  3       0
test_smoke                                default  2       0
test_smoke                                minimal  2       0
test_smoke, X start                       default  2       0
test_smoke, X start                       minimal  2       0
test_corners                              default  7       0
test_review                               default  13      0
test_commands                             default  4       0
test_commands                             minimal  4       0
test_csr_rules                            default  3       0
test_csr_rules                            minimal  3       0
test_telemetry                            default  7       0
test_telemetry                            minimal  7       0
test_tel_limits                           minimal  2       0
test_guarded                              minimal  4       0
test_guarded                              default  4       0
test_ecc_valid                            default  2       0
test_event_order                          default  1       0
test_counters                             default  4       0
test_counters                             minimal  4       0
test_throughput                           default  2       0       575 M lookups/s, no stall, latency 19,
                                                                   and a flowlet pool of 28,689 flowlets
                                                                   with no stall
test_throughput                           minimal  2       0       575 M lookups/s, no stall, latency 15, a
                                                                   flowlet gap refused
test_visibility                           default  5       0
test_visibility                           minimal  5       0
test_pending                              default  6       0
test_pending                              minimal  6       0
test_replay                               default  1       0       13,440 decisions, 238 events and 695
                                                                   flowlet decisions equal in both runs
test_replay                               minimal  1       0       12,000 decisions and 1 event equal in
                                                                   both runs
test_closed_loop                          default  0       1       deepest queue 2.56 x the mean (3.1)
test_closed_loop_conn                     default  0       1       deepest queue 3.53 x the mean (3.2)
test_power                                default  1       0       sampler 4.8 to 4.9%, tree 6.2 to 7.8%,
                                                                   table 4.8 to 4.9%, flowlet pool printed
                                                                   (sampler 56.1%, table 93.4%)
test_smoke                                layout   2       0
test_throughput                           layout   2       0       575 M lookups/s, no stall, latency 19,
                                                                   and a flowlet pool of 25,771 flowlets
                                                                   with no stall
test_power                                layout   1       0       sampler 5.0 to 5.2%, tree 6.2 to 7.8%,
                                                                   table 4.8 to 4.9%, flowlet pool printed
                                                                   (sampler 57.3%, table 93.4%)
test_soak, seed 11                        default  1       0       98 s
test_soak, seed 12                        default  1       0       94 s
test_soak, seed 13                        default  1       0       135 s
test_soak, seed 14                        minimal  1       0       85 s
test_soak, seed 15                        layout   1       0       164 s
test_registers                            default  3       0
test_registers                            minimal  3       0
test_ranges                               default  4       0
test_ranges                               minimal  4       0
test_rehome_distances                     default  1       0
test_evict_distances                      default  1       0
test_ecc_forwarded                        default  1       0
test_flowlet                              default  10      0
test_flowlet_config                       default  1       0
test_flowlet_config                       minimal  1       0
test_flowlet_table                        default  3       0
test_fabric                               default  1       0       no packet out of order, busiest path
                                                                   1.74 x the mean in flowlet mode and 1.70
                                                                   x in normal mode (3.6)
test_scan_force                           default  5       0
test_scan_force                           minimal  5       0
test_scan_force                           layout   5       0
========================================  =======  ======  ======  ========================================

An earlier RTL failed the X start, because the sampler's winner compare read
the registers of banks it had not read, and failed
``test_pending_around_record``, because a selection accepted one to seven
clocks before a record of its slot was left standing by that record's clear.
Both are fixed. The first soak runs found four more faults, one in the RTL, one
in the CSR checker and two in the model, and all are fixed. An ECC event of a
way read within a few clocks of its injected write carried syndrome 0, because
the write merges of the table view did not carry the syndrome.
``test_syndrome_near_write`` fails on that RTL at the first distance, one
clock. The CSR checker wanted the configuration bus quiet in the clock in which
``rst`` is first sampled, where the bus register still shows its last value.
The model held slots surely stale too early after a change of STALE_RATE, and
never stale once a commit had moved them out of the range. Seed 12 provoked
every code but RETIRING in its rounds, and the closing phase provokes it with a
MEMBER_ADD of a slot that is still retiring. The seeds 11, 13, 14 and 15
provoke every code in their rounds. The closing phase was also run for every
code of the build, each after its setup commands, on a copy of the test that
was not kept, and seeds 12, 14 and 15 passed with every refusal matching the
model. The times given are wall times of runs made three at a time on a shared
machine. The testbench runs at roughly 1,500 clocks per second on the default
build when the machine is otherwise idle.

The exact sampler check was also run with the model's draw moved to the next
entry of each bank list, on a copy that was not kept. ``test_smoke``,
``test_throughput`` and ``test_replay`` of the minimal build then failed on P2C
members outside the candidates, while ``test_commands`` and
``test_visibility``, whose pools hold at most one member per bank, still
passed.

In the run at 421d047, 2,768 of the 4,498 selections of ``test_replay`` in the
default build and 7,551 of 10,537 in the minimal build had exactly one
possible outcome. The rest are open only through loads and pending counts
inside their windows.

``test_sample_saturates`` failed in its third case at 421d047. It expected
member 25 (load 65,534) to win over member 24 (load 65,535), but at
PEND_SHIFT 0 member 25 still held one pending selection from the previous
case, so both keys were 65,535 and the tie went to member 24, as the model
also gives. Both tests of ``test_tel_limits`` now send each record twice, so
both pending generations are retired and the keys hold the loads alone.

In the minimal build ``test_tree_pending_term`` has no tree to test, so it
checks only that a least-loaded POOL_SET is refused with UNSUPPORTED.

A pending count kept through a reset cannot be seen at the ports on its own,
because a slot takes part in a pool again only after MEMBER_ADD, which clears
both generations too. The probes of ``test_reset_mid_traffic`` therefore show
that the slots selected before the reset start again from zero once they are
added back.

The forced scan slot tests, the throughput test with the scanner on and the
soak with its former hold-backs were run on the RTL that adds SCAN_FORCE,
outside the clean-clone run above. Their results are listed below.

===================  =======  ======  ======  ============================================
Module               Build    Passed  Failed  Figures
===================  =======  ======  ======  ============================================
test_scan_force      default  5       0       M 2: 22,877 forced slots, a pass in 14,294
                                              clocks, RETIRING cleared 32,594 clocks after
                                              the commit against a bound of 32,808
test_scan_force      minimal  5       0       SCAN_FORCE reads zero, no stall
test_scan_force      layout   5       0       M 8: 1,311 forced slots, a pass in 2,959
                                              clocks, RETIRING cleared 7,991 clocks after
                                              the commit against a bound of 8,238
test_throughput      all      1 each  0       no stall in 50,000 lookups with the scanner on
test_soak, 11 to 15  all      5       0       every former hold-back but the records during
                                              a mapping change, valid-bit errors in seeds 11
                                              and 13, own-slot SOURCE_FULL in 11 and 15
===================  =======  ======  ======  ============================================

The tests of sections 3.3, 3.6 and 3.8 to 3.10 were run on the RTL with
connection limits, outside the clean-clone run above, two runs at a time on a
shared machine. Their results are listed below with the wall time of each run.

=====================  =======  ======  ======  ==========================================
Module                 Build    Passed  Failed  Figures
=====================  =======  ======  ======  ==========================================
test_closed_loop_join  layout   1       0       figures of 3.8, 222 s
test_scan_pace         layout   1       0       figures of 3.9, 71 s
test_throughput        default  3       0       limited pool: 248 inserts and 12,252 LIMIT
                                                decisions in 50,000 lookups, no stall,
                                                587 s
test_throughput        minimal  3       0       limit refused with UNSUPPORTED, 121 s
test_throughput        layout   3       0       limited pool: 245 inserts and 12,255 LIMIT
                                                decisions, no stall, 560 s
test_replay            default  1       0       653 LIMIT decisions and 54 new flows of the
                                                ramping member equal in both runs, 61 s
test_replay            minimal  1       0       33 s
test_power             default  1       0       count store 4.8 and 4.9%, walker 0.0%,
                                                flowlet pool count store 50.3%, 42 s
test_power             layout   1       0       count store 4.8 and 4.9%, walker 0.0%,
                                                flowlet pool count store 49.6%, 21 s
test_fabric            default  1       0       figures of 3.6, 88 s
test_soak, seed 11     default  1       0       3,800 LIMIT decisions, 166 s
test_soak, seed 12     default  1       0       4,985 LIMIT decisions, 180 s
test_soak, seed 13     default  1       0       2,929 LIMIT decisions, 172 s
test_soak, seed 14     minimal  1       0       window reads zero, 26 s
test_soak, seed 15     layout   1       0       13,533 LIMIT decisions, one and two counts
                                                held by lost entries at quiet points, 130 s
=====================  =======  ======  ======  ==========================================

The three enables of the power test that are held to 10% read as in the
earlier runs of the table above. The count store is written at about the rate
of new flows, 5% of the lookups, and the walker is idle because no member of
the power test ramps.

At an ACTIVE block with no standby (``test_power_active``) the three enables
read as at ALONE in both builds. The record queue and ``m_sync`` each work in
4.8% of the clocks of the P2C run and 4.9% of the least-loaded run, the rate
of new flows, and no sync op is made because ``s_sync`` is idle. The run adds
about 20 s of simulation to each of the two lines.

6 Readings of the specification
===============================

The model takes the readings below where the specification leaves a choice.

* ``closing`` in a decision is set when this packet carries FIN and the entry
  is kept (rule 2 or a rehome), and is zero on later packets of a closing flow.
* A rehome keeps the entry's closing mark unless the packet carries FIN (set)
  or SYN (cleared).
* A slot is RETIRING from its MEMBER_DOWN until SCAN_PASSES has advanced by
  two after the commit that took it down ended.
* Telemetry uses alpha, hysteresis and the stale limit of the pool's active
  descriptor.
* MEMBER_ADD clears the slot's load and both pending generations, so a
  re-added slot starts as a new one.
* A record retires the generation of the selections accepted before it and
  none after it. The
  bounds of 9.1 say when each change is seen, and a count that mixed the
  order would break one of them once both were past their bounds.
* A change of one slot's tree key reaches its pool's root within the tree
  window of 1.2 even while other slots keep changing. The bound of 9.1 is
  stated from the last change of any slot, but a root that lags behind
  unrelated records of other pools would make that bound useless under
  traffic.
* A scan op covers index SCAN_OPS mod 2^BKT_W, because the scanner starts at
  index 0 after reset and takes one index per scan op. A pass ends with the
  scan op of index 2^BKT_W - 1.
* A double-bit injection with both positions equal inverts that one bit.
* A lost way whose stored valid bit reads zero is neither counted in ECC_LOST
  nor taken off LIVE. The specification does not say how LIVE counts such a
  flow, so tests that need a lost flow keep the injection off bit 85.
* A write of SCAN_INTVL or SCAN_FORCE is timed from the edge at which its
  write response rises, and a forced slot up to four clocks after that edge
  may still follow the old setting.
* POOL_FLOWLET, which counts new flowlets in section 6.10 of the
  specification, is counter group 8 (POOL_FLOWLT) of section 10.2.
