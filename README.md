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
 s_tel ----> stl_tel ------ load, clears, stale marks ------> stl_load ---- tree updates ---> stl_ttree
             EWMA, hysteresis,                                8 banks, maps,                winner tree,
             stale sweep                                      dirty map, feeder             pool roots

 stl_load serves the sampler's candidate reads and the member maps. stl_ttree serves the pool roots.
```

## Features

- One lookup per clock, decision latency fixed at 19 clocks (15 in the
  minimal build) for hits and misses alike, in acceptance order.
- Flow table of two 4-way subtables with two hash choices, an 8-entry stash,
  eviction of the oldest way, SECDED (94,86) with error injection, aging by an
  idle scanner, FIN closing with a timeout, and RST deletion.
- A pipeline hazard merge that makes lookups behave as if processed one at a
  time, so two packets of one new flow a clock apart get the same member.
- Weighted P2C with d of 2, 4 or 8 drawn from per-bank member lists, a
  least-loaded winner tree with pool roots in flops, and a consistent-hash
  ring fallback.
- Telemetry with source fan-out to four slots, sequence checks, EWMA,
  hysteresis, pending counts and stale marks.
- Per-pool epochs with an atomic commit, so no lookup sees a torn pool.
- Event stream and saturating counters with consistent snapshots.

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
make formal      # SymbiYosys proofs of the tree and the flow-table merge
make mutants     # planted one-line faults against their tests
make synth       # synthesis of the full-size default build and its timing
make pnr         # layout of the layout build with its sign-off checks (not part of CI)
make equiv       # equivalence of the routed netlist and the RTL
make gates       # reset and smoke tests on the synthesized layout netlist
```

CI runs `.ci/run`, which installs the Python packages and calls `make ci`. A
full run took 32 minutes on 8 cores. A test-list line marked `known=KEY` is a
known issue listed below: it still runs, and its failure is reported on a line
of its own instead of in the failure count. The tools, their versions and the
step each one runs are listed in [tools/README.rst](tools/README.rst).

## Repository

| Folder | Contents |
|---|---|
| rtl/ | RTL, the include file `stl_defs.vh`, and the build file lists |
| dv/ | model, cocotb environment, top-level and unit tests, bound checkers |
| doc/ | interface specification, design review, verification plan |
| formal/ | SymbiYosys proofs |
| mutants/ | planted faults and their runner |
| syn/ | constraints, layout settings, sign-off and gate-level scripts |
| sw/ | register header |
| tools/ | tool commands and their notes |

## Measured results

The figures below were measured by the make target named in each row, on the
full-size default build unless the row says otherwise.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Decision latency | at most 24 clocks, fixed | 19 clocks (15 minimal), every decision of every top-level test | `make test` |
| Throughput | 1 lookup per clock, no stall in 50,000 lookups | 50,000 lookups in 50,001 clocks, 0 stalls, both builds (575 M lookups/s) | `make test` (test_throughput) |
| Closed-loop balance, weighted P2C d=2 | deepest queue within 2x the mean | 2.52x (missed, see known issues) | `make test` (test_closed_loop) |
| Herding of least-loaded without pending counts | printed | 5.45x the mean, 99.9% of new flows to one member per report interval | `make test` (test_closed_loop) |
| Power enables, P2C pool | each at most 10% of clocks | sampler 4.8%, tree 6.2%, table 4.8% | `make test` (test_power) |
| Power enables, least-loaded pool | each at most 10% of clocks | sampler 4.9%, tree 7.6%, table 4.9% | `make test` (test_power) |
| Setup slack at 575 MHz, slow corner | 0 ps or more | +48 ps by the synthesis layout estimate; -3,427 ps before buffering, on high-fanout nets | `make synth` |
| Size at full scale | | 773,784 cells, 1,416 register-file macros, measured before the RAM wrapper wrote whole macro words (1,776 macros by elaboration since) | `make synth` |
| Layout build after synthesis | | 414,974 cells, 94,018 registers, 194 register-file macros, +12 ps by the layout estimate | `make pnr-synth` |
| Routed layout build | every net routed, no DRC violation, no negative slack at WC and BC | 17,498 router violations left (see known issues) | `make pnr` |
| Equivalence with the RTL, layout build | proved | synthesized netlist proved; no routed netlist yet | `make equiv` |
| Layout netlist from X, reset and smoke tests | pass, control outputs known | pass (smoke replay 6,025 clocks, no mismatch) | `make gates` |
| RTL coverage, top-level tests of both builds | 90% of lines and branches | line 83.5% (598 of 716 points), branch 96.1% (1,188 of 1,236) | `make coverage` |

`make pnr` lays out the layout build (256 slots, a 4,096-entry table, all
features) whole, from the same configuration, and then checks it: timing at
both corners, routed nets, router DRC, power with the activity of the power
test, and equivalence with the RTL. The flow, its results so far and the RAM
macro checks are described in [doc/signoff.rst](doc/signoff.rst).

## Known issues

| Issue | Reason |
|---|---|
| closed-loop-balance: the time-averaged deepest queue is 2.52x the mean against a target of 2x (`make test`, test_closed_loop, marked `known` in the test list) | Two tuning attempts were made (2.52x and 2.47x). A P2C reference on exact, undelayed depths reaches only 2.42x with the same plant, and records 1,000 clocks old clear pending counts of newer selections. |
| `make pnr` fails in detailed routing | The whole layout build ran for 90 minutes on 8 shared cores and left 17,498 router violations, 99% of them M4 spacing faults at the pins of the register-file macros, so the final report found touching nets and stopped. A layout of `stl_tel` alone met the same fault, so the layout was not split unit by unit. No routed timing, DRC, power or equivalence figure exists. |
| Timing before buffering is negative | Synthesis meets 575 MHz only by its layout estimate. High-fanout nets (tree sweep enable, load feeder address, engine state, telemetry sequence valid bits, keep maps) fail by up to 3.4 ns before buffering and have not been restructured. |
| `make ci` takes 32 minutes on 8 cores, over the half-hour aim | A machine with 2 cores will take several times longer. The default build simulates at about 1,500 clocks per second. |
| Line coverage is 83.5%, below the 90% goal | The uncovered points have not been reviewed one by one, and no exclusion beyond the bound checkers is made. |
| A slot that leaves a pool's range keeps its telemetry source mapping until it is added again | Its source's records still update the slot and still count it against the limit of four slots per source, so moving a server to new slots with the same source can be refused with SOURCE_FULL. |
