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
round-robin arbiter, the speculation ID table and its progress, the
writeback buffer, the snoop engine, the ownership unit and the ordering and
wake-up of a lookup port, then their harnesses in the simulator) side by
side, and then `make coverage`, which judges the coverage of the
tests' Verilator runs. `make model` runs the protocol models, `make synth`
the full-size synthesis and `make pnr` the layout and gate-level checks
described in [doc/signoff.rst](doc/signoff.rst). The tools behind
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

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Hit latency, AR handshake to RVALID | at most 6 cycles | 6 cycles | `make test` (`measure_hit_latency`) |
| Miss first beat, host data handshake to RVALID | at most 4 cycles | 4 cycles | `make test` (`measure_miss_first_beat`) |
| First beat of the n-th merged read | at most 7 + n cycles | 7 + n cycles | `make test` (`measure_merged_first_beat`) |
| Hit throughput, uniform random hits, 4 ports | at least 2.6 lines/cycle | 3.78 lines/cycle | `make test` (`measure_hit_throughput`) |
| Miss bandwidth, 400 ns request-to-GO, clean victims | at least 18 GB/s | 19.07 GB/s | `make test` (`measure_miss_bw_clean`) |
| Miss bandwidth, 400 ns request-to-GO, dirty victims | at least 18 GB/s | 19.12 GB/s | `make test` (`measure_miss_bw_dirty`) |
| Squash to replayed AR, ordinary line | under 10 cycles | 7 cycles | `make test` (`hit_pending_go`) |
| Squash to replayed AR, hot line, 4 ports merged | under 10 cycles | 7 cycles | `make test` (`measure_squash_replay_hot`) |
| Hit throughput to other regions, drop during a host-to-device flip | at most 10 % | 2.7 % | `make test` (`measure_flip_impact_to_device`) |
| Hit throughput to other regions, drop during a device-to-host flip | at most 10 % | 11.2 % (missed) | `make test` (`measure_flip_impact_to_host`) |
| The same during a host-to-device flip, one request in eight to the flipping region | at most 10 % | no drop (3.3 % rise) | `make test` (`flip_region_traffic`) |
| The same during a device-to-host flip, one request in eight to the flipping region | at most 10 % | 68.5 % (missed) | `make test` (`flip_region_traffic`) |
| Line and branch coverage of `rtl/` in the Verilator runs | at least 90 % each | 99.6 % of lines, 99.0 % of branches | `make coverage` |
| Worst setup slack at 575 MHz, synthesis estimate after layout | at least 0 ps | -270 ps (missed) | `make synth` |
| Units laid out with no negative setup or hold slack at both corners, routed netlist proved equal | 12 of 12 | 12 (gate-level checks not rerun) | `make pnr` |

The miss bandwidth is the rate between the 10th and the 90th percentile
completion of 10,000 misses, as `interface.rst` describes. The coverage
figures were measured by `make coverage` in a run of `.ci/run` on a clean
clone of this version. They count 3,370 lines and 1,185 branches, after one
exclusion. The synthesis and layout methods and their per-unit tables are in
[doc/signoff.rst](doc/signoff.rst).

## Known issues

- Timing is not met at 575 MHz. `make synth` reports a worst setup slack of
  -270 ps on the synthesis estimate, on the path from `i_axi_arvalid` into
  a port's burst split register (-365 ps before the last round of pipeline
  changes, which were made in two rounds per unit). The remaining long paths
  run through unit contracts that are combinational by design: the tag
  bank's result register through the result crossbar into the port's result
  register, the bank's C2 lookups of the miss tracker and writeback-buffer
  CAMs and reserved ways, the bias lookup of `rdc_own`, the tag bank's
  readies from the fill and snoop valids, and the 4x4 matching of
  `rdc_dispatch`. In unit synthesis with 520 ps port budgets each unit
  meets the clock on the estimate, but these paths cannot meet half-period
  budgets on both sides. Closing
  them needs new cycle contracts between the tag bank and its neighbours
  (for example the lookup line sent a cycle earlier), which were not made.
  The per-unit figures are in [doc/signoff.rst](doc/signoff.rst).
- `make pnr` was not run as one run on this version. Its layout script
  laid out every unit on its RTL of this version, and all twelve pass, but
  the gate-level checks of the whole netlist were not rerun.
- The unit results of `make pnr` do not time the paths between units, and
  only `BANK` = 0 of the banked units is laid out.
- Requests to a region held by a device-to-host flip wait in their ports'
  response slots until their set is walked. With one request in eight to
  the flipping region, hit throughput to other regions dropped by
  68.5 % during a device-to-host flip (`make test`, `flip_region_traffic`,
  four-state simulator, seed 1; 58.7 % before the last round of timing
  changes), so the 10 % target is missed for that mix. A host-to-device flip showed no drop. The wake-up of
  one parked request per freed MSHR does not apply to holds, because a
  walked set releases all of its held requests at once.
- A bank whose 32 MSHRs are all busy holds parked requests in the ports'
  response slots. When a port's 64 slots fill with them, it stops accepting
  ARs for the other banks too. A limit on one bank's slots would only hold
  the in-order AR channel sooner (design review P5).
- Hit throughput to other regions drops by 11.2 % during a device-to-host
  flip (`make test`, `measure_flip_impact_to_host`), so the 10 % target is
  missed. It was 8.8 % before the last round of timing changes. The change
  that costs it is the host request unit's registered takes: the same test
  on this tree with the earlier `rtl/rdc_host_req.sv` gives 7.0 %, and with
  the earlier writeback buffer, snoop engine or device-memory master alone
  it stays at 11.2 %. The mechanism has not been traced.
- `make ci` is above its half-hour aim. A run of `.ci/run` on a clean clone
  of this version took 37.6 minutes on this 8-core machine while a layout
  run shared it. Its top-level Verilator build took 1206 s and its
  Verilator tests 1038 s. The Verilator model is built without Verilator's
  own optimisations, because its dataflow and gate passes took tens of CPU
  minutes on this design, and the flip and reconfiguration tests take
  minutes each in it.
- `cp_dm_r_stalled` is no longer hit. The device-memory master now keeps a
  skid register behind its read data, so RREADY drops only when a bank
  leaves two read beats untaken, which no test causes yet.
  `dv/coverage/report.py` lists the cover figure in `known_unmet`.
- `make formal` has no proof of exclusive ownership (tag bank with its miss
  tracker slice) and none of the miss tracker's rule that each merged
  request gets exactly one final response. The port's ordering proof is
  bounded (depth 12 for reads and 13 for writes, two IDs). The bound on a waiting snoop's wait and the
  fairness of the speculation ID pick are checked only in simulation.
  [doc/formal.rst](doc/formal.rst) lists the size parameters that full
  proofs would need.
- On an intermediate version of the last round, `reconf_random` seeds 3 and
  6 failed once: a walker upgrade of a TO_DEVICE region got GO-M, and a
  later SnpCur of the line was answered RspS where the reference model
  expected RspFwdM or RspI. Both seeds pass on this version. The
  specification installs a walker upgrade in E whatever its GO, and the
  host rules now forbid such a snoop, so the host agent and the reference
  model disagree with the specification here and must be brought into line.
- The message model's state count grew by half with the flip additions,
  because a snoop that invalidates a line leaves its device-bias bit
  defined. Its flip configuration runs with one port to stay within five
  minutes ([doc/protocol_model.rst](doc/protocol_model.rst)).
- `dv/tests/rdc_ref_selftest.sv` fails one of its 22 cases (a sideband
  event in the cycle of its beat) and is not run by any make target.
- Two planted faults are waived with their reasons in
  `dv/mutants/waivers.tsv`. M14 adds a queue entry that no test can reach.
  M19 reads past the last bank, which the four-state simulator reads as X
  and Verilator, with unique X values, as one random value that matches only
  by chance. M28 and M30 are killed only in Verilator, by writes past the
  end of an array; M30 is also proved equivalent. M23 was dropped because
  the writeback buffer's change removed its line, and M36 was drawn in its
  place.
- `rtl/rdc_regs.sv` holds 609 lines of logic, just past the guide of about
  600.
