Rosella-DCOH microarchitecture
==============================

Rosella-DCOH is built from four lookup ports, a crossbar, four identical banks
and a set of shared units for the host port, device memory, speculation,
snoops, ownership and registers. Everything runs on ``i_clk`` with one
synchronous active-low reset. This document describes the units and the
contracts between them. What is seen at the block's ports is specified in
``interface.rst``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Unit
     - Modules
     - Job
   * - Port front end
     - ``rdc_port`` x4, ``rdc_dispatch``
     - AXI4 slave, burst split, 64 response slots per port, per-ID
       ordering, write data buffer, per-bank dispatch queues, the 4x4
       port/bank matching and the result crossbar
   * - Tag pipeline
     - ``rdc_tag_bank`` x4
     - One operation per cycle: port requests, fills, snoops. Hit, miss,
       merge and park decisions, victim choice under the way mask
   * - Data array
     - ``rdc_data_bank`` x4
     - 32 data macros per bank, way ``w`` in macro pair ``2w``, ``2w+1``
   * - Miss tracker
     - ``rdc_mshr_slice`` x4, ``rdc_host_req``, ``rdc_dmem_master``
     - 32 MSHRs per bank with merge lists, fill buffer, host and
       device-memory requests, GO and data handling, poison, GO-Retry,
       deliveries to the ports
   * - Speculation tracker
     - ``rdc_spec``
     - 64 spec IDs per port, epoch check, commit and squash sideband
   * - Snoop engine
     - ``rdc_snoop``
     - Eight snoop trackers, MSHR check, bank lookups, responses in
       arrival order
   * - Writeback buffer
     - ``rdc_wbb`` x4
     - Four victims per bank, evict lane and device-memory writes
   * - Ownership unit
     - ``rdc_own``
     - Region bias table and the HDM window
   * - Register block
     - ``rdc_regs``
     - APB4, shadow and live registers, commit, errors, counters
   * - Common
     - ``rdc_pkg``, ``rdc_sram_sp``, ``rdc_sram_1r1w``, ``rdc_fifo``,
       ``rdc_rr_arb``
     - Types, RAM wrappers, FIFO, arbiter

Memories
--------

Every array larger than 4,096 bits sits behind a RAM wrapper that maps it to
ASAP7 macros. Simulation models of the macros are in ``rtl/macros``.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Macros
   * - Data, per bank
     - 16 ways x 256 sets x 512 bits
     - 32 ``fakeram7_256x256``
   * - Tag and state, per bank
     - 256 rows x 16 ways x 48 bits
     - 3 ``fakeram7_256x256``
   * - Fill buffer, per bank
     - 32 MSHRs x 2 rows x 512 bits
     - 2 ``fakeram7_64x256``
   * - Response data and RUSER, per port
     - 64 slots x 519 bits
     - 9 ``fakeregfile_64x64``
   * - Slot requests, per port
     - 4 bank queues x 64 slots x 58 bits
     - 4 ``fakeregfile_64x64``
   * - Write data, per port
     - 64 slots x 576 bits
     - 9 ``fakeregfile_64x64``

Pipeline
--------

Cycle names follow a read hit. Every bank runs the same stages.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - C0
     - AR handshake at the port
   * - C1
     - 4x4 match in ``rdc_dispatch``; the bank's input arbiter picks a fill,
       a snoop or the matched port request and drives the tag SRAM address
   * - C2
     - Tag row out of the SRAM, 16-way compare, MSHR CAM, writeback-buffer
       CAM, bias lookup
   * - C3
     - Decision (hit, miss with allocation and victim, merge, park), victim
       choice, data SRAM address, commands to the miss tracker and the
       writeback buffer
   * - C4
     - Data SRAM access, way select
   * - C5
     - Result to the port through the crossbar
   * - C6
     - RVALID

The tag SRAM has one port. An operation that changes a tag row writes it in
its C4, and the input arbiter issues no operation in that cycle. Operations in
C2 and C3 to the same set see older in-flight tag writes, allocations and
victim hand-offs through a bypass instead of re-reading the SRAM. A tag hit
wins over an MSHR hit. Because a fill's tag write is bypassed to younger
operations of the same set, no merge reaches an MSHR after its fill.

Port front end
--------------

Each port splits an AR or AW into one line request per beat and gives it a
response slot. Requests wait in a per-bank queue of slot indices, so a
request for a busy bank never blocks requests for other banks. The port
presents the oldest dispatchable request of each bank to ``rdc_dispatch``
from registers. A port does not dispatch a request while an older request of
the same port to the same line is unfinished, which keeps same-line requests
of one port in arrival order. A write is dispatched only once its W data is
in the write data buffer. In the cycle after the grant the port reads the
write data buffer and ``rdc_dispatch`` steers the data to the bank, which
samples it in C2.

The slot table keeps in registers only the fields that are searched or
decoded every cycle: state, ID, ordering links, wait condition, bank and a
16-bit line key. The line request itself (line, partition, write) is written
at allocation into a register file of the slot's bank queue, which has one
per bank so that every queue can read in the same cycle. The same-line check
compares line keys, which fold the 46-bit line by exclusive-or. Two lines
that share a key are therefore ordered as if they were one line, which costs
a little overlap but never lets same-line requests pass each other.

A queue loads its head only while the head is empty, and it reads the slot's
request from its register file in the same cycle, so that the head shows the
register file's output. The grant, which the matching decides late in the
cycle, then only clears the head. A queue therefore dispatches at most every
other cycle. A new read to a bank whose queue is empty (no head, nothing
queued and no slot ready in the cycle before) is offered straight from the
split register instead, which keeps the hit latency and lets a stream of new
reads to one bank dispatch every cycle.

Responses leave on R and B in per-ID order. A result that arrives for the
oldest outstanding slot of its ID bypasses the response buffer, which gives
the six-cycle hit latency. R and B each have an output register and a skid
register behind it. A beat or response is moved into them whenever the skid
register is empty, so ``RREADY`` and ``BREADY`` only load and unload these
registers and never reach the retirement logic.

Parking and wake-up
-------------------

A request that cannot finish in the tag pipeline does not stall it. The bank
returns a park result with a wait condition, and the port keeps the request
in its slot until a matching wake event arrives, then dispatches it again
ahead of newer requests to that bank. This is the bank's replay queue, held
in the ports' slots, so it can never fill.

.. list-table::
   :header-rows: 1

   * - Wait condition
     - Cause
     - Wake event
   * - ``WAIT_NOW``
     - Set or data-array hazard
     - Immediately
   * - ``WAIT_MSHR_ANY``
     - No free MSHR, no victim way
     - Some MSHR of the bank freed
   * - ``WAIT_MSHR``
     - Write to a line with a busy MSHR, full merge list, speculative
       limit reached
     - That MSHR changed (data, GO, poison or free)
   * - ``WAIT_WBB``
     - Line still in the writeback buffer
     - That entry freed
   * - ``WAIT_WBB_ANY``
     - Dirty victim and no free writeback entry
     - Some entry of the bank freed

The bank decides a park in C3 from state it looked up in C2 and returns it in
C5. To avoid a lost wake-up, the port also checks the wake events of the
three cycles before the park arrives.

Results and deliveries
----------------------

A bank returns exactly one result to the port in C5 of every port request
that does not go to an MSHR: read data, write done or park. Because a port is
granted at most once per cycle, at most one such result reaches a port per
cycle, and it is never back-pressured. Requests that allocate or merge into
an MSHR are answered later by a delivery from the miss tracker slice, with
valid and ready. ``rdc_dispatch`` gives each port one delivery per cycle when
no pipeline result arrives for it. A speculative delivery also takes a spec
ID from ``rdc_spec`` in the same cycle.

Miss handling
-------------

A miss allocates an MSHR in C3 and chooses a victim way under the
partition's way mask: invalid ways first, then pseudo-LRU, never a way
reserved by a pending fill. The victim leaves at allocation by its own bias.
Dirty host-bias lines go to the writeback buffer for DirtyEvict, clean E
host-bias lines for CleanEvict, dirty device-bias lines for a device-memory
write, and clean S or clean device-bias lines are dropped.

Host GO and data are registered in ``rdc_host_req`` and again in the slice
before they change an MSHR. Host data is written into the MSHR's host-data
row of the fill buffer with one write and never waits. The first waiting requester receives it straight
from the arriving data in the next cycle, and later requesters are served
from the fill buffer, merged with the write-data row under the write mask.
Before GO these deliveries are speculative. When GO and the expected data
have both arrived, the slice commits the MSHR's spec IDs and issues the fill,
which the tag pipeline takes ahead of every other operation.

Each MSHR has an epoch (attempt count and GO seen). A delivery carries the
epoch it was decided under, and ``rdc_spec`` compares it with the MSHR's
current epoch when it records the spec ID. If the attempt has moved on the
ID is squashed at once, and if GO arrived in the meantime it is committed at
once.

Snoops
------

``rdc_snoop`` accepts a snoop into one of eight trackers. In the next cycle
it looks up the region bias and each miss tracker slice compares the line
with its MSHRs, and in the cycle after that the slice applies the snoop to
the matching MSHR, after any GO or data of the same cycle. A snoop that hits
a pre-GO MSHR is answered from this check. A SnpInv on an S upgrade also runs
a tag operation that invalidates the S line, and its response waits for that
operation, so it never leaves while the S copy can still be read. A snoop that finds GO received and
the fill not yet written waits for the fill. A snoop that finds a poisoned
miss whose CleanEvict is presented but not yet accepted waits for the
acceptance. Otherwise the snoop runs as an operation in the bank's tag
pipeline, issued from a per-bank register, which applies the snoop table to
the tags or the writeback buffer and reads RspFwdM data in C4. Responses
leave in arrival order.

While a snoop is pending, ``rdc_host_req`` takes no read-type request and no
evict of the same line into its output registers. ``rdc_snoop`` exports the
lines of its busy trackers and of the snoop being accepted for this compare,
and only the request that the round-robin pick offers is compared, so the
check costs eight line compares per lane.

Reset
-----

After reset each tag bank writes 256 invalid rows. Until every bank has
finished, the ports are not ready and snoops are answered RspI without a
lookup.
