# Rosella-DCOH

Rosella-DCOH is a 1 MiB, 16-way, 4-bank coherent device cache for a key-value
offload accelerator, written in SystemVerilog. Four 512-bit AXI4 lookup ports
share the cache. Misses go to host memory over a message-level coherence port,
or to device-attached memory for device-bias regions, with up to 128 misses
outstanding. Host data can be delivered before the host has ordered it, and a
per-port sideband later commits or squashes each such delivery.

```
     AXI4 lookup ports 0..3              APB4          commit/squash x4
            |  |  |  |                     |                 ^
       +----v--v--v--v----+          +-----v-----+     +-----+-----+
       | rdc_port x4      |          | rdc_regs  |     | rdc_spec  |
       | slots, ID order  |          +-----+-----+     +-----^-----+
       +--------+---------+                |                 |
       | rdc_dispatch 4x4 |          +-----v-----+           |
       +--+----+----+--+--+          |  rdc_own  |           |
          |    |    |  |             +-----------+           |
     +----v----v----v--v--------------------------------------+----+
     | bank x4: rdc_tag_bank, rdc_data_bank, rdc_mshr_slice, rdc_wbb |
     +----+-------------------+----------------------+---------------+
          |                   |                      |
   +------v-------+   +-------v--------+     +-------v--------+
   | rdc_host_req |   |   rdc_snoop    |     | rdc_dmem_master|
   +------+-------+   +-------+--------+     +-------+--------+
          |                   |                      |
   device requests,     host snoops,           device memory
   host responses       snoop responses        (AXI4 master)
```

## Features

- 1 MiB, 16 ways, 4 banks of 256 sets, 64-byte lines, 52-bit addresses.
- Four AXI4 slave ports with INCR and WRAP bursts of whole lines, 64
  response slots each, R and B in per-ID order, per-port partition IDs.
- One tag lookup per bank per cycle, with a 4x4 port/bank matching.
- 32 MSHRs per bank with same-line merging across ports. A request that
  finds every MSHR of its bank busy waits in its port slot, and each freed
  MSHR retries one such request, oldest first.
- Speculative delivery before GO, 64 speculation IDs per port, commit and
  squash on a sideband, epoch check for late-recorded deliveries.
- Host coherence port with RdShared, RdOwn, RdOwnNoData, posted DirtyEvict
  and CleanEvict, GO-S/E/M/Retry, and SnpInv, SnpData, SnpCur snoops.
- 16-entry writeback buffer, device-memory port for device-bias regions.
- 256-entry region bias table with an HDM window. Bias flips in both
  directions and range flush and invalidate run with traffic, through a
  walker in every bank that uses idle pipeline slots and a quota of misses
  and writeback entries.
- 8 way-mask partitions, shadow registers with one commit point, error
  flags, interrupt, counters.
- ASAP7 SRAM macros behind RAM wrappers, one 575 MHz clock.

The interface is specified in [doc/interface.rst](doc/interface.rst) and the
design in [doc/microarchitecture.rst](doc/microarchitecture.rst). The C
register header is [sw/rdc_regs.h](sw/rdc_regs.h). The design review is in
[doc/design_review.rst](doc/design_review.rst), the protocol models in
[doc/protocol_model.rst](doc/protocol_model.rst) and the formal proofs in
[doc/formal.rst](doc/formal.rst).

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on `rtl/rdc_top.f`),
`make elab` (synthesis lint: no latch, loop, undriven or multiply driven net),
`make test` (unit and top-level tests in both simulators), `make mutants`
(planted faults of the units whose tests pass, with equivalence proofs for
the survivors that have one) and `make formal` (proofs of the FIFO, the
round-robin arbiter, the speculation ID table, the writeback buffer, the
snoop engine and the ownership unit, then their harnesses in the simulator)
side by side, and then `make coverage`, which judges the coverage of the
tests' Verilator runs. `make model` runs the protocol models, `make synth`
the full-size synthesis and `make pnr` the layout and gate-level checks
described under Layout. The tools behind
these targets are listed in [tools/README.rst](tools/README.rst).

Every test starts from an unknown state. The four-state simulator starts
every register at X. The Verilator models are built with unique X
initialization and assignment (`--x-initial unique --x-assign unique`) and
each test runs with random reset values drawn from its own seed
(`+verilator+rand+reset+2 +verilator+seed+N`). The top-level Verilator model
is built once for all tests and seeds.

You can run one top-level test with `dv/run_tests.sh sim|verilator|all
name[:seed]` and one unit testbench with `dv/unit/run_unit.sh
sim|verilator|all rdc_<unit>_tb`. `JOBS` limits the runs at once. A planted
fault counts as caught when its test fails in either simulator
([dv/mutants/README.rst](dv/mutants/README.rst)).

### Coverage

Every Verilator build of the unit and top-level testbenches counts the line
and branch coverage of the RTL (`--coverage-line`) and the hits of the test
plan's cover properties (`--coverage-user`, per instance, so that a cover
point of each port counts on its own). Each run writes its own data file,
`build/unit/<testbench>.coverage.dat` or `build/tb/<test>.<seed>.coverage.dat`.
`make coverage` runs `dv/coverage/report.py`, which merges the data of the
passing runs with `verilator_coverage` and prints the line and branch figures
per unit and in total, the largest unreached stretches of each unit, and the
hit count of every cover point named `cp_*`. It writes the merged data, an
lcov file, the annotated sources and the list of every unreached line and
branch (`uncovered.txt`) to `build/coverage/`.

Only `rtl/` is counted. The testbenches and the RAM macro models are left out
by `dv/coverage/coverage.vlt`. A line is counted when a statement on it has
run, and a branch is an arm of an `if`, a `case` or a `?:` operator.
Continuous assignments without `?:` and the functions of the packages carry
no points. Exclusions are listed in `dv/coverage/exclusions.txt`, one a line
with its reason. The report fails on missing or stale data, a line it cannot
parse, an exclusion that matches nothing, a figure below 90 % and a cover
point that was never hit, unless that figure is listed in `known_unmet` in
the script with its reason and in the known issues below.

The instrumentation makes the Verilator runs slower by about 22 % at the top
level (CPU time, best of six runs each of `read_hit_miss` and `random` with
seeds 1 to 4, against the same build without coverage) and by about 5 % in
the unit testbenches, whose models are compiled unoptimised. The generated
C++ of the top level grows by 2.4 %.

Verilator 5.052 does not count a statement that returns from a function from
inside an `if` or a `case`. The case items of `wait_hit` in `rdc_port` and
the first return of `region_bias` in `rdc_own` are therefore shown as
unreached although they run every cycle. They are not excluded.

## Measured results

Figures from the top-level testbench were measured by `make test` in the
four-state simulator (seed 1), at 575 MHz for the conversion to GB/s.

| Figure | Target | Measured | Test |
| --- | --- | --- | --- |
| Hit latency, AR handshake to RVALID | at most 6 cycles | 6 cycles | `measure_hit_latency` |
| Miss first beat, host data handshake to RVALID | at most 4 cycles | 4 cycles | `measure_miss_first_beat` |
| First beat of the n-th merged read | at most 7 + n cycles | 7 + n cycles | `measure_merged_first_beat` |
| Hit throughput, uniform random hits, 4 ports | at least 2.6 lines/cycle | 3.79 lines/cycle | `measure_hit_throughput` |
| Miss bandwidth, 400 ns request-to-GO, clean victims | at least 18 GB/s | 19.15 GB/s | `measure_miss_bw_clean` |
| Miss bandwidth, 400 ns request-to-GO, dirty victims | at least 18 GB/s | 19.19 GB/s | `measure_miss_bw_dirty` |
| Squash to replayed AR, ordinary line | under 10 cycles | 6 cycles | `hit_pending_go` |
| Squash to replayed AR, hot line, 4 ports merged | under 10 cycles | 6 cycles | `measure_squash_replay_hot` |
| Hit throughput to other regions, drop during a host-to-device flip | at most 10 % | 3.4 % | `measure_flip_impact_to_device` |
| Hit throughput to other regions, drop during a device-to-host flip | at most 10 % | 8.8 % | `measure_flip_impact_to_host` |
| Line and branch coverage of `rtl/` in the Verilator runs | at least 90 % each | 99.6 % of lines, 99.0 % of branches | `make coverage` |

The miss bandwidth is the rate between the 10th and the 90th percentile
completion of 10,000 misses, as `interface.rst` describes. Over the whole
run, with the ramp at the start and the drain at the end, the same runs give
18.74 GB/s (clean) and 18.75 GB/s (dirty).

The coverage figures were measured by `make coverage` after a clean-clone
run of `make ci`, on the eight unit testbenches and all 75 top-level runs in
Verilator, before the test `snpinv_fill_upgrade` and the cover module were
added. They count 2,988 lines and 1,110 branches, after one exclusion.

Synthesis of the full-size design at 575 MHz (`make synth`, slow corner,
synthesis estimate of the placed timing) gave these figures. `make synth`
exits 0: no array above 4,096 bits is left outside the RAM wrappers.

| Figure | Value |
| --- | --- |
| Worst setup slack, estimate after layout | -346 ps |
| Worst setup slack, netlist before buffering | -1826 ps |
| Cells (registers) | 766,663 (153,649) |
| Area, macros included | 513,117 µm² |
| SRAM macros | 140 fakeram7_256x256, 8 fakeram7_64x256, 88 fakeregfile_64x64 |

By unit, all instances together, with the worst slack before buffering at
registers and at macro pins:

| Unit | Cells | Registers | Macros | Area (µm²) | Slack at registers (ps) | Slack at macros (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| top-level glue | 40,087 | 0 | 0 | 2,878 | none | none |
| rdc_data_bank x4 | 2,368 | 16 | 128 | 352,346 | 1227 | -72 |
| rdc_mshr_slice x4 | 228,554 | 51,853 | 8 | 41,997 | -496 | 247 |
| rdc_tag_bank x4 | 174,431 | 38,594 | 12 | 55,864 | -428 | -202 |
| rdc_wbb x4 | 21,041 | 9,348 | 0 | 3,772 | -308 | none |
| rdc_port x4 | 212,396 | 40,244 | 88 | 46,092 | -1826 | -495 |
| rdc_dispatch | 446 | 50 | 0 | 48 | 234 | none |
| rdc_dmem_master | 8,040 | 1,149 | 0 | 967 | 211 | none |
| rdc_host_req | 7,957 | 1,674 | 0 | 1,034 | 201 | none |
| rdc_own | 3,370 | 624 | 0 | 389 | -330 | none |
| rdc_regs | 9,414 | 1,105 | 0 | 1,015 | -585 | none |
| rdc_snoop | 21,735 | 4,848 | 0 | 2,873 | -287 | none |
| rdc_spec | 36,824 | 4,144 | 0 | 3,843 | -534 | none |

## Layout

`make pnr` takes the design through synthesis and layout unit by unit, proves
each routed netlist equal to its RTL, and then runs the gate-level checks of
the whole netlist. It runs outside CI. `PNR_UNITS="rdc_regs rdc_own"` limits
it to some units, and `NUM_CORES` sets the cores of the layout flow (2 by
default). The tools and their options are in [tools/README.rst](tools/README.rst).

The whole design is about 740,000 cells (780,000 in the flat synthesis
below), far past the 40,000 cells up to which a block is laid out whole, so
every leaf unit that `rdc_top` instantiates is laid out on its own, from one
set of settings (`syn/pnr/config.mk`) and one constraint file
(`syn/pnr/rdc_unit.sdc`). The units have no size parameters, so those that
pass 40,000 cells after layout (`rdc_port`, `rdc_tag_bank`, `rdc_mshr_slice`
and `rdc_spec`) are laid out whole. One instance stands for the four of each
banked unit and port (`BANK` = 0). Units that hold SRAM macros get the ASAP7
fakeram macros, as in `make synth`. A unit whose pins do not fit along the
edges of a die at 45 % utilization is placed on a square die sized by its
pin count (`rdc_dispatch`, `rdc_host_req` and `rdc_dmem_master`).

The constraints give a 1739 ps clock (575 MHz) on `i_clk` and, on every
other port, the reset included, a maximum delay of 520 ps (30 % of the
period) and a minimum delay of 50 ps on inputs and 0 ps on outputs. The port
delays count from a virtual clock of the same period, which the router
aligns with the clock at the unit's registers, because a neighbouring unit
launches and captures these signals on the same balanced tree. Timing is
read at the slow (WC) and fast (BC) corners of the platform, from the
parasitics extracted after routing. Note that the port budgets stand in for
the neighbouring units, so the unit results do not time the paths between
units. The estimate of `make synth` above, which does, remains the figure
for the whole design.

A unit passes when its flow finishes, every net is routed, the router
reports no DRC violation, no setup or hold slack is negative at either
corner, and the equivalence checker proves the routed netlist equal to the
RTL. Cells and area count the placed cells with the buffers of layout and
the macros, without fill and tap cells. Slacks are in ps, as WNS / TNS. The
run times are on 2 cores of a shared machine.

| Unit | Cells | Macros | Area (µm²) | Routed | DRC | Setup WC | Hold WC | Setup BC | Hold BC | Equivalence | Run time (s) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| rdc_port | 69,105 | 22 | 13,437 | yes | 0 | 16 / 0 | 27 / 0 | 264 / 0 | 11 / 0 | proved | 534 |
| rdc_dispatch | 29,869 | 0 | 3,142 | yes | 0 | 31 / 0 | 58 / 0 | 312 / 0 | 31 / 0 | proved | 381 |
| rdc_tag_bank | 64,965 | 3 | 16,054 | yes | 0 | 156 / 0 | 44 / 0 | 399 / 0 | 6 / 0 | proved | 464 |
| rdc_data_bank | 21,187 | 32 | 91,540 | yes | 0 | -174 / -14070 | 28 / 0 | 401 / 0 | 41 / 0 | proved | 943 |
| rdc_mshr_slice | 90,452 | 2 | 14,393 | yes | 0 | 26 / 0 | 33 / 0 | 302 / 0 | 12 / 0 | proved | 716 |
| rdc_wbb | 16,379 | 0 | 2,015 | yes | 0 | 36 / 0 | 27 / 0 | 347 / 0 | 14 / 0 | proved | 130 |
| rdc_host_req | 14,864 | 0 | 1,681 | yes | 0 | -21 / -167 | 18 / 0 | 300 / 0 | 14 / 0 | proved | 162 |
| rdc_dmem_master | 11,962 | 0 | 1,284 | yes | 0 | 270 / 0 | 17 / 0 | 451 / 0 | 9 / 0 | proved | 118 |
| rdc_spec | 40,214 | 0 | 4,800 | yes | 0 | 392 / 0 | 36 / 0 | 766 / 0 | 12 / 0 | proved | 252 |
| rdc_snoop | 31,277 | 0 | 4,268 | yes | 0 | 485 / 0 | 13 / 0 | 551 / 0 | 9 / 0 | proved | 311 |
| rdc_own | 6,859 | 0 | 842 | yes | 0 | 92 / 0 | 24 / 0 | 377 / 0 | 10 / 0 | proved | 139 |
| rdc_regs | 8,233 | 0 | 971 | yes | 0 | 85 / 0 | 34 / 0 | 383 / 0 | 11 / 0 | proved | 115 |

The table comes from one run of the layout script over all twelve units.
`rdc_port` was run again after the GDS merge was allowed to leave its
register-file macros empty, with the same figures.

The gate-level checks run a flat synthesis of the whole design (779,996
cells, 146,133 of them registers, with `syn/rdc_top.sdc`) in the four-state
simulator, with the platform's cell models and their timing left out. Every
register and macro word starts at X. The reset check holds reset for 8
cycles with every input idle. It then checks that every control output (the
AXI valids and readies, the sideband valids, the host and device-memory
channel valids and readies, `o_apb_pready`, `o_apb_pslverr` and `o_irq`) is
0 or 1 on each of the next 600 cycles, which cover the reset walk of the tag
banks.

| Check | Result | Run time |
| --- | --- | --- |
| Reset from X, every control output known (`dv/gate/rdc_gate_reset_tb.sv`) | pass | 7 s (37 s in an earlier run) |
| `read_hit_miss`, seed 1, on the netlist in place of the RTL | pass, 142 reads checked | 14 s (32 s in an earlier run) |

These are the results of `make pnr PNR_UNITS=rdc_regs`, which also passed
`rdc_regs` again with the figures of the table. The synthesis for these
checks takes a few minutes on 2 threads. It turns 484 register bits into
constants, and takes those that no reset sets to power up at that value.

## Known issues

- Timing is not met at 575 MHz. `make synth` reports a worst setup slack of
  -346 ps on the synthesis estimate, after four rounds of pipeline and
  logic changes. Before buffering, the worst path runs from a tag bank's
  result register through the result crossbar into a port's slot table
  (-1826 ps), where one unbuffered gate of the crossbar drives 14 loads
  (1123 ps). The port's worst macro pin is the response buffer's write
  address on the same path (-495 ps). The earlier worst paths, from the
  write-slot FIFO pointer into the slot table (-1721 ps) and to the
  response buffer's read address (-615 ps), were cut by registers. The
  figures before buffering hinge on the gate that drives a large unbuffered
  net and move by hundreds of ps between runs: three runs on successive
  versions of the port changes gave -1447, -1039 and -1826 ps for the port,
  the last on a path that the last change did not touch.
- A bank whose 32 MSHRs are all busy holds parked requests in the ports'
  response slots. When a port's 64 slots fill with them, it stops accepting
  ARs for the other banks too. A limit on one bank's slots would only hold
  the in-order AR channel sooner (design review P5). In
  `measure_miss_bw_dirty` (`make test`, 19.19 GB/s) the slot tables were
  full in 74 to 78 % of the cycles of the run, counted by a monitor of the
  slot tables that is not part of the testbench.
- Requests to a region held by a device-to-host flip wait in their port
  slots. Host software must not access a flipping region. If it does, a
  port's slots can fill with held requests until their sets are walked.
  The wake-up of one parked request per freed MSHR does not apply to holds,
  because a walked set releases all of its held requests at once.
- `make ci` is above its ten-minute aim. A run of `.ci/run` on a clean
  clone took 33 minutes (168 CPU minutes) on this 8-core machine while a
  second CI run shared it for most of that time. The longest steps are the
  Verilator build of the top-level testbench (1066 s in that run) and its
  76 tests (927 s), and the top-level tests in the four-state simulator
  (711 s). The Verilator model is built without Verilator's own
  optimisations because its dataflow and gate passes took tens of CPU
  minutes on this design.
- The proofs of `make formal` are full proofs, but they leave out progress
  (that a resolved speculation ID or a retried snoop goes out at all) and
  the units not listed in [doc/formal.rst](doc/formal.rst).
- Six cover points of the test plan have no test that hits them
  (`doc/test_plan.rst`): a reset while a flip or range operation runs
  (`cp_reset_operation`), a reset during the reset walk
  (`cp_reset_during_walk`), a SnpInv in the cycle of the line's data
  (`cp_snpinv_same_cycle_data`, which needs a host-agent change), a snoop of a
  line whose request is presented on a stalled read lane
  (`cp_snoop_presented_request`), a range command with no operation
  (`cp_range_nothing`) and a stalled device-memory B channel
  (`cp_dm_b_stalled`, which the block may never cause).
  `dv/coverage/report.py` lists the cover figure in `known_unmet`.
- The flip and reconfiguration tests take minutes each in the Verilator
  model, which is built without Verilator's optimisations, and are the
  longest part of `make test`.
- Two planted faults are waived with their reasons in
  `dv/mutants/waivers.tsv`. M14 adds a queue entry that no test can reach.
  M19 reads past the last bank, which the four-state simulator reads as X
  and Verilator, with unique X values, as one random value that matches only
  by chance. M28 and M30 are killed only in Verilator, by writes past the
  end of an array; M30 is also proved equivalent. M12 and M13 now follow
  their old text to the same line. Five rows whose lines were removed by the
  port and ownership changes were dropped and five drawn in their place.
- `make pnr` fails on `rdc_data_bank`, which misses setup at the slow
  corner by 174 ps (TNS -14,070 ps). The worst path runs from the way select
  register `rd_way_r` through the 16-way read multiplexer to `o_rdata`, and
  the multiplexer gathers its inputs from 32 macros spread over a 450 µm
  die. The path must be fixed in the RTL.
- `make pnr` fails on `rdc_host_req`, which misses setup at the slow corner
  by 21 ps (TNS -167 ps) on the combinational path from `i_mshr_ev_valid` to
  `o_wbb_ev_take`. That path has only the time between its two port budgets
  and must be fixed in the RTL.
- The unit results of `make pnr` do not time the paths between units, and
  only `BANK` = 0 of the banked units is laid out.
