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
       Since replaced: a device-to-host request now waits only for its own
       line (see Review of the device-to-host request change).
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
       to other regions is never held. Since replaced by waits for the
       request's own line (see Review of the device-to-host request
       change).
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

Port address handshake and early offers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AR and AW handshakes were changed to only register the request, and the
same-line and ID search and the slot linking moved to the cycle after the
handshake, in which the line takes its slot. A new read is still offered to
its bank in that cycle and is cancelled in the bank's C2 when the search
finds that it must wait. The cases below were worked through for these
changes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P15
     - Read A of line X is granted in cycle t. Read B of X is taken from AR
       in t and offered to the same bank in t+1, before its search ends, and
       the bank grants it. B passes A in the bank and can return data older
       than a write to X that was ordered between them, or merge ahead of A.
     - high
     - The port registers a cancel when the search finds an unfinished
       request of B's line. ``rdc_dispatch`` steers it with its registered
       grant to the bank, which drops B in C2 before B changes any state. B
       is allocated blocked behind A and dispatched from its slot later.
     - Unit test ``rdc_port_tb`` (early offers cancelled, same-line
       serialization, random traffic) with a bank model that takes a
       cancelled read back. Port harness ``a_line_alone``.
   * - P16
     - As P15, but A's final result is in the port's result register in
       t+1. The search still finds A unfinished, while the slot table marks
       A done only at the end of t+1.
     - medium
     - B is cancelled as in P15 and allocated unblocked, so it is dispatched
       from its slot in a later cycle. It never needs A's result in the
       cycle of its grant.
     - Unit test ``rdc_port_tb`` (counts these cancels separately).
   * - P17
     - A bank that ignored ``i_req_cancel`` would run a cancelled read
       anyway, as in P15.
     - high
     - The bank registers the cancel with the read into C3, where the read
       changes no state and returns no result. Its assertions check that a
       cancel comes only with a port read and that a cancelled op changes
       nothing.
     - Unit test ``rdc_tag_bank_tb`` (cancelled hit, miss with a dirty
       victim, merge, and a hit behind a cancelled one). Every top-level
       test (``dv/run_tests.sh``).
   * - P18
     - AW for line X is held in its register in cycle t, and an AR for X is
       presented in t+1. If the AR loaded the split register first, the read
       would be ordered before a write whose AW was accepted earlier. An AR
       stream could also keep a held AW waiting for ever, and an AW stream an
       AR.
     - medium
     - No AR is taken while an AW is held. An AR that was refused keeps new
       AWs out until it is taken. Lines enter the split register in
       handshake order, with an AR and an AW of the same cycle split AR
       first.
     - Unit test ``rdc_port_tb`` (INCR and WRAP bursts, same-line
       serialization, random traffic). Top-level tests ``writes``,
       ``random``.
   * - P19
     - Slot 9 is the ID tail of ID 2 and retires in cycle t, in which a new
       line of ID 2 takes its slot and finds slot 9 in the ID search. The
       new slot waits for a head that never comes. Likewise a middle line of
       a write burst retires before its successor is linked, and its error
       is lost.
     - high
     - The search takes every retiring slot out of its ID hits, so the new
       slot starts as the head. A middle write line without a linked
       successor does not retire in a cycle in which a line takes a slot,
       and otherwise hands its error to the split register.
     - Unit test ``rdc_port_tb`` (write burst through the last free slot,
       random traffic, reset in mid-traffic). Top-level tests
       ``unsupported_bursts``, ``dmem_errors``.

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

Miss tracker
~~~~~~~~~~~~

The miss tracker slice was changed to meet the clock. Its host message
registers now also hold a decoded GO-Retry and a second copy of the GO kind,
the free MSHR search reads registers only, the request lanes load from a
registered pick, the fill buffer takes its payloads whenever its registers
are free, and the MSHR compares of flips and range operations use a
registered copy of the operation. The cases below were worked through for
these changes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - The free search no longer sees the command. MSHR 5 is offered in
       cycle t-1 and allocated in t, and in t it is still idle in the
       table. Searched as idle, it would be offered again in t+1 while
       the tag pipeline writes its first request.
     - high
     - The offer of cycle t-1 is left out of the search in t whether it
       was taken or not, because an allocation always takes the previous
       offer. A last free MSHR that is offered again is checked against the
       command exactly, so it is offered in every cycle until taken.
     - Unit test ``rdc_mshr_slice_tb`` (``a_alloc_offered``,
       ``a_offered_idle``, miss turnaround). Top-level test
       ``mshr_full_same_line``.
   * - H2
     - Every MSHR is busy. The fill of MSHR 9 is reported done in the cycle
       in which a read merges into it, and the search offers 9 in the next
       cycle while its merged reader still waits for data.
     - high
     - An MSHR freeing on its fill done is offered only when its settle
       check holds and no merge to it arrives in the same cycle, the same
       condition that frees it. It is offered only when no idle MSHR is
       left, and an MSHR freeing from ``PH_DONE`` is offered once idle.
     - Unit test ``rdc_mshr_slice_tb`` (``a_offered_idle``, miss
       turnaround). Top-level tests ``measure_miss_bw_clean`` and
       ``measure_miss_bw_dirty``.
   * - H3
     - A SnpInv check and GO-Retry of the same miss fall in one cycle. The
       retry steps the attempt and the poison steps it again from the
       precomputed value, so one step is lost and an old delivery could be
       committed.
     - high
     - None needed. A check that sees a GO of the same cycle, GO-Retry
       included, finds the miss not outstanding and does not poison, so
       the attempt steps at most once per cycle. ``a_one_attempt_step``
       checks this.
     - Top-level tests ``snpinv_same_cycle_go``, ``snoop_at_go`` and
       ``retry_after_spec``.
   * - H4
     - GO-Retry and data of a read miss arrive in the same cycle, with a
       reader waiting. The decoded GO-Retry must still stop the delivery
       from the arriving data, or the reader gets data of a discarded
       attempt without a spec ID that is squashed.
     - high
     - The delivery is blocked when the MSHR takes a GO in this cycle and
       the registered GO-Retry bit is set, as before with the kind.
     - Unit test ``rdc_mshr_slice_tb`` (GO-Retry with backoff). Top-level
       test ``retry_repeat``.
   * - H5
     - The fill register takes arriving host data whenever it is empty. A
       fill read from the fill buffer lands in the next cycle, or the
       register is full and waits for the tag pipeline, while data arrives.
     - medium
     - The register takes host data only while it is empty and no fill
       lands, and only the valid bit follows the direct fill decision.
       A landing fill overwrites the data, and a full register keeps its
       payload (``a_fill_stable``).
     - Unit test ``rdc_mshr_slice_tb`` (32 host data arrivals on
       consecutive cycles). Top-level tests ``host_data_burst`` and
       ``measure_miss_first_beat``.
   * - H6
     - A delivery is decided with two credits left. Host data arrives in
       the same cycle and goes straight to its first reader. Without the
       data check the two would overrun the three delivery places.
     - high
     - The credit check counts arriving host data as a delivery whether or
       not it goes out, which can hold a fill buffer read for a cycle.
     - Unit test ``rdc_mshr_slice_tb`` (``a_dlv_no_overflow``, merged
       reads from several ports). Top-level test
       ``measure_merged_first_beat``.
   * - H7
     - MSHR 3 is picked for the read lane, and in the next cycle a SnpInv
       cancels its CleanEvict, or it is loaded directly, so the registered
       pick is stale when the lane register frees.
     - high
     - The lane loads a pick only if the MSHR still requests the lane in
       that cycle, and drops it otherwise. The arbiter moves past each
       pick, so a taken MSHR comes up again only as the last requester,
       and is then dropped. A new miss goes straight to the lane register
       only when no pick is held.
     - Unit test ``rdc_mshr_slice_tb`` (snoop cancels a CleanEvict,
       GO-Retry with backoff). Top-level tests ``snoop_evict_race`` and
       ``retry_repeat``.
   * - H8
     - A snoop check is valid while the CleanEvict pick waits for the evict
       register. Taking the pick would drop it, and the CleanEvict would
       be picked again only after a full round of the arbiter.
     - low
     - The pick is held, not taken, while a snoop check is valid.
     - Unit test ``rdc_mshr_slice_tb`` (snoops on a poisoned attempt after
       GO-E).
   * - H9
     - The fill buffer operation register is freed early, from the port
       check without the device-memory queue. A device-memory entry is
       written in the cycle the last access of an operation was counted.
     - medium
     - The register frees early only when the device-memory queue is
       empty, which implies the real end of the operation
       (``a_early_last``). Otherwise it frees a cycle later.
     - Unit test ``rdc_mshr_slice_tb`` (device-memory read, read error and
       full-line write). Top-level test ``device_bias``.
   * - H10
     - The operation's mask and fill are now read when the operation runs.
       An MSHR could free and be allocated again between the pick and the
       access.
     - high
     - None needed. A picked delivery raises the MSHR's count of
       deliveries in flight, and a picked fill sets ``fill_issued`` and
       keeps the MSHR until its fill is done, so neither MSHR can free
       before its access.
     - Unit test ``rdc_mshr_slice_tb`` (write misses allocated during a
       host data stream). Top-level test ``writes``.
   * - H11
     - A flip's snapshot window is registered in the slice and ends a cycle
       later. A miss allocated in the cycle after the window is marked, and
       a second operation could wait for it in its own snapshot phase.
     - low
     - Accepted. The extra mark holds no walk of the current operation and
       clears when its MSHR frees. A miss allocated in the last cycle of
       the window is marked in the next cycle and seen by the ownership
       unit, as before.
     - Unit test ``rdc_mshr_slice_tb`` (snapshot marks and operation
       match). Top-level tests ``flip_to_device`` and ``flip_to_host``.
   * - H12
     - A reset arrives while a pick, a previous offer or a registered
       operation is held.
     - medium
     - Every added control register (the pick valid and index, the previous
       offer, the registered snapshot, base and mask) is reset.
     - Top-level tests ``reset_mid_traffic`` (seeds 1 and 2).

Register block, ownership unit and speculation tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register block, the ownership unit and the speculation tracker were
changed so that their inputs reach registers and their outputs leave
registers. The commit is now decided in the cycle of the COMMIT write, the
ownership unit decodes the command one cycle ahead of its start, and the
speculation tracker takes the bank outcomes and the R beats one cycle late.
The cases below were worked through for these changes. No fault was found,
and the severity column gives the effect of the change where there is one.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A delivery takes spec ID i for MSHR m in cycle c and a SnpInv
       poisons m in cycle c+1. The record in c+1 compares the epoch and
       outcomes of c and leaves i recorded. The squash of c+1 reaches the
       table in c+2 and marks i squashed, once.
     - none
     - None needed.
     - Proof ``rdc_spec_port``. Unit test ``rdc_spec_tb``. Top-level tests
       ``snpinv_before_go`` and ``spec_hit_poisoned``.
   * - C2
     - MSHR m is poisoned in cycle c-1 and a delivery decided under the old
       attempt takes ID i in cycle c. The squash of c-1 reaches the table
       in c, before i is recorded, so it is not applied to i. The record in
       c+1 sees the new attempt in the epoch of c and squashes i at once.
       With GO in c instead, the record takes the commit of c and commits
       i. With GO in c+1, the commit reaches the recorded i in c+2.
     - none
     - None needed.
     - Proof ``rdc_spec_port``. Unit test ``rdc_spec_tb``. Top-level tests
       ``snpinv_same_cycle_go`` and ``snoop_around_go_data``.
   * - C3
     - The R beat of ID i is transferred in cycle b and its squash arrives
       in b. Both reach the table in b+1, the squash is ready in b+2 and
       leaves in b+3, after the beat. The entry is free in the cycle after
       the event, and i is offered again no earlier than the cycle after
       that, so a beat of the old use can never mark the new one.
     - none
     - None needed.
     - Proof ``rdc_spec_port`` (event only after the beat, exactly once).
       Unit test ``rdc_spec_tb``.
   * - C4
     - All 64 IDs of a port are in use and deliveries wait at the
       dispatch. The event of ID i leaves in cycle e, i is free in e+1 and
       its free flag is set in e+1, so it is offered in e+2 as before. A
       waiting delivery whose attempt has GO still leaves without an ID.
     - none
     - None needed.
     - Top-level test ``spec_ids_exhausted``.
   * - C5
     - A squash leaves one cycle later than before, so a squashed read is
       replayed one cycle later.
     - low
     - Squash to replayed AR is 7 cycles, under the limit of 10.
     - Top-level tests ``measure_squash_replay_hot`` and ``hit_pending_go``.
   * - C6
     - A COMMIT write completes in cycle t, the cycle of the done pulse of
       the running operation. The commit was decided in t+1, where
       ``i_busy`` is 0, and accepted. It is now decided in t, where
       ``i_busy`` is still 1, and refused. Software sees ``BUSY`` at 0 only
       in a read after the done pulse, and a commit written after that read
       is accepted as before.
     - low
     - The refusal takes the conditions of the cycle in which the COMMIT
       write completes (``microarchitecture.rst``, Register block and
       commit).
     - Unit test ``rdc_regs_tb`` (refused commits). Top-level tests
       ``reconfig_random`` and ``reconf_random``.
   * - C7
     - A COMMIT write completes in the last cycle of the reset walk, one
       cycle before ``i_init_done`` rises. It was accepted and is now
       refused, for the reason of C6.
     - low
     - As C6.
     - Unit test ``rdc_regs_tb`` (refused while the reset walk runs).
   * - C8
     - Two COMMIT writes back to back, in cycles t and t+2, the first
       starting a flip. The second is decided in t+2, where the ``START``
       bit is clear, the live copy is written and ``i_busy`` is 1, so it is
       refused as busy. The registered live-table condition still shows the
       table before the first commit, but the HDM base cannot differ after
       a commit, so the condition is not used.
     - none
     - None needed.
     - Unit test ``rdc_regs_tb`` (back-to-back transfers).
   * - C9
     - A flip to host ends with its table write in cycle t-1, making every
       entry HOST, and a COMMIT write that changes ``HDM_BASE`` completes
       in t. The registered live-table condition still shows the flipping
       region, but ``i_busy`` is 1 in t, so the commit is refused as busy,
       as C6.
     - low
     - As C6.
     - Assertion ``a_commit_refusal_rules`` in every run.
   * - C10
     - ``FLIP_CMD`` is written in cycle t-2 and ``COMMIT`` in t. The shadow
       registers change at the end of t-2, the command register of
       ``rdc_regs`` in t-1, and neither changes in t, so the ownership
       unit's decode of t is that of the commit cycle t+1. A flip is still
       compared with the shadow entry that the same commit loads.
     - none
     - None needed.
     - Assertion ``a_start_settled`` in every run. Proof ``rdc_own``. Unit
       tests ``rdc_own_tb`` and ``rdc_regs_tb``.
   * - C11
     - A request to a flipping region is held while the flip starts. The
       table write, the start and the snapshot phase keep their cycles
       relative to the commit, so a bank still sees the region state and
       the phase change together.
     - none
     - None needed.
     - Top-level tests ``flip_to_device``, ``flip_to_host`` and
       ``measure_flip_impact_to_host``.
   * - C12
     - A read of a ``BIAS`` word has its setup in the cycle after a commit,
       or in the cycle of a flip's done pulse, while the copy of the live
       table is one cycle old. The first is taken from the shadow entries
       with the recorded transitional state, the second from the recorded
       flip.
     - none
     - None needed.
     - Assertion ``a_word_live`` in every run. Top-level tests
       ``regs_all``, ``flip_to_device`` and ``flip_to_host``.
   * - C13
     - A counter's lower half wraps in cycle k and its carry reaches the
       upper half in k+1. A read in k+1 takes the lower half of k, so it
       shows one count and never a torn value. Counts show one cycle later
       than before.
     - none
     - None needed.
     - Unit test ``rdc_regs_tb`` (event counters). Assertion
       ``a_count_step``.
   * - C14
     - Reset in the middle of a flip and of speculative traffic. The three
       units reset together. The decode registers of the ownership unit
       have no reset and follow the command, which the register block
       holds at its reset value, and the first start comes at least three
       cycles after reset. The registered outcomes and R beats are reset
       with the ID tables.
     - none
     - None needed.
     - Unit tests ``rdc_own_tb`` (reset during a flip) and ``rdc_spec_tb``
       (reset with IDs in use). Top-level tests ``reset_mid_traffic``
       (seeds 1 and 2).

Host request unit, writeback buffer, device-memory master and snoop engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host request lanes, the device-memory master, the writeback buffer's
lane offers and the snoop engine's check valid were changed so that every
signal between two units starts and ends at a flop. The takes of the host
request lanes and the readies of the device-memory master now follow the
load by one cycle, and the evict done follows the host's handshake by one
cycle. The cases below were worked through for these changes, with t the
cycle in which ``rdc_host_req`` loads a request into its output register.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A snoop of a line is accepted in cycle t, while an evict of the line
       is loaded, or in t + 1, when the evict is presented but its source
       has not yet seen the take. In t + 1 the writeback entry is still
       held and the slice still shows its CleanEvict as not presented, so a
       snoop acting on them then would cancel an evict that the host
       already sees.
     - high
     - The load in t compares every offer with the pending snoops and the
       snoop being accepted, so a snoop in t blocks the load. A snoop in
       t + 1 is checked by the slice in t + 2 at the earliest and reaches
       the writeback buffer later still, when both sources have seen the
       take in t + 1 and mark the evict presented. The evict counts as sent
       before that snoop, as the interface allows.
     - Assertions ``a_take_not_snooped`` in ``rdc_host_req`` and
       ``a_snp_held`` in ``rdc_wbb``. Top-level tests ``snoop_evict_race``,
       ``snoop_interlock``, ``race_random``.
   * - E2
     - The host holds the evict lane not ready with a DirtyEvict presented.
       A snoop of the line waits for the acceptance. When the host accepts
       in cycle u, the next evict of the same writeback buffer can be
       loaded in u, so its take and the done of the first evict arrive
       together in u + 1.
     - medium
     - The buffer marks the new entry sent and frees the oldest sent
       entry, which is the first evict, in the same cycle. The waiting
       snoop sees the acceptance one cycle later than before and answers
       RspI.
     - Formal proof ``rdc_wbb`` (take together with done). Top-level test
       ``snoop_wbb_stalled``.
   * - E3
     - A read-type request and an evict of one line are ready in one cycle.
     - high
     - A miss of a line in the writeback buffer stays parked until the
       entry frees on the done, and the resend after a poisoned GO-E or
       GO-M waits for the slice's done. With the done a cycle after the
       handshake, the read is loaded at least one cycle after the evict is
       accepted and is presented in the cycle after that.
     - Top-level tests ``evictions``, ``write_miss_poison``,
       ``race_random``.
   * - E4
     - An offer is registered in cycle t - 1 and withdrawn before the load,
       because a snoop cancels the slice's CleanEvict or the writeback
       entry. The buffer may then offer another entry in the same lane
       without a gap.
     - high
     - The load also requires the live valid of the picked source and
       compares the line that is offered in the load cycle. A withdrawn
       evict's line is being snooped, so it is never loaded, and a
       replacement offer is checked like any other.
     - Assertions ``a_ev_take_requested``, ``a_ev_stable`` in ``rdc_wbb``
       and ``a_ev_cancel_unpresented`` in the slice. Top-level test
       ``snoop_table``.
   * - E5
     - The source loaded in cycle t still shows the same request in t + 1,
       before it has seen its take, and would be loaded a second time.
     - high
     - The registered offers leave out the source that was loaded in this
       cycle and the one whose take is being sent, so a source is next
       loaded in t + 2 at the earliest (see E12). The done is sent once,
       from the source of the handshake.
     - Assertions ``a_rd_load_once``, ``a_ev_load_once``, ``a_one_ev_take``
       in ``rdc_host_req`` and ``a_ev_once`` in the ``rdc_wbb`` proof.
   * - E6
     - All four writeback entries of a bank are in use during dirty misses,
       and each evict entry now frees one cycle later.
     - low
     - None. The buffer has room for the victims of the measured miss
       rate, and misses wait for a free entry as before.
     - Top-level test ``measure_miss_bw_dirty``.
   * - E7
     - A device-memory write fails and is written again. With the ready a
       cycle after the load, the entry goes sent one cycle after AW and W
       were loaded, and a write response must not arrive before that.
     - medium
     - AW is presented in the cycle after the load at the earliest, and B
       passes the master's response register, so it reaches the buffer no
       earlier than the cycle after the entry went sent. A failed write goes back to held
       and is offered again once the offer register chooses it.
     - Unit test ``rdc_wbb_tb``. Top-level tests ``dmem_errors``,
       ``flip_dm_write_error``.
   * - E8
     - Reset arrives while an evict is loaded but its take not yet sent,
       or while a device-memory read sits in the skid register.
     - medium
     - Takes, dones, registered offers, offer registers and the skid
       register are reset together with the sources. The request in the
       output register is dropped with its source entry, as before.
     - Top-level test ``reset_mid_traffic`` (seeds 1 and 2).
   * - E9
     - A snoop is checked in the first cycle after the reset walk ends.
       The snoop engine sees the end of the walk one cycle late and answers
       RspI without a lookup.
     - low
     - None needed. No line can be valid one cycle after the walk, because
       the ports accept nothing before the walk ends.
     - Unit test ``rdc_snoop_tb``. Formal proof ``rdc_snoop``.
   * - E10
     - The device-memory master's read data register is full and not taken
       by the bank when an R beat arrives.
     - high
     - The beat goes into the skid register, and RREADY drops in the next
       cycle. The data register is refilled from the skid register first.
     - Assertion ``a_r_no_overflow``. Top-level tests ``device_bias``,
       ``dmem_errors``.
   * - E11
     - The read lane needs one more cycle from the slice's register to the
       host port, which lengthens the loop from the end of an attempt to
       the next request with its host tag.
     - low
     - None. The loop has about 30 cycles of slack at the miss bandwidth
       target.
     - Top-level tests ``measure_miss_bw_clean``, ``measure_miss_bw_dirty``.
   * - E12
     - One source is loaded in t and is entered again in t + 2 from the
       take register, before its offer there has been registered. A source
       that still showed the request loaded in t would have it loaded twice,
       and a source with nothing more leaves the lane a wasted pick. The
       order of requests between sources also moves, because a source can
       now follow itself two cycles apart.
     - medium
     - Every source replaces or drops its request in the cycle after its
       take (slice lane registers, writeback buffer offer registers), and
       the unit asserts it. The re-entry is used only when no offer was
       registered for the cycle, and the load checks the live offer and its
       line against the pending snoops as for any pick, so the snoop
       interlock of E1 and the order of one source's requests are unchanged.
       The order between sources matters only for requests of one line,
       which E3 keeps apart.
     - Assertions ``a_rd_next_request``, ``a_ev_next_request`` in
       ``rdc_host_req`` and ``a_rd_next_request``, ``a_wr_next_request`` in
       ``rdc_dmem_master``. Unit tests ``rdc_host_req_tb``,
       ``rdc_dmem_master_tb``. Top-level tests ``snoop_evict_race``,
       ``snoop_interlock``, ``race_random``, ``measure_miss_bw_clean``,
       ``measure_miss_bw_dirty``, ``flip_to_host``.

Review of the device-to-host request change
-------------------------------------------

Requests into a device-to-host flip now wait only for their own line (see
Flips in the interface specification, and Holds, Demand flushes and
Parking and wake-up in the microarchitecture). The findings of the review of
this change (DR-14 to DR-18 of the plan's review) and the protocol-timing
cases that the change alters are listed here. Top-level tests named
``flip_req_*``, ``flip_hostbias_walked``, ``flip_commit_after_traffic`` and
the dirty-line variant of ``flip_region_traffic`` are being written by the
verifiers alongside this change. Where a row names one of them, the cover
is not built on this branch.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - A request finds a clean device-bias E copy in a TO_HOST region and
       waits for the line's write response. The flush writes nothing, so no
       response comes and the slot hangs. The same when the line leaves as
       a clean victim first, or the flush list is full.
     - high
     - The wake is the taking of the line itself: every demand flush wakes
       its line whatever it found, and every set-walk op or victim that
       takes a device-bias line wakes that line (``WAIT_LINE``, by the
       port's line key). A line that finds the flush list full has its set
       put on the urgent list, and the set walk wakes it.
     - Unit test ``rdc_tag_bank_tb`` (device-to-host flip: clean and dirty
       copies, the wake after the flush; flush list overflow: six lines,
       four flushed on demand, two by the urgent set walk, each woken).
       Top-level tests ``flip_req_clean``, ``flip_req_dirty``,
       ``flip_req_victim``.
   * - DR-15
     - With requests into the region served as host-bias misses, region
       MSHRs are always outstanding, so the drain never ends and every
       later commit is refused.
     - high
     - The device-to-host drain waits only for the region's device-memory
       writeback entries: the writeback buffer counts only those in
       ``o_match_busy`` during a device-to-host flip. Device-memory misses
       drained in the snapshot phase and none are made after; host-bias
       misses and evicts are not waited for.
     - Unit test ``rdc_wbb_tb`` (a host evict in the region does not hold a
       device-to-host drain, and does hold a host-to-device one).
       Top-level test ``flip_region_traffic`` (both directions end each
       flip under traffic into the region), ``flip_commit_after_traffic``.
   * - DR-16
     - An op reads the region state of one cycle and the phase of another,
       is not held, and sends RdOwn for a DEVICE region on the host read
       lane.
     - high
     - The bank reads the region state and the phase in C2, both from
       registers of ``rdc_own`` that are written at the same clock edge at
       the start and at the end of a flip (assertions ``a_flip_state``,
       ``a_flip_state_host``). No state is copied into the bank.
     - Top-level test ``flip_req_phases``; assertion ``a_to_device_cmd``
       in every test.
   * - DR-17
     - A miss in a set whose invalid way is reserved by a pending fill
       takes that way in C2, and C3 picks another, so the request replays
       for the whole fill.
     - medium
     - The bank keeps the set and way of each of its allocations per MSHR
       (``rdc_tag_bank_rsv``) and builds the reserved ways of the C2 set
       from registers: an entry counts from its allocation until its fill's
       tag write, or until the slice's registered ``o_way_held`` bit of the
       MSHR falls. C2's early victim choice skips them.
     - Unit test ``rdc_tag_bank_tb`` (reserved ways and own allocations,
       victim choice behind a touch). Top-level test ``rsv_dirty_wait``
       measures the wait of each later miss in such a set, with the fills
       held for 2,000 cycles, and fails a wait past 112 cycles. The count
       of replays itself is not visible at the ports.
   * - DR-18
     - Demand flushes share the walk quota of two writeback entries, so
       with mostly dirty lines a bank flushes too slowly and the response
       slots fill.
     - high
     - Demand flushes use any free writeback entry of the bank, outside
       ``WALK_QUOTA``, and are issued only while ``i_wbb_free_avail`` is
       set; a flush that finds the entry stale is tried again. The
       interface specification states the device-memory write latency the
       flip-impact budget assumes (about 50 cycles).
     - Unit test ``rdc_tag_bank_tb`` (no flush while no entry is free,
       demand-flush entries not marked ``walk``). Top-level tests
       ``flip_req_wbb``, ``flip_region_traffic`` with dirty lines.
   * - F1
     - A request decides in C3 to wait for its line, and the op that takes
       the line acts before the park reaches the port, so the wake is
       missed.
     - high
     - Only an op younger than the request can take the copy it saw: an
       older op's tag write, victim or flush reaches the request's C3
       through the bypass. The younger op's wake leaves the bank in its C5,
       no earlier than the request's C6, which the port's park window and
       slot wake cover. The port compares line keys one history entry at a
       time.
     - Unit test ``rdc_tag_bank_tb`` (wake after the flush).
       Top-level tests ``flip_region_traffic``, ``flip_req_dirty``.
   * - F2
     - A second request for a line whose flush is listed or in flight is
       dropped from the list, and the flush has already looked the line up.
     - medium
     - A listed line leaves the list only at the outcome of a flush op that
       acted, and the push is taken a cycle after the request's C3, so a
       request that finds its line listed is behind the op that will wake
       it (assertion ``a_flush_unique``).
     - Unit test ``rdc_tag_bank_tb``; top-level test ``flip_region_traffic``.
   * - F3
     - A full-line write hit on a device-bias line of a TO_HOST region is
       written into the data array from C2, while C3 blocks it and parks
       the request. Found by ``flip_region_traffic`` (assertion
       ``a_data_write_decided``).
     - high
     - No write of a TO_HOST region is made from C2; such a write hit takes
       the merge path.
     - Top-level test ``flip_region_traffic``, assertion
       ``a_data_write_decided``.
   * - F4
     - A dirty demand flush reads a data way in C2 that the op in C3 has
       moved, and sends the wrong data to device memory.
     - high
     - The flush reads the hit way in C2 like a port read, and C3 acts on a
       dirty line only if the way read is the hit way after the bypass, and
       a writeback entry is free and not stale; otherwise the flush is
       issued again.
     - Assertions ``a_data_early``, ``a_flush_device``, ``a_flush_vict``;
       unit test ``rdc_tag_bank_tb`` (flushed data checked).
   * - F5
     - A request of the region arrives in the snapshot phase, while a
       device-memory miss of its line drains and fills device-bias.
     - medium
     - Requests of a TO_HOST region are held in the snapshot phase and
       woken by the phase change; the walk phase finds the filled copy and
       flushes it on demand.
     - Unit test ``rdc_tag_bank_tb`` (snapshot hold). Top-level test
       ``flip_req_dm_fill``.
   * - F6
     - The set walk takes a host-bias line brought in during the flip,
       evicting it to the host for nothing, or a device-bias line comes
       back into a done set and the flip ends with it.
     - medium
     - The device-to-host set walk acts only on device-bias ways
       (``walk_acts``). No device-bias line of the region is filled after
       the snapshot, so a done set stays free of them.
     - Unit test ``rdc_tag_bank_tb`` (host-bias line of the flip still hits
       after the walk). Top-level test ``flip_hostbias_walked``; assertion
       ``a_walk_done_empty``.
   * - F7
     - A port read cancelled in its C2 (``i_req_cancel``) allocates, merges,
       hands over a victim, updates recency or wakes a line.
     - high
     - The cancel is registered with the op into C3, and C3 decides the op
       as no op; no pipeline result is returned.
     - Unit test ``rdc_tag_bank_tb`` (cancelled read hit, miss and merge,
       and a read right behind a cancelled one); assertion
       ``a_cancel_nothing``. Not driven at the top level yet (tied to 0).

Review of the walk slot change
------------------------------

The bank walker and the requests into a device-to-host flip were changed
to take fewer tag-pipeline slots while the flip runs (see Bank walker,
Slots, Set walk and Demand flushes in the microarchitecture). The cases
below were worked through for these changes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A device-to-host set walk op takes the last device-bias way of its
       set and marks the set done in the same op. A device-bias line of the
       region that entered the set between the op's C2 and the op that
       would have checked the set next would be left behind, and the region
       would become HOST with it.
     - high
     - None needed. The op decides from its C2 row with the C4 tag write
       applied, and does nothing when the op in C3 wrote a tag or allocated
       in the set. No device-bias line of the region is filled after the
       snapshot, so no such line can enter. Only ``WALK_TO_HOST`` ends a set
       this way. Every set walk now ends on its snapshot (T2).
     - Assertion ``a_walk_done_empty`` (no way in range left besides the
       one taken). Top-level tests ``flip_to_host``,
       ``flip_region_traffic``, ``measure_flip_impact_to_host`` and
       ``reconf_random``.
   * - W2
     - A device-to-host walk of dirty lines under saturated hits forces a
       walk op every 16 cycles, and each op also loses the slot of its tag
       write. This cost the other regions 11.2 % of their hits
       (``measure_flip_impact_to_host``, seed 1), over the 10 % budget.
     - medium
     - The forced rate is halved to one slot in 32. The drop measured
       7.7 % after this change together with W1. The flip takes longer
       under full load: at most 36 cycles per walk op and 4,352 ops per
       bank, about 157,000 cycles when writeback entries are free (see
       Slots in the microarchitecture). The requirements bound the drop of
       other-region throughput, not the flip duration.
     - Top-level test ``measure_flip_impact_to_host``. Unit test
       ``rdc_tag_bank_tb`` (walk slot rate under saturated port traffic,
       at most one slot in 32 and at least one per set); assertion
       ``a_forced_waited``.
   * - W3
     - A request into a device-to-host flip finds a clean device-bias copy
       and is decided as a host-bias miss into the copy's way. If a
       device-memory write of the line were still in flight, the host read
       could return the data from before it. A set walk op or a listed
       demand flush of the line behind the request could also act on the
       way that the miss has reserved.
     - high
     - The request misses at once only when its line has no MSHR and no
       writeback entry, in flight ones included, an MSHR is free, the way
       mask has not moved, and the copy's way is eligible. Otherwise it
       asks for a demand flush as before, and a dirty copy always does. The
       miss invalidates the copy in C4, so a walk op behind it in the set
       is blocked or sees the way reserved, and a listed flush finds no
       device-bias copy and only wakes the line.
     - Unit test ``rdc_tag_bank_tb`` (clean device-bias read and write
       miss at once into the copy's way, wake the line and send nothing,
       and a copy outside the request's partition is flushed instead);
       assertions ``a_own_flush``, ``a_alloc_rsv`` and ``a_one_way``. Top-level tests ``flip_to_host``,
       ``flip_region_traffic`` and ``reconf_random``.

Review of the range walk and MSHR grant changes
-----------------------------------------------

Two faults found by the tests (T2 and T3 below) changed the bank walker and
the retry of requests parked for want of an MSHR (see Set walk and Parking
and wake-up in the microarchitecture). A reviewer who had no part in the
changes worked cases through the first version of both. The findings and
the fixes now in the design are listed here.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - In the first version every freed MSHR sent one wake pulse to the
       ports. Four MSHRs of a bank free on consecutive cycles while the only
       parked claimant is already woken and on its way, so three pulses
       wake nobody. New misses park behind the claimant although MSHRs are
       free, and each lost pulse keeps an MSHR idle for as long as
       claimants queue. Eight lost pulses put miss bandwidth under 18 GB/s.
     - high
     - The tag bank grants MSHRs from an exact count: the slice's idle
       count, plus fills done in C4 and C5, minus its own allocations in
       C4 and C5 and the grants not yet used. A grant is given only while a
       port reports a claimant and is counted until the request that
       carries it is decided, so none is lost and no fallback timer is
       needed.
     - Assertions ``a_grant_bound``, ``a_grant_count``. Unit test
       ``rdc_tag_bank_tb`` (``t_mshr_grant``). Top-level tests
       ``measure_miss_bw_clean``, ``measure_miss_bw_dirty``,
       ``park_under_traffic``.
   * - Q2
     - Two pulses in one cycle, while port 0 holds claimants A and B and
       port 1 holds a younger C. Each port reports only its own oldest, so
       the second pulse goes to C ahead of B, or to nobody.
     - medium
     - One grant at a time per bank, at most one every three cycles, the
       time a port's report takes to become current after a wake, and only
       once the previous granted claimant has reached C2.
     - Top-level tests ``park_oldest_first`` and ``park_under_traffic``.
       Unit test ``rdc_port_tb`` (MSHR order and overtaking).
   * - Q3
     - A write accepted at stamp 0x0100 waits 32,768 cycles for its W data
       and parks beside a read stamped 0x8100. Taken modulo 2\ :sup:`16`,
       neither stamp is older, so either no port or two ports take the
       grant, and the bank can hang.
     - high
     - A slot is marked old before its stamp falls half the range behind
       the counter, and an old claimant ranks above the others. Every port
       plays the same fixed tournament of the four reports, so exactly one
       port wins whatever the compare returns.
     - Assertions ``a_grant_claimant`` and ``a_winner_reported``. Formal
       proof of the port (ordering and wake-up).
   * - Q4
     - A phase change wakes a young claimant of a flipping region while an
       older claimant of the bank is woken by the grant. The young one
       reaches C3 first and takes the MSHR.
     - low
     - Only a request sent from the queue of granted claimants carries the
       grant. A claimant woken by anything else is decided like a new miss
       and parks again with its stamp.
     - Assertion ``a_grant_claimant``. Top-level tests ``flip_req_*``.
   * - Q5
     - With ``WALK_QUOTA`` at 4, the walk of a range invalidate of dirty
       lines holds all four writeback entries of a bank, and an entry freed
       while a walk op waits is kept for the walk, so dirty port victims and
       device-to-host demand flushes wait for the whole walk.
     - medium
     - A demand flush takes a free entry ahead of the one kept for the walk.
       The walk never holds more than ``WALK_QUOTA`` entries, as the
       specification states, and keeps an entry only while it is below the
       quota. Software that sets the quota to 4 gives the walk every entry
       of a bank; the default is 2.
     - Top-level tests ``range_invalidate_traffic``,
       ``flip_region_traffic_dirty``.
   * - Q6
     - Traffic keeps evicting dirty device-bias lines of a range into one
       set. If the set walk waited for every device-memory write of the
       set's lines, the set would never end.
     - medium
     - None needed. A set ends when its snapshot is empty. Only the end of
       the operation waits for the writes of the walk.
     - Top-level test ``range_flush_write_traffic``.
   * - Q7
     - A flush op finds its dirty way but no free writeback entry. If its
       snapshot bit were cleared anyway, a line dirty at the commit would
       never reach its home.
     - high
     - A snapshot bit is cleared only when the op has acted on its way or
       found no line of the range there. An op that found no entry keeps
       the bit and is issued again when an entry is kept for it.
     - Assertion ``a_snap_shrinks``. Unit test ``rdc_tag_bank_tb`` (set
       refilled under traffic). Top-level tests
       ``range_invalidate_traffic``, ``range_flush_traffic``,
       ``range_flush_write_traffic`` (the reference model checks every
       dirty line).

Review of the interface timing changes
--------------------------------------

The bank's readiness became registered (fills and snoops claim their slot
a cycle ahead), the bank keeps the reserved ways of its own allocations,
the port offers requests from registered flags, the dispatch picks
deliveries by a registered bank rank, the data bank ORs its read ways in
pairs, and the top level takes the accepted snoop's line from the block
inputs (see Pipeline, Bank readiness and Interface timing in the
microarchitecture). A reviewer who had no part in these changes worked
cases through them cycle by cycle: fills, snoops, forced and idle walk ops
and port requests in adjacent cycles, claims during the reset walk and
across a reset, an MSHR freed with and without its fill and allocated again,
a fill and an allocation in one cycle, the slice's snoop check class by
class against the old priority chain, the delivery count and pick, the
port's offer flags against pushes, pops, claimants and full queues, and the
cancel of an offered read. No case lost or duplicated data, left stale data,
hung or broke the host protocol. The findings are listed here. I4 was
found after these changes had landed, by a check of every net between
units in the top level against the layout constraints.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - The budgets of the C1 request valid and the read cancel left no
       time unused between the dispatch and the bank, and the table of
       budgets in the microarchitecture gave other shares than the
       constraints for the C1 request fields and the grant.
     - medium
     - The bank now receives the match valid at 1100 ps and the cancel at
       690 ps, so each path keeps 100 ps of the period unused. The table
       gives the shares of the constraints and says where the spare lies.
     - ``make pnr`` (``rdc_tag_bank`` at the new arrivals).
   * - I2
     - A demand flush now issues with the writeback buffer's free flag of
       the cycle before. The victim of a port miss issued up to three
       cycles before it, one more than before, can take the freed entry,
       which the wait bound of a request to a dirty copy did not allow for.
     - low
     - The flush is issued again for the next free entry, so it cannot
       hang. The interface specification states the case in the bound
       (Flips).
     - Unit test ``rdc_tag_bank_tb`` (demand flushes). Top-level tests
       ``flip_req_dirty``, ``flip_region_traffic_dirty``.
   * - I3
     - Documents disagreed with the RTL: the data read ORed in groups of
       four ways, forced walk ops said to claim their slot a cycle ahead,
       and the miss bandwidth figures of a version whose fills took one
       cycle less.
     - low
     - The microarchitecture describes the pairs and the walker's own
       claim, and the interface specification gives the figures measured
       on this version.
     - ``measure_miss_bw_clean``, ``measure_miss_bw_dirty``.
   * - I4
     - The banks and the host request unit take the valid of the snoop
       being accepted at 920 ps, but it is the AND, in the top level, of
       a block input and the snoop engine's ``o_snp_ready``, which the
       engine's constraints held only to the block output budget
       (1219 ps). A snoop engine that passed layout could therefore bring
       the valid more than 400 ps late. The other gates of the top level
       between units had no share of their own, and the tag bank's
       ``o_snp_ready`` (valid by 700 ps) reached the writeback buffer,
       which took it at the default 520 ps.
     - medium
     - The gates of the top level between units have a share of 100 ps
       and their nets the spare of a named budget. The snoop engine
       drives its ready by 600 ps, and the writeback buffer takes the
       bank's ready at 920 ps (Interface timing).
     - ``make pnr`` (the six units whose constraints changed).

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
   * - T2
     - A range invalidate is committed while four ports keep missing and
       evicting in 96 lines of four sets, with the evict lane ready in 30 %
       of the cycles. A set was done only when a walk op found no line of
       the range in it, and the traffic always brought one in, so the
       operation did not end while the traffic ran and every later commit
       was refused. Walk ops also lost freed writeback entries to port
       victims.
     - high
     - The first op of a set takes a snapshot of the ways that hold a line
       of the range, and each op finishes one of them. A set walk op that
       found no entry within the quota keeps the next free one. A set needs
       at most 32 walk ops, whatever the traffic (interface specification,
       Range operations).
     - Top-level tests ``range_invalidate_traffic``,
       ``range_flush_write_traffic`` and ``range_flush_traffic``. Unit test
       ``rdc_tag_bank_tb`` (one set refilled with range lines under
       saturated traffic).
   * - T3
     - Port 0 sends 40 reads to bank 0 while its 32 MSHRs are busy. The
       port kept requests parked for an MSHR in a FIFO per bank in the
       order in which they parked, a woken request that parked again went
       to the tail, and a new miss of another port could take a freed MSHR
       first. The oldest waiting read reached the host last, and waiting
       reads were overtaken by hundreds of later misses.
     - high
     - Requests carry the stamp of their acceptance, the ports report their
       oldest claimant of each bank, and the bank grants its free MSHRs to
       the oldest claimant in the block, one at a time (Q1 to Q4). A new
       miss does not allocate while a claimant waits.
     - Top-level tests ``park_oldest_first`` and ``park_under_traffic``.
       Unit tests ``rdc_port_tb`` and ``rdc_tag_bank_tb``.
   * - T4
     - A fill of a line is in C4 or C5 and a SnpInv of the line follows it,
       while a read of the line is in C3. The read misses after the bypass,
       finds the line's MSHR in its stale C2 lookup, merges into the MSHR
       that the fill has just freed, and never finishes.
     - high
     - A port request whose line has a fill in C4 or C5 and that misses
       after the bypass parks with ``WAIT_NOW`` and is looked up again once
       the fill has left.
     - Unit test ``rdc_tag_bank_tb`` (seeds 17, 24 and 38 failed before).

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
       it again afterwards (interface specification, Flips). Each bank
       walker compares its line with the snoop engine's pending and newly
       accepted lines a cycle ahead and registers the result. An op that
       sees the flag in C3 changes nothing, which covers snoops accepted up
       to its C2. A snoop accepted in its C3 sees the op's tag write, and the
       flag taken with the outcome in C4 keeps the walker on the line until
       the response. A response accepted while the op is in flight, or
       several snoops to the line, only cost further ops of the line. Set
       walks need no check, because their lines leave by their own bias and
       host-bias evicts and reads wait for the response in the host request
       unit (see Bank walker, Line walk and Set walk in the
       microarchitecture).
     - Protocol model (message model, bias-flip configuration, weakened
       rule M16). Unit test ``rdc_tag_bank_tb`` (host-to-device flip and
       pending snoops: two SnpCur held over the walk, and a snoop accepted
       in C1, C2 and C3 of the op, each checked by the line's evict and the
       walker misses that follow), assertion ``a_walk_snooped_left``.
       Top-level test ``flip_snoop_held`` (SnpCur and SnpData, response
       held past the walk or 1,000 cycles past the line).
