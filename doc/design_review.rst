=================================
Stilton-LB Design Review Findings
=================================

1 Method
========

Before design work the unit plan was taken through concrete cases with only
the requirements beside it: operations meeting on one state, full queues,
errors and resets in mid-operation, and a recount of its budgets. Findings R1
to R8 come from that pass, and R9 to R14 from a second pass over the plan.
Each of R1 to R14 held for the plan, and its fix is part of the interface
specification and the RTL.

The two-generation pending count was reviewed in the same way before its RTL,
against the requirements, the specification and the model. R15 to R22 hold
its cases, and those where the rule holds are rated none. The fixes of R16,
R17, R19 and R20 are part of the specification, the model and the RTL, and
R18 has no fix in the block. Section numbers in these rows refer
to Stilton-LB Interface Specification.

The plan of flowlet mode and of the forced scan slot was taken through the
same kind of cases before their RTL, which gave F1 to F5. F6 and F7 were found
in the same plan while its RTL and specification were written. The fix of
each is part of the specification, the model and the RTL.

The plan of slow-start and connection limits was taken through the same kind
of cases before its RTL, which gave S1 to S5. Their fixes were made in the plan
before the specification was written, and each is part of the specification,
the model and the RTL. The scan op spacing of S1 raised the floor of ``M``
that F7 set from 2 to 9.

The plan of the ECN mark rate as a second load key was taken through the same
kind of cases before its RTL, which gave E1 to E7 of section 3. Their fixes
were made in the plan before the specification was written, and each is part
of the specification. E4 needs no change to the stage count.

The plan of the active-standby state sync was taken through the same kind of
cases before its RTL, which gave H1 to H5 of section 4. Their fixes were made
in the plan before the specification was written, and each is part of the
specification. H6 to H14 were found later in the RTL of the selector and of
the state sync, H6 to H8 and H13 by review, H9 to H12 by tests and H14 by a
bound checker, and their fixes are part of the specification, the model and
the RTL.

2 Findings
==========

The findings are listed below with their severity, the fix, and the test or
run that covers each. Test names are cocotb test functions of ``make test``
unless another target is named. The proofs of ``make formal`` are bounded, and
their depths are given in Stilton-LB Formal Proofs, section 1.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A FIN, eviction, rehome or age deletion of flow F writes at clock 17,
       and a packet of F that read the table at clock 15 merges after the
       hazard record was dropped. F comes back or rehomes twice.
     - high
     - A record lives until every operation that read before its write has
       merged. The early check covers every older undecided operation and
       every live record.
     - ``test_review.test_write_then_same_flow``,
       ``test_review.test_age_delete_then_same_flow``,
       ``test_evict_distances.test_evict_every_distance``,
       ``test_rehome_distances.test_rehome_every_distance``, ``make formal``
       (hazard window04 to window16)
   * - R2
     - Two packets of a new flow one clock apart. The second merges while the
       first decides, misses the insert and inserts the flow again. Two new
       flows of one bucket take the same free way.
     - high
     - The merge is split: records of operations two or more ahead at the
       first selector stage, the decision of the one ahead as masks at the
       second.
     - ``test_corners.test_same_new_key``,
       ``test_corners.test_buckets_and_stash_full``, ``make formal``
       (hazard bmc and its cover witnesses)
   * - R3
     - A tick advance, twelve refreshing hits and a six-way scan delete need
       eighteen records, more than the table held.
     - high
     - One record per operation, holding both bucket indices, one written
       entry and a mask of invalidated ways and stash entry.
     - ``test_review.test_refresh_burst_and_scan``,
       ``test_review.test_refresh_burst_with_scan``, and the checker
       ``stl_hazard_chk`` (writes against a sequential reference) in every
       top-level run of a build with the flow table
   * - R4
     - A pool of 64 slots with five members. Sampling slots instead of
       members reports an empty pool on about 44% of lookups.
     - high
     - Per-bank packed lists of up members per epoch copy. Candidates are
       drawn from non-empty lists, the fallback is a ring search over the up
       map, and EMPTY needs an up count of zero.
     - ``test_smoke.test_sparse_pool``
   * - R5
     - Epoch stamps wrap after 128 commits, and copies were never folded, so
       in DRAIN, commit, DOWN the draining member takes new flows.
     - high
     - Copies indexed by epoch parity. After each commit the engine waits the
       pipeline depth and folds the pool before its next command.
     - ``test_commands.test_many_commits``,
       ``test_commands.test_drain_commit_down``
   * - R6
     - A new flow selects slot 1030 in epoch 7. A commit downs 1030, and the
       flow's next packet in epoch 8 gets 1030 through the merge with
       ``hit=1``.
     - medium
     - The merged member is checked under the reading lookup's own epoch.
     - ``test_review.test_commit_between_packets``
   * - R7
     - Registered reads give three stages per tree level, 29 clocks for the
       full tree, and understate convergence.
     - medium
     - Sibling reads issued two stages ahead of the compare, with forwarding
       of the node written one clock ahead.
     - ``test_stl_ttree.test_root_latency``,
       ``test_stl_ttree.test_shared_ancestors``,
       ``test_corners.test_tree_paths_meet``,
       ``test_review.test_root_convergence``, ``make formal`` (ttree bmc)
   * - R8
     - Pending increments and telemetry mark 11% of clocks dirty in the power
       test.
     - medium
     - A slot is dirty only when its tree key changes. P2C pools leave
       pending out of the tree key, least-loaded pools shift it.
     - ``test_power.test_power``
   * - R9
     - A FIN deletes the flow, and the client's last ACK misses and goes to
       another member, which resets the half-closed connection.
     - high
     - FIN marks the entry closing. The scanner deletes closing entries
       after CLOSE_TMO ticks. RST still deletes at once.
     - ``test_review.test_fin_until_close_timeout``
   * - R10
     - A slot is taken down and later added again for a new server. Old
       flows still in the table hit the new server with ``hit=1``.
     - high
     - Scan ops purge entries of slots absent or down in both copies, and a
       MEMBER_ADD of a retiring slot is refused until two scanner passes have
       ended after the commit.
     - ``test_review.test_readd_after_down``
   * - R11
     - One up member, one selection per clock. Pending increments take the
       bank's update port every clock and lock telemetry and configuration
       writes out, so the command engine hangs.
     - high
     - Pending counts are kept apart from load and weights. Telemetry clears
       them through a per-slot flag that the next increment consumes.
     - ``test_telemetry.test_one_bank_pool``
   * - R12
     - A stash hit is deleted by a scan op one clock ahead. The early check
       sees no bucket or key match, selection does not run, and the merge
       turns the hit into a miss with no selection result.
     - high
     - The early check also covers a scan op of the lookup's stash entry.
     - ``test_review.test_stash_purge_before_hit``,
       ``test_review.test_stash_hit_scan_delete``
   * - R13
     - A commit that only changes the descriptor (size or weighting) marks
       no slot dirty. The root stays out of range and left-out slots stay up.
     - medium
     - A commit sends every slot of the new range through the tree and makes
       slots that left the range absent in both copies.
     - ``test_review.test_descriptor_only_commit``,
       ``test_review.test_slots_left_by_commit``
   * - R14
     - Eight busy flows repeat within the pipeline window. Every repeat
       packet matches an older undecided one, so the sampler runs on nearly
       every clock against a limit of 10%.
     - medium
     - Selection is speculated only behind an operation that can remove or
       change the entry (same-key RST or rehome, an operation that may insert
       in a shared bucket, a scan op covering the entry), never behind plain
       hits.
     - ``test_review.test_busy_flows_sampler``
   * - R15
     - A record of slot S is accepted at edge t, and lookups accepted at
       t - 1, t and t + 1 select S. The rule puts t - 1 in the old generation
       and t and t + 1 in the new young one, so all three count until the
       next record, which drops only t - 1. Sections 6.6 and 7.2 and the
       model agree.
     - none
     - None needed. The retire must follow acceptance edges even where a
       selection's increment reaches the slot after the record's retire.
     - ``test_pending.test_record_meets_selection``, with selections at -1, 0
       and 1 clocks from a record and a second record after them
   * - R16
     - The record sweep expects a selection accepted before the record to be
       cleared (probe to FIRST), and its rest step sends one record per
       member. Under the rule a selection at distance -1 stays in the old
       generation and the model gives pend 1, so the probe must go to SECOND,
       and the previous trial's selection and probe are still pending when
       the next trial starts. The test plan (sections 1, 3.1 and 6) and the
       known-issue reason in the README described a single clear.
     - medium
     - Take the expected member from the model, rest with two records per
       member, and restate the pending bounds and readings of the test plan
       for two generations.
     - ``test_visibility.test_pending_around_record``
   * - R17
     - Records of S at t and t + 4 with no selection between, then one
       selection. The rule gives pend 1. The R11 fix keeps one retire flag
       that the next increment consumes, so the second record is lost, the
       selections before t move to old and pend shows them too (4 where the
       model gives 1 for three earlier selections).
     - high
     - Each count row holds both generations, and three flags per slot (the
       young half, and a zero flag per half) replace the single one. A
       retire flips the young half and sets the zero flag of the half that
       becomes young, so a second retire before any increment flags both.
       The sampler, the tree feeder and the dirty compare read the sum of
       the halves with their flags applied.
     - ``test_pending.test_records_in_succession``, with two records 4
       clocks apart and no selection between, and the bound assertion
       ``two_retires_empty_both``
   * - R18
     - A member takes 5% of one new flow per clock, telemetry is 1,000
       clocks late, and its records come every P clocks. Just after a
       record, the flows that its depth cannot show exceed pend by 39 at
       P = 256 and by 49 at P = 64, about what a single clear lost. Two
       records 4 clocks apart keep only 4 clocks of selections. At P = 4096
       pend holds 151 flows that the depth already shows, and at PEND_SHIFT
       9 a pend of 128 saturates the sampler key. Only near P = 1024 (the
       balance test) does the rule match, so a report that predates a
       selection can clear it when P is below the delay.
     - medium
     - None in the block, because a record carries no sample time. Section
       7.2 states the limitation.
     - none
   * - R19
     - In the minimal build a slot never retires. MEMBER_DOWN 5 and then
       MEMBER_ADD 5 with no commit between clears both generations and the
       load while slot 5 is still up in the active epoch and taking
       selections. Section 6.6 has no row for MEMBER_ADD against a selection
       and section 9.1 no bound for its clear, so which selections in flight
       survive is not specified.
     - low
     - MEMBER_ADD is refused with EXISTS when the slot is up or draining in
       the active state as well as in the shadow state (section 5.3), so a
       MEMBER_ADD never clears a slot that can still be selected. With the
       flow table RETIRING is checked first and refuses the same case.
     - ``test_csr_rules.test_add_of_live_slot`` in both builds
   * - R20
     - A P2C pool of eight members (one per bank, d = 2, unweighted,
       PEND_SHIFT 8) is wholly stale at one new flow per clock. Ring
       decisions saturate each young generation at 255 within about 2,040
       clocks. Each first record after the silence moves 255 to old, so the
       sampler key reaches 65535 for any load of 255 or more. For a whole
       report period every pair ties and the lower slot wins whatever its
       depth. The base slot wins in 8 of the 32 bank orders (25% of new
       flows against 12.5%) and the highest slot wins none. In a weighted
       pool the heaviest member wins.
     - medium
     - A record that re-seeds the EWMA of a stale slot clears both
       generations, as MEMBER_ADD does. The re-seeded depth already shows
       all but the last delay of ring decisions, and the lost part equals
       what a single clear lost.
     - ``test_pending.test_stale_member_reports``
   * - R21
     - Power test with 95% hits and one record per 64 clocks at fan-out 4.
       Records queue four slot updates every 64 clocks (6.25%). A record leaves pend
       at the last period's count, so the next selection can cross a
       multiple of 4 at once. The worst pattern (3 and 1 selections per
       period in turn) crosses on half the selections, 2.5% of clocks, for
       at most 8.75% against 10% (7.5% with a single clear). The tree key
       shifts the saturated sum, and every record queues the slot, so the
       root stays exact.
     - none
     - None needed. Section 7.4 does not exempt P2C pools, whose tree key
       has no pending term. The RTL queues a slot on such a selection in
       every pool, which stays within the same bound, so 7.4 keeps its
       wording.
     - ``test_power.test_power``, ``test_pending.test_tree_pending_term``
   * - R22
     - Each generation saturates at 255 and the sum is clamped to 255, so
       pend equals the true count clamped to 255 even when one generation
       has saturated (a 9-bit add and a clamp). Reset and the
       initialization sweep clear both, and both ready outputs stay low
       until the sweep ends, so no selection or record meets them.
     - none
     - None needed.
     - ``test_model.test_pending_sum_saturates`` (pytest on the model,
       outside ``make test``),
       ``test_counters.test_reset_mid_traffic``,
       ``test_pending.test_pending_saturates``
   * - F1
     - A pool in flowlet mode has every member drained. A flow's next packet
       after its gap is at a boundary, the selection finds no up member and
       gives EMPTY, and the flow loses the member that still serves it.
     - high
     - A boundary whose selection gives EMPTY keeps the member and refreshes
       both stamps, with no POOL_EMPTY event (6.10, rule 4).
     - ``test_flowlet.test_pool_drained``,
       ``test_model.test_flowlet_drain_and_empty`` (pytest on the model)
   * - F2
     - EPOCH_COMMIT switches a pool with busy flows into flowlet mode. The
       stamps of entries written in normal mode are far behind the flowlet
       tick, so the next packet of every active flow starts a flowlet and
       its burst is split across two members.
     - high
     - Every entry carries a flowlet mark, set only by lookup writes under a
       flowlet descriptor and cleared by every other lookup write. A hit on
       an unmarked entry keeps its member and takes the mark (6.10, rule 2).
     - ``test_flowlet_table.test_flowlet_mode_switch``,
       ``test_flowlet.test_unmarked_then_same_key``,
       ``test_model.test_flowlet_mark_across_modes``
   * - F3
     - SCAN_FORCE set while SCAN_INTVL is 0, or in the build without the
       flow table, where no scan op is ever issued. A force that lasts until
       the next scan op never clears, so ``s_lookup_tready`` stays low for
       good. With SCAN_FORCE below SCAN_INTVL a slot is forced before the
       interval allows a scan op, so either the port stalls for nothing or
       the scan op breaks SCAN_INTVL.
     - high
     - A slot is forced only while SCAN_INTVL and SCAN_FORCE are both not
       zero, after ``M = max(SCAN_INTVL, SCAN_FORCE, 9)`` edges without a scan
       op, and it always holds a scan op. SCAN_FORCE reads zero and ignores
       writes in the build without the flow table. Section 6.7 states the
       stall rate of one clock in M, the pass and retirement bounds, and the
       line rate that a value below 19 costs.
     - ``test_scan_force.test_interval_zero``,
       ``test_scan_force.test_scan_force_register``,
       ``test_scan_force.test_forced_slot_spacing``,
       ``test_scan_force.test_forced_slot_under_load``,
       ``test_scan_force.test_reset_in_forced_slot``, in the minimal and
       layout builds, and ``test_throughput.test_throughput``
   * - F4
     - The gap test started a flowlet at a flowlet age equal to the gap, a
       tick short of the idle time the gap promises. The stamp wrapped, so a
       flow idle for a whole wrap looked young and kept its member.
     - medium
     - A new flowlet needs a flowlet age greater than the gap. The stamp is
       16 bits, and a coarse age of 2 or more is a boundary as well, exact
       within the configuration limit on TICK_PERIOD (6.10).
     - ``test_flowlet.test_boundary_ages``,
       ``test_flowlet.test_idle_past_wrap``,
       ``test_flowlet.test_tick_moves_in_flight``,
       ``test_model.test_flowlet_boundary``
   * - F5
     - The sampler was seeded by the fingerprint alone, so every flowlet of
       a flow drew the same candidates and, under even loads, went back to
       the same member.
     - medium
     - In a pool in flowlet mode the seed of every selection is the
       fingerprint mixed with the lookup's flowlet tick (7.1). The ring
       offset keeps the fingerprint.
     - ``test_flowlet.test_many_flowlets``, ``test_model.test_flowlet_seed``
   * - F6
     - The merge can turn an unmarked entry into a marked one when an older
       same-key hit in a flowlet pool rewrites it. With a short flowlet tick
       period a lookup then reaches a boundary that the early check did not
       see, and no selection was started for it.
     - high
     - The early hazard check makes a lookup of a flowlet pool select
       speculatively whenever an older same-key operation is in flight.
       Pools in normal mode keep the rule of R14.
     - ``test_flowlet.test_unmarked_then_same_key``,
       ``test_flowlet.test_same_key_at_boundary``, ``make formal`` (hazard
       flowlet01 and flowlet11, with both ticks and the gap free)
   * - F7
     - SCAN_INTVL and SCAN_FORCE both 1. A slot is forced at every edge, so
       ``s_lookup_tready`` never rises and the lookup port stops for good.
     - high
     - ``M`` has a floor, so most clocks are left to lookups. The floor was
       2, and S1 raised it to 9.
     - ``test_scan_force.test_forced_slot_under_load`` (both registers 1 in
       the default build) and the ingress checker's ``forced_never_twice``
   * - S1
     - At 400 GbE with 72-byte frames and one new flow in four lookups about
       0.24 flows a clock enter the table. A draft limited each scan op to
       one counted removal, so at most about 0.05 entries a clock could leave
       by aging or closing. The table filled with idle and closed entries in
       about 0.6 ms, and from then on every insert evicted a flow, live ones
       included.
     - high
     - A scan op removes every counted entry it covers, and its decrements
       reach the count store through a port of their own, one a clock. Scan
       ops come at least nine clocks apart, so the decrements of one op end
       before those of the next begin (6.7, 6.11).
     - ``test_scan_pace.test_scan_pace`` (layout build),
       ``test_conn_counts.test_scan_removes_nine`` (layout build), the
       selector checker's ``scan_ops_spaced`` and the ingress checker's
       ``scan_ops_spaced``
   * - S2
     - A least-loaded pool has 31 members at a load of about 2,000 and a new
       member joins with a load of zero. A key penalty that scales the load
       by the ramp stage leaves its key at zero, so the new member stays the
       root and takes every new flow until its delayed reports arrive.
     - high
     - Slow-start ramps the member's connection limit from one sixteenth to
       the whole limit in four doublings, so the flows a new member can take
       are bounded whatever its load reads. A ramp code needs a limit (6.11,
       error RAMP).
     - ``test_closed_loop_join`` (with and without slow-start),
       ``test_conn_ramp.test_ramp_stages``
   * - S3
     - A draft timed the ramp by the aging tick in the stale sweep. The
       minimal build has no tick, TICK_PERIOD at zero stops it, the sweep is
       idle when no pool has a stale limit, and a sweep period that visits a
       slot once every 256 ticks reads an age of zero at every visit, so a
       member stays at stage 0.
     - high
     - Ramps are timed by RAMP_PERIOD and stepped by a walker in the count
       unit that visits every slot once per 2^SLOT_W clocks while any slot
       ramps. Slow-start needs the flow table, so the minimal build refuses
       it (6.11).
     - ``test_conn_ramp.test_ramp_stages`` (TICK_PERIOD zero, no stale
       limit), ``test_conn_ramp.test_ramp_period_zero``,
       ``test_conn_ramp.test_ramp_period_one``,
       ``test_conn_config.test_limit_fields`` (minimal build)
   * - S4
     - A new flow is given slot 301 while both buckets and the stash are
       full, and the oldest way also names slot 301. The increment and the
       decrement reach two ports in one clock, both read 57, and the count
       ends at 58 or 56.
     - medium
     - The selector cancels an increment and a decrement of one slot from
       one lookup, and the count store forwards between all its ports and
       applies updates of one slot at one edge together (6.11).
     - ``test_conn_limits.test_own_member_eviction``,
       ``test_conn_limits.test_same_slot_distances``,
       ``test_conn_limits.test_scan_and_lookups_same_slot``,
       ``test_stl_conn`` (unit test), ``make formal`` (conn bmc)
   * - S5
     - Pool 40 covers slots 1024 to 1151, two ring words, with slots 1030 and
       1130 free. The ring's first level picks the word of 1130, an older
       insert fills 1130 one clock later, and the second level finds nothing,
       so the lookup gets LIMIT and a POOL_FULL event while 1030 is free.
     - medium
     - Every check of a lookup uses one version of the full maps. The ring's
       word fetch and the root check undo the full-bit changes of the two
       edges since the candidates read the maps (6.5, 6.11).
     - ``test_conn_limits.test_ring_between_levels``,
       ``test_stl_p2c.test_full_between_levels`` (unit test), the sampler
       checker's ``full_changes_named``

3 ECN load key findings
=======================

The findings of the ECN load key are listed below in the form of section 2.
Section numbers refer to Stilton-LB Interface Specification.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Slot 301 takes depth records from its server and ECN records from the
       switch in front of it, both as source 0x0A1. After depth record 5512,
       ECN record 100 is 5,412 behind by serial-number comparison and is
       dropped as old, so one kind is nearly always lost.
     - high
     - Each source entry holds a last sequence number and a valid bit for
       each kind, and a record is checked only against its own kind (8.1,
       8.3).
     - ``test_ecn_tel.test_interleaved_kinds``,
       ``test_ecn_tel.test_old_record_each_kind``
   * - E2
     - Pool 12 keys on depth and ECN with telemetry 1,000 clocks late. ECN
       records between the depth records retire selections that no depth
       record shows yet, so with ECN records every 64 clocks ``pend`` holds
       only the last 64 to 128 clocks and the pool herds.
     - high
     - Depth records retire pending counts when the key holds depth, and ECN
       records only when it holds ECN alone. A record of either kind in the
       key clears the stale mark and stamps the slot (7.2, 8.3).
     - ``test_ecn_tel.test_pending_by_kind``, ``test_closed_loop_ecn``
   * - E3
     - A slot of a pool keyed on both with ecn_alpha 4 goes stale with an
       ECN load of 48,000, and a depth record clears the mark. ECN records at
       a rate of 0 then find the slot fresh and move the ECN average by a
       sixteenth each, so its ECN load stays above 1,000 for 60 records.
     - high
     - Each kind has a seed bit per slot, set by MEMBER_ADD and by the stale
       mark, and the next record of that kind re-seeds its average. The mark
       also sets a pending-clear flag that only a retiring record acts on
       (7.2, 8.2, 8.3).
     - ``test_ecn_tel.test_stale_return_each_kind``,
       ``test_ecn_tel.test_member_add_each_kind``
   * - E4
     - Read as planned, the bank data reaches the sampler's key stage about
       0.22 ns into the clock, and the stage must then shift and clamp the
       ECN term, add three operands and saturate, about 1.6 ns of the
       1.739 ns period.
     - medium
     - None to the stage count. The stage takes registered bank data, shifts
       the ECN term beside the pending shift and adds one carry-save row
       ahead of its add. One saturation at the end is exact because every
       term is non-negative (7.3). If synthesis shows the stage failing, the
       shift moves into the stage that registers the bank read.
     - ``make synth``, ``make pnr``,
       ``test_ecn_key.test_sampler_exact_saturating``
   * - E5
     - A source written for the first record format sets reserved bit 12 of
       a depth record of 18,432 bytes, and the record is read as an ECN
       record with a mark rate of 28%.
     - low
     - Bits 13:12 are the record kind and must be zero in a depth record,
       and records of kinds 2 and 3 are dropped and counted (3.3, 8.1).
     - ``test_ecn_tel.test_dropped_kinds``
   * - E6
     - The sixteen global counters fill 0x080 to 0x0BC and CNT_SELECT sits at
       0x0C0, so a seventeenth counter placed after them lands on CNT_SELECT.
     - low
     - The counter of dropped kinds is TEL_KIND at a free address of the
       register map and the register header, and it is not a GCNT index
       (4.1, 10.1).
     - ``test_ecn_tel.test_dropped_kinds`` (TEL_KIND read)
   * - E7
     - A 64-slot least-loaded pool switches from depth to ECN alone. Until
       the feeder reaches them, slots behind a congested link keep their
       depth key of about 0 and beat slots already re-keyed to an ECN key of
       about 100, so lookups of the new epoch go to congested members.
     - low
     - The plan no longer claims one setting for the root. The sampler uses
       the settings of the lookup's epoch, and 7.4 states that a root can mix
       both settings until the re-key ends and the bound after which every
       root is the argmin of the new key.
     - ``test_ecn_key.test_key_switch_4096``

4 State sync findings
=====================

The findings of the state sync are listed below in the form of section 2.
Section numbers refer to Stilton-LB Interface Specification.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - The host commits a new member 301 on the active a few microseconds
       before the standby. The active inserts flow F on 301 and the standby
       applies it. The standby's scanner reaches F before its own commit,
       finds 301 absent in both copies and purges F. The standby stays
       IN_SYNC, and after a takeover F misses and can get another member.
     - high
     - Scan ops of a standby only scrub and invalidate uncorrectable ways,
       and aging, closing and purge reach it only as the active's records.
       The host configures the active first, and the specification states
       what a standby promoted while purge records of a retired slot are in
       flight can hold and when the host may add the slot again there (14.7,
       14.11).
     - ``test_sync_review.test_h1_standby_commit_lag``
   * - H2
     - The standby is IN_SYNC at sequence number s. The host writes ALONE
       and then ACTIVE to the active within SYNC_TIMEOUT, and flow F rehomes
       between the two writes. The next record carries s + 1, so the standby
       stays IN_SYNC with F's old member. A reset of the active whose
       restarted numbers reach s + 1 does the same.
     - high
     - Every record of the active carries its protocol state, which is
       OUT_OF_SYNC after reset and after a write of ACTIVE until the next
       walk, and such a record takes a standby out of IN_SYNC (14.9).
     - ``test_sync_review.test_h2_alone_active_round_trip``,
       ``test_sync_review.test_h2_active_reset_aligned``
   * - H3
     - F sits in way 1 of its bucket in subtable A. A RST deletes it and the
       record is lost, so the standby goes OUT_OF_SYNC. F opens again and is
       inserted in way 0 of its bucket in subtable B, and the standby applies
       that record. The active fails before the walk reaches the bucket in A.
       After the promotion F matches its old entry first and goes to its old
       member.
     - high
     - The affinity promise is made only for a standby promoted in IN_SYNC,
       for every flow whose changes were all applied. PROMO_STATE keeps the
       state at promotion for the host (14.10, 14.12).
     - ``test_sync_review.test_h3_promotion_out_of_sync``
   * - H4
     - Stamps move on nearly every hit after a tick, and in a flowlet pool on
       most hits, so sending them makes about one record per lookup. Scan
       ops that age several entries add more, the queue fills, records are
       dropped and a walk never finds room while the load lasts.
     - high
     - Only changes of the valid bit, fingerprint, member and closing mark
       send records. A sync op writes the standby's own ticks and clears the
       flowlet mark, and the first scanner pass after a promotion restamps
       every valid entry and neither ages nor closes. The records of each
       operation and the rate that the link carries beside a walk are stated
       (14.3, 14.10, 14.13).
     - ``test_sync_traffic.test_record_rate``,
       ``test_sync_takeover.test_no_early_aging``
   * - H5
     - With SCAN_FORCE at zero and a lookup in every clock a walk op never
       gets a slot, so the standby stays out of sync while the load lasts. At
       a standby, sync ops can fill every clock and starve its scanner.
     - medium
     - While a walk runs the scanner takes a slot at least every
       ``max(9, WALK_INTVL)`` clocks and forces one when needed, and that cost
       is stated beside the no-stall target, which holds with no walk
       running. The scanner of a standby takes clocks with no sync op and
       forces slots by holding ``s_sync_tready`` low as SCAN_FORCE sets
       (6.2, 14.4, 14.7).
     - ``test_sync_walk.test_walk_under_load``,
       ``test_sync_review.test_h5_standby_scan_ops``
   * - H6
     - A standby is promoted out of sync while it holds flow F at two
       locations, and the two members lie in two different pools. The
       selector combined the matching entries by a bitwise OR, which can name
       a slot outside the lookup's pool or an up member of another pool. Rule
       2 then accepted that member as a hit.
     - high
     - A lookup decides on the first matching location alone, in the order
       of 6.4, as every older operation has left the table, including the
       write of the operation just ahead. Only that location is rewritten or
       deleted, and the other copies are left in place (6.3, 14.10).
     - ``test_sync_review.test_duplicate_first_copy``
   * - H7
     - A walk runs and ``m_sync_tready`` is held low, because the standby's
       DPU has failed or its link has stopped, while no lookup changes a
       flow. The queue gate closes, no scan op is issued, no drop ends the
       walk, and the active neither ages, closes nor purges while the link
       stays stuck.
     - high
     - A walk whose gate has been closed for SYNC_TIMEOUT clocks since its
       start or its last walk op is abandoned with a STALL event and counted
       in SYNC_STALLS, and the scanner returns to its own pacing. STATUS
       records start no walk until a record has been transferred, so each
       walk start costs the scanner at most SYNC_TIMEOUT + 4 clocks (6.7,
       14.4).
     - ``test_sync_link.test_walk_stall``
   * - H8
     - Records reach a standby in consecutive clocks and each raises two
       SYNC events, as a WALK_START after a gap raises GAP and WALK. The
       event queue takes at most one SYNC event a clock, and none in a clock
       in which the flow table and the selector both raise an event, so the
       sync unit's four places fill. The events beyond them are lost, and
       EVENT_DROP does not count them.
     - medium
     - Every SYNC event lost at the sync unit's queue is counted in
       EVENT_DROP, both events of a record when both are lost (10.1, 14.8).
     - ``test_sync_protocol.test_sync_event_drop``
   * - H9
     - ECC_INJECT is armed at a STANDBY block, and a sync op stores a new
       flow in a way. The way is written clean and ARM stays set, because
       the selector enabled the injection only for a lookup that inserts or
       rehomes, so no error could be planted in a replica.
     - low
     - A sync op that stores a flow enables the injection as an insert
       does. The way is written with the chosen bits inverted, the bypassed
       copy reads as corrected or lost, and ARM clears (4.2, 14.6).
     - ``test_sync_ecc.test_standby_ecc_corrected``,
       ``test_sync_ecc.test_standby_ecc_lost``
   * - H10
     - The active is demoted while ``m_sync_tready`` is low, one clock after
       a record was read from its lane. In the first clock of the discard the
       read stage still writes that record to the stage FIFO, which the
       discard already holds in reset. The record is counted in SYNC_DROPPED
       and not sent, as 14.10 requires, but the write breaks the FIFO's
       handshake.
     - low
     - The read stage writes nothing while the queue is discarded. The queue
       proof now writes ALONE at a free clock and checks the FIFO writes and
       the discarded count through the demotion.
     - ``test_sync_soak.test_sync_soak`` (seed 21), the queue proof
       (``formal/sync``)
   * - H11
     - An ACTIVE block with SCAN_INTVL at 9 and WALK_INTVL at 18 starts a
       walk while no lookup is offered. The scanner kept raising its requests
       at SCAN_INTVL during the walk, so walk ops left every 9 clocks, and
       SCAN_FORCE could force slots at its own spacing as well.
     - medium
     - While a walk runs, neither SCAN_INTVL nor SCAN_FORCE raises a scan
       op or a forced slot, and walk ops follow ``W = max(9, WALK_INTVL)``
       alone (14.4). A bound checker holds walk ops at least ``W`` apart.
     - ``test_sync_link.test_walk_stall``
   * - H12
     - ALONE is written at an ACTIVE block while a walk sends a record in
       every clock. The role changes an edge after the write response rises,
       and in that clock the emitter still loaded the next record from the
       queue. A record was therefore offered by a block that had left ACTIVE
       and was sent, SYNC_SEQ.SENT moved past it, and SYNC_DROPPED counted one
       record too few. A write of STANDBY behaved the same.
     - medium
     - From the response edge of a role write that leaves ACTIVE the emitter
       loads nothing. The record already offered stays until it is
       transferred, and the record that would have followed stays in the
       queue and is counted with the discard (14.10). A bound checker and the
       queue proof check that no record is offered after the demotion.
     - ``test_sync_review.test_demote_while_streaming``, the queue proof
       (``formal/sync``)
   * - H13
     - A standby holding flows is promoted with SCAN_INTVL at 64 and no
       lookup offered. The restamp pass requested a scan op of its own
       whenever nine clocks had passed since the last one, so it ran one
       op every 9 clocks instead of 64, and with SCAN_INTVL at zero it kept
       issuing scan ops that the host had stopped.
     - medium
     - The restamp pass has no request of its own. Its flags ride on the
       scan ops of SCAN_INTVL, walks and forced slots, so it follows the
       pacing of 6.7 or 14.4 and does not advance while SCAN_INTVL is zero
       and no walk runs (14.10). A bound checker holds scan ops outside a
       walk to that pacing.
     - ``test_sync_restamp.test_restamp_pace``,
       ``test_sync_restamp.test_restamp_stopped``
   * - H14
     - An active with SCAN_INTVL at zero abandons a walk (a drop, a stall or
       a role write) one clock after its scanner raised the request for the
       next walk op. The request and the forced slot are decided a clock
       ahead, so in the clock after the walk ended the request still stood
       and was granted as an ordinary scan op, which aged and closed entries
       that the host had stopped the scanner for, or came sooner than
       SCAN_INTVL after the previous op.
     - medium
     - A scan request or a forced slot raised for a walk is dropped once the
       walk has ended, so the scanner returns to the pacing of 6.7 at once
       (14.4). The bound checker of the scanner holds every op outside a
       walk to that pacing, the edge after an abandoned walk included.
     - ``test_sync_review.test_demote_while_streaming``,
       ``test_sync_reset``, ``test_sync_cex.test_walk_gate_stash``, with
       the scanner checker bound
