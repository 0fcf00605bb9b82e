Formal proofs
=============

The units where ordering, exclusive ownership, loss or duplication and
progress are easiest to get wrong are checked with SymbiYosys. Each proof
puts one unit under a small harness (``formal/rdc_*_fv.sv``) that drives its
inputs within the unit's contract and holds the properties. The harness
reads only the unit's ports, except where a property names an entry or ID
that the ports do not show. Every property is written twice, as a
single-expression clocked assertion that the formal reader takes, and as a
concurrent assertion that the simulator checks when the harness runs under
its random testbench (``formal/rdc_*_fv_tb.sv``). Each unit has one
harness, and a property that needs a narrower contract (such as the
progress checks of the snoop engine) is enabled by a harness parameter in
a task of its own.

Running the proofs
------------------

You need SymbiYosys with Yosys and its built-in SystemVerilog reader, ABC,
Yices and Bitwuzla. Run::

    make formal

or ``formal/run_formal.sh`` with a proof name (``rdc_fifo``) or a proof and
task (``rdc_fifo:d3``) to run a subset. Everything is written under
``build/formal/``. A proof passes only if SymbiYosys reports PASS within the
time limit (``FORMAL_TIMEOUT``, 2400 s by default). A failure, an error, an
undecided result or a time-out fails the script. After the proofs the script
runs every harness in the simulator (``SIM_RUN`` must be set, as for the
unit tests), and a failed assertion or assumption there also fails it. A
proof named without a task (``rdc_fifo``) runs its own harness in the
simulator as well.
``FORMAL_JOBS`` proofs run side by side, two by default.

The formal reader defines ``SYNTHESIS``, so the concurrent assertions at the
end of each unit and of each harness are left out of the proofs and only
run in simulation. The FIFO's two assertions are not inside
```ifndef SYNTHESIS``, which the reader rejects, so the script proves a copy
of ``rtl/rdc_fifo.sv`` with exactly those two lines removed.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 16 14 34 36

   * - Proof
     - Kind
     - Shows
     - Leaves out
   * - ``rdc_fifo`` (``d4``, ``d3``, ``d1``: depth 4, 3 and 1, width 4)
     - Full proof (PDR)
     - Every pop returns the push of the same number, so nothing is lost,
       duplicated or reordered. ``o_count``, ``o_full`` and ``o_empty``
       follow the number of entries held.
     - Other widths and depths. Pushes and pops outside the contract.
   * - ``rdc_rr_arb`` (``n4``, ``n3``, ``n5_grant``: 4, 3 and 5 requesters,
       the last with ``ADVANCE_ONLY_ON_GRANT``)
     - Full proof (PDR)
     - The grant is one-hot, goes only to a requester, is present whenever
       a request is, and matches its index. A request that is held until it
       is taken is taken within N advances, so within N cycles where the
       arbiter advances every cycle.
     - Larger N, such as the 32 and 64 of the miss tracker and the port.
   * - ``rdc_spec_port`` (full size: 64 IDs, every MSHR of the four banks,
       any epochs)
     - Full proof (k-induction, depth 3)
     - An ID is offered only while it is not in use, so it is never
       allocated twice. Every commit or squash is for an ID in use whose
       R beat has been seen. For a watched ID (any one of the 64), the event
       is decided after its R beat, its kind is the first outcome of its
       MSHR (from the epoch and outcomes of the allocation cycle, then the
       outcomes of later cycles, squash ahead of commit), and the ID is free
       in the unit afterwards. No commit goes out while the watched ID
       waits to be squashed. From the cycle after the watched ID is
       resolved (in use, R beat seen, outcome decided) until its own event,
       an event goes out in every cycle, and a squash in every cycle while
       the watched ID is to be squashed.
     - That no other ID is emitted twice ahead of the watched one with the
       same kind, which bounds the wait to 63 events of other IDs, is
       checked in simulation only. A commit can be held back without limit
       by a stream of squashes, because a squash goes first.
   * - ``rdc_wbb`` (full size: 4 entries, every line, bank 1)
     - Full proof (k-induction, depth 4)
     - An evict is taken once, only from a live evict entry that no snoop
       has cancelled, with the entry's line, kind and data. A device-memory
       write is sent only while its entry has not left and no write of it is
       outstanding, with its line and data. An entry frees only after its
       line has left and been answered (evict done, write OK, or the error
       of its fifth try) or after a snoop took it, and it then frees at
       once. A snoop acts only on an entry whose line has not left and is
       not leaving in that cycle, and a DirtyEvict snoop reads the entry's
       data.
     - Data is checked on one watched bit, which can be any of the 512.
       Banks other than 1, whose logic differs only in the bank bits of
       the line. The walk outputs and quota.
   * - ``rdc_snoop`` (full size: 8 trackers, every line)
     - Full proof (k-induction, depth 3)
     - A snoop is accepted whenever fewer than 8 are in flight. Every
       accepted snoop is answered once, in acceptance order, with its own
       ID, as soon as every older one is answered and its own response is
       decided, and with the response decided for it: RspI where the check
       was not sent (device region, reserved opcode, before the
       initialization ends), the check's answer, or the last result of its
       own bank operation, with that result's data for RspFwdM. The MSHR
       check, the bias lookup and the protocol error follow each snoop. A
       bank operation goes only to the snoop's own bank, with its line and
       opcode (SnpInv where the check asked for a tag invalidation), only
       while the snoop needs one and has none outstanding, and only once
       every older snoop of the same line has its response decided. The
       pending lines are exactly the snoops in flight.
     - Data is checked on one bit (bit 0 in the proof, bit 301 in
       simulation), because every bit takes the same path. Progress, which
       the ``progress`` task covers.
   * - ``rdc_own`` (full size: 256 regions)
     - Full proof (k-induction, depth 3)
     - One operation runs at a time: the unit is busy from the cycle after
       a start to the done pulse, and a done pulse comes only for a running
       operation. An operation ends within any 8 cycles in a row in which
       every bank lets it go on (no snapshot busy, every walk done, nothing
       left to drain). The live table
       follows each commit, a flip's region reads TO_DEVICE or TO_HOST from
       its start and DEVICE or HOST from its done pulse, and a flip to the
       bias a region already takes changes nothing. The bank and snoop
       lookups read the live table inside the window and HOST outside it.
       The walk has the kind of the operation and covers exactly the flipped
       region or the aligned range.
     - The failure flag. Operations started outside the register block's
       contract.
   * - ``rdc_snoop`` task ``progress`` (8 trackers; snoops to lines 0 and
       4 of bank 0, at most 2 in flight, ID 0, result data 0)
     - Cover only (depth 21)
     - The run reaches the watched tracker (any of the 8) waiting 9 cycles
       in a row for a bank operation with nothing offered to its bank, which
       is the retry back-off. While the tracker needs an operation that is
       not outstanding, with its check done and every older snoop of its
       line applied, the simulation checks that the bank is offered an
       operation in at least one of every 10 cycles.
     - The bound itself in a proof. A bounded run to depth 21 that checks it
       had reached step 19 after 14 minutes on a heavily loaded machine and
       was stopped. Which snoop the bank gets. The unit does not promise an
       order among the snoops that wait for one bank. An older snoop was
       seen to be sent twice (after a retry) and a younger one to be sent
       ahead while the watched one waited, so no bound on the wait of one
       snoop is claimed.
   * - ``rdc_port`` (``reads``, ``writes``: full size, 64 slots;
       ``AXI_ID_W`` of 1, so two AXI IDs; INCR bursts of 1 or 2 lines
       starting at lines 0 to 3, at most 2 bursts per ID outstanding)
     - Bounded (BMC, depth 11 for reads, 14 for writes)
     - Every R beat is the next beat of the oldest unfinished read of its
       ID, with that beat's line and ``RLAST``, and with the data and
       ``RRESP`` of a result that arrived for its slot and has not been
       sent before. Every B is for the oldest unfinished write of its ID,
       once each of its lines has a write result, with OKAY. R and B hold
       until taken. A slot is granted only while no request of it is in
       flight. A request parked with ``WAIT_NOW`` is offered to its bank
       again within 4 cycles, not counting cycles in which the bank is
       offered a request and does not take it. A request is cancelled only
       in the cycle after its grant, and a request that is not cancelled
       then has no other request of its line in flight. A request carries
       an MSHR grant exactly while its slot holds an MSHR claim, the port
       reports a claimant only while it flags one, and a grant always
       finds the reported claimant that it wakes.
     - Reads and writes in one run, which only the simulation mixes.
       Cycles after 11 (reads) and 14 (writes). FIXED, WRAP and unsupported bursts, speculative
       beats, and wake conditions other than ``WAIT_NOW``. Write results
       are counted per line, so two writes of one line in flight are told
       apart only by their order.

Every proof of a unit other than the FIFO and the arbiter also has a
``cover`` task that fails unless every listed event is reached, so that the
assumptions are seen not to rule them out. The watched ID is committed and
squashed by step 7, and a second ID is emitted ahead of a resolved one by
step 9 with at most 3 IDs in use. An evict is taken by step 3, a snoop
cancels an entry by step 4, and a DirtyEvict snoop reads its data and an
entry frees by step 5. A bank operation waits behind an older snoop of its
line by step 8, an RspFwdM leaves by step 9, and a snoop has waited 9
cycles in a row without an offer to its bank by step 20. A flip and a range
operation end by step 11. In the port (reads only), a read offered early is
cancelled by step 6, an R beat leaves while
two reads of its ID and one of the other ID are outstanding by step 9, an
R beat leaves while the result of another read waits in the response
buffer by step 10, and a request parked with ``WAIT_NOW`` is offered again
by step 11.
A full snoop queue and a device-memory write dropped after its fifth failed
try need more cycles than these runs, so they are reached only in
simulation.

Timing changes for 575 MHz
--------------------------

Three units moved a contract by a cycle, and their harnesses follow them.
No property was dropped or widened beyond the cycle that its contract
moved.

* ``rdc_spec_port`` takes registered outcomes and a registered R beat, so
  its events leave one cycle later, and its current-cycle outcome ports are
  gone. ``rdc_spec_port_fv`` takes the outcomes after the allocation cycle
  and the R beats one cycle late in its reference. The checks are unchanged against that reference, so the
  cycle from which ``a_no_idle`` requires an event in every cycle is one
  cycle later after the R beat or outcome. The cover task reaches a second
  ID passing the watched one at step 10 instead of 9.
* ``rdc_snoop`` registers the end of the reset walk before it drives the
  check valids (design review, E9). ``rdc_snoop_fv`` takes the
  initialization flag through a register as well, so ``a_chk`` and ``a_proto_err`` expect no check and no protocol
  error, and the response check expects RspI, for a snoop checked in the
  first cycle after the walk.
* ``rdc_port`` registers every result before the slot table, takes the
  bank of a result (a park included) from the result, and registers the
  end of the initialization. The port harness left the new bank field of
  ``port_res_t`` at 0, which ``rdc_dispatch`` never does, and the port's
  own ``a_res_bank`` failed in simulation on every result from banks 1 to
  3. The harness now sends the bank the slot was granted to. Results still
  come 4 cycles after the grant, from C1 to C5, as before. The new port
  timing moves the wake-up of a parked request in the cover task from step
  10 to step 11, out of reach of depth 11, so the port read proof now runs
  to depth 12 and the write proof and the cover task to depth 13. A read
  proof to depth 13 was still at its last step after 16 minutes on the
  loaded machine and was stopped undecided.

Registered address handshake
----------------------------

``rdc_port`` takes AR and AW into registers and searches for older requests
of the line and the ID one cycle later, in the cycle in which the line takes
its slot. A new read is offered to its bank in that cycle and cancelled in
the bank's C2 when the search finds an unfinished request of its line. The
harness's bank model takes
``o_req_cancel`` for the request granted in the cycle before: the request
leaves the pipeline model and returns no result, and its slot counts as
idle again. ``a_line_alone`` checks in C2 that a request that is not
cancelled has no other request of its line in flight (granted and without
its result or delivery), and ``a_cancel_granted`` that a cancel always
follows a grant.

Reads take the same cycles as before from AR to R, so the cover task keeps
depth 13 and reaches its cases at the same steps. The read proof to depth 12
ran past the 1200 s limit on the loaded machine. It had checked every step
up to 10 without a failure after about 12 minutes and was still at step 11
when it was stopped, and a run with Bitwuzla was slower. The read proof
therefore runs to depth 11, and the wake-up of the watched slot, which the
cover task reaches at step 11, is checked only up to step 10 in the proof
and otherwise in simulation. An AW now waits one cycle in its own register
before its first line is split, which moves every write result and B one
cycle later, so the write proof runs to depth 14 instead of 13 to cover the
same write traffic.

Induction
---------

A k-induction proof holds for every reachable state, not only within its
depth, but the properties alone are rarely inductive: the solver starts
the induction step from any state that satisfies them for k cycles,
including states that reset never reaches. Each induction harness
therefore also asserts invariants (``a_inv_*``) that tie its own record of
the unit's entries to the unit's registers: the state, fields and data of
every entry, the age order, and the handshakes in flight. They are proved
like every other property and also run in simulation. Note that the
formal reader checks a clocked assertion on the values of the cycle
before, so a depth of k unrolls k - 1 cycles of assumed history.

The snoop engine harness ties the queue pointers, the check stages, the
state of every tracker and the same-line dependence set to its reference in
the same way. Its induction step finishes with Bitwuzla, which is also the
fastest solver for the other two. With Yices it did not finish within 10
minutes at depths 2 and 3, nor did a PDR run within 5 minutes.

The properties were checked against five faults planted by hand in copies
of the RTL. With the epoch compare of a new record in ``rdc_spec_port``
removed, the induction step fails on ``a_inv_watch_rec``. With the snoop
cancel no longer freeing a writeback entry, it fails on
``a_answered_frees`` and ``a_inv_held``. With the same-line dependence of a
checked snoop in ``rdc_snoop`` left empty, it fails on ``a_inv_dep``, and
in simulation ``a_op_line_order`` fails as well. With the transitional
state of a flip no longer written in ``rdc_own``, it fails on ``a_table``,
and with the drain of a device-to-host flip also waiting for a write error
to clear, on ``a_inv_run``, the invariant form of ``a_progress``. A failed
induction step is reported as undecided, which fails the run like a
counterexample. To get a trace from reset instead, set the task's mode to
``bmc`` and raise its depth.

Bounded proofs
--------------

The port proofs are bounded model checks. They hold for every run of up to
11 cycles (reads) or 14 cycles (writes) from reset and say nothing about
later cycles. Twelve cycles are the fewest in which the cases listed for
the port cover task are reached, one more than the read proof now covers.
The
units keep their full sizes, because these come from ``rdc_pkg`` and not
from module parameters, so the smallest size at which requests collide is
reached by narrowing the inputs in the harness instead. A full proof of the
port would need either the slot table and response order of the unit in
the harness, which it does not read, or a port small enough for induction,
which needs a slot count parameter in ``rdc_port`` (``SLOTS``). In the same
way, the idle bound of the snoop engine and the pass check of the
speculation port would need the back-off counters and arbiter pointers of
the units, or a tracker count parameter in ``rdc_snoop`` (``SNOOPS``), to be
proved by induction.

Miss tracker slice
------------------

``rdc_mshr_slice_fv`` puts one miss tracker slice (``rdc_mshr_slice``, bank
1) under a harness at its full size of 32 MSHRs with up to 4 requests on
each merge list. The sizes are package constants, so requests are made to
collide by narrowing the inputs instead. Every miss is to one of two lines of
one set (tags 1 and 2 of set 5), and at most ``LIVE_MAX`` MSHRs are between
allocation and fill done at a time (2 in the proof, 3 in simulation). The
harness stands in for the tag pipeline, the host, the snoop engine and the
host request lanes at the slice ports. It keeps its own record of every MSHR
(allocation, the current attempt with its take, GO kind, data and poison,
the CleanEvict owed after a poisoned GO-E or GO-M, and the fill) and follows
one watched request, a port and slot held for the whole run, from the
command that puts it on a merge list to its delivery. The progress checks
follow one watched MSHR, which can be any of the 32.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Task
     - Kind
     - Inputs
   * - ``bmc``
     - Bounded (BMC, depth 15)
     - ``LIVE_MAX`` 2, every snoop opcode, GO-Retry
   * - ``cover``
     - Cover (depth 16)
     - As ``bmc``

The properties are as follows. The concurrent forms are in the harness,
because the unit carries no equivalent ones.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Property
     - Single expression
     - Concurrent form
   * - A fill is offered only for an MSHR whose current attempt has ended
       (GO and the data it expects), with neither GO-Retry nor a SnpInv
       that poisoned it, with the MSHR's line, host bias and not tag-only
     - ``a_fill_ended``
     - ``a_fill_ended_seq``, ``a_poisoned_no_fill_seq``
   * - A fill carries E or M only after GO-E or GO-M of an attempt that was
       not poisoned, S after GO-S, E after GO-E of a read and M after GO-M
       or for a write
     - ``a_fill_exclusive``, ``a_fill_state``
     - ``a_fill_exclusive_seq``
   * - A commit only for an ended attempt that was not poisoned or retried,
       a squash only for an MSHR with a discarded attempt
     - ``a_commit``, ``a_squash``
     - ``a_commit_seq``, ``a_squash_seq``
   * - A snoop of a presented request without GO is answered RspI from the
       check, with the MSHR's index
     - ``a_snp_outstanding``
     - ``a_snp_outstanding_seq``
   * - A read-type request carries its MSHR's tag, line and opcode, is held
       until taken, and is presented once per attempt. After a poisoned
       GO-E or GO-M it is sent again only once the CleanEvict has been
       accepted or a snoop has taken the line. A CleanEvict leaves only for
       a poisoned GO-E or GO-M
     - ``a_rd_fields``, ``a_rd_hold``, ``a_rd_once``, ``a_ev_poisoned``
     - ``a_rd_hold_seq``, ``a_rd_once_seq``, ``a_ev_poisoned_seq``
   * - The watched request is delivered once, by its own MSHR, OKAY and of
       its own kind, a write only after its fill. Its MSHR is not offered
       for allocation while it waits, and no MSHR with an attempt in
       progress is offered
     - ``a_watch_once``, ``a_watch_write_installed``, ``a_watch_kept``,
       ``a_offer_idle``
     - ``a_watch_once_seq``, ``a_watch_single_seq``, ``a_watch_kept_seq``
   * - Host messages within the host rules never raise the protocol error
       flag, and a host-bias miss reads nothing from device memory
     - ``a_no_proto_err``, ``a_no_dm_read``
     - ``a_no_proto_err_seq``
   * - Progress of the watched MSHR and the watched read (see below)
     - ``a_end_progress``, ``a_dlv_progress``
     - ``a_end_progress_seq``, ``a_retry_progress_seq``,
       ``a_dlv_progress_seq``

The progress bounds count cycles in a row in which the neighbours accept:
the tag pipeline takes fills, the ports take deliveries, device memory is
ready, each host lane takes its request as early as its contract allows,
an evict is accepted at once, and no snoop check arrives. An MSHR whose
attempt has ended offers its fill, its resend or its CleanEvict, and a
merged read whose MSHR holds data of its current attempt is delivered,
within ``3 + LIVE_MAX * (MERGE_DEPTH + 1)`` such cycles: three cycles of
fill buffer read, then one read for each fill and merged request that can be
ahead. This is 13 cycles in the proof and 18 in simulation. After GO-Retry
the resend gets 16 cycles more, the back-off. Over seeds 1 to 8 the longest
waits seen in simulation were 8 cycles for an ended attempt and 16 for a
read.

The ``cover`` task reaches a squash after GO-Retry by step 10, an exclusive
fill and a speculative delivery of the watched request by step 11, and the
CleanEvict and the resend of a poisoned attempt by step 14. The earliest
attempt ends at step 8, so a run of 15 cycles does not reach either
progress bound, and the progress assertions are checked in simulation
only. The contract that the harness assumes is as follows.

* Allocation only of the MSHR offered in the cycle before, unless the
  command of that cycle allocated it, for a host-bias port miss (no upgrade,
  walker miss or ``to_device``) to a line that no MSHR between allocation
  and fill done holds. RdShared for a read, RdOwnNoData for a full-line write
  and RdOwn for any other write.
* A merge only of a read, into the MSHR that the lookup of the cycle before
  found for the line, not full, not poisoned, not a walker miss and below
  the speculative limit of the port, with no command to that MSHR in the
  cycle before and no fill taken two or more cycles before. The watched port
  and slot are not used again while the watched request waits.
* Fills reported done 3 cycles after they are taken.
* GO and data only for a presented attempt, from the second cycle after its
  take, at most one of each per attempt. GO-S or GO-E for RdShared, GO-E or
  GO-M for RdOwn and RdOwnNoData, GO-Retry for any, no data for RdOwnNoData
  and none after GO-Retry. All data is zero.
* Snoop checks only of the two lines, with the line one cycle ahead of the
  valid, never the cycle after a take of the same line, and no second
  snoop of a presented request that has been snooped until its GO has
  arrived. A GO at the slice ports in the same cycle as a snoop check is
  ordered after the snoop.
* A request taken only when it was up in the two cycles before, at most
  once in three cycles, and not while a snoop check of its line arrives in
  that cycle or arrived in one of the two before. An evict taken the same
  way, only after the previous one was accepted, and accepted in any later
  cycle.

The proof leaves out device-bias misses and device-memory reads and errors,
walker misses and the walk outputs, upgrades and the command that clears
one, the data itself, the epoch and wake outputs, and host messages outside
the host rules. That the tag pipeline installs the
state that the fill carries is not proved either, which would need a
harness around ``rdc_tag_bank`` and ``NUM_SETS`` and ``NUM_WAYS`` as its
parameters. A full proof of the slice at small sizes, such as 4 MSHRs with
2 requests per merge list, would need ``MSHRS`` and ``MERGE_DEPTH`` as
parameters of ``rdc_mshr_slice`` and of the units inside it, with the widths
that follow from them, instead of the package constants. Deep enough for the
progress bounds, or by induction, it would also need the MSHR state of the
slice tied to the harness record as for the other units.

With two proofs at a time on the shared machine at a load of 45 to 65, the
``bmc`` task took 13 to 14 minutes (8 minutes of CPU time, of which the last
step took 2.2 to 2.6), and the ``cover`` task 10 minutes (5 minutes of CPU
time). The
two add about 13 CPU minutes to ``make formal``, as much as all the other
proofs together. In an
earlier run at a load of about 25, the last step of a run to depth 16 alone
took 5.5 minutes, so depth 16 would take about twice as long as depth 15.
The harness runs 20,000 cycles in the simulator, with a reset in the middle,
in a few seconds.

Run time
--------

The proofs and simulations need about 13 CPU minutes in all. The port read
proof takes about 250 s of CPU time, the port cover task about 140 s, the
snoop engine proof about 135 s, the port write proof about 60 s, the snoop
engine ``progress`` task about 40 s and the speculation ID proof about
25 s. The writeback buffer and ownership unit proofs
and the FIFO proof of depth 3 take about 20 s each, the other cover tasks up
to 15 s, and every other task a few seconds. With two proofs at a time the
whole run took 17 minutes on a shared 8-core machine with a load
of about 115, where each proof took two to three times its CPU time, and
the port read proof 669 s. At the
deeper port bounds, with one other proof beside it, the read proof to depth
12 took 570 s, the write proof to depth 13 157 s and the port cover task
175 s. With the registered address handshake, each with one other port proof
beside it, the read proof to depth 11 took 549 s, the write proof to depth
14 862 s and the port cover task 584 s. The miss tracker slice's bounded
proof took 770 s and its cover task 566 s at a load of 45 to 65. Because
these runs come within a few minutes of 1200 s on a loaded machine, the
time limit is now 2400 s.

With the progress checks in the snoop engine and speculation ID harnesses,
``formal/run_formal.sh rdc_snoop rdc_spec_port`` passed all five tasks, two
at a time: the snoop engine proof in 144 s, its cover task in 9 s and its
``progress`` task in 28 s, and the speculation ID proof in 26 s and its
cover task in 15 s. Both harnesses also passed under their random
testbenches in the simulator.

Contracts assumed
-----------------

Each harness starts in reset and may reset again at any time.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Harness
     - Inputs assumed
   * - ``rdc_fifo_fv``
     - No push while full unless there is a pop, no pop while empty.
   * - ``rdc_rr_arb_fv``
     - With ``ADVANCE_ONLY_ON_GRANT``, an advance only with a request.
   * - ``rdc_spec_port_fv``
     - Allocation only of the offered ID and only before GO, one R beat per
       allocated ID from the cycle after allocation, never a commit and a
       squash of the same MSHR in one cycle. The earlier-cycle outcomes and
       epochs are delayed in the harness as ``rdc_spec`` does, and the
       reference takes the outcomes after the allocation cycle and the R
       beats one cycle late, as the unit does. In ``cover``, an allocation
       only while fewer than 3 IDs are in use (``LIVE_IDS``).
   * - ``rdc_wbb_fv``
     - Victims only into entries that are not live, with a line no live
       entry holds. Victim data once for a dirty or device-memory entry, not
       in its allocation cycle or in a snoop action on it. The snoop is looked
       up in the cycle after it enters and acts in the cycle after that, only
       on an unpresented evict entry that has its data. One evict outstanding
       at the host request stage, taken only while offered and never while a
       snoop of its line is between entry and data read. Write responses
       only for writes sent.
   * - ``rdc_own_fv``
     - Commits only while the unit is idle, a start only with a commit and
       with the command and shadow table of the cycle before, and range
       sizes from one line to the whole address space. The bank
       signals and write errors are free.
   * - ``rdc_snoop_fv``
     - A bank result only for an operation that bank has taken and not yet
       answered. A check answer never carries data (RspFwdM). Every other
       input, the initialization flag, the region bias, the check answers,
       fills and wake events included, is free. In ``progress`` (``SMALL``
       and ``PROGRESS``), only snoops to lines 0 and 4 while fewer than 2
       are in flight, ID 0 and result data 0. The reference takes the
       initialization flag one cycle late, as the unit registers it, so a
       snoop checked in the first cycle after the walk is expected to be
       answered RspI without a check.
   * - ``rdc_port_fv``
     - AR, AW and W held until taken, with stable payloads. Size 6, INCR,
       one or two beats, first line 0 to 3, at most 2 bursts per ID and
       channel outstanding, W beats only for an AW taken, in AW order,
       with ``WLAST`` on the last beat. At most one bank granted in a cycle,
       and only one that is offered a request. A request that the port
       cancels in the cycle after its grant returns no result. A pipeline result (read
       data, write done or a park with any wait condition and key) comes
       exactly 4 cycles after the grant, from C1 to C5 as ``rdc_dispatch``
       delivers it, unless the request went to the miss tracker, whose
       delivery then comes in any later cycle without a pipeline result.
       Every result carries the number of the bank the slot was granted
       to, as ``rdc_dispatch`` adds it. Partition 0, initialization done
       from reset (the port registers it, so AR, AW and W become ready
       one cycle after reset), wake events free, except that a bank grants
       a free MSHR only when the port reported a claimant of the bank in
       the cycle before, and at most once in three cycles. The other ports
       report no claimant. The result data carries the slot, the line and the response in
       its low 11 bits and is zero above.

Concurrent assertions
---------------------

The table gives, for each property, the concurrent assertion that checks it
in simulation. Where the unit carries no equivalent one, the harness does.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Property
     - In the unit
     - In the harness
   * - FIFO order
     - None
     - ``a_order_seq``
   * - FIFO level, full, empty
     - None (``a_no_overflow`` and ``a_no_underflow`` check the contract)
     - ``a_full_seq``, ``a_empty_seq``, ``a_level_seq``
   * - Arbiter grant one-hot, to a requester, any
     - ``a_onehot``, ``a_grant_requested``, ``a_grant_any``
     - None needed
   * - Arbiter index matches grant
     - None
     - ``a_grant_idx`` (single expression, also run in simulation)
   * - Arbiter progress within N advances
     - None
     - ``a_taken_within_n``
   * - Spec ID offered only when free
     - ``a_alloc_offered`` (at allocation, against the unit's own state)
     - ``a_offer_free_seq``
   * - Spec event only after its R beat, for a resolved ID
     - ``a_emit_resolved``, ``a_ready_match``
     - ``a_event_busy_seq``, ``a_watch_only_resolved_seq``
   * - Spec event kind is the first outcome
     - None
     - ``a_watch_event_seq``
   * - Spec ID free after its event
     - ``a_emit_once``
     - None needed
   * - Squash ahead of commit
     - ``a_squash_first``
     - ``a_squash_first_seq``
   * - Writeback evict taken once
     - None (``a_ev_take`` checks the handshake)
     - ``a_ev_once_seq``, ``a_ev_line_seq``
   * - Writeback device-memory write sent while not left
     - ``a_dm_data`` (data present only)
     - ``a_dm_send_seq``
   * - Writeback entry frees only after leaving
     - ``a_dm_free_on_b`` (device-memory entries only)
     - ``a_free_after_leave_seq``
   * - Writeback snoop only on an entry that has not left
     - ``a_snp_held``
     - ``a_snp_not_left_seq``, ``a_snp_data_seq``
   * - Snoop accepted while fewer than 8 are in flight
     - ``a_count``
     - ``a_ready_seq``
   * - Snoop responses in acceptance order, once, with their own ID
     - ``a_snp_stable`` (handshake only)
     - ``a_rsp_seq``, ``a_rsp_prompt_seq``
   * - Snoop bank operations of one line in acceptance order
     - ``a_issue_req``
     - ``a_op_line_order_seq``
   * - Ownership operations one at a time, ending within the bound
     - ``a_start_idle``, ``a_done_one_cycle``, ``a_done_busy``
     - ``a_busy_seq``, ``a_idle_seq``, ``a_done_seq``, ``a_progress``
       (single expression, also run in simulation)
   * - Ownership live table and lookups
     - ``a_live_table_follows_commit``, ``a_flip_state``,
       ``a_flip_state_host``
     - ``a_table_seq``, ``a_table``, ``a_bank_bias``, ``a_snp_bias``
   * - Spec event in every cycle while a resolved ID waits
     - ``a_squash_first`` (order of kinds only)
     - ``a_no_idle_seq``
   * - Spec ID passing a resolved ID at most once
     - None
     - ``a_pass_once_seq`` (simulation only)
   * - Snoop bank offered while the watched tracker waits
     - None
     - ``a_no_idle_seq`` (simulation only)
   * - Port R beats and B in per-ID order, with their own results
     - None
     - ``a_r_order_seq``, ``a_r_result_seq``, ``a_b_order_seq``
   * - Port R and B held until taken, slot granted only when idle
     - None
     - ``a_r_stable_seq``, ``a_b_stable_seq``, ``a_offer_idle_seq``
   * - Port parked request offered again within 4 cycles
     - None
     - ``a_wake_seq``
   * - Port request alone on its line after C2, cancel only after a grant
     - ``a_bank_unblocked`` (slot table), ``a_cancel_after_grant`` and
       ``a_cancel_read`` in ``rdc_dispatch``
     - ``a_line_alone_seq``, ``a_cancel_granted_seq``
   * - Invariants of the induction harnesses
     - None
     - ``a_inv_*`` (single expressions, also run in simulation)
