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
rules, the sampler's candidate banks, the tree root as an argmin, telemetry
with EWMA, hysteresis and stale marks, events and all counters. Its own unit
checks (``dv/model/test_model.py``, run with pytest) compare the hashes with
the published check values of CRC-64/ECMA-182 and CRC-32/POSIX.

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
pool, flags         exact (hit, rehome, insert, delete, closing, reserved)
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
change may be applied or not, in any combination. Clears and increments
otherwise take effect in acceptance order, and a selection in the clock of a
record counts after its clear. The pending count therefore lies between the
certain selections after the latest clear of any kind and every selection
after the latest certain clear. A stale mark is certain only from the stale limit plus one full sweep after the
last stamp. A commit is possible from the start of its CMD_HI write and certain
once DONE_COUNT has counted it. Within a bank the candidate is any of the
bank's up members. When every such set has one member the check is exact, and
the directed tests of the tree and of telemetry are built that way. While the
scanner runs, an entry that a scan op could remove is taken as removed when the
decision shows a miss, and a whole pass is applied when the scanner stops.

Where a test needs a scan op at an exact place, it streams lookups in every
clock and leaves single idle clocks (``Bench.stream_with_gaps``). The scanner
can only work in a clock without a lookup, so each idle clock holds one scan
op, of index SCAN_OPS mod 2^BKT_W, and the model applies it at that place in
acceptance order. The test checks that SCAN_OPS moved by the number of idle
clocks.

2 Running
=========

``make test`` runs every line of ``dv/tests/list.txt``, each module in its own
simulator run from a random two-state start. The smoke test also runs from a
four-state start with every register at X (``start=x``) in both builds.
Modules that need the tree, the flow table or SECDED run in the default build
only. ``TEST_FILTER`` selects
lines by name, for example ``make test TEST_FILTER=default.test_smoke``.
The model's own checks run under pytest from a list line whose toplevel is
``pytest``, and their results count in the closing line like any other run.

3 Tests
=======

The top-level tests are listed below with what each checks and what it
covers. Requirement items are named as in the requirements (corner cases C1
to C6 in their order there, invariants I1 to I3), review findings as R1 to R8.

==============================  =======  ==============================================  ==============
Test                            Builds   Checks                                          Covers
==============================  =======  ==============================================  ==============
test_smoke                      both     two pools over commands, 1,800 lookups at one   I1, latency
                                         per clock with hits, misses and NOPOOL, random
                                         backpressure, also from an X start
test_sparse_pool                both     5 members in 64 slots never report EMPTY        R4
test_same_new_key               default  same new key on consecutive clocks, keys that   C1, R2
                                         share both buckets, FIN and RST right behind
test_tree_paths_meet            default  a record moves two slots of sibling subtrees    C2, R7
                                         of one root child, exact root after the bound
test_no_eligible_member         default  all draining, all down, re-added members,       C3, I3
                                         whole pool stale (FALLBACK), one member fresh
                                         again
test_commit_in_flight           default  four commits during 3,000 lookups               C4
test_buckets_and_stash_full     default  eight ways and eight stash entries full,        C5
                                         eviction by age, victim location and RST
test_ecc_errors                 default  double-bit error on a hit entry (ECC_LOST,      C6
                                         reselect, counted), single-bit error counted
                                         on every read
test_ecc_syndromes              default  syndromes of ten single-bit and five            C6, 6.4
                                         double-bit errors against values worked out
                                         from the code-word layout
test_write_then_same_flow       default  FIN, RST, rehome and eviction followed by the   R1
                                         same flow at distances 1 to 16
test_age_delete_then_same_flow  default  scan op deleting an aged flow, then the same    R1
                                         flow at measured distances 1 to 16
test_refresh_burst_and_scan     default  tick move, 14 refreshing hits, scan deletes     R3
                                         six ways of one bucket pair
test_refresh_burst_with_scan    default  the same burst with seven scan ops between      R3
                                         its hits, the third deleting six ways
test_commit_between_packets     default  packet pairs of new flows across a commit that  R6
                                         takes a member down
test_root_convergence           default  measured clocks from a record to the root       R7
test_fin_until_close_timeout    default  closing flows stay on their member until        FIN review
                                         CLOSE_TMO, then CLOSED
test_readd_after_down           default  RETIRING until two scan passes, no old flow     retiring review
                                         returns to the slot
test_stash_hit_scan_delete      default  stash hits of a down member while scan ops      scan review
                                         purge, every reselection eligible
test_stash_purge_before_hit     default  scan op purging a stash entry exactly one       R12
                                         clock before the entry's lookup
test_descriptor_only_commit     default  range shrink and weighted change move the root  commit review
test_busy_flows_sampler         default  eight flows at 95% hits, sampler enable < 10%   sampler review
test_error_codes                both     every error code of 5.3, no effect, ERR_INFO,   commands
                                         ERR_CMD, ERR_COUNT and ERR_CLEAR
test_queue_full                 both     SLVERR on a full queue, QUEUE_FULL and          commands
                                         QUEUE_LEVEL, the refused command has no effect
test_many_commits               both     300 commits, one member untouched keeps flows   R5
test_drain_commit_down          both     DRAIN, commit, DOWN, commit with lookups in     R5, I3
                                         flight
test_sequence                   both     old, unmapped and wrapped sequence numbers      telemetry
test_ewma_hysteresis            both     EWMA and hysteresis seen through the winner     telemetry
test_fan_out                    both     one source on four slots, SOURCE_FULL           telemetry
test_stale_sweep                both     silent member turns stale, a record clears it   telemetry
test_stale_pool_fallback        both     whole pool stale, removing one member moves     R4
                                         only its flows
test_one_bank_pool              both     one bank at one selection per clock still       bank review
                                         accepts telemetry and commands
test_pending_around_record      both     one record, or eight in a row, and one          9.1
                                         selection at every distance from -50 to 50,
                                         pending count seen 60 clocks later
test_load_around_record         both     a raised load seen by every lookup from 40      9.1
                                         clocks after its record
test_selection_seen             both     a selection seen by probes 1 to 24 clocks       9.1
                                         later, then two members at one lookup per
                                         clock
test_snapshot_counters          both     snapshot counters quiet and while counting      counters
                                         (frozen bank is one prefix of the decisions)
test_flow_invariant             both     mixed FIN, RST, rehome, aging and purge, event  I3
                                         backpressure with drops
test_reset_mid_traffic          both     reset with lookups, records and commands in     reset
                                         flight, read and write on the bus at the first
                                         edge after reset, taken in that clock
test_outputs_quiet_in_reset     both     ready and valid outputs low in reset, sweep     reset
                                         length
test_throughput                 both     50,000 lookups, a quarter new, one record per   throughput,
                                         four clocks, no stall, rate printed             latency
test_closed_loop                default  32 queues with rates up to 4:1, telemetry       balance
                                         1,000 clocks late, deepest queue within 2x the
                                         mean (3.1), least-loaded herding printed
test_power                      default  95% hits, one record per 64 clocks at fan-out   power, R8
                                         four, P2C and least-loaded pools, each enable
                                         at most 10%
test_register_readback          both     reset value, every field of every RW register   registers
                                         and the command words read back, unlisted
                                         addresses read zero
test_counter_window_limits      both     CNT_DATA of groups above 7 and of indices past  counters
                                         the pool group reads zero
test_commit_to_disjoint_range   both     commit to a range that does not meet the old    5.5
                                         one with lookups in flight, and back again
test_source_remaps              both     MEMBER_DOWN unmaps a source, a slot that left   telemetry
                                         its range is added again with its own source
test_wide_ring                  both     FALLBACK over 1,024 slots with six members,     6.5
                                         including a wrap to the base
test_saturated_keys             both     sampler and tree keys saturated at 16 bits,     7.2
                                         ties to the lower slot
test_rehome_every_distance      default  rehome, then the same flow at distances 1 to    R1
                                         16, each one a hit on the new member
test_lost_way_behind_write      default  double-bit error on a new flow, the same flow   6.4
                                         1 to 16 clocks later (known issue)
==============================  =======  ==============================================  ==============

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

The figures measured in the simulator are listed below. The second attempt
differs from the committed settings only in PEND_SHIFT 10, so that a pending
selection counts about two flows.

==================================  =====  ======  =========  ===========
Run                                 Bytes  Clocks  Top share  Mean depth
==================================  =====  ======  =========  ===========
weighted P2C, PEND_SHIFT 9          2.52   3.41    12.6%      22,076 B
weighted P2C, PEND_SHIFT 10         2.47   3.46    12.6%      23,880 B
least-loaded, no pending count      5.45   11.50   99.9%      1,638,604 B
P2C on exact depths (reference)     2.42   2.71    9.9%       5,456 B
==================================  =====  ======  =========  ===========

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
at longer delays, as the higher ratio in clocks shows. Third, every record
clears the member's pending count, while the depth it carries predates the
last 1,000 clocks of selections (about 50 flows for the fastest member). The
key forgets those flows until the queue shows them. At these settings the
block stays 0.1 above the exact reference. An earlier version of the test
(records every 128 clocks per member, TEL_SCALE 4, PEND_SHIFT 8, alpha 2, 80%
load) measured 4.33. Without pending counts, least-loaded sends nearly every
new flow of a record interval to one member while others run idle, so the
queues keep growing through the run.

4 Cover points
==============

The cover points below are reached by the tests that name them. A test
records its point (``env.cover.reached``) only after it has checked that the
point was reached and its scoreboard has passed, and ``make coverage`` fails
when a point has no record from any run. The eviction by age is checked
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
age deletion at distances 1 to 16         test_age_delete_then_same_flow
scan ops between refreshing hits          test_refresh_burst_with_scan
stash purge one clock before its lookup   test_stash_purge_before_hit
record and selection at -50 to 50 clocks  test_pending_around_record
AGED removal                              test_refresh_burst_and_scan, test_flow_invariant
CLOSED removal                            test_fin_until_close_timeout
PURGED removal                            test_flow_invariant
frozen bank cut inside a stream           test_snapshot_counters
========================================  ==============================================

4.1 Line and branch coverage
----------------------------

``make coverage`` runs every top-level line of the test list under Verilator
and merges the line and branch points of both builds. A point counts as
covered when any run reaches it. The target fails when either figure is
below 90%, when a run fails that is not a known issue, when an exclusion no
longer spans its function, or when a cover point of the table above has no
record.

The exclusions of ``dv/coverage.vlt`` are listed below with their reasons.

========================================  =======  ==============================================
Exclusion                                 Build    Reason
========================================  =======  ==============================================
bound checkers (``dv/checkers``)          both     verification code, not design
constant functions                        both     ``crc_row``, ``lane_bits``, ``data_position``
                                                   and ``check_mask`` are called only to set
                                                   localparams, so they run during elaboration
                                                   and never in simulation
``stl_ftab_merge``                        minimal  the build has no flow table, so no table write
                                                   ever reaches the merge
========================================  =======  ==============================================

Verilator takes an exclusion by file and line range only, so each function
is named in a comment beside its range, and ``make coverage`` checks that the
range still starts at that function and ends at its ``endfunction``.

The figures of ``make coverage`` over the 29 top-level runs of both builds are
listed below, before and after the exclusions above and the tests
test_register_readback to test_lost_way_behind_write of section 3.

======  ========================  ========================
Figure  Before                    After
======  ========================  ========================
line    83.5% (598 of 716)        99.0% (625 of 631)
branch  96.1% (1,188 of 1,236)    98.0% (1,197 of 1,222)
======  ========================  ========================

The points that no run reaches are listed below. None of them is excluded.

==================================================  ==============================================
Point                                               Reason not reached
==================================================  ==============================================
ERR_COUNT set to one by an ERR_CLEAR write in the   needs a bus write in one exact clock, and the
clock a failing command ends (line)                 order of the two in that clock is not specified
last ``else`` of the command decision (line)        every opcode that passes the check has a state
                                                    of its own
``default`` arm of the pool counter field (line)    the pool groups 2 to 7 give fields 0 to 5 only
EMPTY when the ring finds no slot (line)            the ring finds an up slot whenever the up count
                                                    of the pool is above zero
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

The model's unit checks pass. Every line of the test list has run in the
simulator with ``make test``, and the top-level results are listed below.

==========================  =======  ======  ======  ============================================
Module                      Build    Passed  Failed  Failing test and reason
==========================  =======  ======  ======  ============================================
test_smoke                  default  2       0
test_smoke                  minimal  2       0
test_smoke, X start         default  2       0
test_smoke, X start         minimal  2       0
test_corners                default  7       0
test_review                 default  12      0
test_commands               default  4       0
test_commands               minimal  4       0
test_telemetry              default  6       0
test_telemetry              minimal  6       0
test_tel_limits             minimal  2       0
test_counters               default  4       0
test_counters               minimal  4       0
test_throughput             default  1       0       575 M lookups/s, no stall, latency 19
test_throughput             minimal  1       0
test_visibility             default  3       0
test_visibility             minimal  3       0
test_closed_loop            default  0       1       deepest queue 2.52 x the mean (3.1), no
                                                     decision outside the possible winners
test_power                  default  1       0       sampler 4.8%, tree 6.2 to 7.6%, table 4.9%
test_registers              default  2       0
test_registers              minimal  2       0
test_ranges                 default  4       0
test_ranges                 minimal  4       0
test_rehome_distances       default  1       0
test_ecc_forwarded          default  0       1       ECC_LOST syndrome reads 0 when the way is
                                                     read 1 to 12 clocks after its write
==========================  =======  ======  ======  ============================================

An earlier RTL failed the X start, because the sampler's winner compare read
the registers of banks it had not read, and failed
``test_pending_around_record``, because a selection accepted one to seven
clocks before a record of its slot was left standing by that record's clear.
Both are fixed. The testbench runs at roughly 1,500 clocks per second on the
default build when the machine is otherwise idle.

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
* MEMBER_ADD clears the slot's load and pending count, so a re-added slot
  starts as a new one.
* A record clears the selections accepted before it and none after it. The
  bounds of 9.1 say when each change is seen, and a count that mixed the
  order would break one of them once both were past their bounds.
* A scan op covers index SCAN_OPS mod 2^BKT_W, because the scanner starts at
  index 0 after reset and takes one index per scan op.
* A double-bit injection with both positions equal inverts that one bit.
* A lost way whose stored valid bit reads zero is neither counted in ECC_LOST
  nor taken off LIVE. The specification does not say how LIVE counts such a
  flow, so tests that need a lost flow keep the injection off bit 85.
