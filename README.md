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

CI runs `.ci/run`, which installs the Python packages and calls `make ci`.
`make ci` runs its targets in four lanes side by side (`test`, `mutants`,
`coverage`, and `formal` followed by `elab` and `lint`), so the long
simulations start at once. Each target writes its own log in `build/ci`, and the run ends
with a table of results and times and the test summary line. A test-list
line marked `known=KEY` is a known issue listed below: it still runs, and its
failure is reported on a line of its own instead of in the failure count. The
tools, their versions and the step each one runs are listed in
[tools/README.rst](tools/README.rst).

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
| Closed-loop balance, weighted P2C d=2 | deepest queue within 2x the mean | 2.56x in bytes, 3.46x in queueing delay (missed, see known issues) | `make test` (test_closed_loop) |
| Herding of least-loaded without pending counts | printed | 5.45x the mean, 99.9% of new flows to one member per report interval | `make test` (test_closed_loop) |
| Closed-loop balance with connections, weighted P2C d=2 | deepest queue within 2x the mean | 3.53x in bytes, 3.96x in queueing delay (missed, see known issues) | `make test` (test_closed_loop_conn) |
| Herding of least-loaded with connections | printed | 7.79x the mean, 99.9% of new connections to one member per report interval | `make test` (test_closed_loop_conn) |
| Power enables, P2C pool | each at most 10% of clocks | sampler 4.8%, tree 6.2%, table 4.8% | `make test` (test_power) |
| Power enables, least-loaded pool | each at most 10% of clocks | sampler 4.9%, tree 7.8%, table 4.9% | `make test` (test_power) |
| Setup slack at 575 MHz, slow corner | 0 ps or more | +46 ps by the synthesis layout estimate; -3,657 ps before buffering, on high-fanout nets | `make synth` |
| Size at full scale | | 735,670 cells, 1,432 register-file macros | `make synth` |
| Layout build after synthesis | | 414,974 cells, 94,018 registers, 194 register-file macros, +12 ps by the layout estimate | `make pnr-synth` |
| Routed layout build | every net routed, no DRC violation, no negative slack at WC and BC | 17,498 router violations left (see known issues) | `make pnr` |
| Equivalence with the RTL, layout build | proved | synthesized netlist proved; no routed netlist yet | `make equiv` |
| Layout netlist from X, reset and smoke tests | pass, control outputs known | pass (smoke replay 6,025 clocks, no mismatch) | `make gates` |
| RTL coverage, top-level tests of both builds | 90% of lines and branches, every cover point of the plan | line 99.0% (625 of 631 points), branch 98.0% (1,197 of 1,222), 18 of 18 cover points | `make coverage` |

`make pnr` lays out the layout build (256 slots, a 4,096-entry table, all
features) whole, from the same configuration, and then checks it: timing at
both corners, routed nets, router DRC, power with the activity of the power
test, and equivalence with the RTL. The flow, its results so far and the RAM
macro checks are described in [doc/signoff.rst](doc/signoff.rst).

## Known issues

| Issue | Reason |
|---|---|
| closed-loop-balance: the time-averaged deepest queue is 2.56x the mean against a target of 2x (`make test`, test_closed_loop, marked `known` in the test list) | The first attempt, the two-generation pending count, measured 2.56x in bytes and 3.46x in delay. The second, TEL_SCALE 4 with PEND_SHIFT 9, measured 2.54x and 3.52x and was not kept, because it loses in delay and the matching attempt of the connection test loses in bytes (both `make test`, test_closed_loop). P2C on exact, undelayed depths reaches only 2.42x with the same plant. The sampler key has no term for the bytes served since a depth sample that is at least 1,000 clocks old, so members whose record has just arrived are favoured. |
| closed-loop-conn: with connection traffic (one new flow in four lookups) the time-averaged deepest queue is 3.53x the mean against a target of 2x (`make test`, test_closed_loop_conn, marked `known` in the test list) | The first attempt, the two-generation pending count, measured 3.53x in bytes and 3.96x in delay. The second, TEL_SCALE 2 with PEND_SHIFT 10, measured 3.66x and 3.86x and was not kept (both `make test`, test_closed_loop_conn). P2C on exact, undelayed depths reaches only 3.68x on the same arrivals, and placement in proportion to service rate 6.29x. Each queue follows the packets of the connections it already holds, and a policy only steers new connections. |
| `make pnr` fails in detailed routing | The whole layout build ran for 90 minutes on 8 shared cores and left 17,498 router violations, 99% of them M4 spacing faults at the pins of the register-file macros, so the final report found touching nets and stopped. A layout of `stl_tel` alone met the same fault, so the layout was not split unit by unit. No routed timing, DRC, power or equivalence figure exists. |
| Timing before buffering is negative | Synthesis meets 575 MHz only by its layout estimate, and nets with over a thousand loads fail by up to 3.7 ns before buffering. The up-map copy select, the flow table's stage enables, the tree sweep enable and the load feeder's pick decode were restructured. The engine state, the telemetry sequence valid bits, the sampler's last valid bit, the ingress valid bit at L2, the command's range fields and the up and keep map writes were replicated, so none of these drives more than about 500 loads. Other nets still drive about 1,500 to 5,900 loads each, most of them in the load unit's per-slot writes of the stale, load-zero, pending and dirty maps and in its pending clear delay. |
| The time of `make ci` on 8 cores has not been measured since its targets run in lanes | On a shared machine with other work running, `make test` took 873 s with 3 jobs (2,595 s summed over its runs), `make coverage` 1,769 s with 3 jobs (model builds of 860 s and 285 s), `make formal` 1,726 s with 2 jobs, `make mutants` 432 s with 3 jobs, `make elab` 75 s and `make lint` 44 s. A machine with 2 cores will take several times longer. |

