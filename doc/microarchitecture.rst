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
     - ``rdc_port`` x4 (``rdc_port_split``, ``rdc_port_queue``,
       ``rdc_port_wdata``, ``rdc_port_wake``, ``rdc_port_resp``),
       ``rdc_dispatch``
     - AXI4 slave, burst split, 64 response slots per port, per-ID
       ordering, write data buffer, per-bank dispatch queues, the 4x4
       port/bank matching and the result crossbar
   * - Tag pipeline
     - ``rdc_tag_bank`` x4 (``rdc_tag_bank_lookup``,
       ``rdc_tag_bank_resolve``, ``rdc_tag_bank_decide``,
       ``rdc_tag_bank_victim``, ``rdc_tag_bank_result``,
       ``rdc_tag_bank_array``, ``rdc_tag_bank_rsv``, ``rdc_tag_bank_walk``)
     - One operation per cycle: port requests, fills, snoops, walk ops. Hit,
       miss, merge, hold and park decisions, victim choice under the way
       mask, the bank walker of flips and range operations
   * - Data array
     - ``rdc_data_bank`` x4
     - 32 data macros per bank, way ``w`` in macro pair ``2w``, ``2w+1``
   * - Miss tracker
     - ``rdc_mshr_slice`` x4 (``rdc_mshr_table``, ``rdc_mshr_lookup``,
       ``rdc_mshr_issue``, ``rdc_mshr_pick``, ``rdc_mshr_read``,
       ``rdc_mshr_fbuf``), ``rdc_host_req``, ``rdc_dmem_master``
     - 32 MSHRs per bank with merge lists, fill buffer, host and
       device-memory requests, GO and data handling, poison, GO-Retry,
       walker misses, deliveries to the ports
   * - Speculation tracker
     - ``rdc_spec`` (``rdc_spec_port`` x4)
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
     - Region bias table, HDM window, flip and range-operation sequencer
   * - Register block
     - ``rdc_regs`` (``rdc_regs_commit``, ``rdc_regs_bias``,
       ``rdc_regs_cnt``)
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
     - AR handshake at the port, which only registers the request
   * - C1
     - Slot allocation, same-line and ID search and slot linking at the
       port, which offers the new read to its bank at the same time. 4x4
       match in ``rdc_dispatch``. The bank issues the fill or snoop that
       claimed the slot in the cycle before, or a forced walk op, else the
       matched port request or an idle walk op, and drives the tag SRAM
       address
   * - C2
     - Tag row out of the SRAM, 16-way compare, 16-way range compare of the
       walk, reserved ways of the set, MSHR CAM, writeback-buffer CAM, bias
       lookup, hold check, data
       SRAM way and write, registered at the data macros. The port's cancel
       of a read that its search found behind an older request of its line
       reaches the bank, which registers it
   * - C3
     - Decision (hit, miss with allocation and victim, merge, park), victim
       choice, commands to the miss tracker and the writeback buffer
   * - C4
     - Data macro outputs, gated by the one-hot read select and ORed in
       pairs of facing ways, then across the pairs, then the write merge
       into the result register
   * - C5
     - Result through the crossbar into the port's result register
   * - C6
     - RVALID from the result register, slot table update

A port read may be offered to its bank before the port's same-line and ID
search has ended. ``i_req_cancel``, from a register in ``rdc_dispatch``, is
valid in the cycle in which the port request that the bank granted in the
cycle before is in C2, and it is only ever 1 for a port read. The bank
registers it with the op into C3 and decides a cancelled op as no op: no
MSHR allocation or merge, no way reservation, no victim, no recency update,
no spec ID or delivery, no counter event, no tag or data write, no flush
request and no wake, and no pipeline result. Its data-array read in C2 is
harmless and is dropped. Until the port drives it, ``rdc_top`` ties it to 0.

The tag SRAM has one port. An operation that changes a tag row writes it in
its C4, and the input arbiter issues no operation in that cycle. Operations in
C2 and C3 to the same set see older in-flight tag writes, allocations and
victim hand-offs through a bypass instead of re-reading the SRAM. A tag hit
wins over an MSHR hit. Because a fill's tag write is bypassed to younger
operations of the same set, no merge reaches an MSHR after its fill.

The data macros take their address, one-hot way enable, write enable and
write data from registers loaded in C2 (``rdc_tag_bank_array``), so that the
macro pins see no decision logic and no decode. The data bank keeps the
one-hot way of the last read in registers next to the macros (one copy for
every 64 bits of a way) and loads them only on a read. A macro that was not
read keeps its last output, so every way but the one read is gated to zero,
and the gated outputs of the two ways that face each other across a
channel are ORed in one kept module (``rdc_data_bank_group``), then across
the eight pairs. The bank's output therefore crosses only an AND-OR tree from the
macros, and the tag bank registers it in its C5 result register after the
write merge. C2
chooses the way from the tag row with the tag write of the operation in C4
applied, because the operation in C3 is still deciding. A read takes the hit
way (or the way of a fill of the same line in C3), else the victim way, or
the way a set walk will act on. The operation in C3 can move the victim of
the same set. C3 therefore compares the way it needs with the way read. For a dirty victim that differs, the port request parks with
``WAIT_NOW``. Clean victims need no data. The way mask of the request's
partition is also taken at issue. A miss that finds the live way masks
changed since then parks with ``WAIT_NOW``, so every victim is still chosen
under the masks live in its C3.
C2 builds the data way one-hot from one-hot sources (the hit vector, the
lowest walk candidate and the early victim choice), so no decode follows
the victim choice, and it registers the same one-hot way for the checks of
C3.

C3 likewise takes the tag row, the hits and the hit way of C2 with the tag
write of the op then in C4 applied, registered, and applies only the tag
write of the op now in C4.

The victim choice of C3 starts from the eligible and valid ways that C2
computed for its own early choice, registered. C2 has already applied the
op one stage ahead of it, which is in C5 when the choice is made in C3, so
C3 applies only the reservation and tag write of the op in C4. The recency
update that an op makes in C3 is held for one cycle as the tree it read and
the way it touched, and the next op of the same set takes the updated tree
from that hold. Whether the held update belongs to the same set is taken
from the registered same-set flags of the issue stage. The command, tag way
and reservation way of the op in C4 are also registered decoded, with one
copy for each group of users in C2 and C3.
A write is issued from C2 only when C3 is bound to make it. This is either a
fill or a full-line write hit on E or M with no operation of the same set in
C3 and no pending merge write to the way. Every other write hit reads,
merges in C4 and writes in C6, in the slot that its tag write or merge left
empty at issue.

Port front end
--------------

Each port splits an AR or AW into one line request per beat and gives it a
response slot. Requests wait in a per-bank queue of slot indices, so a
request for a busy bank never blocks requests for other banks. The port
presents the oldest dispatchable request of each bank to ``rdc_dispatch``
from registers. A port does not dispatch a request while an older request of
the same port to the same line is unfinished, which keeps same-line requests
of one port in arrival order. A new read can be offered before this is
known, and it is then cancelled in the bank's C2 (see below). A write is
dispatched only once its W data is in the write data buffer, which the slot
table records in the cycle after the W beat. The port reads the write data buffer in every cycle in which a
write head is offered, at the slot of the head that is granted, so that the
late grant reaches only the read address. In the cycle after a write is
granted the data is marked valid, and ``rdc_dispatch`` steers it to the
bank, which samples it in C2.

The burst split, the same-line and ID search and the AR and AW channels are in
``rdc_port_split``. The address handshakes only register the request, and
``ARREADY`` and ``AWREADY`` are derived from registers alone, so no AXI input
reaches a port output. AR loads the split register straight from the channel.
AW is first held in a register of its own and loads the split register in
the next cycle at the earliest. An AR is not taken while an AW is held, and an
AR that has been refused once keeps further AWs out until it is taken, so the
lines enter the split register in handshake order and neither channel
starves. An AR and an AW taken in the same cycle are split AR first.

The split register holds one line of the burst and its 16-bit line key. In
the cycle in which the line takes its free slot, the port compares its key
with the line tails of every unfinished slot, and its ID with the ID tails of
every occupied slot of the same direction, and links the new slot behind the
hits. Every earlier line already has its slot, so no result of the cycle
before has to be forwarded. The split register then steps to the next line
of the burst.

The write data buffer is in ``rdc_port_wdata``, the wake-up of parked
requests in ``rdc_port_wake`` and the R and B ordering in
``rdc_port_resp``. ``rdc_port`` holds the slot table
and the dispatch. The port registers the end of the tag initialization, so
AR, AW and W become ready one cycle after the last bank has finished.

The slot table keeps in registers only the fields that are searched or
decoded every cycle: state, ID, ordering links, wait condition, bank and a
16-bit line key. The line request itself (line, partition, write) is written
at allocation into a register file of the slot's bank queue, which has one
per bank so that every queue can read in the same cycle. The same-line check
compares line keys, which fold the 46-bit line by exclusive-or. Two lines
that share a key are therefore ordered as if they were one line, which costs
a little overlap but never lets same-line requests pass each other.

Each slot keeps the number of its predecessor in its line chain and in its ID
chain. When a request finishes, every blocked slot compares its predecessor
with the finishing slot, and the one that matches is released. When a slot
retires, the next slot of its ID becomes the head in the same way. All slots compare
in parallel, so no successor pointer is read and decoded in one cycle. A
predecessor number counts only while its slot is occupied and blocked or not
yet the head, because the predecessor's slot can be reused once it is done.

A queue loads its head only while the head is empty, and it reads the slot's
request from its register file in the same cycle, so that the head shows the
register file's output. The grant, which the matching decides late in the
cycle, then only clears the head. A queue therefore dispatches at most every
other cycle. A new read to a bank whose queue is empty (no head, nothing
queued and no slot ready in the cycle before) is offered straight from the
split register instead, which keeps the hit latency and lets a stream of new
reads to one bank dispatch every cycle.

The port decides every offer from registers. The split register keeps, for
each bank, whether its line is a read that takes its slot in the next cycle,
and each queue registers whether it will be empty then, so ``o_req_valid``
passes only a few gates after the queue heads and these flags.

This early offer is made in the cycle of the search, before its outcome is
known. When the bank grants it and the search has found an unfinished
request of the same line, the port registers a cancel. In the next cycle
``rdc_dispatch`` ANDs each port's cancel with its own registered grants and
drives ``i_req_cancel`` of the bank that took the read, which is then in its
C2. The bank registers the cancel, and a cancelled read changes no state and
returns no result. The read is allocated as a blocked slot, waits for its
predecessor like any other blocked request and is dispatched from its slot
later. A read whose predecessor finishes in the allocation cycle is also
cancelled and then waits unblocked. Writes and reads of unsupported bursts
are never offered early.

Responses leave on R and B in per-ID order. R and B each have an output
register and a skid register behind it. A beat or response is moved into
them whenever the skid register is empty, so ``RREADY`` and ``BREADY`` only
load and unload these registers and never reach the retirement logic. The
report of a transferred speculative beat to ``rdc_spec`` is the only port
output that an AXI input reaches, through an AND of ``RREADY`` with the R
output, and it has a named budget (see `Interface timing`_).

The port registers every result from ``rdc_dispatch`` before it reaches the
slot table, the response buffer or the wake-up logic. A read result in this
register for the oldest outstanding slot of its ID bypasses the response
buffer. While the R output register is empty, the bypassed beat is shown on
R straight from the result register, which keeps the six-cycle hit latency,
and it is loaded into the output register in the same cycle unless
``RREADY`` takes it. The R outputs therefore pass the slot's ID and last-beat
select and a two-way multiplexer after the result register. The slots behind
a landed and a bypassed beat are both found ahead of the bypass decision,
and the bypass picks which one becomes the head.

Other read beats wait in the response buffer. The port picks one per cycle and
reads it in the next cycle from a registered address, so a buffered beat
lands two cycles after its pick. A beat in the two read stages that is the
head of its ID, or that follows such a beat, makes its successor a candidate,
so a burst leaves one beat per cycle. While R is full, the two stages hold
their beats instead of dropping them.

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
     - Set or data-array hazard, a writeback entry kept for the walk
     - Immediately
   * - ``WAIT_MSHR_ANY``
     - No free MSHR, a free MSHR kept for older claimants, no victim way
     - A grant of the bank, one claimant at a time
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
   * - ``WAIT_HOLD``
     - Region held by a flip (see `Holds`_)
     - A phase change
   * - ``WAIT_LINE``
     - Device-bias copy of the line in a device-to-host region (see
       `Holds`_)
     - An op of the bank that took or flushed the line (by the slot's line
       key), or a phase change

The bank decides a park in C3 from state it looked up in C2 and returns it in
C5, and the port registers it, so it reaches the slot table in C6. To avoid a
lost wake-up, the port checks the park against the registered wake events of
C2 to C5. An event in C6 wakes the request in C7 like any other parked
request. The port takes the park's bank from the result, which carries it.
A ``WAIT_MSHR_ANY`` park is not checked this way, because the bank grants a
freed MSHR only to a claimant that a port reports.

One freed MSHR can serve only one request, so requests parked with
``WAIT_MSHR_ANY`` are not all woken at once. Such a request becomes an MSHR
claimant of its bank. It keeps the claim through every later wake, every
``WAIT_NOW`` retry and every further ``WAIT_MSHR_ANY`` park, and it loses the
claim with any other result. Claimants are served in order of their
acceptance stamp. Every port counts cycles from reset in a 16-bit counter
(``AGE_W``), and a request takes the count of the cycle in which its AR or AW
handshake was made. The lines of one burst share the stamp, and a stamp never
changes. A slot is marked old once the count is within 1,024 cycles of
running 2\ :sup:`15` ahead of its stamp, and the mark stays until the slot is
reused. An old claimant ranks above every claimant that is not. The stamps of
the others then lie less than 2\ :sup:`15` apart, so their difference taken
modulo 2\ :sup:`16` orders them as their ages do. Old claimants rank equal
among themselves, which only happens when an AW waits half the stamp range
for its W data.

Each port searches its parked claimants of every bank for the oldest and
reports it to every port. The search runs over the 64 slots in two register
stages, first in groups of eight and then across the groups, and it drops a
group's oldest that was woken in the meantime, so a report never names a
woken claimant. The ports share these signals:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width per port
     - Meaning
   * - ``o_mshr_wait_any``
     - one bit per bank
     - The port holds a claimant of the bank that is parked or woken and not yet
       sent
   * - ``o_mshr_oldest_valid``, ``o_mshr_oldest_age``
     - one bit and 17 bits per bank
     - Old mark and stamp of the port's oldest parked claimant of the bank

All outputs are registers. The banks take the OR of ``o_mshr_wait_any`` over
the ports as ``i_mshr_waiting`` and the OR of ``o_mshr_oldest_valid`` as
``i_mshr_claimant``.

The tag bank hands out its free MSHRs as grants (``wake_t.mshr_grant``).
The miss tracker slice reports the number of its idle MSHRs from a register
(``o_free_count``), which shows an allocation three cycles after its C3 and
a free two cycles after the fill done of its C4. The bank adds the fills
done in C4 and C5, whose MSHRs free before a woken claimant can arrive, and
subtracts its own allocations in C4 and C5 and the grants not yet used.
While the rest is above zero and a port reports a claimant, the bank grants
one MSHR, at most one every three cycles and only when the previous granted
claimant has reached C2. Every port plays the same fixed tournament on the
registered reports of the cycle of the grant: ports 0 and 1 and ports 2 and
3 first, then the two winners, the lower port keeping a tie. Exactly one
port wins and wakes its reported claimant, which is the oldest in the
block, because a report is current three cycles after a wake.

The woken claimant goes into a queue of woken claimants of its bank, or
straight into the bank's head register when that is empty, and the port
dispatches the queue ahead of every other request of that bank. A request
sent from this queue carries the grant (``mshr_grant``). The bank counts a
grant as used in C4 of the request that carries it, whatever the request
did there, unless the bank retried it with ``WAIT_NOW``. The retried
claimant keeps the grant and goes through the same queue, ahead of a
claimant woken in the same cycle. A request that carries a grant allocates
whenever an MSHR is free. One without a grant that would allocate parks with
``WAIT_MSHR_ANY``, as if every MSHR were busy, while ``i_mshr_waiting`` is
set, a grant is not yet used, or the bank itself parked a request with
``WAIT_MSHR_ANY`` in the last five cycles. The ports' flag shows a park five
cycles after its C3: the slot table takes it in C6, the port registers the
flag from the table, and the bank registers the flag before its decision.
Merges, hits and walk ops are not affected.

The order holds for these reasons. A grant is never lost, because it is
counted until a request carrying it is decided, and it is given only while a
claimant is reported. Granted claimants reach C2 in the order of their
grants, because the next grant waits for the last one to reach C2. A
claimant that finds no MSHR (the walker took it, or its fill had not freed
the MSHR yet) parks again with its stamp, and the bank gives no further
grant until the claimant is reported again, so it is still the oldest when
the next grant is played. A new miss never allocates while an older
claimant waits, and it parks as a claimant with its own stamp. A younger
claimant can go first in two cases only: a grant played while an older
granted claimant was between C2 and C4 and then found no MSHR, and a grant
played while an older request's first park was on its way to the reports. A bank with a free MSHR, no grant on its
way and a reported claimant grants within ten cycles (``a_grant_bound``).

While a bank has parked claimants in any port, the port offers its requests to
that bank only when no bank without parked claimants has one. A new miss of
that bank would park behind the claimants, and each such request takes the
port's one grant of the cycle from the other banks. A request that has been
offered for 4 cycles without a grant no longer yields, so a woken claimant
still reaches the bank soon. The port registers the other ports' reports
together with the wait limit, so the yield adds only a few gates to the
offers.

The other wait conditions wake every matching request. A hold is released
by a phase change, which comes once per phase. ``WAIT_LINE`` carries no key
in the result: the port compares the bank's line wakes with the 16-bit line
key of the slot (the key of `Port front end`_, the same fold as
``rdc_pkg::line_wake_key``), in the slot table and, for the park window,
one event of the history at a time. Two lines that share a key only cost a
spurious lookup. Requests parked on a full bank or held by a flip keep their
response slots. A port
cannot limit the slots of one bank without holding its AR channel at the
first request past the limit, which would stop the requests to the other
banks behind it sooner than a full slot table does.

Results and deliveries
----------------------

A bank returns exactly one result to the port in C5 of every port request
that does not go to an MSHR: read data, write done or park. Because a port is
granted at most once per cycle, at most one such result reaches a port per
cycle, and it is never back-pressured. ``rdc_dispatch`` selects each port's
result with the one-hot pipeline hits and delivery grants, which never
overlap, and adds the number of the bank that sent it. Requests that
allocate or merge into an MSHR are answered later by a delivery from the miss tracker slice, with
valid and ready. ``rdc_dispatch`` gives each port one delivery per cycle when
no pipeline result arrives for it. It picks among the banks round robin,
starting above the bank it took last. The rank of each bank against the
others comes from a register, and a pipeline result for the port only gates
the pick, so the bank results and the deliveries meet just before the
outputs. A speculative delivery also takes a spec ID from ``rdc_spec`` in
the same cycle.

A speculative delivery that finds no free ID waits at ``rdc_dispatch``. Once
the MSHR's current epoch shows GO for the attempt that the delivery was read
under, its data is final, and it leaves without an ID and with ``RUSER`` equal
to 0. ``rdc_dispatch`` compares the epochs in the cycle before, to keep the
epoch select out of the delivery arbiter. This is safe because a waiting
delivery does not change and keeps its MSHR busy, and an attempt that has GO
can no longer be poisoned or retried. A delivery of a discarded attempt keeps
waiting for an ID, which ``rdc_spec`` then squashes at once.

Interface timing
----------------

Units are laid out one at a time, so the constraints of each unit must add
up with those of its neighbours. Every signal between two units has a
budget: the sender's share from the clock edge to its output pin, the wire,
and the receiver's share from its input pin to the register or macro pin
that takes it, setup included. Together they must leave at least 100 ps of
the 1739 ps period.

By default a unit drives its outputs from registers through a few gates,
valid 400 ps after the clock edge, and receives its inputs 520 ps after the
edge, which leaves 120 ps for the wire. The receiver should take no more
than 1119 ps, to leave 100 ps of the period unused, but the layout
constraints time a default input against the whole period, so they do not
hold it to that share. A signal that cannot meet the default has a named
budget in the table below, and the layout constraints of its units take the
named figures. The block's own ports keep 520 ps outside the block on each
side, and no path runs from a block input to a block output through logic
alone.

A few nets pass through gates of the top level between units: the AND that
accepts a snoop (``i_snp_valid`` with the snoop engine's ``o_snp_ready``),
the AND of the banks' ``o_init_done``, the ORs of the ports' MSHR claimant
reports and the error collection. These gates have a share of 100 ps of
their own between the sender and the wire, and their nets keep the 100 ps
of spare of a named budget, so the receivers of such a net take it at
720 ps where its senders keep the default.

.. list-table::
   :header-rows: 1
   :widths: 16 26 12 32 14

   * - Budget
     - Sender and share
     - Wire
     - Receivers and shares
     - Spare
   * - Default
     - Any unit, 400 ps from its registers
     - 120 ps
     - Any unit, up to 1119 ps to its register
     - 100 ps, if the receiver keeps to its share
   * - Snoop acceptance valid (``o_snp_ready`` to ``i_snp_new_valid``)
     - ``rdc_snoop``, 600 ps from its ready register. ``rdc_top``, 100 ps
       for the AND with the block input ``i_snp_valid``
     - 120 ps
     - ``rdc_tag_bank`` and ``rdc_host_req`` at 920 ps, with the snoop's
       line from the block input ``i_snp_addr``
     - 100 ps, before the receivers
   * - Read cancel (``o_req_cancel`` to ``i_req_cancel``)
     - ``rdc_port``, 200 ps from its cancel register
     - 2 x 120 ps
     - ``rdc_dispatch``, 150 ps for the AND with its registered grants and
       the OR over the four ports. ``rdc_tag_bank``, up to 1049 ps (about
       100 ps into its input register)
     - 100 ps, before the bank
   * - C1 request valid (``o_req_valid`` to ``i_req_valid``)
     - ``rdc_port``, 400 ps from its queue heads and registered offer flags
     - 2 x 120 ps
     - ``rdc_dispatch``, 360 ps for the 4x4 match. ``rdc_tag_bank``, 639 ps
       for its input choice, the tag SRAM address and its C2 registers
     - 100 ps, before the bank
   * - C1 request fields (``o_req`` to ``i_req``)
     - ``rdc_port``, 600 ps from its queue heads and split register
     - 2 x 120 ps
     - ``rdc_dispatch``, 260 ps for the select of the granted request.
       ``rdc_tag_bank``, 439 ps for its input choice and the tag SRAM
       address
     - 200 ps, 100 ps before each receiver
   * - C1 grant (``o_port_grant`` to the port)
     - ``rdc_dispatch``, 880 ps: the port's 400 ps and 120 ps of wire, then
       the match
     - 120 ps
     - ``rdc_port``, 639 ps into the slot table, the queue heads, the cancel
       register and the write data buffer's read address
     - 100 ps, before the port
   * - Live partition ID (``i_part`` of a port)
     - ``rdc_regs``, 150 ps from its live register
     - 120 ps
     - ``rdc_port``, which passes it into a new read's offer within the C1
       request's 400 ps
     - As C1 request
   * - R beat report (``o_rbeat_valid``, ``o_rbeat_id``)
     - ``rdc_port``, 650 ps: ``RREADY`` at the block's pin at 520 ps and
       the AND with the R output register
     - 120 ps
     - ``rdc_spec``, 100 ps into its input register
     - 869 ps

The read cancel and the C1 request pass through ``rdc_dispatch`` without a
register, so its share is counted from its input pins. ``o_port_grant`` is
decided late in C1, and every port register that depends on it takes it
through at most a select. The layout constraints of every unit
(``syn/pnr/rdc_unit.sdc``) take the figures of this table, with the spare
put before a receiver: its input arrives 100 ps after the wire would bring
it, and the last receiver of a path may use the rest of the period.

Miss handling
-------------

A miss allocates an MSHR in C3 and chooses a victim way under the
partition's way mask: invalid ways first, then pseudo-LRU, never a way
reserved by a pending fill. The victim leaves at allocation by its own bias.
Dirty host-bias lines go to the writeback buffer for DirtyEvict, clean E
host-bias lines for CleanEvict, dirty device-bias lines for a device-memory
write, and clean S or clean device-bias lines are dropped.

The tag bank keeps the reserved ways itself (``rdc_tag_bank_rsv``). For
every MSHR it records the set and the one-hot way of its last allocation,
written from the command in C4, and it clears the way at the tag write of
the MSHR's fill. The slice drives ``o_way_held``, one bit per MSHR, from a
register. A bit is 1 from the cycle after the allocation while the MSHR is
active and is no walker miss that installs nothing. It is 0 from the cycle
after the MSHR frees, so it is 0 in every cycle in which the slice offers the
MSHR as free. Any other end of a hold, such as a walker miss losing its
upgrade, shows one cycle late. The bank registers these bits, and an entry
counts as held in the two cycles after it is written whatever its bit says,
because the slice shows an allocation only from the cycle after its
command. C2 ORs the ways of the entries of its set that are held, and adds
the allocation of the op in C4. A held bit left from an earlier allocation
of an MSHR is 0 by the time the MSHR is offered again, so it can keep a way
reserved too long but never end a new reservation early.

In a region that is TO_DEVICE, a miss sends RdOwn (RdOwnNoData for a
full-line write) with ``to_device`` set, so that the slice installs the line
device-bias. A request whose line has a walker miss parks with ``WAIT_MSHR``
on it, because a walker miss has no requester to merge behind. A tag-only
fill (the end of a walker upgrade) writes the tag entry and leaves the data.

Host GO and data are registered in ``rdc_host_req`` and again in the slice
before they change an MSHR. The slice decodes GO-Retry into a register of its
own and keeps a separate copy of the GO kind for the fill it builds, so the
kind reaches no wide enable. It also checks the GO kind against the MSHR's
request ahead of that register, and the table takes a GO only where the kind
fits. An MSHR allocated at the same edge cannot be waiting for a GO in the
next cycle, so the check may read its old request fields. Host data is
written into the MSHR's host-data row of the fill buffer with one write and
never waits. The first waiting requester receives it straight
from the arriving data in the next cycle, and later requesters are served
from the fill buffer, merged with the write-data row under the write mask.
Before GO these deliveries are speculative. When GO and the expected data
have both arrived, the slice commits the MSHR's spec IDs and issues the fill,
which the tag pipeline takes ahead of every other operation. A read miss
whose attempt ends with the arrival of its data is filled from that data in
the cycle it reaches the slice, together with its commit, when the fill
register is empty, no other fill is waiting and no other MSHR has a commit
pending or ending. Every other fill reads the fill buffer, which takes three
more cycles. The tag pipeline reports the fill done from C4, and the MSHR
frees in that cycle when it has no requester left, no delivery in flight and
no commit, squash or write row pending. Otherwise it frees as soon as the
last of these is settled.

The slice offers one free MSHR index to the tag pipeline from a register.
The next offer is another free MSHR, because the tag pipeline may be taking
the current one in this cycle. The last free MSHR is offered again instead,
and the tag pipeline treats an offer that its C4 operation is allocating as
stale. Offering nothing every other cycle instead would let a request that is
replayed at a fixed period keep missing the last MSHR. The search for the
next offer reads registers only. It takes idle MSHRs and leaves out the
previous offer for one cycle, because an allocation always takes the offer of
the cycle before. When no idle MSHR is left, an MSHR that frees on its fill
done in this cycle is offered. An MSHR that frees later, from ``PH_DONE``, is
offered once it is idle. The last free MSHR is checked against the command
exactly, so it is offered in every cycle until it is taken.

A new host miss is loaded into the slice's read-lane register in the cycle
its allocation reaches the slice when no older request of the slice is
waiting for the lane. Other requests to the read lane, the device-memory
lane and the evict lane are picked round-robin from the requests of the
previous cycle into a pick register. The lane register loads the pick when
it is free and the MSHR still requests the lane, and drops a stale pick. A
request that does not go straight to the read lane therefore reaches its lane
register two cycles after it appears, and a snoop check in progress holds the
CleanEvict pick.

The fill buffer takes the payload of a read operation and of the fill
register whenever they are free, and only their valid bits wait for the
decision. A read operation reads the write mask and the fill of its MSHR
when it runs, from the index in its register. Arriving host data counts as a
delivery in the credit check of a fill buffer read, whether or not it goes
straight out.

With these steps the MSHR of a read miss whose GO and data arrive together
frees 7 cycles after the attempt ends, and its host tag can be on the read
lane again 5 cycles later when a miss for the bank is waiting in C3. The
cycles below count from the host's GO and data handshake.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Step
   * - 0
     - GO and data handshake on the host port
   * - 1
     - Registered in ``rdc_host_req`` and routed to the bank
   * - 2
     - Registered in the slice; the attempt ends, the commit is chosen, the
       first requester's delivery is queued and the fill is loaded from the
       data
   * - 3
     - The tag bank registers the fill's claim on the next slot
   * - 4
     - Fill in C1
   * - 7
     - Fill done from C4, the MSHR frees
   * - 8
     - MSHR offered; a miss in C3 allocates it
   * - 9
     - Allocation reaches the slice, which loads the request into its
       read-lane register
   * - 10
     - ``rdc_host_req`` registers the slice's offer
   * - 11
     - ``rdc_host_req`` loads the request into its output register
   * - 12
     - Request handshake on the host port, with the same host tag

In the miss bandwidth runs (see Miss bandwidth in the interface
specification) the mean from the end of
an attempt to the next request with its tag is 16 to 17 cycles. The rest is
spent waiting for a request to the bank. A request that found no free MSHR
is parked with ``WAIT_MSHR_ANY`` and reaches C3 again about six cycles after
the free. A bank can also run short of requests while the ports' response
slots are held by requests parked on other, full banks, because a port
accepts no AR while its 64 slots are in use.

Each MSHR has an epoch (attempt count and GO seen). A delivery carries the
epoch it was decided under, and ``rdc_spec`` compares it with the MSHR's
current epoch when it records the spec ID. If the attempt has moved on the
ID is squashed at once, and if GO arrived in the meantime it is committed at
once.

``rdc_spec`` registers the commit and squash outcomes of every bank, the
epochs and each port's R beat before its ID tables use them, so an outcome
reaches the 64 entries of a table one cycle after the bank gives it. A
delivery is recorded in the cycle after it takes its ID, against the epoch
and the outcomes of the cycle in which it took it, and from then on the
table applies the registered outcomes to it like to every other entry. Each
outcome therefore reaches every delivery exactly once. An event leaves on
the sideband in the third cycle after the outcome or the R beat, whichever
is later.

Each port picks its next event round-robin in two levels, a group of eight
IDs and then an ID in the group, squashes ahead of commits. The pool keeps a
free flag per ID in a register and offers the lowest free ID that is neither
offered nor being recorded. The offered and the recorded ID are also kept
one-hot, so that no ID register is decoded on the way to the table.

A miss of a port request to a region in ``TO_DEVICE`` arrives with
``to_device`` set. It runs as a host miss, and its fill installs the line
device-bias.

Walker misses
~~~~~~~~~~~~~

The host-to-device walk allocates MSHRs of its own, marked ``walk``. A walker
miss has no requester, so it never delivers, never takes a spec ID, and
emits no commit or squash. It sends RdOwnNoData and expects no data. When its
attempt ends with GO-E or GO-M and it is not poisoned, an upgrade of an S
line issues a tag-only fill, which writes the tag entry of its way as E and
device-bias and leaves the data in place. A walker miss for a line that the
device does not hold installs nothing and frees at once. Poison and GO-Retry
work as for port misses. A SnpInv that poisons an upgrade also takes the S
line, so the resend installs nothing. Only an upgrade walker miss reserves a
way. The tag pipeline parks a port request that hits a walker miss instead of
merging it, and it sees such a miss through ``walk`` in the MSHR lookup.

Each slice and each writeback buffer keeps the walk of its bank within
``WALK_QUOTA``. The slice gives each valid walker miss one of four slots,
which frees with the MSHR, and the writeback buffer flags each entry that a
walk created. The outputs below are registered and count exactly the MSHRs
and entries that are valid in the cycle they are seen, including an
allocation made in the cycle before. Because ``o_walk_avail`` only tells
whether one more fits, the tag bank must not allocate a second walker miss
or walk entry until the flag it samples already reflects the first.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Output
     - Unit
     - Asserted when
   * - ``o_walk_avail``
     - slice
     - An MSHR is free and fewer walker misses are valid than the quota
       allows (0 counts as 1, values above 4 as 4)
   * - ``o_snap_busy``
     - slice
     - Some MSHR still carries a snapshot mark
   * - ``o_match_busy``
     - slice
     - Some valid MSHR has a line inside the operation's base and mask
   * - ``o_walk_avail``
     - writeback buffer
     - An entry is free and fewer walk-created entries are valid than the
       quota allows
   * - ``o_match_busy``
     - writeback buffer
     - Some valid entry has a line inside the operation's base and mask
   * - ``o_walk_busy``
     - writeback buffer
     - Some walk-created entry is still valid

The slice registers the snapshot flag, base and mask before its compares, so
its snapshot window and ``o_match_busy`` follow the operation by one cycle.
While the registered ``snap`` is 1 the slice marks every valid MSHR whose line
is inside the operation, and also an MSHR allocated in that cycle. A mark clears only when
its MSHR frees, so misses allocated after the snapshot never hold up the
walk. A writeback entry for device memory frees only on its write response,
including the one of its last try after a write has failed.

Bank walker
-----------

Each tag bank has its own walker, ``rdc_tag_bank_walk``, which carries out
the walk phase of flips and range operations. It runs from the
``i_walk.start`` pulse until its bank is finished, then raises
``o_walk_done`` until the next start. The walker issues walk ops into the
bank's pipeline. A walk op reads its set like any other op and is decided in
C3, with the same bypasses of older tag writes, allocations and victim
hand-offs.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Operation
     - Walk
     - Ways or lines acted on
   * - ``WALK_TO_HOST``
     - Sets 0 to 255, urgent sets first; demand flushes of single lines
       ahead of both
     - Every device-bias way in range; host-bias lines brought in during
       the flip are left alone
   * - ``WALK_INVAL``
     - Sets 0 to 255
     - Every valid way in range
   * - ``WALK_FLUSH``
     - Sets 0 to 255
     - Every M way in range
   * - ``WALK_TO_DEVICE``
     - The region's 8,192 lines of the bank, in address order
     - See the line walk table

Only one walk op is in flight. The next one is issued once the outcome of
the last has been registered in C4, so a walk op takes at least four cycles.
This costs little, because a walk is limited by its quota of misses and
writeback entries, not by the pipeline.

Slots
~~~~~

A walk op takes a slot that no fill, snoop or port request wants. Once the
walker has waited 31 cycles it drops ``o_req_ready`` and takes the 32nd
cycle, so it gets at least one slot in 32. Fills and snoops keep their
priority, and a slot taken by a tag write is lost to everyone. A demand
flush (see `Demand flushes`_) drops ``o_req_ready`` at once and goes ahead
of the walk's own ops. Cycles in which it is in flight do not count as
waiting for the walk.

The forced rate trades the flip's duration against the throughput of the
other regions. Under saturated port traffic a forced walk op and the tag
write that follows it cost the bank two slots per op, so at one slot in 16
a device-to-host walk would cost a saturated bank about one slot in ten.
With hits in every slot and no fill or snoop, a walk op is issued at most
36 cycles after the last one (4 cycles in flight and 32 of waiting), so a
bank's walk of ``N`` ops ends within ``36 * N`` cycles. A device-to-host walk needs one op per device-bias line of the
region in the bank and one per set of the range that holds none, at most
4,096 plus 256, and so ends within 156,672 cycles (about 272 us at 575 MHz)
when writeback entries and walk quota are free. An op that finds its
entry or quota taken changes nothing and is repeated.

A set walk op that needs a writeback entry and finds none free within the
quota sets a flag in ``rdc_tag_bank_resolve``. While the flag is set and
``i_walk_wbb_avail`` shows an entry free within the quota, a port miss whose
victim needs an entry parks with ``WAIT_NOW`` instead of taking it, so the
port victims that an entry's free wakes cannot take it first. The walker does
not issue the set walk op again until it has registered ``i_walk_wbb_avail`` set, and then
issues it at once ahead of port requests. The op takes the entry, or finds
its way finished by traffic, and either clears the flag. Each way therefore
costs at most one repeat, and port victims wait at most for that op. A
demand flush can still take the entry first. Demand flushes are bounded by
the device-bias lines of the region, so each costs at most one more
repeat.

Set walk
~~~~~~~~

A set is walked from a snapshot of its ways. The walker keeps a 16-bit
mask per current set, all ones until the first op of the set has its
outcome. The range compare of all 16 ways and the choice of the way run in
C2, against the tag row read from the SRAM with the tag write of the op in
C4 applied, and only ways in the mask are candidates. A valid entry written
by an op always holds that op's own line, and the range match of that line
travels with the op. Reserved ways are removed, and the lowest remaining way
is taken. In C3 the tag write and allocation of the op now in C4 are
applied to the candidates. If that op has taken the chosen way, or written
it with a line that the walk does not act on, the way is finished without
an action. Otherwise it leaves like a victim, by its own bias:

.. list-table::
   :header-rows: 1

   * - Line
     - Walk action
   * - M, host-bias
     - Invalidate, DirtyEvict with data read in C4
   * - M, device-bias
     - Invalidate, device-memory write with data read in C4
   * - E, host-bias
     - Invalidate and CleanEvict (invalidate and device-to-host walks)
   * - Other
     - Invalidate, nothing sent

The writeback entry must be free and within the walk quota. If it is not,
the op changes nothing and its way stays in the mask (see `Slots`_ for the
entry kept for it). The outcome registered in C4 carries the candidates
left after C3, and the walker loads them as the new mask, less the op's own
way once that way is finished. The first op of a set thereby takes the
snapshot, and ways that lost their line of the range since leave the mask
without an op. The set's done bit is set when the mask would become empty,
so a set holding no line of the range costs one op and a set holding ``k``
costs ``k`` ops plus the repeats. A line brought into the set after the
snapshot is not walked, so traffic into the range cannot keep a set
current. For a device-to-host walk this changes nothing, because no
device-bias line of the region enters a set once the walk has started (see
`Holds`_). A set that is already done, or whose index or bank lies outside
the range, is skipped without a walk op. The index and bank are compared with the base and mask
that the walker takes at the start pulse, which the ownership unit holds
still until the operation ends.

A set walk does not check pending snoops. A host-bias line that it takes
leaves through ``rdc_host_req``, which holds the evict, and any later read of
the line, until the snoop's response has been accepted. A device-bias line is
taken only in a DEVICE region, which the host never snoops, or in a TO_HOST
region, where the host snoops only for a device read-type request. Such a
request is made only for a line the bank holds no copy of, and a line whose
device-bias copy is in the bank gets no such request until the copy has
been taken. Demand flushes take only device-bias lines and do not check
snoops either.

Demand flushes
~~~~~~~~~~~~~~

A port request of a TO_HOST region that finds a clean device-bias copy of
its line in C3 is its own flush. It is decided as a host-bias miss whose
victim is the copy's own way, and the copy is dropped like any clean
device-bias victim, because device memory already holds its data. The
line is in the tag array up to this op's C4 and in the new MSHR from then
on, and the op wakes the requests of the line. This saves the flush op, its
tag write and the second lookup of the request. The request falls back to
a demand flush when a plain miss could not be made in that cycle: an MSHR
of the line or no free MSHR, a writeback entry of the line, a way-mask
change, or a copy's way outside the request's partition or reserved.

A request that finds a dirty device-bias copy, or falls back as above,
parks with ``WAIT_LINE`` and asks for a demand flush of the line. A dirty
copy must leave by a device-memory write, and its host-bias miss must not
be sent while that write is in flight, so the request waits for the
writeback entry after the flush. The walker takes the request a cycle
later and appends the line to its flush list of four lines, unless the
line is already listed. A listed line leaves the list only when its flush
op has acted, so a request that saw the copy is always woken by that op or
by an earlier taker. If the list is full, the
line's set is put on the urgent list of four sets instead, which the set
walk takes ahead of its order, and beyond that the line waits for the set
walk. The list is cleared at the start pulse and when the walk finishes,
because no device-bias line of the region is left then.

The head of the list is issued as a walk op with ``flush`` set whenever no
walk op is in flight and ``i_wbb_free_avail`` was set in the cycle before.
It drops ``o_req_ready`` at once. The flag is taken a cycle late so that the
choice comes from registers, and a flush that finds the entry taken in C3
is issued again. The op looks up its line like a port read and reads
the hit way of the data array from C2. In C3:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Lookup after the bypass
     - Action
   * - Device-bias M, a writeback entry free (not stale) and the hit way read
     - Invalidate, device-memory write with the data read in C4, from any
       free entry, not marked ``walk``; the line is woken
   * - Device-bias M otherwise
     - Nothing; the same line is flushed again
   * - Device-bias E or S
     - Invalidate, nothing sent; the line is woken
   * - Host-bias copy or no copy
     - Nothing; the line is woken

The line is woken from the op's outcome. A walk op that takes a device-bias
way, and a miss whose victim is device-bias, also wake their line. The bank
registers the line in C4 and its 16-bit key in C5, and drives
``o_wake_line`` and ``o_wake_line_key`` from registers. Only an op younger
than the request can take the copy that the request saw, because an older
one would have reached its C3 through the bypass, so the wake comes no
earlier than the request's C4, inside the port's park window.

A write of a TO_HOST region is never made from C2, because C3 may find a
device-bias hit and block it. Such a write hit takes the merge path.

Line walk
~~~~~~~~~

Each op looks up one line, ``base`` with line bits [14:2] stepping and the
bank bits equal to the bank.

.. list-table::
   :header-rows: 1

   * - Lookup
     - Action
     - Next
   * - Snoop pending for the line
     - None
     - Same line again
   * - Tag hit, E or M
     - Set the entry's device bit (tag write) if clear
     - Next line
   * - MSHR hit (own commands in C4 and C5 included)
     - None
     - Next line
   * - Writeback-buffer hit or victim in flight
     - None
     - Same line again
   * - Tag hit S
     - Walker miss: upgrade, RdOwnNoData, the S way
     - Next line
   * - Miss
     - Walker miss: RdOwnNoData, no victim, no way reserved
     - Next line

A walker miss needs a free MSHR within the walk quota. If there is none, the
same line is walked again.

A snoop is pending from the cycle in which ``rdc_snoop`` accepts it until the
cycle in which its response is accepted. Its response can carry the line's
only current data (RspFwdM), so the walk must not make the line device-bias
under it. The walker compares its line with the busy trackers' lines
(``o_pend_line``) and with the line of the snoop being accepted
(``i_snp_new_line``) in every cycle and registers the result. The line holds
still from the outcome of one op to the outcome of the next, so the flag seen
by an op in C3 covers every snoop accepted up to the op's C2. The flag
registered in C3 is also taken with the outcome in C4, and the walker does not
step while it is set. The cases are as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - Event on the walked line
     - Flag in C3
     - Flag in C4
     - Result
   * - Snoop accepted before the op's C1 and still pending
     - set
     - set
     - The op changes nothing, same line again
   * - Snoop accepted in C1 or C2
     - set
     - set
     - The op changes nothing, same line again
   * - Snoop accepted in C3
     - clear
     - set
     - The op acts and the snoop sees its tag write. Same line again until
       the response has been accepted.
   * - Snoop accepted in C4 or later
     - clear
     - clear
     - The snoop is ordered after the op, and the walk goes on
   * - Response accepted in C1 or earlier
     - clear
     - clear
     - The op acts
   * - Response accepted in C2 or later
     - set
     - set or clear
     - Same line again, one extra op
   * - Several snoops to the line
     - set
     - set
     - Same line again until the last response has been accepted

A snoop accepted in C3 of the op is legal only for a device read-type request
of the line, which the op has already found and left alone. The check in C4
covers any other such snoop all the same, because the region must not become
DEVICE before its response has been accepted.

Quota
~~~~~

A walk op allocates a walker miss only when ``i_walk_mshr_avail`` is set, and
a walker writeback entry only when ``i_walk_wbb_avail`` is set. These may be
a cycle stale, so the op also requires that no walker command of its own
bank is in C4 or C5, where the units have not yet counted it.
Demand flushes are outside the quota: their writeback entries are not marked
``walk`` and need only a free entry of the bank.

Bank readiness
~~~~~~~~~~~~~~

The bank's ready outputs come from registers through a few gates, so the
4x4 match in ``rdc_dispatch`` sees no valid of another unit. Fills and
snoops claim their slot a cycle ahead. The bank sets ``claim_fill_r`` at the
end of cycle *t* - 1 when a fill is valid and not taken in *t* - 1, and
``claim_snp_r`` likewise for a snoop when no fill claims the slot. A valid
holds until it is taken, so the claimer is still valid in *t*. The ready
outputs in *t* are as follows, with ``free`` equal to ``!init_r &&
!c4_slot_r``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Value in *t*
   * - ``o_fill_ready``
     - ``free && claim_fill_r``
   * - ``o_snp_ready``
     - ``free && claim_snp_r``
   * - ``o_req_ready``
     - ``free && !claim_fill_r && !claim_snp_r && !force``

The walker's ``force`` comes from its own registers: a walk op that has
waited 31 cycles, a set walk op that keeps a writeback entry, or a demand
flush whose line heads the list while the writeback buffer's free flag of
the cycle before was set. A claimed slot whose claimer cannot use it, because
an op in C4 writes its tag row, is claimed again for the next cycle.

In C1 the op is chosen from registers in the order fill, snoop, walk op,
and ``i_req_valid`` only selects the port request over it and loads the C2
valid, so the valid arrives late without reaching any other choice. The C2
op register and its same-set and same-line flags load in every cycle, and
the flags are compared for both choices before the valid picks one. A
walk op that is not forced takes the slot when no port request comes.

A fill or snoop that first appears in *t* is issued in *t* + 1 at the
earliest, one cycle later than it would be if it were seen in its own cycle.
The MSHR of a fill therefore frees 7 cycles after its attempt ends (see
`Miss handling`_). A walk op that is not forced can take the slot in *t*
ahead of a snoop that appears in *t*. The two are ordered by the pipeline
like any other pair of ops.

Holds
~~~~~

In C2 the bank checks the bias of the request's region and the phase. A
port request is held, hits included, in these cases:

.. list-table::
   :header-rows: 1

   * - Region state
     - Held when
   * - TO_HOST
     - The phase is not PHASE_WALK or PHASE_DRAIN (the snapshot, while the
       region's device-memory misses drain)
   * - TO_DEVICE
     - The phase is PHASE_SNAP or PHASE_DRAIN

A held request parks with ``WAIT_HOLD``. The bank pulses ``o_wake_hold`` in
the cycle after ``i_walk.phase`` changes, which comes no earlier than the
change that the request missed, so the port's wake history covers the race.

In the walk and drain phases a TO_HOST request waits only for its own line,
and the decision is made in C3 with the same lookups as for a HOST region.
The only difference is a tag hit on a device-bias entry: a clean one is
replaced by the request's own host-bias miss, and otherwise the request
parks with ``WAIT_LINE`` and asks for a demand flush (see `Demand
flushes`_). A request that finds no copy misses host-bias (``device`` and
``to_device`` clear). A host-bias copy brought in during the flip hits, merges, upgrades
or waits as in a HOST region, and a line in the writeback buffer waits with
``WAIT_WBB``. No device-memory miss of the region exists in these phases,
because those outstanding at the commit drained in the snapshot phase and
none are made after it. The set walk takes only device-bias lines, so a set
once done never holds a device-bias line of the region again. The done bits
only steer the walk. They are cleared in the snapshot phase, from the phase
registered in the bank and so one cycle after the phase starts, and at the
start pulse, which always comes in a cycle in which the registered phase
still shows the snapshot.

The bank reads the phase and the region state in the same cycle, so the
ownership unit must change a region's state and the phase together. A
request that saw a TO_HOST region in the drain phase is woken only by the
phase change, and a TO_DEVICE request must never see the idle phase while
the region is still TO_DEVICE after the drain, because its miss would then
go to the host.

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

The slice compares the snoop line with its MSHRs one cycle ahead of the
check. In the cycle of the check it sorts every MSHR into the outcome it
would give from its registers and the GO of that cycle, and selects the
outcome of the matching MSHR. Only the snoop op and the host's take and
acceptance of the CleanEvict act after that select, which keeps
``o_snp_chk`` within its budget (valid 960 ps after the edge).

A write can hit the S line and allocate an upgrade after the snoop's MSHR
check, for example a write that was parked on the miss whose fill the snoop
waited for. A SnpInv tag operation that invalidates an S line therefore also
looks for an upgrade of the line, in the MSHR lookup and in its own
allocations in C4 and C5. If it finds one, it sends the slice a command in C4
that clears the upgrade flag, as the check does for an upgrade it finds. The
upgrade is not yet presented, because ``rdc_host_req`` holds it back until
the snoop's response has been accepted. It then runs as a miss of a line not
held, and a later snoop before its GO is answered RspI.

While a snoop is pending, ``rdc_host_req`` takes no read-type request and no
evict of the same line into its output registers. ``rdc_snoop`` exports the
lines of its busy trackers for this compare. The line of the snoop being
accepted comes from the block inputs (``i_snp_addr``, valid while
``i_snp_valid`` and ``o_snp_ready`` are both 1) and does not pass through
``rdc_snoop``, because a path into and out of a unit in one cycle would pay
the unit's port budgets on both sides.
Every offer is compared in the cycle it is loaded, not only the picked one,
so that the pick's multiplexer stays off the compare. This costs nine line
compares for each of the twelve offers. Each bank walker compares the same
lines with the line it walks (see Line walk). See `Host request lanes`_ for
how the take follows the load.

Host request lanes
------------------

``rdc_host_req`` drives the read lane and the evict lane of the host request
channel from one output register each. The read lane takes requests from the
four slices. The evict lane takes DirtyEvict and CleanEvict from the four
writeback buffers and CleanEvict after a poisoned GO-E or GO-M from the four
slices. Each source presents its request from a register and holds it until
it sees its take. A slice may withdraw a CleanEvict that a snoop cancels, and
a writeback buffer may replace an offer whose entry a snoop cancels.

Both lanes arbitrate round-robin over the offers registered in the cycle
before, so that the pick starts at a flop. In the load cycle the unit checks
that the picked offer is still up and that its line matches no pending snoop
and not the snoop being accepted, and then loads the request into the output
register. The take follows in the next cycle from a register, while the
source still holds its request. The source is therefore left out of the
registered offers in the load cycle and in the cycle of its take, so one
request is never loaded twice. A blocked offer is left out for one cycle and
the pointer moves on.

A source presents its next request in the cycle after its take. The unit
enters the source for that cycle from its own take register, before the new
offer could be registered, but only when no other offer was registered,
because the source may have nothing more to send. The load checks the live
offer as for any pick, so an empty re-entry costs a cycle only when the lane
had nothing else to load. The rates below hold while the host keeps its
ready asserted. One source cannot be taken in every cycle, because it sees
its take one cycle after the load and only then replaces its request.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Lane
     - Sources
     - One source
     - Two or more sources
   * - Host read lane
     - Four slices
     - Every other cycle
     - Every cycle
   * - Host evict lane
     - Four writeback buffers, four slices
     - Every other cycle
     - Every cycle
   * - Device-memory AR
     - Four slices
     - Every other cycle
     - Every cycle
   * - Device-memory AW and W
     - Four writeback buffers
     - Every other cycle
     - Every cycle

A slice keeps one CleanEvict in flight and offers the next only after the
done, so its evict rate is lower than its lane allows. The unit tests
``rdc_host_req_tb`` and ``rdc_dmem_master_tb`` (``make test-unit``) measure
the spacing of one source and of two sources on every lane.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Signal
     - Cycle
     - Meaning
   * - ``o_rd_take``
     - load + 1
     - The slice's read-lane request was loaded in the cycle before. It is
       presented on the host port from this cycle on.
   * - ``o_wbb_ev_take``, ``o_mshr_ev_take``
     - load + 1
     - The evict was loaded in the cycle before and is presented from this
       cycle on.
   * - ``o_wbb_ev_done``, ``o_mshr_ev_done``
     - handshake + 1
     - The host accepted the evict in the cycle before. A take for the next
       evict of the same source can arrive in the same cycle.

A source learns of a presentation one cycle after it starts and of an
acceptance one cycle after it happens. This is safe because a snoop of the
line that is accepted in the load cycle or before blocks the load, and a
snoop accepted later is checked by the slice no earlier than the cycle after
its acceptance, when the take has been seen. A read of a line in the
writeback buffer, and the resend after a poisoned GO-E or GO-M, wait for the
done, so they follow the accepted evict by at least two cycles.

The device-memory master takes reads and writes the same way. It
arbitrates on the requests registered in the cycle before, loads the AR or
the AW and W registers, and asserts the bank's ready in the next cycle while
the bank still holds its request. A bank is entered again in the cycle
after its ready, like a source of the host request lanes. AW and W are
loaded together and leave independently. Read data passes a data register with a
skid register behind it, so RREADY comes from a flop. The writeback buffer
presents its evict and its device-memory write from offer registers, which
choose the oldest ready entry in the cycle the current offer leaves.

Ownership unit
--------------

``rdc_own`` keeps the 256-entry bias table in flops and looks up the region of
every bank's C2 line and of the snoop being checked. It also runs flips and
range operations. The lookups are the only paths from an input of
``rdc_own`` to its outputs. A bank sends its C2 line from a register and
takes the bias in the same cycle, so the table read and the window compare
sit between two registers in other units. The operation is broadcast to every bank, miss tracker
slice and writeback buffer as one registered ``walk_ctl_t``: the walk kind,
the phase, the snapshot window, the walk start, and a base and a mask as line
addresses (a mask bit of 1 is compared). A flip compares line bits [45:15]
with its region's first line, and a range operation compares line bits
[45:log2-6] with its base.

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - Phase
     - Entered
     - Left when
   * - ``PHASE_SNAP``
     - In the cycle after the start. ``snap`` is 1 for its first 4 cycles.
     - After the window, no bank reports ``snap_busy``.
   * - ``PHASE_WALK``
     - With ``start`` at 1 for one cycle.
     - Every bank reports ``walk_done``. The level is not sampled in the
       start cycle, because it still shows the previous walk.
   * - ``PHASE_DRAIN``
     - After the walk.
     - ``WALK_TO_DEVICE``: no MSHR and no writeback entry matches.
       ``WALK_TO_HOST``: no device-memory writeback entry matches (the
       writeback buffer counts only those in ``o_match_busy`` during a
       device-to-host flip); host-bias misses and evicts of the region are
       not waited for. Flush and invalidate: no walk-created writeback
       entry is left.

At the end the flipped region takes HOST or DEVICE, ``o_op_done`` pulses and
the phase returns to ``PHASE_IDLE``. The transitional state is written at the
start, in the commit cycle, on top of the commit's copy of the shadow table. A
flip is compared with the region's shadow entry, which is the bias that the
commit gives it, and a flip to that same bias writes nothing. Such a flip, and
a range operation 0 or 3, only pulses ``o_op_done`` in the next cycle.
``o_busy`` stays 1 through the cycle of the done pulse, so ``rdc_regs`` has
set ``OP_DONE`` before ``STATUS.BUSY`` reads 0.

``rdc_regs`` holds ``i_op_cmd`` and ``i_bias_shadow`` from the cycle of the
COMMIT write into the commit cycle. ``rdc_own`` decodes the command in every
cycle into registers: the walk kind, with a flip compared with its region's
shadow entry, the walk base and mask, the region one-hot and the flip's
transitional code. A start uses these registers, so the command never
reaches the table write or the walk registers through its decode. The
unit asserts that the command and the shadow table are unchanged in the
cycle of a start. ``o_op_fail`` is set at the
end when a device-memory write was dropped between the start and the end,
and cleared at the next start.

Register block and commit
-------------------------

``rdc_regs`` decides a commit in the cycle in which the COMMIT write
completes, from the state of that cycle, and registers the outcome. In the
next cycle, the commit cycle, ``o_commit``, ``o_op_start`` and ``o_op_cmd``
leave from registers, the live registers and the bias table are written and
``REFUSED`` is set for a refused commit. No other write can complete in the
commit cycle, because an APB transfer takes two, so the shadow registers and
the live copy are the same in both cycles. The live-table condition (any
entry not HOST) is registered from ``i_bias_live`` and so is one cycle old
when the commit is decided. The table can only have changed in that cycle
by a commit, after which the HDM base cannot differ, or by the end of a
flip, which keeps ``i_busy`` at 1 in the cycle of the COMMIT write.

A read captures its data in its setup phase, which can be the commit cycle,
so the read images of ``STATUS.BUSY``, ``STATUS.OP_FAIL``, ``REFUSED``, the
``START`` bits and the bias words show the outcome of the commit there
instead of the registers it has not yet written. A flip's command carries its
region's first line under the shadow window base, because the live base
changes at the same commit.

Bias words are read from a copy of the live table that is one cycle old
(``rdc_regs_bias``). Every entry is built as a read sees it before the
address selects the word:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cycle of the read setup
     - Entry shown
   * - Commit cycle, and the cycle after
     - Shadow entry, or the transitional code of the flip that starts and
       changes its region
   * - Done pulse of a flip
     - The flip's final code for its region, the copy for the others
   * - Any other
     - The copy

The read mux is indexed by the word address itself, with the page and the
byte offset checked beside it, and the register decode only feeds
``PSLVERR`` and the write enables.

Each 32-bit counter (``rdc_regs_cnt``) adds the registered increment to its
lower half and the registered carry to its upper half one cycle later. A read
takes the lower half of the cycle before, so both halves show the same
count, and counts show in reads three cycles after their events.

Reset
-----

After reset each tag bank writes 256 invalid rows. Until every bank has
finished, the ports are not ready and snoops are answered RspI without a
lookup. ``rdc_snoop`` registers the end of the walk, so a snoop checked in
the first cycle after it is also answered RspI. No line can be valid by
then.
