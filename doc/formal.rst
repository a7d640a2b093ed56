==========================
Stilton-LB Formal Proofs
==========================

1 Proofs
========

Four blocks are proved with SymbiYosys at small sizes: the winner tree
(``stl_ttree``), the flow table together with the selector's merge
(``stl_ftab`` and ``stl_sel``), the live count store of the connection
limits (``stl_conn``) and the record queue of the state sync unit
(``stl_sync``). All four proofs are bounded model checks. Each has
a cover task whose witnesses show that the bound reaches the cases it is meant
to cover, so a pass is not vacuous.

The tasks that ``make formal`` runs are listed below.

==============================  ==================  =====  ========  ===============
Task                            Size                Mode   Depth     Engine
==============================  ==================  =====  ========  ===============
``stl_ttree`` bmc               8 slots, 2 pools    bmc    22        abc bmc3
``stl_ttree`` cover             8 slots, 2 pools    cover  24        smtbmc yices
``stl_hazard`` bmc              2.1                 bmc    28        smtbmc bitwuzla
``stl_hazard`` window04 to 16   2.1, 3 operations   bmc    30 to 42  smtbmc bitwuzla
``stl_hazard`` cover            2.1                 cover  33        smtbmc yices
``stl_hazard`` window_cover     2.1, 3 operations   cover  39        smtbmc yices
``stl_hazard`` flowlet01, 11    2.1, 3 operations   bmc    38, 48    smtbmc bitwuzla
``stl_conn`` bmc                4 slots, 3-bit      bmc    20        smtbmc bitwuzla
``stl_conn`` ramp               4 slots, 3-bit      bmc    16        smtbmc bitwuzla
``stl_conn`` cover              4 slots, 3-bit      cover  20        smtbmc yices
``stl_sync`` bmc                4 records a lane    bmc    16        smtbmc bitwuzla
``stl_sync`` cover              4 records a lane    cover  20        smtbmc yices
==============================  ==================  =====  ========  ===============

The target fails when any task ends in anything but PASS, including a failed
or undecided task, a time-out (``FORMAL_TIMEOUT``, 1,800 s a task) and a
crash. The tasks run in parallel, one a core.

On the RTL of commit 53f53b0 every task of ``make formal`` passed, the two
flowlet tasks included (67 s and 78 s). The longest was the ``stl_hazard``
cover task at 199 s, with eight tasks at a time on a shared machine.

2 Flow table ordering
=====================

2.1 Harness
-----------

The harness ``formal/hazard/stl_hazard_formal.sv`` drives ``stl_ftab`` at L2
and feeds ``stl_sel`` at L14 through an eight-stage delay that stands in for
the sampler. The sampler's status and slot are free at L14, so the table is
proved for any member the sampler picks. The build has ``BKT_W`` = 3,
``SLOT_W`` = 2, ``POOL_W`` = 1 and ``HAS_ECC`` = 0. The way RAMs are the
behavioural branch of ``stl_ram_1r1w``, which returns the new word when a row
is read and written in the same clock. The macro branch gives the same result
through its bypass register, and the table relies on it for the writer 15
clocks ahead. The selector decides a write at L16, the encoder's output is
registered, and the RAM is written at L17. A reader 13 or 14 clocks behind a
writer takes the code word from the bypass at L4.

Each operation carries the aging tick and the flowlet tick of its acceptance
in its context, as the ingress gives them. The aging tick advances by zero or
one a clock and the flowlet tick by zero to three, so a short flowlet tick
period meets the lookups in flight. A lookup's pool gap is free from 0 to 3
in every clock, so flowlet mode and normal mode mix in one trace and a pool
can change mode between two lookups of one key.

Lookups use sixteen keys. Each key is hashed to row 0 or 1 of each subtable
by a choice made in reset and held, so keys share buckets from the first
operation on. The key is placed at both ends of the 64-bit fingerprint. Scan
ops take any of the eight rows, so they reach every stash entry. Every other
field of a lookup (FIN, RST, SYN, pool valid, epoch parity, aligned range, up
count zero or not) is free in every clock, and so is the tick step. Both
timeouts are chosen in reset and held.

The harness assumes the environment below.

=====================================  ========================================
Input                                  Assumption
=====================================  ========================================
``rst``                                high in the first clock only
operations                             none before ``ftab_init_done``
``keep_map0``, ``keep_map1``           a copy changes only while no lookup of
                                       its epoch parity is between L2 and L16
sampler slot                           kept in the lookup's epoch unless the
                                       status is EMPTY
pool range                             aligned, inside the four slots
tick                                   advances by zero or one a clock
flowlet tick                           advances by zero to three a clock
=====================================  ========================================

2.2 Reference
-------------

The reference ``dv/checkers/stl_hazard_ref.sv`` holds its own copy of both
subtables and the stash. It applies each operation at L15, in acceptance
order, with the rules of the Stilton-LB Interface Specification sections 6.3,
6.4 and 6.7, as if the operations ran one at a time. The match order,
placement, eviction, scan deletions and lost ways all follow the
specification, and the tick of an operation is the one it carries into the
selector. Nothing in the reference is read from the flow table or the
selector apart from the injection flag of a way write, which only simulation
sets.

2.3 Properties
--------------

The properties below are immediate assertions of the harness. Each one is
also a concurrent assertion of the same name in ``dv/checkers/stl_hazard_chk.sv``,
which is bound into every ``stl_sel`` of a build with the flow table, so every
top-level simulation runs it at full size.

===============================  ==============================================
Property                         Statement
===============================  ==============================================
``decision_matches_reference``   each decision (hit, member, status, rehome,
                                 insert, delete, closing, flowlet) equals the
                                 reference's
``writes_match_reference``       each new entry, its location and every
                                 invalidated location equal the reference's,
                                 so nothing is lost or duplicated. The entry
                                 includes the last-seen tick, the flowlet
                                 stamp and the flowlet mark
``scrub_matches_reference``      a scrubbed way is written with the
                                 reference's entry
``selection_ready``              a lookup that the reference resolves with
                                 rule 3 or 4, or at a flowlet boundary, has
                                 its selection started at L6, so no hazard
                                 and no flowlet flag is dropped
``one_key_one_entry``            a new entry never shares its key with a
                                 location that keeps its entry
``same_flow_same_member``        a lookup that follows the insert or rehome of
                                 its own key hits with that member when the
                                 member is still in range and kept
===============================  ==============================================

2.4 Depth
---------

Reset takes one clock and the initialization sweep eight, so the first
operation is accepted in step 9 and decides in step 23. A clocked assertion
samples the step before the one it is checked in, so a depth of ``N`` checks
the decisions of every operation accepted up to step ``N`` - 16.

========  =======  ==========================================================
Task      Depth    Traces checked
========  =======  ==========================================================
bmc       28       any four operations accepted back to back in steps 9 to
                   12, so each one meets the writes of the three ahead of it
                   (the selector's bypass, the selector view merge and the
                   last table merge)
windowNN  NN + 26  any three operations accepted in steps 9, 10 and 10 + NN,
                   so the third reads while the second's write is NN clocks
                   ahead of it, for NN from 4 to 16
flowletG  G + 37   any three operations accepted in steps 9, 21 and 21 + G,
                   for G of 1 and 11. The second reads after the first's
                   write has reached the table, so it can keep and mark the
                   entry without a selection, and the third reads while that
                   rewrite is in flight and can meet a boundary that only the
                   rewrite shows
========  =======  ==========================================================

Together the tasks put every writer from 1 to 16 clocks ahead of a reader,
which spans the whole window from the RAM read at L2 to the write at L17 and
the first read after it. In the window tasks the first two operations can
insert a flow and then delete, close or rehome it, so the third sees a write
that undoes an earlier one.

The cover tasks reach the witnesses below at the step that SymbiYosys reports.

=========================  ====  =============================================
Witness                    Step  Case
=========================  ====  =============================================
``hit_next_clock``         25    a new flow's second packet one clock behind
``shared_bucket_inserts``  25    two new flows of one bucket on adjacent clocks
``rehome_after_hit``       25    a rehome one clock behind a write of its key
``scan_deletes``           25    a scan op that deletes an entry
``hit_after_gap``          30    a new flow's second packet six clocks behind
``stash_written``          32    a ninth key in one bucket pair, to the stash
``hit_across_window``      38    a new flow's second packet 13 clocks behind
``flowlet_started``        25    a lookup of a flowlet pool starts a flowlet
``flowlet_after_hit``      25    a new flowlet one clock behind a write of
                                 its key
=========================  ====  =============================================

3 Winner tree
=============

The tree proof (``formal/ttree``) drives leaf updates of 8 slots in 2 pools
with aligned, disjoint ranges chosen in reset, and checks that each pool root
equals the lowest ``{class, key, slot}`` of its range once the pipeline has
settled. Keys are limited to their two low bits, because the tree only moves
and compares values, and two key bits with the two class bits already give
every order of eight leaves. Depth 22 spans reset, the 8-clock sweep, five
clocks of updates and the 8 clocks that settle the last one.

The cover task reaches two updates on consecutive clocks whose paths meet
one level below a root (``meet_below_root``) or at the root
(``meet_at_root``) in step 11, and a quiet pipeline after updates in both
pools (``settled_after_pair``) in step 20.

4 Live counts
=============

4.1 Harness
-----------

The count proof (``formal/conn``) runs ``stl_conn`` at ``SLOT_W`` = 2 with
3-bit counts and limits. Each clock the harness may present an increment, a
lookup decrement and a scan decrement on any slots, a configuration word and
a window read. It watches one slot chosen in reset and keeps its own count,
limits, ramp record and stage of that slot. The ``bmc`` task sends slot words
of MEMBER_ADD and of a fold only, so no ramp starts. The ``ramp`` task also
sends dirty words, the words that the command engine sends at EPOCH_COMMIT
for each slot of the new range, so a ramp starts at a commit and the walker
steps it. The cover task runs with the environment of the ``ramp`` task.

The harness assumes the environment below.

====================  ========================================================
Input                 Assumption
====================  ========================================================
``rst``               high in the first clock
every input           quiet until ``conn_init_done``
MEMBER_ADD            admin state UP, at least three clocks after the last
                      MEMBER_ADD
other slot words      a limit that one copy of the slot holds at the word's
                      time, as the engine's words do
dirty words           none in ``bmc``. In ``ramp`` any slot in any clock, but
                      never in the clock after a MEMBER_ADD word of that slot
RAMP_PERIOD           below 4. Free in every clock in ``bmc``, chosen in reset
                      and held in ``ramp``
RAMP_PERIOD restart   never
window reads          the watched slot, one open at a time
====================  ========================================================

A dirty word in the clock after a MEMBER_ADD word of its slot is left out
because the walker then takes the ramp code from a row read ahead of the add
and ends the ramp at once. The command engine ends MEMBER_ADD 10 clocks after
its slot word and sends the dirty words of a commit after its rebuild, so the
case cannot arise in the shipped design.

4.2 Reference
-------------

A configuration word on the bus in the clock before edge ``t``, the updates
in the clock after edge ``t`` and a walker visit in that clock have time
``t``, and the unit shows the changes of time ``t`` at edge ``t + 4``. The
updates of one time apply together, and the clear of a MEMBER_ADD of that time
follows them. The ramp state follows the Stilton-LB Interface Specification
section 6.11.

* The ramp time is zero after reset and advances by one every RAMP_PERIOD
  clocks, counted from the clock after reset.
* MEMBER_ADD stores the ramp code. With a code other than zero and a
  RAMP_PERIOD other than zero it arms the ramp and sets the stage to 0,
  otherwise it sets the stage to 4. It ends a running ramp.
* A slot word that leaves the slot anything but up holds an armed ramp, so it
  does not start at the next commit.
* A dirty word of an armed slot that is not held starts the ramp, stamped
  with the ramp time of its own time.
* The walker index is zero after reset and advances by one every clock. A
  visit of a ramping slot sets the stage due and ends the ramp at stage 4. It
  acts on the state before the word of its own time, and a MEMBER_ADD of that
  time overrides it.

The walker reads a pair two clocks ahead of its visits, so a visit one or
two clocks after the start of a ramp may wait for the next round. Section
6.11 allows the delay, and the harness takes the unit's choice at such a visit
and at no other. The next visit, four clocks later, must act.

4.3 Properties
--------------

The properties are listed below. Each is also a concurrent assertion of the
bound checker ``dv/checkers/stl_conn_chk.sv``, which keeps the ramp state of
every slot with the unit's own ramp time.

==========================  ==================================================
Property                    Holds
==========================  ==================================================
lane count                  the count that each lane computes for the watched
                            slot (the three update lanes, the shared lane and,
                            in ``ramp``, the walker's even and odd lanes)
                            equals the harness count, with updates of one slot
                            on two or three ports in one clock and in each of
                            the four clocks before
window count                a window read of the watched slot returns the
                            harness count, effective limits, stage and full
                            bits of its time
window ramp (``ramp``)      a window read returns the harness ramp code,
                            armed flag and ramping flag
stage (``ramp``)            the stage of the watched slot in the stage map
                            equals the harness stage at every edge
full bits                   both full bits of the watched slot equal
                            ``limit != 0 && count >= max(1, limit >> (4 -
                            stage))`` of their copy at every edge, with the
                            harness stage
==========================  ==================================================

The full bits of a MEMBER_ADD's slot may land one edge late, when the
recompute waits for an odd clock, so they are not checked at that edge.

4.4 Depth
---------

Reset takes step 0 and the sweep steps 1 and 2, so the first word is on the
bus in step 3 and has time 4, and a ramp can start at time 5 at the earliest.
A change of time ``v`` is in the maps at edge ``v + 4``, and a depth of ``N``
checks the changes of times up to ``N - 6``. The tasks check the traces
below.

========  =====  ============================================================
Task      Depth  Traces checked
========  =====  ============================================================
bmc       20     reset, the two-row sweep, four clocks of settling and twelve
                 clocks of updates, so the last update is checked after its
                 four-clock pipeline
ramp      16     the same stimulus with dirty words, up to time 10. After a
                 start at time 5 the first visit that must act comes at time
                 8, 9 and 10 for slots 3, 0 and 1. Slot 1 also has a visit at
                 time 6 and slot 2 at time 7, which the unit may make or leave
                 to the next round
========  =====  ============================================================

The cover task reaches updates of the watched slot on all three ports and
in nearby clocks, a window read of a ramping slot (``window_sees_ramp``), a
stage between 0 and 4 in the map (``middle_stage``), a walker write that ends
a ramp (``ramp_ended``) and a walker write that clears a full bit
(``walker_clears_full``). The ramp witnesses are reached in steps 11 to 14,
within the depth of the ``ramp`` task.

On this RTL the ``bmc`` task took 12.3 minutes of CPU time and the ``ramp``
task 7.1 minutes, each on its own core of a shared machine.

4.5 Left out
------------

The following parts of the ramp are checked only by the unit test and the
bound checker.

* The first visit of slot 2 that must act (time 11), and a second visit of
  one ramp for slots 0, 2 and 3 (times 11 to 13). They need a depth of 17 to
  19. A run at depth 17 passed but took 10.7 minutes of CPU time, so the task
  stays at depth 16.
* Ramps that last longer than the depth. A ramp is followed for at most five
  clocks after its start, so a long code or period keeps it at stage 0 within
  the proof, and the 16-bit ramp time never wraps.
* A write of RAMP_PERIOD and its restart, so a period that changes during a
  ramp and a write of zero that ends every ramp. The proof holds the period
  from reset to keep an exact reference of the ramp time.
* A dirty word in the clock after a MEMBER_ADD word of its slot (4.1).

5 State sync record queue
=========================

5.1 Harness
-----------

The queue proof (``formal/sync``) runs the whole ``stl_sync`` unit as an
ACTIVE block with ``BKT_W`` = 3, ``SLOT_W`` = 2, ``POOL_W`` = 1 and
``HAS_FTAB`` = 1. The queue takes its size from the shared definitions alone,
so the harness file ``stl_sync_size.vh`` is read right after them, in one
compilation unit with the RTL, and redefines the two values below. The RTL
itself is not changed.

===================  =========  =====  ======================================
Definition           Full size  Proof  Effect
===================  =========  =====  ======================================
``STL_SQ_DEPTH_W``   6          2      4 records a lane, 4 places in the mask
                                       FIFO
``STL_SQ_INFLIGHT``  24         1      walk gate margin, kept below the lane
                                       size
===================  =========  =====  ======================================

The stage FIFO toward the emitter keeps its four places. The receiver side
is idle, so no STATUS arrives, and walks start only on a SYNC_CTRL.WALK
write. The harness assumes the environment below.

=====================  ========================================================
Input                  Assumption
=====================  ========================================================
``rst``                high in the first clock only
SYNC_ROLE              ACTIVE written in the second clock, then ALONE written
                       once at any later clock or never
operations             none before the block is ACTIVE or after the clock of
                       the ALONE write, otherwise any lane mask, bucket
                       indices and stash entry in every clock
flow state             free for the watched record, zero for every other one
walk ops               a lane mask other than zero and the generation of a walk
                       already started. The first op of the newest walk carries
                       the first flag and no later op does, and no op of that
                       walk follows the one with the last flag. Ops of older
                       walks carry any flags
SYNC_CTRL.WALK         any clock while the block is ACTIVE
``m_sync_tready``      free in every clock
SYNC_HB                free in every clock
``s_sync_tvalid``      low
=====================  ========================================================

Walk ops are not held to the walk gate, so they can be dropped like any
other operation, which abandons their walk. A walk ends early only by a
drop or by a new SYNC_CTRL.WALK.

5.2 Watched record
------------------

The harness numbers the operations that carry at least one lane, and watches
one record, given by an operation number and a lane that are chosen in reset
and held. The queue decides an operation one clock after the write-back, and
a drop reaches the state machine, the emitter and the counters one clock
later. The DATA records of the operations that are not dropped take
positions in operation order, and in lane order within an operation, so the
watched record has the position of every record of earlier operations that
entered plus the lanes below its own. Its expected content (location and flow state fields,
with closing, member and fingerprint zero when the entry is not valid) is
built from the record layout of the Stilton-LB Interface Specification,
section 14.2.

Only the watched record carries a flow state, and every other record
carries zero. The queue and the emitter move the flow state without
branching on it, so a record that is lost, repeated, moved or taken from
the wrong lane places a wrong word at the watched position for some choice
of the watched record.

5.3 Properties
--------------

The properties below are immediate assertions of the harness. Each one is
also a concurrent assertion of the same name in
``dv/checkers/stl_sync_order_chk.sv``, which is bound into every ``stl_sync``
and keeps a reference of every record still to leave, so every simulation
that contains the unit checks every record at full size. The last three
rows are the queue's own storage checks of
``dv/checkers/stl_sync_queue_chk.sv``, which read the queue's internal
signals, and hold the queue to its whole-or-nothing entry at every step of
the proof. ``discard_counted`` is checked by the proof alone.

==============================  ================================================
Property                        Statement
==============================  ================================================
``record_in_order``             the DATA record sent at the watched position
                                carries the watched record's content
``no_record_from_nothing``      no more DATA records are sent than entered
``drop_needs_operation``        a drop happens only for an operation that the
                                queue is deciding
``dropped_counted``             SYNC_DROPPED rises by the records of each dropped
                                operation, two clocks after the drop, until the
                                ALONE write
``discard_counted``             from six clocks after the ALONE write,
                                SYNC_DROPPED holds the records of the dropped
                                operations and every DATA record that entered
                                and was neither sent nor offered on ``m_sync``
``data_held``                   ``m_sync_tdata`` is stable while
                                ``m_sync_tvalid`` is high and ``m_sync_tready``
                                is low
``seq_one_up``                  a record's seq is one above that of the record
                                sent before it, when no drop fell between the
                                loads of the two records
``seq_skip_after_drop``         a record's seq is two above that of the record
                                sent before it, when one or more drops fell
                                between the loads of the two records
``gap_before_later_records``    after a drop, no DATA record of a later
                                operation leaves before the record that carries
                                the skip
``start_gen_rises``             each WALK_START carries a higher generation than
                                the WALK_START before it
``end_closes_started_walk``     a WALK_END carries the generation of the last
                                WALK_START sent, once
``start_before_first_op``       a WALK_START is sent after every DATA record
                                of earlier operations and before the records of
                                the first op of its walk
``walk_record_after_start``     a record of a walk op that leaves while its
                                walk runs follows the walk's WALK_START
``end_after_walk_records``      a WALK_END follows every record of its walk, and
                                is never sent when an op of the walk was dropped
``end_follows_last_op``         after the last record of a walk's last op, the
                                next record sent while the walk runs is its
                                WALK_END
``no_write_to_full_lane``       an operation enters only when each of its lanes
                                has room
``mask_fifo_never_overflows``   an operation enters only when the mask FIFO has
                                room
``stage_fifo_never_overflows``  the read stage writes the stage FIFO only when
                                it can take the record, in the clocks of a
                                discard as well
==============================  ================================================

Together with the free choice of the watched record, ``record_in_order`` and
``no_record_from_nothing`` give the sequence of DATA records sent as exactly
the sequence of records of the operations that were not dropped. The records
of a dropped operation take no position, so they never leave. A record
already offered on ``m_sync`` keeps its seq when a drop falls while it waits,
because its data must stay stable, and the skip falls on the next record
loaded. That record may be a HEARTBEAT or a record of an operation ahead of
the dropped one, but the standby always sees the gap before the records of
any later operation.

A record of a walk op carries the state and generation of the active when it
is loaded, so a state of WALK with the op's generation shows that the walk
still runs. A walk that a drop or a new walk has abandoned sends no marker,
and its records leave as plain DATA records.

5.4 Depth and results
---------------------

Reset takes step 0 and the role write step 1, so the first operation is
offered in step 2 and decided in step 3. A depth of ``N`` checks every record
loaded up to step ``N`` - 2. The cover task reaches the witnesses below at
the step that SymbiYosys reports.

===========================  ====  ============================================
Witness                      Step  Case
===========================  ====  ============================================
``drop_seen``                10    an operation dropped
``lane_full``                9     a full lane
``mask_fifo_full``           10    a full mask FIFO
``sent_after_stall``         12    a DATA record sent after a clock of
                                   backpressure
``watched_record_sent``      12    the watched record sent after backpressure
``seq_skipped``              12    a record with a seq two above the one before
``skip_after_watched_drop``  12    the skip after a drop of the watched
                                   record's operation
``walk_closed``              15    the WALK_END after the watched record's op,
                                   the last op of its walk
``demoted_while_reading``    8     the first clock of a discard, with a record
                                   read from its lane in the clock before
===========================  ====  ============================================

The runs with the demotion in the harness are listed below, with the CPU
time that SymbiYosys reports on a shared machine. Without the demotion the
bmc task took 210 s and 252 s in two runs on the RTL of commit e05c309.
With the queue as it was before the fix of H10 in the design review, the bmc
task fails ``stage_fifo_never_overflows`` at step 8.

==========  =====  ======  ========
Task        Depth  Result  CPU time
==========  =====  ======  ========
bmc         16     PASS    257 s
cover       20     PASS    9 s
==========  =====  ======  ========

Step 15, the first in which a record can follow a drop and a full lane,
took most of the bmc time. Step 16 alone ran for more than eight minutes
of CPU time without an answer, so depth 17 would take well over ten
minutes.

5.5 Left out
------------

The following parts of the state sync are checked only in simulation.

* Traces longer than the depth, so a queue that fills, drains and fills
  again, and long walks. The first drop reaches the state machine in step
  10, which leaves five steps after it.
* The full size of 64 records a lane. The size enters the RTL only through
  the pointer widths and the full and room compares.
* Role writes other than one demotion to ALONE, so a write of STANDBY and
  a second write of ACTIVE. The bound checker checks the records around
  every role write in simulation.
* The walk gate and the scanner that obeys it. The harness drives walk ops
  without the gate.
* STATUS records, the receiver, the standby side and the events.
* The cause of a drop. A drop is only proved to be counted and followed by
  the skip, not to happen only when a lane or the mask FIFO is full.
* The seq of the first record after reset, which section 14.2 gives as 1.
  The unit sends 0.
* SYNC_DROPPED in the first six clocks after a demotion, while the
  discarded records are being counted.

6 State sync models
===================

The state sync protocol between an active and a standby block is checked
with two Murphi models before the RTL of its state machines is final. The
checker is rumur 2025.02.02 (the Debian package), whose C output is compiled
with ``cc -O2 -mcx16`` and run with two threads. ``make model`` builds and
runs every model run of 6.4 one at a time. It is not part of ``make ci``. A
run fails when the checker reports an error, when it runs past
``MODEL_TIMEOUT`` (300 s), or when it cannot be generated or compiled.

6.1 Protocol model
------------------

The model ``formal/murphi/stl_sync_protocol.m`` holds two blocks and one
channel in each direction. Each block holds its role, its protocol state, its
generation, the last sequence number sent, the expected sequence number with
its valid flag, the progress of its walk, the pending sequence skip of a drop,
a pending STATUS and a table of two locations. A channel is the sender's
record queue followed by the link, two records in all. A record takes its
sequence number and state field when it leaves the queue. Only records on the
link can be lost, and records on the link outlive a reset or role change of
their sender.

A walk is two walk ops. The first queues WALK_START and location 0, the
second location 1 and WALK_END, and each is issued only when its records fit.
Lookups write a location of a block in ALONE or ACTIVE. In ACTIVE the write
queues a DATA record, or is dropped when the channel is full. A heartbeat
leaves when the channel is empty. A standby sends a STATUS on every change of
its state or generation, and a periodic STATUS when its channel is empty and
it is not in WALK, where the active takes no action on it. A standby times out
only while no record from its peer is in flight. The host writes roles and
SYNC_CTRL.WALK and resets either block, and a reset clears the block's table.

The events that could repeat without end are budgeted per run, so the state
space is finite. The budgets are given below, with their defaults.

=============  =======  ======================================================
Constant       Default  Events counted
=============  =======  ======================================================
HOST_EVENTS    2        role writes, SYNC_CTRL.WALK, resets
FAULTS         1        lost records, queue drops, timeouts, ECC losses
WRITES         1        lookup writes
=============  =======  ======================================================

Sequence numbers are kept modulo 4 and generations modulo 3. Both are only
compared and stepped, so each state is stored shifted to put block 0's
generation and the first defined sequence number at zero, and a reset or a
promotion may start from any number. Every alignment of a restarted sequence
with the standby's expected number is therefore reached. At most two faults
lie between two accepted records, so the modulus never hides a gap. In the
design the 16-bit wrap is covered by SYNC_TIMEOUT.

The properties below are checked in every reachable state.

============================  =================================================
Property                      Statement
============================  =================================================
quiescence                    a STANDBY block in IN_SYNC whose peer is ACTIVE
                              holds the peer's table when the channel to it is
                              empty, and the peer's last record left after its
                              entry to ACTIVE and after its last loss or drop
stream (H2)                   a standby that is IN_SYNC after taking a record
                              holds the active's table as it was when that
                              record was queued
promotion (H3)                a standby promoted in IN_SYNC holds the table of
                              the last record it took
unexpected records            a record whose role and state combination the
                              protocol does not name stops the run. The named
                              discards are modelled
resynchronization             from every reachable state, a state is reachable
                              in which the standby is IN_SYNC with an ACTIVE
                              peer, with no loss and no host write on the way
============================  =================================================

The last property is a rumur ``liveness`` property (from every state a state
that meets it is reachable). The host and fault budgets are set to zero by a
rule that fires when the blocks are ACTIVE and STANDBY, so the state that it
reaches must come from the protocol alone. A state whose host budget cannot
form a pair any more meets it. The checker's own deadlock detection is off,
because a run whose budgets are spent can end in a state with nothing to do.

6.2 Walk model
--------------

The model ``formal/murphi/stl_sync_walk.m`` follows walk ops from the scanner
to the record queue, one rule firing per clock. The table has four buckets
of one way and two stash entries, and a walk op on bucket ``b`` covers way
``b`` and stash entry ``b`` mod 2. In every clock the model chooses the op
issued at L0 (none, the next walk op when the walk gate is open, or a lookup
in lane 0 or 1), whether the link takes a record, and a walk start or abort
from the sync unit. An op reads at issue and writes back and queues its
records three stages later. The queue has two lanes of four entries and a
mask FIFO of four. A record leaves per clock from the oldest entry. The walk
gate opens when every lane and the mask FIFO have ``INFLIGHT`` + 1 free
entries, with ``INFLIGHT`` equal to the number of stages. A lookup whose
record does not fit is dropped, which ends the queue's running walk and
aborts the scanner's walk in the next clock.

A walk op holds whether its walk is the queue's running walk, which stands
for the compare of its generation. A walk start or abort clears it in every
op in flight. The flow state is left out. The hazard merge of section 2 makes
every record carry its location as the table holds it at that write-back, so
the model keeps only which locations have been sent since WALK_START. A
lookup's record does not count as a send, so the walk ops alone must cover
the table.

The model checks two properties. At every WALK_END queued, the WALK_START of
the same walk was queued before it with no drop since, and every location was
sent in between. No walk op is dropped at the queue.

6.3 Protocol rules
------------------

The models hold the protocol rules as first written, with the amendments
below. Each amendment has a switch in the model, and a run with the switch
cleared must stop on its counterexample (6.4). The rules that were left open
were decided as listed after them.

The amendments are the following.

1. A STATUS whose state is WALK, or whose state is IN_SYNC while the active
   is not in WAIT with the same generation, is taken without effect. It
   changes no state, is not counted UNEXPECTED and raises no event
   (``STATUS_OTHER``). Without it an active meets an unnamed combination
   in the first walk, where the standby reports WALK.
2. A standby in IN_SYNC goes to OUT_OF_SYNC (cause PEER_STATE) on any record
   other than WALK_START whose state field is OUT or WALK (``SYNC_LEAVE``).
   Without it a reset active that starts a walk on a delayed STATUS, or one
   whose WALK_START is lost, keeps the standby IN_SYNC with a location that
   the reset or a discarded queue changed.
3. The active's state field reads WALK from the moment its WALK_START
   leaves, and until then keeps the state it had (``WALK_AT_START``). Only the
   running walk's WALK_END moves it to WAIT (``END_OWN_GEN``). The run
   ``protocol_stamp`` passes with amendments 1 and 2 alone, so this one is
   not needed for safety. It keeps a host walk request from taking an IN_SYNC
   standby out before the WALK_START arrives.
4. ``STL_SQ_INFLIGHT`` counts every operation between issue and write-back,
   the one that writes back in the clock of the issue included. With one
   less, a walk op is dropped at a full lane.

The rules below were decided where the first rules are silent.

5. A write of ALONE at an ACTIVE block discards its record queue as a
   demotion does. Records already sent are not recalled.
6. A write of STANDBY at a STANDBY block restarts it in OUT_OF_SYNC with the
   expected sequence number invalid, and sends a STATUS.
7. A standby sends a STATUS when its state or its generation changes.
8. The active's walk runs from its start until its WALK_END leaves or a drop
   abandons it. WALK_END carries the state field WALK.
9. The rule that takes a standby in WALK out on a record whose state field is
   not WALK applies to WALK_START as well. A WALK_START that leaves after a
   drop carries OUT, so the standby enters WALK and leaves it at once.
10. A timeout leaves the expected sequence number valid.

The choices below were checked and kept: a WALK_START is taken
even with a gap on itself, a STATUS naming another generation never restarts
the running walk, and the state field is stamped when the record leaves the
queue, which is safe with amendment 2. The first two are reached in every
protocol pass run (cover points).

6.4 Runs and results
--------------------

``make model`` runs the runs below. A pass run must end with no error and
every cover point hit. A counterexample run clears the switch named and must
stop on the message given.

The runs are listed below with their results on the commit that adds this
section. Each run used two threads on a machine of eight cores that other
jobs shared, so the wall-clock times are an upper bound for two free cores.

================  ==================================  =========  =====  =====  ======
Run               Settings                            States     Wall   CPU    Result
================  ==================================  =========  =====  =====  ======
protocol          defaults of 6.1                     2,795,249  76 s   123 s  pass
protocol_host     HOST_EVENTS 3, FAULTS 0             5,162,363  145 s  244 s  pass
protocol_faults   HOST_EVENTS 1, FAULTS 2, WRITES 2   3,613,435  133 s  137 s  pass
protocol_stamp    WALK_AT_START 0, END_OWN_GEN 0      2,956,585  290 s  141 s  pass
walk              defaults of 6.2                     209,536    4 s    8 s    pass
walk_wide         STAGES 4, LANE_DEPTH 6              5,853,968  178 s  304 s  pass
cex_status        STATUS_OTHER 0                      522        0 s    0 s    stops
cex_stamp         WALK_AT_START 0, END_OWN_GEN 0,     2,511,333  17 s   34 s   stops
                  SYNC_LEAVE 0, HOST_EVENTS 3
cex_lost_start    SYNC_LEAVE 0                        4,650,868  111 s  68 s   stops
cex_gate          INFLIGHT = STAGES - 1               3,746      0 s    0 s    stops
================  ==================================  =========  =====  =====  ======

The counterexample runs stop on the messages below. They run with the fault
and write budgets that their traces need, and with ``NORMALIZE`` = 0 so the
traces show true sequence numbers and generations.

================  ===========================================================
Run               Message and trace
================  ===========================================================
cex_status        ``STATUS(WALK) at the active``. The standby takes the
                  first WALK_START and reports WALK.
cex_stamp         ``standby IN_SYNC with a stale location``. The active is
                  reset after WALK_END(1) leaves, with its sequence lined up
                  with the standby's. A STATUS(OUT) sent before the standby
                  saw WALK_START(1) reaches it and starts a walk, and a
                  heartbeat stamped WALK reaches the standby before the
                  WALK_START.
cex_lost_start    ``standby IN_SYNC with a stale location``. The active
                  writes a location and is demoted before the record leaves,
                  then made ACTIVE again with a lined-up sequence. A delayed
                  STATUS(OUT) starts walk 2, WALK_START(2) is lost, and the
                  walk op's DATA record stamped WALK reaches the standby.
cex_gate          ``walk op records dropped past the gate``. With the link
                  stalled, two lookups and three walk ops issued within five
                  clocks fill the stash lane, because the gate left out the
                  op that wrote back in the clock of each issue.
================  ===========================================================

Each counterexample is replayed at the top level by ``test_sync_cex``
(Stilton-LB Top-Level Verification, section 3.12), with the amended rule in
place.

6.5 Left out
------------

The following parts of the protocol are outside the models.

* Geometry words and REFUSED, CRC, kind and range checks. A record that the
  receiver discards for its CRC, kind or range is a lost record in the model.
* The STATUS sequence field, events, counters and SYNC_STATUS. Discards are
  modelled as taking no action.
* Timing. SYNC_HB, SYNC_STATUS_PERIOD, SYNC_TIMEOUT and WALK_INTVL are
  replaced by the conditions of 6.1, and the walk model issues walk ops as
  often as every clock.
* SYNC_TIMEOUT = 0. With the timeout off, a run of 65,536 lost records is
  not seen as a gap. The models assume the timeout is on.
* The takeover drain, the restamp pass and the sync op path of the standby.
  A DATA record is applied when it is taken.
* The standby's own scan ops and ECC losses at the active. An ECC loss at
  the standby is modelled.
* More than two locations, values other than empty and one flow, channels of
  three records, and more events than the budgets of 6.1 allow in one run.
* In the walk model, the flow state and the hazard merge (section 2), the
  link's loss (the protocol model holds it) and more than one way per bucket.

7 Not proved
============

The following are outside the proofs.

* Every proof is bounded. Traces longer than the depths of 2.4, 3, 4 and 5 are
  covered only by simulation and by the concurrent assertions. Mixes of more than
  three operations are proved only when they are accepted back to back
  within four clocks, and the three operations of a window task sit at fixed
  steps.
* SECDED is left out (``HAS_ECC`` = 0), so corrected and lost ways, scrubs and
  injection are checked only in simulation, where the same assertions run.
* Eviction needs seventeen keys in one bucket pair and lies beyond the depth.
  Only rows 0 and 1 hold lookups, and keys differ only at the two ends of the
  fingerprint.
* The sampler, tree, load and telemetry paths, events and counters are not
  part of the flow table proof. The sampler's choice is free.
* The minimal build has no flow table, so the flow table and count proofs
  do not apply to it.
* The ramp walker and the start of a ramp at a commit are proved to depth 16
  only, with RAMP_PERIOD held from reset (4.5).
* The state sync models are explicit-state checks of small instances with
  bounded numbers of host events, faults and writes (6.1 and 6.5). They check
  the protocol, not the RTL.
* The flow table proof issues lookups and scan ops only. Sync ops, walk ops
  and restamp ops, and the change capture of the selector (held off with its
  sync enable low), are checked only in simulation, where the table reference
  of the bound checker compares each of their writes and change masks.
