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
       loaded in t + 3 at the earliest. The done is sent once, from the
       source of the handshake.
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
