Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through it and reported only faults they
could show. A second review of the same kind followed later. Each row below
gives the failing case, its severity, the fix taken, and the test or run that
covers it. A row whose cover is not built yet says so.

Top-level tests are run by ``dv/run_tests.sh`` (``make test``) and are named
by their ``+TEST`` name. Unit tests are in ``dv/unit``. The protocol models
are run by ``make model`` and described in ``protocol_model.rst``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A snoop finds a DirtyEvict presented but held not ready by the host.
       Answering RspFwdM and cancelling the evict is impossible because
       valid cannot drop, so the host would take the dirty line twice.
     - high
     - An evict counts as sent from the cycle it is presented. A later snoop
       waits until the evict is accepted and then answers RspI. Only evicts
       not yet presented are cancelled.
     - Protocol model (message model). Unit tests ``rdc_tag_bank_tb`` and
       ``rdc_snoop_tb``. Top-level test ``snoop_evict_race``.
   * - R2
     - A write miss is poisoned or retried, and the write bytes are thrown
       away with the host data, so the resent request installs M without
       the write.
     - high
     - Write bytes and mask live in a write-data row apart from the
       host-data row. Poison and GO-Retry discard host data only. B waits
       for an install that is not poisoned.
     - Protocol model. Unit test ``rdc_mshr_slice_tb``. Top-level test
       ``write_miss_poison`` (SnpInv on partial and full-line write misses).
       GO-Retry on a write miss and S upgrades have no directed top-level
       test. ``race_random`` draws them at random (30 % writes, GO-Retry on
       3 to 10 % of attempts) without counting them.
   * - R3
     - A host core holds a line of a region in M when the region flips to
       device bias. Only the device's S lines were upgraded, so a later
       device read returns stale data from device memory.
     - high
     - The host-to-device walk sends RdOwnNoData for every line of the
       region that the device does not hold in E or M.
     - Top-level test ``flip_to_device`` (host-held lines in the region; the
       host agent checks that it keeps no copy). Unit test
       ``rdc_tag_bank_tb`` (line walk).
   * - R4
     - A host answer to a request from before a reset arrives on a reused
       tag after it. A commit during the reset walk.
     - high
     - The block's reset goes with a reset of the host link and of device
       memory. COMMIT is refused until the reset walk has finished.
     - Top-level test ``reset_mid_traffic``. Unit test ``rdc_regs_tb``
       (refused commit).
   * - R5
     - A device-memory read error delivers junk as final data. A write
       error during a flip loses the only copy of a dirty line.
     - high
     - Read error: SLVERR to every merged requester, nothing installed.
       Write error: retried, then dropped with error flag, interrupt and
       captured address.
     - Top-level tests ``dmem_errors`` and ``flip_dm_write_error``.
   * - R6
     - An MSHR frees at GO, before late data, and the data lands in a
       reused MSHR. A poisoned miss resent at GO takes the first attempt's
       late data.
     - high
     - An attempt ends only when GO and the expected data have both
       arrived.
     - Protocol model. Unit test ``rdc_mshr_slice_tb``. Top-level test
       ``random`` (both orders).
   * - R7
     - A merge decided before a poison or GO has its spec ID recorded after
       the sweep, so the ID commits poisoned data or is never resolved.
     - high
     - Each MSHR has an epoch, each delivery carries it, and the
       speculation tracker resolves a stale ID at once.
     - Protocol model (pipeline model). Unit test ``rdc_spec_tb`` (every
       cycle offset). Top-level test ``snoop_at_go``.
   * - R8
     - Requests held by a device-to-host flip fill the replay queue and
       stop the bank for every region.
     - high
     - Held requests wait in their port slots with a wake condition of
       their own, never in the bank, and are released per set (see F4).
     - Top-level tests ``flip_to_host`` and
       ``measure_flip_impact_to_host``.
   * - R9
     - Clean device-bias victims reach the host. A miss reads device memory
       while its dirty line is still being written there.
     - high
     - Victims follow their own bias. A miss waits while its line is in the
       writeback buffer, and device-memory entries free on the write
       response.
     - Top-level tests ``evictions`` and ``device_bias``, with the
       reference model's check that no device-bias message reaches the
       host.
   * - R10
     - Host data merged under the write mask on arrival needs two fill
       buffer accesses per arrival, so back-to-back arrivals lose data.
     - high
     - Host data is written unmerged into its own row, with one write per
       arrival.
     - Top-level test ``host_data_burst``.
   * - R11
     - One request lane carrying reads and evicts runs at 98 % load at the
       miss-bandwidth target.
     - high
     - Separate read and evict lanes.
     - Top-level measurements ``measure_miss_bw_clean`` and
       ``measure_miss_bw_dirty``.
   * - R12
     - Eight speculative deliveries of one port on a hot line take more
       than ten cycles to squash and replay.
     - medium
     - At most four speculative deliveries per MSHR per port. Squashes go
       ahead of commits.
     - Top-level measurement ``measure_squash_replay_hot``.
   * - R13
     - The logic allowance per stage does not close timing once flop
       overhead and wires are counted.
     - medium
     - At most about 1.2 adds of logic per stage. The tag compare moves
       into the tag-read cycle.
     - ``make synth``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - With every MSHR busy, an older write to a line waits for replay while
       a younger write of the same port to that line allocates a freed MSHR
       and completes first, so the older bytes win.
     - high
     - A port does not dispatch a request while an older request of the
       same port to the same line is unfinished.
     - Unit test ``rdc_port_tb`` (same-line order). Top-level test
       ``mshr_full_same_line``.
   * - S2
     - During a device-to-host flip a late device-memory fill lands in a set
       that the walk has already marked done, leaving the device with M and
       no GO.
     - high
     - Requests to the region's unfinished sets are held from the start of
       the flip, and a set is done only after the region's MSHRs in it have
       drained and their fills have been walked.
     - Replaced by F2: the misses outstanding at the commit drain before
       the walk starts. Top-level test ``flip_to_host``.
   * - S3
     - During a host-to-device flip a DirtyEvict accepted by the host can
       still be in flight when the region becomes device-bias, so a device
       read returns old data.
     - high
     - While a region is TO_DEVICE its dirty victims are written to device
       memory. The host writes a dirty copy to device memory before it
       answers RdOwnNoData.
     - Changed by F3: victims leave by their own bias, and the flip ends
       only after the region's writeback entries have drained. Top-level
       tests ``flip_to_device`` (evict lane stalled) and
       ``reconfig_random``.
   * - S4
     - After GO-Retry the device cannot tell whether the retried attempt's
       data is still coming, so it either hangs or takes old data as the
       next attempt's.
     - high
     - Host rule: data of an attempt answered with GO-Retry arrives before
       or with the GO-Retry, never after.
     - Protocol model. The testbench's host agent follows the rule.
       Top-level tests ``hit_pending_go`` and ``retry_repeat``.
   * - S5
     - RspI for a line whose DirtyEvict is presented but not accepted can
       overtake the evict on the link, so the home agent reads stale memory.
     - high
     - The snoop response waits until the presented evict is accepted. The
       link delivers an accepted evict before a later snoop response.
     - Protocol model. Top-level tests ``snoop_evict_race`` and
       ``snoop_interlock``.
   * - S6
     - Requests held during a device-to-host flip keep their response slots,
       so the slots fill and traffic to other regions stops.
     - high
     - Replaced by F4: one pass, held sets walked first, so a hold lasts
       about one set walk. Traffic to a flipping region can still fill a
       port's slots; host software must not access a region while it
       flips.
     - Top-level tests ``flip_to_host`` and
       ``measure_flip_impact_to_host``.

Review of the flip and range-operation design
---------------------------------------------

The flip sequencer, the bank walker and the range operations were designed
after the first two reviews and changed the plan. The changed design was
worked through in the same way, case by case, before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A host-to-device flip starts while a RdShared miss to a line of the
       region is outstanding. The walk passes the line while it is still
       absent from the tags, and the miss then installs it in S. The
       region becomes DEVICE while the host keeps a copy.
     - high
     - Every operation first drains the misses to its region or range
       that are outstanding at the commit, including misses allocated in
       the cycles after it by lookups that read the old state. Only then
       does the walk start.
     - Top-level test ``flip_to_device`` (MSHRs to the region outstanding
       at the commit).
   * - F2
     - A device-to-host flip starts while a device-memory read of the
       region is outstanding. Its set is walked and marked done before the
       fill, which then installs a device-bias line in a done set. The line
       is hit after the region is HOST and is never written back.
     - high
     - The same drain of outstanding misses before the walk.
     - Top-level tests ``reconf_random`` (seeds 1, 2 and 6) and
       ``reconfig_random``, which reach the case at random
       (``cp_flip_to_host_misses_outstanding``). ``flip_to_host`` sends its traffic
       to the region only after the commit, so it does not reach it.
   * - F3
     - Routing a victim by its region's current state needs a second bias
       lookup, of the victim's line, in the decision stage, which is the
       bank's critical stage.
     - medium
     - A line leaves by its own device-bias bit. Misses during a
       host-to-device flip install device-bias lines, and the walk marks
       every E and M line of the region device-bias.
     - Top-level tests ``flip_to_device`` and ``device_bias``.
   * - F4
     - The two-pass device-to-host flip (write back while hits continue,
       then hold and invalidate) needs a second walk per set and a rule
       for lines dirtied between the passes, for a case (traffic to a
       flipping region) that host software is told to avoid.
     - medium
     - One pass. A request to a set not yet done is parked in its port
       slot with its own wake condition, and its set is walked next, so a
       hold lasts about one set walk and its device-memory writes. Traffic
       to other regions is never held.
     - Top-level tests ``flip_to_host`` (traffic to the region) and
       ``measure_flip_impact_to_host``.

Review of the port changes
--------------------------

The wake-up of requests parked for want of an MSHR was changed after the
port's unit test showed that a full bank slowed the port's requests to the
other banks, and two port paths were changed for timing. The cases below
were worked through for these changes. P3 and P4 were found by the unit
test of the first version.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A bank has all 32 MSHRs busy and 32 requests of a port parked on
       it. Every freed MSHR wakes all 32, and they dispatch again and park
       again, so the port spends its grants on them instead of on its
       requests to the other banks. In the port's unit test these took 126
       cycles instead of 97.
     - medium
     - Each freed MSHR wakes one parked request of the bank in each port,
       the oldest first.
     - Unit test ``rdc_port_tb`` (full bank, one wake-up for each freed
       MSHR).
   * - P2
     - With one wake-up for each freed MSHR, the woken request merges into
       another MSHR or hits, so the freed MSHR stays unused. If no other
       MSHR of the bank frees, the other parked requests wait forever.
     - high
     - A bank with parked requests that gives no wake-up for 16 cycles
       wakes the oldest one.
     - Unit test ``rdc_port_tb`` (one wake-up for each freed MSHR, parked
       reads finishing without a wake-up). Top-level test
       ``mshr_full_same_line``.
   * - P3
     - The bank frees an MSHR every four cycles. Every park arrives with a
       wake-up in its three-cycle window and dispatches again at once, so
       no request ever waits in the queue and the retries of P1 remain.
     - medium
     - A wake-up in the window counts only when no queued request took it,
       and it wakes only the first such park to arrive.
     - Unit test ``rdc_port_tb`` (full bank).
   * - P4
     - Even at one wake-up for each freed MSHR, a bank that frees an MSHR
       every four cycles takes a quarter of the port's grants, and new
       requests to that bank take more. The port's requests to other banks
       slow down by about a third.
     - medium
     - A bank with parked requests yields the port to banks without them,
       for at most 4 cycles per request.
     - Unit test ``rdc_port_tb`` (full bank, bound of 1.25 times the time
       with the bank idle).
   * - P5
     - Requests parked on a full bank, or held by a device-to-host flip,
       keep their response slots and can fill a port's 64 slots, so the
       port stops accepting ARs for the other banks.
     - medium
     - None. A limit on the slots of one bank would hold the in-order AR
       channel at the first request past the limit, which stops the
       requests behind it sooner than a full slot table does. Listed in
       the known issues of the README.
     - Top-level tests ``measure_miss_bw_dirty`` and ``flip_to_host``.
   * - P6
     - The oldest slot waiting for W data is read from the write-slot FIFO
       by its pointer, decoded and used to mark the slot table in the same
       cycle. Synthesis puts this path 1721 ps over the cycle before
       buffering.
     - medium
     - The two oldest waiting slots are kept in a pair of registers that
       take turns in front of the FIFO, and are refilled from registers
       alone, so W reaches only the turn, their valid bits and the buffer
       write. The slot table is marked from registers in the cycle after
       the W beat.
     - ``make synth``. Unit test ``rdc_port_tb`` (writes through the last
       free slot).
   * - P7
     - The response buffer's read address passes the slot links of the
       beat in flight, the pick among 64 slots and its encoding before it
       reaches the nine macros (615 ps over before buffering).
     - medium
     - The buffer is read from a registered address in a second read
       stage. Heads in either stage make their successors candidates, and
       both stages hold while R is full, so bursts still leave one beat per
       cycle.
     - ``make synth``. Unit test ``rdc_port_tb`` (R beat rate of a
       single-ID burst). Top-level test ``measure_hit_throughput``.

Review of the timing changes
----------------------------

Each unit's changes are listed in its own table below.

Port front end
~~~~~~~~~~~~~~

The port front end was changed to meet 575 MHz with every path between two
units starting and ending at a register. The port now registers each result
before the slot table, finds successors by comparing predecessor numbers,
reads the write data buffer ahead of the grant and searches AR, AW and the
next burst line in parallel. The cases below were worked through for these
changes before the tests were run.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P8
     - A hit result for the oldest slot of its ID is registered at the port
       in C5 and loaded into the R output register in C6, so RVALID comes in
       C7 and the hit latency becomes 7 cycles.
     - high
     - While the R output register is empty, a bypassed result is shown on
       R from the result register in C6. If ``RREADY`` is low it is loaded
       into the output register in that cycle, so the beat stays on R
       unchanged until it is taken.
     - Top-level test ``measure_hit_latency`` (6 cycles). Unit test
       ``rdc_port_tb`` (hit latency, random traffic with back-pressure).
   * - P9
     - Slot A is the head of ID 3 and slot B follows it. A's result is in
       the result register and bypasses in cycle t, and B's result arrives
       in the result register in t+1. B must not bypass before A has
       retired, and must not wait for the response buffer when A has.
     - medium
     - B compares its predecessor number with the bypassed slot in t, in
       parallel with the bypass decision, and is the head from t+1, so it
       bypasses in t+1. A result of a slot that is not yet the head goes to
       the response buffer as before. A beat that lands from the buffer
       wins over a bypass in the same cycle, and the bypassed result is then
       read from the buffer later.
     - Unit test ``rdc_port_tb`` (random traffic with back-pressure, hit
       throughput). Top-level test ``measure_hit_throughput``.
   * - P10
     - A read parks with ``WAIT_MSHR`` on MSHR 5, decided in C3 from the
       lookup in C2. MSHR 5 changes in C2. The park now reaches the slot
       table in C6, one cycle later than before, so a three-cycle history
       (C3 to C5) misses the wake-up and the read waits for another change
       of MSHR 5 that may never come.
     - high
     - The park is checked against four cycles of registered wake history
       (C2 to C5). A wake-up in C6 is seen by the ordinary wake-up in C7,
       when the slot is already parked. A freed MSHR that no queued request
       took is kept for the same four cycles, and the park of C6 also sees
       one freed in C6.
     - Unit test ``rdc_port_tb`` (wake inside the park window, one wake-up
       for each freed MSHR). Top-level tests ``mshr_full_same_line``,
       ``race_random``.
   * - P11
     - Reads X and Y of one port go to the same line. X's result is in the
       result register in cycle t, and Y is allocated in t and finds X
       still unfinished in the slot table. Y is blocked behind X, but the
       unblock of X's successor was taken from X's successor pointer, which
       Y only sets at the end of t.
     - high
     - A slot is allocated unblocked when its predecessor's result is in
       the result register in that cycle. A blocked slot is released when
       the finishing slot equals its own predecessor number, so a slot
       allocated one cycle before the result is registered is released in
       the cycle after.
     - Unit test ``rdc_port_tb`` (same-line serialization, different lines
       with one same-line key). Top-level test ``merge_ports``.
   * - P12
     - Slot 7 retires and is allocated again at once to a new request of
       another ID. Slot 12, which followed the old slot 7 in its ID, still
       holds 7 as its predecessor. After reset every free slot holds
       predecessor 0 and is not a head.
     - high
     - A predecessor is compared only while the slot is occupied and not
       the head. Slot 12 became the head when the old slot 7 retired, so it
       ignores the new one. A slot allocated in the cycle its predecessor
       retires starts as the head.
     - Unit test ``rdc_port_tb`` (random traffic with back-pressure, reset
       in mid-traffic). Top-level tests ``reset_mid_traffic``, ``random``.
   * - P13
     - The middle line of a write burst with SLVERR retires and its
       successor line inherits the error. The successor is found by its
       predecessor number in the cycle the middle line retires. If the
       successor has no slot yet, nothing matches.
     - medium
     - The error then goes to the split register as before, which still
       tests the retiring slot's successor flag.
     - Top-level tests ``unsupported_bursts``, ``dmem_errors``.
   * - P14
     - The write data buffer is read whenever a write head is offered, and
       the grant only picks the address. With no write granted the buffer
       reads slot 0 while a W beat writes slot 0 in the same cycle.
     - low
     - The data of such a read is never marked valid and is dropped. A
       granted write always has its data in the buffer one cycle before,
       so a granted read never meets a write to its row.
     - Unit test ``rdc_port_tb`` (write burst through the last free slot).
       Top-level test ``writes``.
   * - P15
     - AR and AW are both valid and the split register allocates the last
       line of a burst in the same cycle. The same-line and ID searches now
       run for AR, AW and the next burst line at once, and the handshake
       picks one. A new AR to the line being allocated must link behind the
       allocated slot.
     - medium
     - Each of the three searches also compares with the line and ID in
       the split register, as the single search did. The next line of a
       burst is kept in the split register, including the wrap.
     - Unit test ``rdc_port_tb`` (unsupported bursts, same-line
       serialization). Top-level tests ``writes``, ``unsupported_bursts``,
       ``merge_offsets``.
   * - P16
     - Reset falls while a result is in the result register, or ends while
       a result could be registered in the first cycle after.
     - low
     - The result register's valid bit is reset, as is the slot table, and
       the end of the tag initialization is registered at the port, so AR,
       AW and W become ready one cycle after the walk ends. No bank result
       can arrive before the first request after reset.
     - Unit test ``rdc_port_tb`` (reset in mid-traffic). Top-level tests
       ``reset_mid_traffic`` (seeds 1 and 2).

Tag bank and data bank
~~~~~~~~~~~~~~~~~~~~~~

The tag bank and the data bank were changed to meet the 575 MHz clock with
every signal between two units leaving a register. No stage at which the tag
pipeline reads or writes tag state, recency, MSHR reservations or the data
macros moved. The changes register decoded or duplicated copies of existing
state, take the victim's inputs from C2 instead of recomputing them in C3,
and gate the data macros' outputs by a registered one-hot select. The cases
below were worked through for them. The assertions named in the last column
compare each new copy or shortcut with the value it replaces on every
cycle of the tests.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A read hit of way 3 is in the macros in the cycle before the C6
       merge write of an RMW to way 7 of the same set. The data bank holds
       the one-hot select of way 3 while the merge write passes, because
       the read data is still needed in C4.
     - none
     - None needed. The select is loaded only on a read, and a macro that
       is written or not accessed keeps its last output, so the read data
       of way 3 is unchanged in C4.
     - Unit test ``rdc_tag_bank_tb``, which contains the data bank
       (assertions ``a_one_way``, ``a_en_way``, ``a_data_early``).
       Top-level tests ``writes``, ``random``.
   * - G2
     - A reset arrives while a read, a victim read and an RMW write are in
       the macros and in C4 and C5.
     - none
     - None needed. The one-hot macro enables and the data bank's read
       select are reset to zero, so no macro is enabled in the first cycle
       after reset, and the result stage's data flags are reset as before,
       so no result uses the gated output.
     - Top-level tests ``reset_mid_traffic`` (seeds 1 and 2).
   * - G3
     - A SnpData hits an M line in C3 while the op in C4 evicts a dirty
       victim of the same set, whose data leaves in C5. Both read the data
       macros, and the writeback buffer and the snoop engine take the data
       from the C5 register.
     - none
     - None needed. The data of both still comes out of the C5 register
       in the cycle it did before, and the victim found in C4 (own
       writeback entry) uses the one-hot tag way of C4 with the same result
       as the binary way.
     - Top-level tests ``snoop_evict_race``, ``snpinv_victim_handoff``,
       ``snoop_table``.
   * - G4
     - A miss in C3 meets its own allocation of MSHR 5 in C4 while the
       slice still offers MSHR 5 as free, a walk op in C3 meets a walker
       miss in C4, and a SnpInv in C3 meets an S upgrade allocated in C4.
     - none
     - None needed. The decoded flags (allocation, reserving allocation,
       upgrade allocation, walker command, walker victim) and the copies of
       the way and index are loaded from the same decision as the command
       in the same cycle. The upgrade allocation is one register, which
       also loads its C5 copy.
     - Unit test ``rdc_tag_bank_tb`` (assertion ``a_c4_decoded``, walker
       quota). Top-level tests ``snpinv_fill_upgrade``,
       ``mshr_full_same_line``, ``flip_to_device``.
   * - G5
     - An op issued after a bubble, or after the bubble of a tag write,
       takes the held recency update by the same-set flag, which compares
       it with an older op than the one ahead.
     - none
     - None needed. The op ahead is a bubble, which touched nothing, so the
       hold is not valid and the flag is not used. With an op ahead, the
       flag compares exactly the set of the op that made the hold. The
       hold keeps the tree and the way, and the same update is applied
       wherever it is read.
     - Unit test ``rdc_tag_bank_tb`` (assertions ``a_same_set``,
       ``a_next_same_set``). Top-level tests ``evictions``, ``random``.
   * - G6
     - Three misses to one set issue in consecutive cycles. The third
       reaches C3 with the first in C5 and the second in C4, and must not
       take either of their victim ways.
     - none
     - None needed. The first was applied as the op in C4 when the third
       was in C2 (its reservation and its invalidated victim way), and the
       second is applied in C3. The slice's reserved ways were sampled in
       C2 in both versions.
     - Unit test ``rdc_tag_bank_tb`` (back-to-back misses, assertion
       ``a_vic_inputs``). Top-level tests ``measure_miss_bw_clean``,
       ``measure_miss_bw_dirty``.
   * - G7
     - To take the choice out of C3 altogether, a miss whose set the op in
       C4 changed would park with ``WAIT_NOW`` and use the choice of C2
       when it comes back. Two misses to one set back to back then always
       park the second, and the unit test of back-to-back misses fails.
     - medium
     - Not taken. C3 still applies the op in C4 to the victim choice.
     - Unit test ``rdc_tag_bank_tb`` (back-to-back misses).
   * - G8
     - The walker takes the base and mask of the range at the start pulse,
       and clears the done bits from the registered phase, one cycle after
       the snapshot phase begins. A request in the region is looked up in
       that cycle, or the phase moves on at once.
     - none
     - None needed. The ownership unit holds base and mask from the
       snapshot phase to the end of the operation. The snapshot phase lasts
       at least the 4 cycles of the snapshot window, and holds every
       request of a TO_HOST region whatever its done bit. The start pulse
       comes while the registered phase still shows the snapshot, and
       clears the done bits as well.
     - Unit test ``rdc_tag_bank_tb`` (range walks, assertion
       ``a_range_still``). Top-level tests ``flip_to_host``,
       ``range_flush``, ``range_invalidate``, ``reconf_random``.

Faults found by the tests
-------------------------

Faults that the tests found after the reviews, and whose fix changed the
design, are listed here in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A SnpInv arrives just after GO-S of a read miss and waits for its
       fill, while a partial write to the line is parked on the miss. The
       write hits the filled S line and allocates an upgrade one cycle
       before the snoop's tag operation, which invalidates the line and
       answers RspI. The upgrade keeps its flag, so a SnpCur between the
       data and GO of its RdOwn is answered RspS while the device holds
       nothing.
     - high
     - A SnpInv tag operation that invalidates an S line clears the upgrade
       flag of the line's MSHR, found in the MSHR lookup or among the
       bank's own allocations in C4 and C5.
     - Top-level test ``snpinv_fill_upgrade`` (SnpInv 0 to 9 cycles after
       GO-S).

Faults found by the protocol models
-----------------------------------

Faults that the protocol models found in the specification after the
reviews are listed here in the same form.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A full-line write installs X in M. The host sends SnpCur for X, which
       is answered RspFwdM with X left in E, and the host holds the snoop
       response not ready. A host-to-device flip of X's region starts and
       its walk marks X device-bias E. X is dropped as a clean device-bias
       victim, the flip ends and the region is DEVICE. A read of X then
       misses to device memory, which does not yet hold the data carried by
       the RspFwdM, and returns stale data.
     - high
     - The walk leaves a line for which a snoop is pending, from the
       snoop's acceptance until its response has been accepted, and takes
       it again afterwards (interface specification, Flips).
     - Protocol model (message model, bias-flip configuration, weakened
       rule M16). Top-level test ``flip_snoop_held`` (SnpCur and SnpData,
       response held past the walk or 1,000 cycles past the line).
