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
- 32 MSHRs per bank with same-line merging across ports.
- Speculative delivery before GO, 64 speculation IDs per port, commit and
  squash on a sideband, epoch check for late-recorded deliveries.
- Host coherence port with RdShared, RdOwn, RdOwnNoData, posted DirtyEvict
  and CleanEvict, GO-S/E/M/Retry, and SnpInv, SnpData, SnpCur snoops.
- 16-entry writeback buffer, device-memory port for device-bias regions.
- 256-entry region bias table with an HDM window, 8 way-mask partitions,
  shadow registers with one commit point, error flags, interrupt, counters.
- ASAP7 SRAM macros behind RAM wrappers, one 575 MHz clock.

The interface is specified in [doc/interface.rst](doc/interface.rst) and the
design in [doc/microarchitecture.rst](doc/microarchitecture.rst). The C
register header is [sw/rdc_regs.h](sw/rdc_regs.h).

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on `rtl/rdc_top.f`),
`make elab` (synthesis lint: no latch, loop, undriven or multiply driven net),
`make test` (unit and top-level tests in both simulators) and `make mutants`
(planted faults of the units whose tests pass, with equivalence proofs for
the survivors that have one) side by side. `make model` runs the
protocol models and `make synth` the full-size synthesis. The tools behind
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

## Measured results

Figures from the top-level testbench were measured by `make test` in the
four-state simulator (seed 1), at 575 MHz for the conversion to GB/s.

| Figure | Target | Measured | Test |
| --- | --- | --- | --- |
| Hit latency, AR handshake to RVALID | at most 6 cycles | 6 cycles | `measure_hit_latency` |
| Miss first beat, host data handshake to RVALID | at most 4 cycles | 4 cycles | `measure_miss_first_beat` |
| Hit throughput, uniform random hits, 4 ports | at least 2.6 lines/cycle | 3.76 lines/cycle | `measure_hit_throughput` |
| Miss bandwidth, 400 ns request-to-GO, clean victims | at least 18 GB/s | 18.27 GB/s | `measure_miss_bw_clean` |
| Miss bandwidth, 400 ns request-to-GO, dirty victims | at least 18 GB/s | 18.18 GB/s | `measure_miss_bw_dirty` |
| Squash to replayed AR, ordinary line | under 10 cycles | 6 cycles | `hit_pending_go` |

The miss bandwidth is the rate between the 10th and the 90th percentile
completion of 10,000 misses. Over the whole run, with the ramp at the start
and the drain at the end, the same runs give 17.87 GB/s (clean) and
17.83 GB/s (dirty).

Synthesis of the full-size design at 575 MHz (`make synth`, slow corner,
synthesis estimate of the placed timing) gave these figures.

| Figure | Value |
| --- | --- |
| Worst setup slack, estimate after layout | -468 ps |
| Worst setup slack, netlist before buffering | -2008 ps |
| Cells (registers) | 762,365 (147,470) |
| Area, macros included | 506,887 µm² |
| SRAM macros | 140 fakeram7_256x256, 8 fakeram7_64x256, 68 fakeregfile_64x64 |

By unit, all instances together, with the worst slack before buffering at
registers and at macro pins:

| Unit | Cells | Registers | Macros | Area (µm²) | Slack at registers (ps) | Slack at macros (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| top-level glue | 42,666 | 0 | 0 | 3,012 | none | none |
| rdc_data_bank x4 | 2,457 | 16 | 128 | 352,448 | -1654 | -2008 |
| rdc_mshr_slice x4 | 209,520 | 51,237 | 8 | 40,084 | -630 | 276 |
| rdc_tag_bank x4 | 145,540 | 34,752 | 12 | 52,656 | -765 | -666 |
| rdc_wbb x4 | 19,491 | 9,320 | 0 | 3,617 | -297 | none |
| rdc_port x4 | 264,568 | 39,948 | 68 | 45,745 | -1565 | -761 |
| rdc_dispatch | 151 | 44 | 0 | 20 | -295 | none |
| rdc_dmem_master | 7,969 | 1,149 | 0 | 966 | 102 | none |
| rdc_host_req | 7,774 | 1,674 | 0 | 1,033 | 78 | none |
| rdc_own | 512 | 256 | 0 | 97 | 479 | none |
| rdc_regs | 8,171 | 1,100 | 0 | 922 | -633 | none |
| rdc_snoop | 18,695 | 4,842 | 0 | 2,776 | -410 | none |
| rdc_spec | 34,851 | 3,132 | 0 | 3,511 | -658 | none |

## Known issues

- Timing is not met at 575 MHz. `make synth` reports a worst setup slack of
  -468 ps on the synthesis estimate after two rounds of pipeline
  and logic changes. The worst paths are in the lookup port (write response
  arbitration, slot table updates) and on the wide nets to the data macros.
- `make synth` exits with an error because each lookup port keeps its
  64-entry slot table (6,336 bits) in flops, above the 4,096-bit limit for
  arrays outside the RAM wrappers. A restructured port that moves it apart
  exists but has not passed every test yet.
- Bias flips, range flush and invalidate, the walker and its quota, and
  way-mask changes under traffic are not built. A COMMIT with a flip or range
  start bit set is refused and sets the refused-commit flag. The rules that
  the specification fixes for them (held sets, two-pass device-to-host flip,
  device-memory writebacks during host-to-device flips) are not implemented.
- Squash-to-replay on a hot line with all four ports merged is not measured
  yet, and neither is throughput to other regions during a flip.
- Coverage (line and branch, 90 %) and formal proofs are not set up. They are
  not part of `make ci`.
- Two planted faults are waived with their reasons in
  `dv/mutants/waivers.tsv`. M14 adds a queue entry that no test can reach.
  M19 reads past the last bank, which the four-state simulator reads as X
  and Verilator, with unique X values, as one random value that matches only
  by chance.
- Of the protocol-model counterexamples in
  [doc/protocol_model.rst](doc/protocol_model.rst), only C1 has a directed
  top-level test (`snoop_interlock`). C2 to C7 have none yet.
- `make ci` took 14 minutes on an 8-core machine, above the 10-minute aim,
  before its checks were run side by side and the top-level Verilator model
  was optimised. It has not been timed on an idle machine since. On a
  shared, heavily loaded machine with two jobs per check it took 34 minutes,
  with 50 minutes of CPU time, of which the top-level Verilator build took
  about 14.
