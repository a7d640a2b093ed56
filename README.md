# Stilton-LB

Stilton-LB is a telemetry-driven layer-4 load balancer for a 400 Gb/s DPU
datapath. It takes one lookup per clock at 575 MHz, keeps a 65,536-entry flow
affinity table, and returns the member for each flow from 4,096 member slots
in 256 pools. New flows go to the best of `d` sampled members (P2C) or to the
least-loaded member kept by a winner tree. Queue-depth telemetry moves the
loads that both policies compare. The RTL is Verilog-2005 with bound
SystemVerilog checkers, and the testbench is cocotb with a Python reference
model.

The interface specification is [doc/interface.rst](doc/interface.rst). The
register header for software is [sw/stl_regs.h](sw/stl_regs.h).

## Contents

This is release 1.0 of the block with five later features added: flowlet
mode, the forced scan slot, slow-start with connection limits, the ECN mark
rate as a second load key, and active-standby state sync. It holds:

- the RTL of all ten units, the connection count unit and the state sync
  unit wired into `stl_top`, in the default, minimal and layout builds, the
  later features included,
- the interface specification, the register header, the design review, the
  verification plan, the proofs, the Murphi models of the state sync
  protocol and the sign-off description,
- the cocotb testbench with its reference model, unit and top-level tests,
  random soak and replay tests, coverage, proofs and planted faults,
- the synthesis and layout scripts with their sign-off checks.

Two targets of the requirements are missed: the two closed-loop balance
tests. They stand under known issues with their best
figures and the make target that measured them.

## Block diagram

```
 s_axil ----> stl_csr ---- configuration bus, one write per clock ----> every unit

                L0-L2          L3-L6           L7-L14         L15-L16       L17-L18
 s_lookup --> stl_ingress --> stl_ftab -----> stl_p2c -----> stl_sel ----> stl_out --> m_decision
              hashes,         2 x 4 ways,     sampler,       merge,        queues,  --> m_event
              descriptors     stash, SECDED   ring, root     rules         counters
                   ^             ^    |                       |   |
               stl_age           |    +---- table view ------>|   |
               (scan ops)        +------- table writes -------+   |
                                                                  | pending increments
                                                                  v
 s_tel ----> stl_tel ------ loads, clears, stale marks -----> stl_load ---- tree updates ---> stl_ttree
             record kinds, depth and                          8 banks, maps,                winner tree,
             ECN EWMA, hysteresis,                            dirty map, feeder             pool roots
             stale sweep

 stl_sel ---- count changes ----> stl_conn ---- full maps ----> stl_p2c, stl_load
                                  live counts, limits,
                                  ramp walker

 stl_load serves the sampler's candidate reads and the member maps. stl_ttree serves the pool roots.

 stl_sel ---- flow state changes ----> stl_sync ---- records ----> m_sync
 stl_ingress <---- sync ops ---------- record queue, emitter, <---- s_sync
 stl_age <-------- walks, scan mode -- receiver, protocol states
```

## Features

- One lookup per clock, decision latency fixed at 19 clocks (15 in the
  minimal build) for hits and misses alike, in acceptance order.
- Flow table of two 4-way subtables with two hash choices, an 8-entry stash,
  eviction of the oldest way, SECDED (111,103) with error injection, aging by an
  idle scanner, FIN closing with a timeout, and RST deletion.
- A pipeline hazard merge that makes lookups behave as if processed one at a
  time, so two packets of one new flow a clock apart get the same member.
- Weighted P2C with d of 2, 4 or 8 drawn from per-bank member lists, a
  least-loaded winner tree with pool roots in flops, and a consistent-hash
  ring fallback.
- Telemetry with source fan-out to four slots, sequence checks, EWMA,
  hysteresis and stale marks, and pending counts in two generations, so a
  record clears only the selections that it can reflect.
- Per-pool epochs with an atomic commit, so no lookup sees a torn pool.
- Event stream and saturating counters with consistent snapshots.
- Flowlet mode: a pool with a nonzero gap keeps each burst of a flow on its
  member and selects again once the flow has been idle for more than the gap,
  counted in a 16-bit flowlet tick. Entries carry a flowlet stamp and mark
  under a (111,103) SECDED code, and every operation uses the ticks of its
  acceptance. It needs the flow table.
- A forced scan slot (SCAN_FORCE), so aging, closing and the purge of
  retired slots go on under a lookup in every clock, at a cost of one lookup
  slot in `max(SCAN_INTVL, SCAN_FORCE, 9)` clocks.
- Connection limits and slow-start: MEMBER_ADD can give a member a limit on
  the flows that the table holds for it and a ramp code. A live count per
  slot follows every insert, rehome, new flowlet, eviction, deletion and
  scanner removal, a full member takes no new flow, and a pool whose up
  members are all full reports LIMIT with one POOL_FULL event per episode. A
  ramping member's limit starts at one sixteenth and doubles in four stages
  timed by RAMP_PERIOD. It needs the flow table.
- ECN mark rate as a second load key: a telemetry record carries a kind,
  depth or ECN mark rate, with its own sequence state per source. Each slot
  keeps an ECN average and a published ECN load beside the depth ones, with
  seed bits that restart each average after MEMBER_ADD or a stale mark.
  POOL_KEY sets a pool's key to depth, ECN or their sum with a gain, active at
  the next EPOCH_COMMIT. The sampler forms each lookup's key with the settings
  of its epoch and the tree feeder with the active ones. Records of a kind
  outside the key update only their average, and only the kind that shows new
  flows retires pending counts. Records of kinds 2 and 3 are dropped and
  counted in TEL_KIND. Both shipped builds carry it.
- Active-standby state sync: two blocks on two DPUs run as a pair. The active
  sends every change of the flow state of its table (valid bit, fingerprint,
  member, closing mark) as 192-bit records with a sequence number and a
  CRC on `m_sync`, and walks copy the whole table at a bounded cost in lookup
  slots. The standby checks each record on `s_sync`, applies it as a sync op
  in the lookup pipeline's place, and reports its state with STATUS records.
  Gaps, bad records, timeouts and ECC losses take it out of sync, and the
  active walks again. On promotion the standby drains its sync ops, restamps
  its table and takes lookups within 40 clocks, and a flow keeps its member
  when the pair was in sync. A flow that a standby promoted out of sync holds
  at several locations is decided on the first of them. A walk that waits
  for room on a stuck link for SYNC_TIMEOUT clocks is abandoned, so the
  active's scanner never stops for the standby. The protocol was checked
  with two Murphi models (`make model`). The build without the flow table
  refuses the roles and discards every record.

Four build parameters remove features: `HAS_TREE`, `HAS_WEIGHT`, `HAS_ECC` and
`HAS_FTAB`. Two builds ship. The default build has all four. The minimal build
(`rtl/stl_minimal.f`) has none and is a per-packet path selector. The layout
build (`rtl/stl_layout.f`) is the default build at 256 slots and a 4,096-entry
table, from the same configuration, and is the one `make pnr` lays out.

## Use

```
make ci          # lint, elab, formal, mutants, coverage and test, as CI runs them
make test        # cocotb unit and top-level tests in the simulator
make coverage    # the top-level tests under Verilator with line and branch coverage
make formal      # SymbiYosys proofs of the tree, the flow-table merge and the live counts
make model       # Murphi models of the state sync protocol and walk (not part of CI)
make mutants     # planted one-line faults against their tests
make synth       # synthesis of the full-size default build and its timing
make pnr         # layout of the layout build with its sign-off checks (not part of CI)
make equiv       # equivalence of the routed netlist and the RTL
make gates       # reset and smoke tests on the synthesized layout netlist
```

CI runs `.ci/run`, which installs the apt packages it needs, makes a virtual
environment of the system Python in a scratch folder, installs the Python
packages there and calls `make ci` with that interpreter.
`make ci` runs its targets in four lanes side by side (`test`, `mutants`,
`coverage`, and `formal` followed by `elab` and `lint`), so the long
simulations start at once. Every simulation, model build and proof takes one
of as many run slots as the machine has cores, so the lanes share the cores.
The coverage lane runs eight top-level lines and takes the cover points of
the others from the test lane (Stilton-LB Top-Level Verification, section
2.1). Wall-clock limits of
simulation runs only catch a hung simulator, since every testbench has a cycle
watchdog, so they are stretched three times in CI and further on machines with
fewer than eight cores. Each target writes its own log in `build/ci`, and the
run ends with a table of results, wall and CPU times and the test summary line. A test-list
line marked `known=KEY` may miss the target listed below under KEY, which its
test reports apart from every other check. A run whose only failure is that
miss is reported on a line of its own instead of in the failure count, while
any other failure, a crash or a time-out of the run is counted. The
tools, their versions and the step each one runs are listed in
[tools/README.rst](tools/README.rst).

## Repository

| Folder | Contents |
|---|---|
| rtl/ | RTL, the include file `stl_defs.vh`, and the build file lists |
| dv/ | model, cocotb environment, top-level and unit tests, bound checkers |
| doc/ | interface specification, design review, verification plan, proofs, sign-off |
| formal/ | SymbiYosys proofs, Murphi models of the state sync (formal/murphi) |
| mutants/ | planted faults and their runner |
| syn/ | constraints, layout settings, sign-off and gate-level scripts |
| sw/ | register header |
| tools/ | tool commands and their notes |

## Measured results

The figures below were measured by the make target named in each row, on the
full-size default build unless the row says otherwise. Targets are those of
the customer's requirements.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Decision latency | at most 24 clocks, fixed | 19 clocks (15 minimal), every decision of every top-level test | `make test` |
| Throughput | 1 lookup per clock, no stall in 50,000 lookups | 50,000 lookups in 50,001 clocks, 0 stalls, default and minimal builds (575 M lookups/s), also with a flowlet pool (28,689 flowlets in the default build) with SCAN_FORCE at zero and the scanner running, and with a limited pool (12,252 LIMIT decisions in the default build) | `make test` (test_throughput) |
| Closed-loop balance, weighted P2C d=2 | deepest queue within 2x the mean | 2.56x in bytes, 3.46x in queueing delay (missed, see known issues) | `make test` (test_closed_loop) |
| Herding of least-loaded without pending counts | printed | 5.45x the mean, 99.9% of new flows to one member per report interval | `make test` (test_closed_loop) |
| Closed-loop balance with connections, weighted P2C d=2 | deepest queue within 2x the mean | 3.53x in bytes, 3.96x in queueing delay (missed, see known issues) | `make test` (test_closed_loop_conn) |
| Herding of least-loaded with connections | printed | 7.79x the mean, 99.9% of new connections to one member per report interval | `make test` (test_closed_loop_conn) |
| A member joining a busy pool, telemetry 1,000 clocks late | new member's flows per interval printed, live count at most the effective limit plus 10 with slow-start | least-loaded pool: 6 new flows in the first two intervals with slow-start (peak count 67, at most 3 above the effective limit) and 285 without (peak 252); P2C pool: 7 and 19 (peaks 37 and 38); deepest queue over the mean 8.82x and 8.66x (least-loaded), 3.85x and 4.17x (P2C) | `make test` (test_closed_loop_join, layout build) |
| Scanner pace under a lookup every clock, one new flow in four | the table settles below its size and aging keeps pace with inserts | after warm-up 5,120 flows inserted and 5,165 aged, LIVE at most 1,765 of 4,104 places, no eviction, at M 20 (layout build) | `make test` (test_scan_pace) |
| Power enables, P2C pool | each at most 10% of clocks | sampler 4.8%, tree 6.2%, table 4.8%; count store writes 4.8%, ramp walker 0.0% (printed) | `make test` (test_power) |
| Power enables, least-loaded pool | each at most 10% of clocks | sampler 4.9%, tree 7.8%, table 4.9%; count store writes 4.9%, ramp walker 0.0% (printed) | `make test` (test_power) |
| Power enables with the state sync ACTIVE, P2C and least-loaded pools | each at most 10% of clocks, sync enables printed | sampler 4.8% and 4.9%, tree 6.2% and 7.8%, table 4.8% and 4.9%; sync queue writes and sync transfers 4.8% and 4.9%, sync ops 0.0%, and every sync enable 0.0% at an ALONE block (default build) | `make test` (test_power) |
| Power enables, flowlet pool (gap 4, flowlet tick of 64 clocks) | printed | sampler 56.1%, tree 6.2%, table 93.4%, count store writes 50.3% (see known issues) | `make test` (test_power) |
| Fabric paths in closed loop, flowlet pool | no flow's packets out of order, busiest path printed | 0 packets out of order in 13,061; time-averaged busiest path 1.74x the mean in flowlet mode and 1.70x in normal mode | `make test` (test_fabric) |
| Fabric paths, a few long flows carrying most packets | busiest path printed | 0 packets out of order; time-averaged busiest path 2.54x the mean in flowlet mode and 2.51x in normal mode (see known issues) | `make test` (test_fabric) |
| State sync record rate, the mission's mix with every flow later aged | printed, below one record a clock | 0.500 records a clock: 50,000 lookups in 50,028 clocks with sync ACTIVE and the link ready, 12,500 inserts and 12,525 deletions, each one record (default build) | `make test` (test_sync_traffic) |
| State sync walk under a lookup every clock | at most one lookup slot in max(9, WALK_INTVL) clocks | 512 walk ops in 5,955 clocks with 512 forced slots, none closer than 9 clocks (layout build, WALK_INTVL 9); the full-size walk of an empty table took 73,729 clocks at W = 9 | `make test` (test_sync_walk, test_sync_regs) |
| State sync takeover | `s_lookup_tready` within 40 clocks of the SYNC_ROLE write response | met in every promotion of the sync tests, and every applied flow of an IN_SYNC pair kept its member | `make test` (test_sync_takeover, test_sync_regs) |
| State sync recovery after a reset of one block | printed | the pair was IN_SYNC again 4,687 and 7,807 clocks after the write of STANDBY (layout build) | `make test` (test_sync_link) |
| State sync protocol models | every model under five minutes | 11 runs pass, the largest 5,162,363 states in 145 s on a loaded machine; each of the four counterexample runs stops on its counterexample | `make model` |
| Power of the routed layout build | printed by OpenROAD from the power test's activity | 877 mW at WC and 946 mW at BC (run 17), with the power test at an ALONE block (its flowlet, limited and ECN-keyed pools included) replayed on the routed netlist in 33,509 clocks without a mismatch | `make pnr` (`pnr-report` step) |
| Tests | every test passes | 575 passed, 0 failed in the test lane of a clean-clone `.ci/run` of commit 0951a60 pinned to two cores, and the same in one pinned to six (model checks, test runner checks, unit tests, and top-level tests of the default, minimal and layout builds, the state sync's among them), with only the balance ratios of the two closed-loop runs excused as known issues (3,456 s, 3,830 s of CPU on two cores) | `make test` |
| RTL coverage, top-level tests of both builds | 90% of lines and branches, every cover point of the plan | line 94.8% and branch 94.1%, 77 of 77 cover points (20 of them the state sync's, taken from the test lane), in both runs | `make coverage` |
| Planted faults | 30 drawn, each caught, proved equivalent or waived (at most two), and rows added on the lines of each later feature | 70 rows (10 drawn on the lines of each of flowlet mode, connection limits, the ECN load key and the state sync): 65 killed, 3 proved equivalent, 2 waived, in both runs. Rows m12, m37, m39 and m46 follow their lines to where the state sync fixes moved or amended them (mutants/table.rst) | `make mutants` |
| Proofs | tree at 8 slots and 2 pools, hazard table | tree proof (bounded, depth 22), hazard merge proofs (bounded, depths 28 to 48), live count proofs (bounded, depth 20, and with ramp starts depth 16, 4 slots) and the sync record queue proof (bounded, depth 16, 4 records a lane, with a demotion at a free clock) pass with their cover tasks, in both runs | `make formal` |
| Setup slack at 575 MHz, full size, slow corner | 0 ps or more | +31.2 ps by the synthesis layout estimate at commit a7fca31, whose RTL is that of this landing; -1,416 ps before buffering (see known issues) | `make synth` |
| Size at full scale | | 1,261,630 cells, 187,466 registers, 753,751 um2 and 2,134 register-file macros (304 of them the live count store and 18 the sync record queue) at commit a7fca31 | `make synth` |
| Layout build after synthesis | | 561,809 cells, 130,427 registers, 237 register-file macros (19 of them the live count store and 18 the sync record queue), +79 ps by the layout estimate, at the RTL of this landing | `make pnr-synth` |
| Routed layout build | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | 698,945 of 698,945 signal nets routed, 0 router DRC violations, setup +121.61 ps and hold +47.79 ps at WC, setup +493.25 ps and hold +1.63 ps at BC; ports with the insertion delay of each corner, setup +121.61 ps and hold +94.50 ps at WC, setup +693.25 ps and hold +18.44 ps at BC, outputs held 20 ps after the edge (55,689 hold buffers, 43.0% utilization, run 17 at the RTL of this landing) | `make pnr` |
| Equivalence with the RTL, layout build | routed netlist proved | the routed netlist of run 17 proved equal to the RTL of this landing, 237 macros compared at their pins, in about two minutes | `make equiv` |
| Layout netlist from X, reset and smoke tests | pass, control outputs known | pass on the synthesized layout netlist of run 17: the reset test from X kept all 13 control outputs known (both sync handshakes included) through reset and 641 clocks after it, with every stream ready high from clock 512 of the 576-clock sweep bound, and the smoke replay ran 6,221 clocks without a mismatch (2 passed, 0 failed) | `make gates` |
| CI run, `.ci/run` in a clean clone with an empty HOME | under 90 minutes on 2 cores and about 30 minutes on 8 | 57.8 minutes for `.ci/run` pinned to two cores at commit 0951a60 (`make ci` 3,459 s, 6,852 s of CPU: test 3,456 s, coverage 3,459 s, mutants 3,443 s, formal 1,265 s, elab 44 s, lint 34 s), with a second run on the other six cores for its first 37 minutes; 1,187 s for `make ci` pinned to six cores at the same commit (6,605 s of CPU). Later commits change documents only | `.ci/run` |

`make pnr` lays out the layout build (256 slots, a 4,096-entry table, all
features) whole, from the same configuration and constraints, and then checks
it: timing at both corners, routed nets, router DRC, power with the activity of
the power test, and equivalence with the RTL. The figures above come from
`make pnr` run 17, made at commit a7fca31, whose RTL is that of this
landing. Routing
needs `syn/macro_pins.tcl`, which keeps the router from dropping vias onto the
register-file macros' M4 pins. The hold repair keeps a margin of 15 ps, which
met every limit with about half the hold buffers of the 20 ps used before,
and cells are placed at a density of 0.50, because 0.55 left the global
route of this RTL congested once (run 13). The ports are
timed against virtual clocks at the insertion delays of the Stilton-LB
Interface Specification, section 13 (520 ps at WC and 320 ps at BC), and
outputs must hold until 20 ps after the edge. Because the placement estimate
puts the clock tree at the output registers about 60 ps later than the routed
layout has it, `syn/output_hold.tcl` pads the outputs for hold once more
after the clock tree (run 15 missed output hold at BC by 12.37 ps without it).
The routed tree reaches the registers at 432 to 559 ps at WC and 257 to
352 ps at BC in run 17. The flow, the runs that set
these, and the RAM macro checks are described in [doc/signoff.rst](doc/signoff.rst).

## Known issues

| Issue | Reason |
|---|---|
| closed-loop-balance: the time-averaged deepest queue is 2.56x the mean against a target of 2x (`make test`, test_closed_loop, marked `known` in the test list) | The first attempt, the two-generation pending count, measured 2.56x in bytes and 3.46x in delay. The second, TEL_SCALE 4 with PEND_SHIFT 9, measured 2.54x and 3.52x and was not kept, because it loses in delay and the matching attempt of the connection test loses in bytes (both `make test`, test_closed_loop). P2C on exact, undelayed depths reaches only 2.42x with the same plant. The sampler key has no term for the bytes served since a depth sample that is at least 1,000 clocks old, so members whose record has just arrived are favoured. |
| closed-loop-conn: with connection traffic (one new flow in four lookups) the time-averaged deepest queue is 3.53x the mean against a target of 2x (`make test`, test_closed_loop_conn, marked `known` in the test list) | The first attempt, the two-generation pending count, measured 3.53x in bytes and 3.96x in delay. The second, TEL_SCALE 2 with PEND_SHIFT 10, measured 3.66x and 3.86x and was not kept (both `make test`, test_closed_loop_conn). P2C on exact, undelayed depths reaches only 3.68x on the same arrivals, and placement in proportion to service rate 6.29x. Each queue follows the packets of the connections it already holds, and a policy only steers new connections. |
| Timing before buffering is negative | Synthesis of the full-size default build meets 575 MHz by its layout estimate (+31.2 ps, `make synth`) but not before buffering (-1,416 ps worst, at a7fca31). The estimate was +22.4 ps before the selector formed its hit from the first matching location, +9.1 ps just after (commit 220a6bd) and +8.4 ps at 5fe9c8a, whose RTL differs from that of a7fca31 only in the scan requests. Its latest path now runs from the flow table's bucket compare to the early flowlet age. The engine state, the telemetry sequence valid bits, the sampler and ingress valid bits, the command's range fields, the up and keep map writes, the tree sweep enable and the feeder's pick decode were replicated or restructured earlier. Nets of about 1,500 to 5,900 loads remain in the load unit's per-slot writes of the stale, load-zero, pending and dirty maps and in its pending clear delay, the reset has about 70,000 loads, and the full maps of the connection limits add 4,096-bit flop maps read by the sampler, the ring and the tree feeder. |
| The two-core CI run has about 30 minutes of margin | `.ci/run` took 57.8 minutes of the 90 on two cores at 0951a60, measured while another run used the machine's other six cores for most of it. About 55% of the CPU time is the test lane, whose per-clock cost is mostly the simulator itself (about 0.7 ms a clock at full size, idle or not), and every top-level test of the default build spends about 6 s on its initialization sweep. Stimulus that the checks do not need and runs that repeat another build were cut (Stilton-LB Top-Level Verification, section 2.1), and the coverage lane reaches 95% instead of the 97% that all lines reach. |
| A silent member can be marked stale late | The stale sweep compares a 16-bit age with the pool's limit. A member that stays silent for more than 65,536 time units while its pool has no limit, or while STALE_RATE is 0, can have its age wrap below the limit, and it is then marked stale up to 65,536 units late. No test reaches this case. |
| The scanner stops under full load unless SCAN_FORCE is set | Scan ops take clocks without a lookup (Stilton-LB Interface Specification, section 6.7). With SCAN_FORCE at zero, its reset value, a lookup in every clock stops aging, closing and purging, and a slot taken down stays RETIRING. While SCAN_INTVL and SCAN_FORCE are both not zero, a scan slot is forced after M = max(SCAN_INTVL, SCAN_FORCE, 9) clocks without a scan op. The lookup port then loses one clock in M, at most one in nine, a pass takes at most 2^BKT_W x M clocks, and a slot taken down can be added again within (2 x 2^BKT_W + 1) x M + 2L clocks of its commit. At 400 GbE with 72-byte frames about one clock in 18 is free, so a SCAN_FORCE below 19 can cost line rate. |
| A flowlet pool writes the table on most hits | In flowlet mode an entry is rewritten on every hit whose flowlet tick differs from its stamp, and a hit after an idle gap starts a flowlet and runs the sampler (Stilton-LB Interface Specification, section 6.10). The power test's flowlet pool, 400 flows revisited about every 400 clocks with a flowlet tick of 64 clocks and a gap of 4, measured sampler 56.1% and table 93.4% of clocks (`make test`, test_power). The 10% figures of the requirements are met by the P2C and least-loaded pools of that test. A lookup of a flowlet pool also runs the sampler whenever an older lookup of its key is in flight, because the merge can reveal a boundary that the early check did not see. |
| Flowlet mode did not spread the fabric test's load better than normal mode | In test_fabric every flow has the same rate and duty cycle, so placing each flow once is already nearly even: the time-averaged busiest path was 1.74x the mean in flowlet mode and 1.70x in normal mode (`make test`, test_fabric). No flow's packets left the paths out of order. A second set, in which 4 long flows of 28 carry 62% of the packets, gave 2.54x in flowlet mode and 2.51x in normal mode, with no packet out of order. |
| Telemetry records during a mapping change are held back from the soak | The specification lets a record accepted while a command changes its source's mapping, or while its pool's commit runs, use the old or the new mapping and descriptor. The model would need two EWMA histories per slot and two sequence states per source to accept both, so the random soak still holds such records back (Stilton-LB Top-Level Verification, section 3.3). |
| Hold repair adds many buffers | The routed layout build meets hold at BC with +1.63 ps (`make pnr`, run 17) after a hold repair with a 15 ps margin that added 55,689 hold buffers, 1,122 of them on output paths. On the RTL with connection limits a 20 ps margin added 92,661 and a 10 ps margin added 11,427 and missed hold at BC by 3.32 ps. Run 14, with the earlier port constraints, met hold at BC by +6.73 ps. |
| CI needs FLOW_HOME from the environment | The elaboration checks read the platform libraries under `$FLOW_HOME`, which the machine's environment sets. `.ci/run` started with an empty environment fails `make elab` at once with "FLOW_HOME is not set". |
| Slow-start does not stop least-loaded herding | In the join test (`make test`, test_closed_loop_join) slow-start bounds what the new member takes (6 new flows in the first two report intervals against 285 without it), but the least-loaded pool herds on its other members with or without the new one: the time-averaged deepest queue is 8.82x the mean with slow-start and 8.66x without. The P2C pool gives 3.85x and 4.17x. |
| The count proof covers ramps only to depth 16 | The ramp task of the live count proof (`make formal`, conn tasks) starts ramps at commits and checks the walker's stages and full bits to depth 16, with RAMP_PERIOD below 4 and held from reset. Later visits, long ramps, RAMP_PERIOD writes and the wrap of the ramp time are checked only by the unit test `test_stl_conn`, the directed ramp tests and the bound checker (Stilton-LB Formal Verification, section 4.5). The proof also showed that a dirty word for a slot in the clock right after that slot's MEMBER_ADD word would let the walker use the old ramp code. The command engine never sends that order, because MEMBER_ADD ends 10 clocks after its word and a commit's dirty words follow its rebuild, so the proof assumes it away. |
| The closed-loop ECN test still overloads the congested link | In test_closed_loop_ecn (`make test`, printed, no target) link 0 can deliver 19.5% of the plant's service. With depth alone it took 27.5% of new flows in the P2C pool, and with depth plus ECN or ECN alone 23.7%, which cut the worst end-to-end delay from 4,073 to 1,594 and 1,822 clocks. The least-loaded pool herds with every key (100%, 51.8% and 51.9% behind link 0). At the plan's gain of 5 the ECN term weighs about as much as 16 pending selections, so link 0 stays above its share. The test runs six full-length closed loops and costs about 670 s of CPU. |
| A lost entry leaves its member's count one high | An entry lost to an uncorrectable error names no member that can be trusted, so no count is decremented (Stilton-LB Interface Specification, section 6.11). The member looks one flow fuller until it is taken down, retires and is added again. An absent slot that is added again keeps its count, because entries made before a range change can still name it. |
| The live count store is large at full size | The count store is a live-value table of three banks with a replica for each of four readers, plus the limits and ramp records, all in 1R1W macros: 304 macros at full size and 19 in the layout build (`make synth`, `make pnr-synth`). The full-size build grew from 761,535 to 1,172,570 cells. Counts kept per source were estimated larger and were not built. |
| Count and ECC tests of the connection limits run in the layout build only | test_conn_counts needs about nine scanner passes for purging and retirement, about 74,000 clocks each at full size, so it runs in the layout build only, and its lines do not count in `make coverage`, which merges the default and minimal builds. |
| Some sync settings can leave a pair out of sync | With SYNC_STATUS_PERIOD at zero a lost STATUS is never sent again, with SYNC_HB and SYNC_TIMEOUT both at zero a lost last record before a quiet spell is never seen, and with SYNC_TIMEOUT at zero a walk that waits on a stuck link holds the active's scanner for as long as the link stays stuck. The reset values avoid all three, and Stilton-LB Interface Specification, section 14.11, states the safe settings. |
| A flow lost at the active with its stored valid bit cleared stays on the standby | A double error that clears the stored valid bit of a way makes the way read as having held no flow (Stilton-LB Interface Specification, section 6.4). When the active empties it, no record is sent (section 14.3), so the standby keeps the flow, with the member that the active gave it, until a walk or a later write of that location. LIVE stays one high at the active, as for any such way. |
| Each walk start on a stuck link costs the scanner up to SYNC_TIMEOUT clocks | While a walk waits for room in the record queue no scan op is issued. The wait ends after SYNC_TIMEOUT clocks (4,096 at reset) with a STALL event, and STATUS records start no new walk until a record has left, but a host write of SYNC_CTRL.WALK starts one at once, so each such write can hold the scanner for SYNC_TIMEOUT + 4 clocks (Stilton-LB Interface Specification, sections 6.7 and 14.4). |
| Gaps in the directed tests | The hazard proofs leave eviction out, so an eviction followed by the same flow is checked only by `test_evict_distances` at distances 1 to 16. The exact record-to-root latency is tested only in the default build, and no exact figure is given for a record whose slot has a pending term in the tree key. The purge by the scanner of entries on slots that a commit left out of a range is not tested, because two scanner passes take about 17,000 clocks. |
