=================================
Stilton-LB Design Review Findings
=================================

1 Method
========

Before design work the unit plan was taken through concrete cases with only
the requirements beside it: operations meeting on one state, full queues,
errors and resets in mid-operation, and a recount of its budgets. Findings R1
to R8 come from that pass, and R9 to R14 from a second pass over the plan.
Every finding below held for the plan, and its fix is part of the interface
specification and the RTL.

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
       ``test_review.test_age_delete_then_same_flow``, ``make formal``
       (hazard window04 to window15)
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
       top-level run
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
     - ``test_corners.test_tree_paths_meet``,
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
     - ``test_review.test_descriptor_only_commit``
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
