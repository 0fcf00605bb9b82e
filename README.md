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
  finds every MSHR of its bank busy waits in its port slot with the stamp of
  its acceptance. The bank grants each free MSHR to the oldest such request
  across the four ports, and a new miss takes a free MSHR only while no
  request waits for one.
- Speculative delivery before GO, 64 speculation IDs per port, commit and
  squash on a sideband, epoch check for late-recorded deliveries.
- Host coherence port with RdShared, RdOwn, RdOwnNoData, posted DirtyEvict
  and CleanEvict, GO-S/E/M/Retry, and SnpInv, SnpData, SnpCur snoops.
- 16-entry writeback buffer, device-memory port for device-bias regions.
- 256-entry region bias table with an HDM window. Bias flips in both
  directions and range flush and invalidate run with traffic, through a
  walker in every bank that uses idle pipeline slots and a quota of misses
  and writeback entries. A request into a region that flips to host bias
  waits only for its own line, whose device-bias copy is flushed on demand.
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
writeback buffer, the snoop engine and its progress, the ownership unit, the
ordering and wake-up of a lookup port and a bounded proof of the miss
tracker slice, then their harnesses in the simulator) side by side, and then `make coverage`, which judges the coverage of the
tests' Verilator runs. `make model` runs the protocol models, `make synth`
the full-size synthesis, `make pnr-synth` the synthesis of each unit against
the interface budgets and `make pnr` the layout and gate-level checks
described in [doc/signoff.rst](doc/signoff.rst). The design, about 920,000
cells, is far past the size that is laid out whole, so `make pnr` lays out
each of its twelve leaf units on its own (one instance of each banked unit
and port), several side by side, from one set of layout settings and one
constraint file that gives every signal between units a budget, and times
each corner in a mode of its own. The tools behind
these targets are listed in [tools/README.rst](tools/README.rst).

Every test starts from an unknown state. The four-state simulator starts
every register at X. The Verilator models are built with unique X
initialization and assignment (`--x-initial unique --x-assign unique`) and
each test runs with random reset values drawn from its own seed
(`+verilator+rand+reset+2 +verilator+seed+N`). The top-level Verilator model
is built once for all tests and seeds.

You can run one top-level test with `dv/run_tests.sh sim|verilator|all
name[:seed]` and one unit testbench with `dv/unit/run_unit.sh
sim|verilator|all rdc_<unit>_tb`. The unit tests include the reference
model's self-test (`dv/tests/rdc_ref_selftest.sv`). `JOBS` limits the runs at once. A planted
fault counts as caught when its test fails in either simulator
([dv/mutants/README.rst](dv/mutants/README.rst)).

## Measured results

Figures from the top-level testbench were measured by `make test` in the
four-state simulator (seed 1), at 575 MHz for the conversion to GB/s, with
`AXI_ID_W` at its default of 8. The width changes only the order of
responses. Lookups and misses run out of order whatever their IDs, but with
fewer IDs more finished responses wait in their slots for older ones of
their ID, so the targets are shown only at 8. The testbench fixes the width
at 8, and figures at a width of 1 were not measured here.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Hit latency, AR handshake to RVALID | at most 6 cycles | 6 cycles | `make test` (`measure_hit_latency`) |
| Miss first beat, host data handshake to RVALID | at most 4 cycles | 4 cycles | `make test` (`measure_miss_first_beat`) |
| First beat of the n-th merged read | at most 7 + n cycles | 7 + n cycles | `make test` (`measure_merged_first_beat`) |
| Hit throughput, uniform random hits, 4 ports | at least 2.6 lines/cycle | 3.80 lines/cycle | `make test` (`measure_hit_throughput`) |
| Miss bandwidth, 400 ns request-to-GO, clean victims | at least 18 GB/s | 18.73 GB/s | `make test` (`measure_miss_bw_clean`) |
| Miss bandwidth, 400 ns request-to-GO, dirty victims | at least 18 GB/s | 18.77 GB/s | `make test` (`measure_miss_bw_dirty`) |
| Squash to replayed AR, ordinary line | under 10 cycles | 7 cycles | `make test` (`hit_pending_go`) |
| Squash to replayed AR, hot line, 4 ports merged | under 10 cycles | 7 cycles | `make test` (`measure_squash_replay_hot`) |
| Hit throughput to other regions, drop during a host-to-device flip | at most 10 % | 1.9 % | `make test` (`measure_flip_impact_to_device`) |
| Hit throughput to other regions, drop during a device-to-host flip | at most 10 % | 7.1 % | `make test` (`measure_flip_impact_to_host`) |
| The same during a host-to-device flip, one request in eight to the flipping region | at most 10 % | no drop (3.9 % rise) | `make test` (`flip_region_traffic`) |
| The same during a device-to-host flip, one request in eight to the flipping region | at most 10 % | 20.9 % (missed) | `make test` (`flip_region_traffic`) |
| The same with dirty lines in the region and 50-cycle device-memory writes, host-to-device flip | at most 10 % | no drop (3.9 % rise) | `make test` (`flip_region_traffic_dirty`) |
| The same with dirty lines in the region and 50-cycle device-memory writes, device-to-host flip | at most 10 % | 24.7 % (missed) | `make test` (`flip_region_traffic_dirty`) |
| Line and branch coverage of `rtl/` in the Verilator runs | at least 90 % each | 99.7 % of lines, 99.2 % of branches | `make coverage` |
| Worst setup slack at 575 MHz, synthesis estimate after layout | at least 0 ps | 6 ps | `make synth` |
| Unit borders within their interface budgets, unit synthesis | every border | every border | `make pnr` (its unit synthesis, as `make pnr-synth`) |
| Units laid out with no negative setup or hold slack at both corners, routed netlist proved equal | 12 of 12 | 12 of 12 | `make pnr` |
| Gate-level checks: reset from X with every control output known, `read_hit_miss` on the netlist | pass | pass | `make pnr` |

The miss bandwidth is the rate between the 10th and the 90th percentile
completion of 10,000 misses, as `interface.rst` describes. The six
flip-impact rows give the drop over a window at the start of the flip, by
the method of `interface.rst`, "Flip impact". Every target that the table
gives as met is a required check of its test, so a regression fails
`make test`. The two missed figures are reported by their tests and do not
fail them. The coverage figures were
measured by `make coverage` in a run of `.ci/run` on a clean clone of this
version, and count 3,779 lines and 1,287 branches, after
one exclusion, with every one of the 173 cover points hit. The synthesis, interface budget and layout methods and
their per-unit tables are in [doc/signoff.rst](doc/signoff.rst). Six of
the twelve layouts were run on this version and six on the version before,
which had the same RTL, layout settings and constraints for those units
([doc/signoff.rst](doc/signoff.rst), "Layout").

## Known issues

- The top level is not laid out. Its paths between units are covered by the
  interface budgets, which `make pnr` checks unit by unit, and by the
  estimate of `make synth` on the whole netlist, but the top-level reset
  tree has a budget of 300 ps in the unit constraints that no layout checks,
  and so have the wires between units (120 ps) and the top level's gates
  between units (100 ps). The skew between the clock trees of two units is
  left to a top-level tree that is not built.
- A signal between units on the default budget keeps 100 ps of the period
  unused only if its receiver takes no more than 1,119 ps, but the layout
  constraints time a default input against the whole period. In the unit
  synthesis of this version (`make pnr-synth`), `rdc_port` takes 1,215 ps
  from `i_mshr_oldest_age` (the other ports' oldest claimant ages) to its
  registers, which leaves 4 ps with the sender's 400 ps and the 120 ps of
  wire. Every other default input takes at most 1,119 ps there.
- `rdc_data_bank` meets setup at the slow corner by 0.4 ps (`make pnr`),
  which is within the spread of about 20 ps between its layouts with nearby
  settings, so a change to the unit or its layout settings can make it fail
  again ([doc/signoff.rst](doc/signoff.rst), "Layout"). The estimate of
  `make synth` meets the clock by 6 ps and moves by about 100 ps between
  nearby versions.
- With one request in eight to a region in a device-to-host flip, hit
  throughput to other regions drops by 20.9 % (`make test`,
  `flip_region_traffic`, four-state simulator, seed 1), and by 24.7 % with
  dirty lines in the region and 50-cycle device-memory writes
  (`flip_region_traffic_dirty`), so the 10 % target is missed for that mix
  (68.5 % before requests waited only for their own line). In these tests
  nearly every region line is first requested during the measured window,
  and most are dirty. Each costs a demand flush with its tag write, a lookup
  after the flush and one after the write response, and a host miss with
  its fill, where the window before the flip had one hit. Fills and flushes
  alone take about 13 % of a bank's slots.
- Requests that wait for an MSHR get free MSHRs oldest first, but a
  younger one can still go first in two cases, found by reasoning and
  stated in the microarchitecture (Parking and wake-up): a grant played
  while an older granted request was between C2 and C4 of its bank and then
  found no MSHR, and a grant played while an older request's first park was
  on its way to the ports' reports. Requests whose stamps lie half the
  stamp range behind the counter (an AW that waits 32,768 cycles for its W
  data) rank equal among themselves.
- The flip request tests (`flip_req_*`, `flip_hostbias_walked`) fail a wait
  only past 2,000 cycles, not at the bounds that the interface
  specification states for each wait.
- A bank whose 32 MSHRs are all busy holds parked requests in the ports'
  response slots. When a port's 64 slots fill with them, it stops accepting
  ARs for the other banks too. A limit on one bank's slots would only hold
  the in-order AR channel sooner (design review P5).
- `make ci` is above its half-hour aim. A run of `.ci/run` on a clean
  clone of this version, with an empty HOME, took 50 minutes on this 8-core
  machine. Its top-level Verilator build took 993 s and its Verilator tests
  1,445 s, against 643 s and 856 s on the previous version; the cause of
  the slowdown was not looked into. The Verilator model is built without Verilator's
  own optimisations, because its dataflow and gate passes took tens of CPU
  minutes on this design, and the flip and reconfiguration tests take
  minutes each in it.
- `make formal` checks exclusive ownership and the miss tracker's rule that
  each merged request gets exactly one final response only in a bounded run
  of the miss tracker slice (depth 15, two lines of one set, two MSHRs in
  use, host-bias port misses). It does not prove that the tag bank installs
  the state of the fill, and the slice's progress bounds are checked only in
  simulation. A full proof needs the slice's sizes as parameters. The port's
  ordering proof is bounded (depth 11 for reads and 14 for writes, two IDs).
  [doc/formal.rst](doc/formal.rst) gives the sizes and bounds.
- The message model's flip checks run as two configurations, a
  device-to-host run with two ports and a host-to-device run with one port,
  each within five minutes ([doc/protocol_model.rst](doc/protocol_model.rst)).
  The check without flips is close to the five-minute limit on a loaded
  machine (260 s and 305 s in two runs of `make model`).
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
