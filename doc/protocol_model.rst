Protocol models
===============

The coherence and speculation protocol between the cache and the host is
checked by two Murphi models. The message model covers the messages
exchanged between the device and a home agent. The pipeline model follows one
bank's tag pipeline cycle by cycle, together with the tables that it reads in
one stage and writes in a later one. Both are explicit-state models checked
with rumur, at the smallest size at which requests collide. A message or event
that the receiving state does not expect is an error in both models.

The models are in ``model/``:

=======================  ==================================================
File                     Content
=======================  ==================================================
``rdc_msg.m``            message model
``rdc_pipe.m``           tag pipeline model
``run_models.sh``        generates, compiles and runs both, and the
                         weakened variants
=======================  ==================================================

Running the models
------------------

You need rumur (Debian package ``rumur``) and a C compiler. Run::

    model/run_models.sh

The script writes everything under ``build/model/``. For each check it
generates the C verifier with rumur, compiles it with ``cc -O2 -mcx16``, runs
it and prints the result with the state count and the time. It exits non-zero
if a model reports an error, if the checker does not finish within its time
limit, or if a weakened variant (see `Weakened rules`_) is not caught. The
verifiers are compiled before the checks run, two at a time, and each
check as specified runs on two threads. You can change these with the
environment variables ``MODEL_JOBS`` and ``MODEL_THREADS``. Weakened variants
run on one thread, so each gives its shortest counterexample and gives the
same one on every run. The time limits of the script (20 minutes for a model
as specified, 10 for a weakened variant) leave room for a loaded machine. The
target is five minutes for each check (see `Results`_).

The message model is checked in three configurations: without bias flips
(``rdc_msg``), with one host-to-device flip (``rdc_msg_to_device``) and with
one device-to-host flip (``rdc_msg_to_host``). The pipeline model runs once
as described below and once with partial writes and host write-backs
(``rdc_pipe_upgrade``). The script sets the constants of each configuration
and stops if one of them is not found in the model.

``model/run_models.sh --long`` also runs the pipeline model with two snoops in
flight, which takes longer than five minutes (see `Results`_).

Each model has a constant ``FAULT``. With ``FAULT: 0`` the model checks the
rules as specified. Any other value replaces one rule by a weaker one, and the
script expects the checker to report a counterexample for it. On a failure,
``build/model/NAME.log`` holds the counterexample trace.

Message model
-------------

The message model has 2 lines, 2 lookup ports and 3 MSHRs. Lines, ports and
MSHRs are symmetric, and rumur reduces states that differ only by a
permutation of them.

Device side:

* A tag entry per line (I, S, E, M and a data version).
* A writeback-buffer entry per line (DirtyEvict or CleanEvict, presented or
  not).
* Three MSHRs with the request opcode, the write flag, the GO received, host
  data, poison and the epoch.
* Two lookup ports. Each has one request at a time (read, partial write or
  full-line write) and one spec ID. A port's read is answered by a hit, by a
  speculative delivery, or after the fill by a replayed lookup.
* A snoop tracker that answers snoops in arrival order.

Channels:

* The read lane and the evict lane each hold one presented request until the
  host accepts it.
* Host data for each tag is in flight for any number of steps, so data and GO
  arrive in either order.
* GO and snoops reach the device in the order the host sent them. A GO and a
  snoop of one cycle are therefore a GO followed by the snoop.

Host side. The home agent keeps memory, a directory entry per line (the
device holds nothing, S, or E or M) and its own caching agent. The caching
agent holds a line modified or not at all, writes the line once each time it
takes ownership, and writes it back to memory at any time. Host reads return
a value and keep no copy.

* The caching agent takes ownership from memory when the device holds nothing
  and no device read of the line is at the home. Otherwise it takes ownership
  with SnpInv.
* Host reads snoop with SnpData, and uncached host reads snoop with SnpCur,
  when the directory records the device as owner. SnpData is also sent while a
  device read of the line is at the home.
* Device reads are accepted at any time. Data is sent from memory before or
  after GO, whenever the caching agent does not hold the line modified.
* GO is sent when the home orders the request and no snoop of the line is
  outstanding. RdShared gets GO-S or GO-E, RdOwn and RdOwnNoData get GO-M.
  GO-Retry may answer any request, with any data already delivered.

Victims leave the tags at any time for any valid line with no MSHR, which
covers every victim choice. Data is a version per line, counted from 0 and
raised by every write, with at most 2 writes in all. A partial write adds one
version to the host data that it merges with. A full-line write adds one
version to the line's latest version at the install.

A delivery made from an MSHR records the MSHR's epoch when it is decided and
is recorded by the speculation tracker in a later step with the epoch check,
so the model covers every delay between decision and recording.

Bias flips
~~~~~~~~~~

In the flip configurations both lines lie in one region. The
host-to-device run starts in HOST and the device-to-host run in DEVICE, and
each flips the region once (``FLIP_LIMIT``, ``DEVICE_START``). Each tag entry
carries a device-bias bit, and a writeback entry can be bound for device
memory instead of the evict lane. A flip follows the three phases of the
interface specification:

* The commit marks every valid MSHR. The first phase ends when every marked
  MSHR has freed.
* A host-to-device walk takes one line per step: an E or M line is marked
  device-bias, a line with an MSHR is left to its miss, and any other line
  gets a walker miss (RdOwnNoData without a requester). A walker miss that
  ends unpoisoned with the line still in S installs it as device-bias E, and
  otherwise installs nothing. A line in the writeback buffer waits. Port
  misses of the walk phase send RdOwn or RdOwnNoData and install their line
  device-bias.
* A device-to-host walk takes one line per step. A device-bias copy is
  flushed (a device-memory write when dirty, dropped when clean). Host-bias
  lines and misses brought in during the flip are left alone.
* The last phase of a host-to-device flip waits for the region's MSHRs and
  writeback entries. That of a device-to-host flip waits only for its
  device-memory writes, so host-bias misses and evicts do not hold it back.

A host-to-device flip holds requests to the region in its first and last
phases, hits included. A request to a TO_HOST region is never held for the
walk and waits only for its own line, in any phase:

* If the line has an MSHR, the request waits until it frees and is decided
  again.
* If the line has a device-bias copy, the request waits, and a demand flush
  takes the copy as the walk would. The request is then decided again.
* Otherwise the request runs as in a HOST region. A miss of a line whose
  device-memory write has not completed waits for it like any miss of a line
  in the writeback buffer. A host-bias copy brought in during the flip is a
  hit.

A miss in a DEVICE region reads device memory and installs the line in one
step. A device-memory write completes in a later step, and a miss of its line
waits for it. Memory is one value per line, read and written by the host in
host bias and by the device in device bias. A victim can leave at any step,
so a device-bias line that leaves as a victim before its demand flush is
covered too.

The host in this configuration starts an access of its own only in HOST
regions. In the other states it snoops a line only for a device request of
that line that it has not yet ordered, and it snoops nothing in a DEVICE
region. At the commit of a device-to-host flip it records the device as
holding no line of the region.

Each flip configuration has 2 lines, 3 MSHRs and 1 write per run. The
device-to-host run has 2 ports and 3 port requests per run. The
host-to-device run has one port and 2 port requests, because with two ports
it ran past five minutes. When a run has used its requests and its flip and
the block is idle, it starts again from reset.

Pipeline model
--------------

The pipeline model is one bank with one set of 2 ways, 3 lines of that set, 2
ports, 2 MSHRs, one writeback-buffer entry and one snoop in flight. A rule
step is one clock cycle. In each cycle the host does one of the following:
nothing, accept the presented read and evict, send a SnpInv or SnpData, send
a GO, send data, send a GO and data, send a GO followed by a SnpInv of the
same line, write a line in its own cache, or (upgrade configuration only)
write its copy back. In a cycle in which the host does nothing, a port can
take a new request (read, full-line write or, in the upgrade configuration,
partial write).

The pipeline follows the bank's timing:

=====  ================================================================
Stage  Work
=====  ================================================================
C1     Picks one op, fill before snoop before port request. Issues
       nothing in a cycle in which C4 writes the tag row.
C2     Tag compare on the row as seen through the bypass, MSHR CAM and
       writeback-buffer CAM. The MSHR CAM sees the allocation of the op in
       C3 of the same cycle.
C3     Decides hit, miss with allocation and victim, merge or park, and
       computes the new tag row. Snoop and fill ops decide here too.
C4     Writes the tag row. Data array access.
=====  ================================================================

Because C1 issues nothing in the cycle of a tag write, an op in C2 or C3 that
sees the writes of the older ops in C3 and C4 through the bypass sees exactly
the row left by every older op. The model therefore keeps the tag row as
updated by each op in C3 and does not hold a separate copy of the SRAM.

A write that hits an S line allocates an upgrade miss with the S way
reserved: RdOwn for a partial write and RdOwnNoData for a full-line write.
The MSHR carries an upgrade flag. A snoop that finds the request outstanding
is answered from that flag as the MSHR check sees it, and a SnpInv clears it.
A SnpInv tag op that invalidates an S line also clears the flag of the
line's MSHR, as seen in C2 through the allocation bypass. A partial write
adds one version to the host data that it merges with, and a read merged
into its miss is delivered that merged value before GO. In the regular run
writes are full-line only and the host takes ownership only to write. The
upgrade configuration adds partial writes, lets the host take ownership
with SnpInv without writing and write its copy back, and has 2 lines of the
set instead of 3 to stay within five minutes.

Around the pipeline the model has:

* The MSHR slice, which applies GO and data in the cycle after their
  handshake, and checks a snoop against the MSHRs in that cycle after a GO of
  the same cycle.
* Speculative deliveries, decided from the MSHR state seen in C2 (merges) or
  on data arrival. Each is recorded with the epoch check 2 cycles after its
  decision.
* Requests that park at C3 with a wait condition (a given MSHR frees, any MSHR
  frees, the writeback entry frees). They are redispatched from the port when
  the event comes.
* The read lane, the evict lane and the snoop tracker as in the message model,
  and a home agent like the message model's, without GO-Retry and SnpCur,
  and with write-backs of its own cache only in the upgrade configuration.

Properties
----------

=====================================  ============================================
Property                               Check
=====================================  ============================================
The device holds E or M only after     Invariant: a line in E or M is recorded by
the matching GO.                       the host as owned by the device. An
                                       ownership install asserts GO-E or GO-M on
                                       its own attempt.
No committed read returns data that a  An attempt that ends without poison asserts
snoop invalidated before its GO.       that its host data is the line's latest
                                       version. Every commit compares the
                                       delivered version with the attempt's final
                                       one, and every hit compares with the
                                       latest version.
Every dirty line reaches the host      The host asserts that dirty data comes only
exactly once.                          from a device it records as owner, that a
                                       DirtyEvict carries the latest version and
                                       that an RspFwdM is not older than memory.
                                       Invariant: the latest version is always in
                                       memory, in the host cache, in an M line,
                                       in a dirty writeback entry or in a waiting
                                       RspFwdM.
A single writer across device and      Invariant: while the host cache holds a line
host.                                  modified, the device has no valid copy and
                                       no dirty writeback entry, and in the
                                       message model no unpoisoned fill waiting
                                       to install. Every valid device copy holds
                                       the latest version.
Every spec ID is committed or          An ID is resolved once (assertion).
squashed exactly once.                 Invariant: a recorded ID belongs to a live,
                                       unfinished attempt of its MSHR, so an ID
                                       cannot be left behind.
No deadlock.                           Liveness: from every reachable state, a
                                       state is reachable with all ports idle,
                                       all MSHRs free, the writeback buffer and
                                       snoop tracker empty, no host transaction
                                       open and, in the pipeline model, all
                                       stages empty. rumur also reports a state
                                       from which every step leaves the state
                                       unchanged.
=====================================  ============================================

The flip configurations add these checks. The device holds E or M of a
host-bias line only while the host records it as owner, and device-bias lines
and device-memory writes exist only outside HOST regions. The host asserts
that no read-type request reaches it for a line of a DEVICE region, for a
line of which the device holds a device-bias copy, or for a line whose
device-memory write has not completed. It also asserts that no evict reaches
it for a line of a DEVICE region or from an entry bound for device memory. A
request to a TO_HOST region never hits a device-bias copy (assertion). A
device-memory write carries the latest version, and a DEVICE region has no
host copy and no device request at the home. The latest version may also be
in a device-memory write that has not completed.

The device-to-host run has cover properties for the cases of the request
rule: a host-bias miss of a line that the walk has not reached, the walk
reaching a host-bias line of the flip, a request waiting for a demand flush
and one waiting for the device-memory write of its line, a snoop, an evict
to the host and a speculative delivery during the flip, and a flip that ends
with a host-bias miss outstanding. rumur reports a cover that is never
reached as an error.

A snoop response must match the device's copy. A snoop answered RspS from
the upgrade flag asserts, in the pipeline model, that the line is in S in
the tags. The pipeline model also checks that an MSHR carries the upgrade
flag only while its reserved way holds its line in S.

The pipeline model has cover properties for the S upgrade: a write that
upgrades an S line, a SnpInv that waits for the fill of an upgrade, a SnpInv
that waits for a fill while a write is parked on that miss, and a SnpInv tag
op that meets an upgrade allocated after its MSHR check. rumur reports a
cover that is never reached as an error. Both configurations reach all of
them except the SnpInv that waits for the fill of an upgrade, which only the
upgrade configuration can reach. In the regular run the host sends SnpInv
only to write, and the port's write has already used the one write of the
run.

The pipeline model adds invariants on its tables: a line is in at most one
way and never both in the tags and in the writeback buffer, a line has at
most one MSHR, each MSHR holds a way reserved for it, and every waiting or
delivered request belongs to a live MSHR of its line.

Results
-------

The figures below were measured by ``make model`` on this version with rumur
2025.02.02, verifiers compiled with ``--pack-state off``, two at a time, and
each check as specified on two threads. The machine has 8 cores and was
shared with other jobs at a load average of about 50, so the times are
longer than on an idle machine. The time is the checker's, without
generation and compilation. The whole run took 25 minutes, of which 10 were
compilation. The ``--long`` check was not run on this version, and its row
is from an earlier one.

.. list-table::
   :header-rows: 1
   :widths: 22 36 14 10 18

   * - Check
     - Configuration
     - States
     - Time
     - Result
   * - ``rdc_msg``
     - 2 lines, 2 ports, 3 MSHRs, 2 writes, no flips
     - 2,876,512
     - 260 s
     - no error
   * - ``rdc_msg_to_device``
     - 1 port, 2 lines, 3 MSHRs, 1 write, 2 requests, one host-to-device
       flip
     - 537,464
     - 39 s
     - no error
   * - ``rdc_msg_to_host``
     - 2 ports, 2 lines, 3 MSHRs, 1 write, 3 requests, one device-to-host
       flip
     - 2,832,302
     - 235 s
     - no error, every cover reached
   * - ``rdc_pipe``
     - as above, full-line writes
     - 757,122
     - 166 s
     - no error, every cover reached
   * - ``rdc_pipe_upgrade``
     - 2 lines, partial writes, host write-backs
     - 818,009
     - 125 s
     - no error, every cover reached
   * - 28 weakened variants
     - see `Weakened rules`_
     - 105 to 579,369
     - 0 to 62 s each
     - each caught
   * - ``rdc_pipe_two_snoops`` (``--long``)
     - two snoops in flight, earlier version
     - 2,372,240
     - 431 s
     - no error

Every check finished within five minutes, ``rdc_msg`` with the least
margin. In an earlier ``make model`` run of this version at a similar load
it took 305 s, so a busier machine can take it past the target.

Most of the time goes into the liveness check, which rumur runs on one thread
after the states have been explored.

A snoop that invalidates a line undefines the line's bias bit, as an
eviction does. Without this the message model without flips had 4,233,503
states, because otherwise equal states with an invalid line were counted
twice.

Rules the models settled
------------------------

These rules come from the models, each in the wording for the
specification. Rules 1 and 2 settle the open cases of the host protocol. The
checker forced rules 4 to 6 and 10 to 13 when the models were first run with
the rules as originally specified, and rule 3 when the host was allowed to
snoop a line twice before one GO. Rules 7 to 9 fill gaps that the models had
to decide. The bias flips forced rule 14 (counterexample V1), and rules 15 to
17 fill gaps of the flip and partial-write additions. Rules 18 to 20 state
what the model of the device-to-host request rule had to decide.

#. **GO-E or GO-M on a poisoned miss.** A poisoned attempt installs nothing.
   When it ends with GO-E or GO-M, the device places a CleanEvict for the line
   in the writeback buffer, under the snoop rules of a clean E victim, and
   resends its request only after that entry has freed (the CleanEvict was
   accepted or a snoop cancelled it). When it ends with GO-S, the device
   resends at once. A snoop that finds the attempt with its GO but without the
   CleanEvict placed yet waits as for a fill. Without the CleanEvict, the
   resent request reaches a host that still records the device as owner
   (weakened rule M6).
#. **Host messages after a snoop to a line with a request outstanding.** The
   host still sends the data and the GO of that request. It may send further
   snoops of the line before the GO. The request is ordered after every snoop
   that the host sends before its GO, so the host sends no snoop of the line
   between ordering the request and sending its GO (weakened rule M8). The
   model's host snoops a line again before the GO after its own cache has
   written the line back, which needs rule 3 on the device.
#. A SnpInv that finds an attempt already poisoned answers RspI and changes
   nothing. The epoch moves once per attempt (weakened rule M15).
#. The device presents no request of a line, on either lane, while the snoop
   tracker holds a snoop of that line, from its acceptance until its response
   has been sent (counterexample C1).
#. An MSHR does not present its request, first or resent, while a delivery
   decided under it has not been recorded. With this rule one attempt bit is
   enough in the epoch (counterexample C2).
#. A lookup that finds an MSHR whose fill has been written, and that waits
   only for its deliveries to be recorded, does not merge. It parks on that
   MSHR (counterexample C3).
#. A read that merges into a RdOwnNoData miss gets no speculative delivery.
   It waits for the fill and is replayed as a hit.
#. The epoch is an attempt bit and a GO-seen bit. The attempt bit flips when
   the attempt's host data is discarded, at the first poison or at GO-Retry
   of an unpoisoned attempt. A recording whose attempt bit differs from the
   MSHR's squashes the ID. One whose attempt bit matches but that finds GO
   seen commits it.
#. A snoop's response is sent only after the snoop has taken effect in the
   tags. A SnpInv that poisons an S upgrade answers RspI only after its tag op
   has invalidated the S copy in C3. A read that hits an S line with an
   upgrade pending is then final, because it is ordered before any snoop that
   removes the line. In the model every snoop runs its tag op and forms its
   response in C3, from the result of its MSHR check.
#. A snoop that finds its line's evict presented waits until the writeback
   buffer no longer holds the line, then answers RspI. The wait is on that
   condition, not on the acceptance pulse (counterexample C4).
#. A victim takes its writeback entry, address and state, in C3 in the cycle
   of the miss decision. Younger ops in C2 and C3 see the entry through the
   same bypass as tag writes and MSHR allocations. The victim's data is
   written in C4 (counterexample C5).
#. Writeback entries are allocated only by tag pipeline ops in C3. The
   CleanEvict of rule 1 is placed by a fill op that installs nothing. If no
   entry is free, the op waits and is issued again when one frees
   (counterexample C6).
#. A parked request must not miss a wake event that happens between its C2
   lookup and the time its park is registered. In the model a request that
   parks in C3 checks its wait condition against the tables of that cycle and
   is redispatched at once (wait condition "now") if the condition already
   holds (counterexample C7). Checking, at the port, the wake events of the
   cycles between the C2 lookup and the park's arrival is another way to meet
   the rule. The model checks only the first.
#. The host-to-device walk leaves a line for which a snoop is pending, from
   the snoop's acceptance until its response has been accepted, and takes it
   again afterwards. Otherwise an RspFwdM can still carry the only current
   data when the region becomes DEVICE (counterexample V1).
#. **Host accesses during flips.** The host starts no access of its own to a
   region that is not HOST. In TO_DEVICE and TO_HOST it snoops a line only
   for a device read-type request that it has not yet ordered, and it never
   snoops a DEVICE region. Without this rule a host access after the walk
   has passed a line leaves a host copy in a DEVICE region.
#. At the commit of a device-to-host flip the host records the device as
   holding no line of the region. The device's remaining lines are
   device-bias and leave through device memory.
#. A read merged into a partial-line write miss (RdOwn) is delivered before
   GO with the write bytes over the host data and is speculative. The
   sentence of the interface specification that covered it read both ways.
#. **Requests to a TO_HOST region.** A request is decided from its own line
   alone, in every phase of the flip. It waits while the line has an MSHR or
   a device-bias copy, and a device-bias copy is flushed on demand. A miss
   of a line whose device-memory write has not had its response waits for
   it, as for any line in the writeback buffer. Then the request runs as in
   a HOST region, so a host-bias copy brought in during the flip is a hit.
   A device-bias copy is never hit and never sent to the host as a miss
   (weakened rules M17 and M18).
#. The device-to-host walk flushes only device-bias copies. A host-bias
   line brought in during the flip stays, and leaves later by its own bias.
   Flushing it as device-bias takes it from the device without a message to
   the host, which then receives a read-type request for a line that it
   records as owned by the device (weakened rule M20).
#. A device-to-host flip ends when every line has been walked and the
   region has no device-memory write left. Host-bias misses and evicts of
   the region are not waited for. Ending before the device-memory writes
   have returned makes the region HOST with a device-bias write in flight
   (weakened rule M19).

What the models leave out
-------------------------

The message model leaves out:

* More than one outstanding request and one spec ID per port, so the limits of
  4 deliveries per MSHR per port and of 64 IDs, ID back-pressure and the order
  of commits and squashes on the sideband are not covered. The R beat is not
  modelled, and an ID resolves when its commit or squash is decided.
* More than 2 writes in a run.
* SnpCur to a line that the host does not record as owned by the device, GO-E
  for RdOwn and RdOwnNoData (the device treats it as GO-M), and the GO-Retry
  backoff time.
* Way masks, range flush and invalidate, and reset.

In the flip configurations it also leaves out:

* More than 3 port requests (2 in the host-to-device run), more than 1
  write and more than one flip per run, so the device-to-host run starts from an empty DEVICE region and the
  host-to-device run ends in DEVICE. A line walked into device bias by one
  flip and flushed by the next is therefore not covered in one run.
* A second port in the host-to-device run, so merges and spec IDs of two
  ports do not meet a host-to-device flip.
* More than one region, sets other than one per line, the urgent-set list,
  the walk quota and the order of walk and demand flush ops in the tag
  pipeline.
* The wake-up of waiting requests. A waiting request is decided again as
  soon as what it waits for is gone, so a wake-up that never comes (for
  example after the demand flush of a clean line) cannot show.
* Device-memory MSHRs. A device-bias miss installs its line in one step, so
  the snapshot phase of a device-to-host flip has no misses to drain.
* The time of device-memory reads and their errors, write errors and
  retries. A device-bias miss installs its line in one step.
* Host accesses to a region that is not HOST, other than the snoops of rule
  15, and lookups that see the old state after the commit.

The pipeline model leaves out:

* More than one set, more than 2 ways, 2 MSHRs or one writeback entry, and
  more than one snoop in flight in the regular run (``--long`` runs two).
* Partial writes (RdOwn), host cache write-backs and SnpInv without a host
  write, except in the upgrade configuration, which has only 2 lines of the
  set and so no victim of a valid line. GO-Retry and SnpCur.
* More than one host event per cycle, except GO with data and GO with a
  following SnpInv. The host accepts the read and evict lanes together.
* The data array, the fill buffer and its port timing, and pseudo-LRU over
  more than 2 ways (one LRU bit). Speculative deliveries are recorded exactly
  2 cycles after their decision.
* More than one write in a run, and the same items as the message model.

Counterexamples
---------------

Rules as first written
~~~~~~~~~~~~~~~~~~~~~~

The checker found these with the rules as originally specified. Each became a
rule above and is kept as a weakened variant. Each is also a directed
top-level test.

.. list-table::
   :header-rows: 1
   :widths: 5 35 30 30

   * - ID
     - Stimulus
     - Expected
     - What the rule as first written gave
   * - C1
     - A port writes line X in full, and X is installed in M. The host sends
       SnpData for X and holds the snoop response not ready. A port writes X
       again, so the device upgrades its S copy with RdOwnNoData.
       (Variant M12 shows the evict form of the same fault: SnpCur to a
       dirty writeback entry not yet presented.)
     - No request of X on either lane until the RspFwdM for X has been
       accepted.
     - RdOwnNoData reached the host while the host still recorded the device
       as owner of X. In the evict form, the CleanEvict arrived before the
       RspFwdM and the host took it against stale memory.
   * - C2
     - Read miss on X. Host data arrives and a delivery is decided. Before
       the ID is recorded, GO-Retry, the resend and a second GO-Retry
       follow.
     - The resend is presented only after the ID has been recorded and
       squashed.
     - The attempt bit wrapped. The late ID was recorded against the new
       attempt and would have been committed with its data.
   * - C3
     - Port 0 reads X and gets a speculative delivery. GO-S arrives and the
       fill is written while the ID is still unrecorded. A SnpInv removes X
       from the tags, and port 1 reads X in that window.
     - Port 1's read waits until the MSHR frees, then misses and allocates a
       new MSHR.
     - Port 1 merged into the draining MSHR, which then freed with port 1
       still waiting on it. When the MSHR was reused for another line, port 1
       received that line's data.
   * - C4
     - Line X in the writeback buffer with its evict presented and the evict
       lane not ready. SnpData for X. The host accepts the evict in the cycle
       in which the snoop op is in C3.
     - RspI right after the evict is accepted.
     - The snoop waited for an acceptance pulse that had passed. It and every
       later snoop response stopped (deadlock).
   * - C5
     - X in M in one way. A read miss to Y of the same set picks X as victim.
       A SnpData for X is accepted so that its tag op is in C2 while the miss
       is in C3.
     - The snoop finds X in the writeback buffer and answers RspFwdM.
     - The victim's entry was written in C4, so the snoop saw X neither in
       the tags nor in the buffer and answered RspI. The host read stale
       memory.
   * - C6
     - A read miss to X is poisoned by SnpInv and ends with GO-E in the cycle
       in which a miss to Y with an E or M victim is in C3. One writeback
       entry is free.
     - One of the two takes the entry, the other waits for it.
     - The MSHR slice placed the CleanEvict and the victim took the same
       entry in the same cycle. One evict was overwritten.
   * - C7
     - Write to X while X's fill op is one stage ahead of it in the pipeline
       and no other request is waiting.
     - The write is redispatched and hits.
     - The write parked on the MSHR after the MSHR had freed, and was never
       woken (deadlock).
   * - V1
     - A full-line write installs X in M. The host sends SnpCur for X and
       holds the snoop response not ready. A host-to-device flip of X's
       region is committed, X is dropped as a clean victim after the walk,
       and a read of X follows the end of the flip.
     - The walk takes X only after the RspFwdM has been accepted. The read
       returns the written data.
     - The walk marked X device-bias E under the pending RspFwdM. X was
       dropped, the region became DEVICE and the read returned stale data
       from device memory.

Weakened rules
~~~~~~~~~~~~~~

Each variant below replaces one rule of the specification by a weaker one.
The script checks that every variant gives a counterexample. M1 to M20 are
message model variants (``rdc_msg.m``, M16 in the host-to-device
configuration and M17 to M20 in the device-to-host configuration), P1 to P8
pipeline variants (``rdc_pipe.m``). The number is the value of ``FAULT``. Each row is also a
directed test.

.. list-table::
   :header-rows: 1
   :widths: 5 20 30 22 23

   * - ID
     - Weakened rule
     - Stimulus
     - Expected
     - What the weakened rule gave
   * - M1
     - No epoch check when an ID is recorded.
     - Read miss, data arrives and a delivery is decided. GO-Retry before
       the ID is recorded.
     - The ID is squashed when recorded.
     - The ID was recorded against the retried attempt and left behind.
   * - M2
     - RspI for a presented evict is sent at once.
     - Dirty victim X presented as DirtyEvict, evict lane not ready. SnpData
       for X.
     - RspI only after the evict is accepted.
     - The host took RspI and read stale memory.
   * - M3
     - The host may send GO-Retry with its data still in flight.
     - Data sent, then GO-Retry before the data arrives.
     - (Host rule.) Data arrives before or with GO-Retry.
     - The data reached an MSHR that no longer expected it.
   * - M4
     - Poison discards the write bytes.
     - Full-line write miss, SnpInv while outstanding, GO-Retry, resend,
       GO-M.
     - The installed line holds the write, then B.
     - The line was installed without the write and B was returned.
   * - M5
     - A poisoned attempt installs at GO.
     - Read miss, early data, SnpInv, host write, GO-S.
     - Nothing installed, resend.
     - Stale data installed.
   * - M6
     - No CleanEvict for a poisoned GO-E.
     - Full-line write miss, SnpInv while outstanding, GO-M.
     - CleanEvict, then the resend.
     - The resend reached a host that recorded the device as owner.
   * - M7
     - The MSHR frees before its deliveries are recorded.
     - Read miss, data arrives and a delivery is decided. GO-S ends the
       attempt before the ID is recorded.
     - The MSHR frees after the ID is recorded and committed.
     - The MSHR freed with the ID in flight, which was then recorded against
       a free MSHR.
   * - M8
     - (Host.) The host snoops between ordering a request and sending its GO.
     - Full-line write miss. The host orders GO-M, sends SnpData, then the
       GO.
     - (Host rule.) No snoop between ordering and GO.
     - RspI made the host record the device as holding nothing, and the
       device then installed M.
   * - M9
     - A snoop cancels a presented evict.
     - Dirty victim X presented, evict lane not ready. SnpInv for X.
     - RspI after acceptance, one copy of the data.
     - The host cache took the line on RspFwdM while the DirtyEvict, which
       cannot be withdrawn, was still presented with a second copy.
   * - M10
     - A poisoned attempt resends at GO without waiting for its data.
     - Read miss, host data sent, SnpInv, GO-S before the data arrives.
     - Resend after the first attempt's data has arrived.
     - The first attempt's data arrived at an MSHR that had already ended
       that attempt.
   * - M11
     - A snoop does not wait for a fill after GO.
     - Read miss, GO-S received, SnpInv before the data and the fill.
     - The snoop waits for the fill, then invalidates the line.
     - RspI, and the host cache took ownership while the device was about to
       install the line.
   * - M12
     - Rule 4 removed.
     - As C1 (evict form).
     - As C1.
     - As C1.
   * - M13
     - Rule 5 removed.
     - As C2.
     - As C2.
     - As C2.
   * - M14
     - Rule 6 removed.
     - As C3.
     - As C3.
     - As C3.
   * - M15
     - Rule 3 removed.
     - Read miss, a delivery decided, SnpInv, host write-back, a second
       SnpInv before the ID is recorded.
     - The ID is squashed.
     - The second poison moved the epoch back and the ID was recorded as
       current.
   * - M16
     - Rule 14 removed.
     - As V1.
     - As V1.
     - As V1.
   * - M17
     - A request to a TO_HOST region that finds a device-bias copy is sent
       to the host as a miss.
     - DEVICE region, a read of X fills X device-bias. A device-to-host flip
       is committed, and a read of X follows before the walk reaches X.
     - X is flushed on demand, then RdShared for X.
     - RdShared for X reached the host with X still held device-bias.
   * - M18
     - A miss does not wait for the device-memory write of its line.
     - DEVICE region, a write of X installs X in M, and X leaves as a dirty
       victim with a device-memory write. A device-to-host flip is committed
       and a read of X follows before the write response.
     - RdShared for X only after the write response.
     - RdShared for X reached the host with the write of X in flight, so
       the host could read the old line.
   * - M19
     - A device-to-host flip ends without waiting for its device-memory
       writes.
     - DEVICE region, X in M. A device-to-host flip is committed, and its
       walk writes X to device memory.
     - The region becomes HOST after the write response.
     - The region became HOST with the device-bias write of X in flight.
   * - M20
     - The device-to-host walk flushes host-bias lines as device-bias.
     - A device-to-host flip is committed on an empty region. A full-line
       write of X misses to the host and installs X in M on GO-M. The walk
       then reaches X. A read of X follows.
     - The walk leaves X, and the read hits.
     - The walk wrote X to device memory without a message to the host, and
       the read sent RdShared for a line that the host recorded as owned by
       the device.
   * - P1
     - No epoch check when an ID is recorded.
     - Read miss. Host data arrives and a delivery is decided. A SnpInv
       poisons the miss in the next cycle, before the ID is recorded.
     - The ID is squashed when it is recorded.
     - The ID was recorded against the poisoned attempt and left behind.
   * - P2
     - No bypass of MSHR allocations into C2.
     - Two ports read X in consecutive cycles.
     - The second merges into the first MSHR.
     - Two MSHRs and two ways for X.
   * - P3
     - The snoop is checked before a GO of the same cycle.
     - GO-S and SnpInv for X in one cycle.
     - The snoop waits for the fill.
     - The snoop poisoned the attempt the host had ordered first. The host
       cache took the line and the attempt never ended (deadlock).
   * - P4
     - Rule 10 removed.
     - As C4.
     - As C4.
     - As C4.
   * - P5
     - Rule 11 removed.
     - As C5.
     - As C5.
     - As C5.
   * - P6
     - Rule 12 removed.
     - As C6.
     - As C6.
     - As C6.
   * - P7
     - Rule 13 removed.
     - As C7.
     - As C7.
     - As C7.
   * - P8
     - A SnpInv tag op that invalidates an S line does not clear the upgrade
       flag of an upgrade allocated after its MSHR check.
     - Read miss on X, GO-S with data. A SnpInv for X in the next cycle
       waits for the fill, and a full-line write of X in the cycle after
       parks on the miss. The write hits the filled S line and allocates an
       upgrade ahead of the snoop's tag op.
     - The snoop invalidates X and clears the upgrade flag.
     - The upgrade kept its flag with X invalid, so a later snoop before its
       GO would be answered RspS for a line the device does not hold.
