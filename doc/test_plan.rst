Rosella-DCOH test plan
======================

Rosella-DCOH is verified at the top level by a testbench of bus-functional
models around ``rdc_top``: four lookup engines that hold speculative results
until their commit and replay them on a squash, a host home agent with
randomized data-to-GO gaps and snoops injected inside them, a device-memory
model and an APB master. A transaction-level reference model, written from
the interface specification, predicts every committed read value and every
host message stream. The hardest units also have testbenches of their own in
``dv/unit``, and the protocol is model-checked (see the protocol model
document).

This plan lists, area by area, what must be seen to work, the tests that
check it, the cover points that show that the case really happened, and the
requirement it serves. Tests are named as in the test list of
``dv/run_tests.sh``. A row marked **no test** has no test that reaches the
case yet.

Reference model self-test
-------------------------

``dv/tests/rdc_ref_selftest.sv`` drives the reference model alone through 22
cases, each a short message sequence with the number of faults the model
must report (none for a legal sequence, one per broken rule otherwise). It
runs with the unit testbenches (``make test-unit``) in both simulators.
Each case must break exactly the rule it is named after. For example, the
case of a sideband event in the cycle of its R beat commits a beat that left
after GO, because a squash with no SnpInv or GO-Retry behind it would break
a second rule (Commit and squash sideband in the interface specification).

Cover points
------------

The cover points are concurrent ``cover property`` statements in
``dv/tb/rdc_cover.sv``, instantiated in the testbench as ``u_cover``. The
module only watches the ports of ``rdc_top``. It drives nothing and does not
change the timing of any test. Where one port handshake is not enough, it
keeps its own record of the traffic it has seen: host attempts by tag,
read beats by port and ID, speculation IDs by port, snoops in flight, and the
shadow and live registers as written over APB.

Each cover property counts its hits. At the end of every test the module
prints one line per cover point that was hit, and a summary line:

.. code-block:: text

   COVER cp_snpinv_same_cycle_go 2
   COVER summary 131 cover points hit

You can collect the hits of a test run from its logs, for example with
``grep -h '^COVER cp_' build/tb/*.sim.log``. Per-port cover points carry the
port in their name (``cp_ar_stalled_p2``). The lines are printed from a final
block. The four-state simulator runs it after ``$fatal`` too, so a failing
test or a watchdog stop still reports its hits there.

Verilator keeps the action blocks of cover properties only when the model is
built with ``--coverage-user``. Without that option the Verilator runs
print no ``COVER`` lines, and only the four-state simulator reports hits.

A few cover points are approximations, because the ports do not show the
internal state that the case is about. They are marked "port view" below.
The test named in the row checks the outcome either way.

Host coherence port
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - Every device request type is sent and accepted
     - ``read_hit_miss``, ``writes``, ``evictions``, ``random``
     - ``cp_req_rdshared``, ``cp_req_rdown``, ``cp_req_rdownnodata``,
       ``cp_req_dirtyevict``, ``cp_req_cleanevict``
     - Host coherence port
   * - Every response type is taken
     - ``read_hit_miss``, ``writes``, ``retry_repeat``, ``race_random``
     - ``cp_go_s``, ``cp_go_e``, ``cp_go_m``, ``cp_go_retry``
     - Host coherence port
   * - Host data before GO, GO before data, both in one cycle
     - ``random``, ``snoop_around_go_data``, ``race_random``
     - ``cp_data_before_go``, ``cp_go_before_data``,
       ``cp_go_data_same_cycle``
     - Host coherence port (data final only at GO)
   * - Host data for many misses of one bank on consecutive cycles, no
       back-pressure
     - ``host_data_burst``
     - ``cp_host_data_bank_run`` (16 in a row)
     - Host coherence port
   * - Unexpected host messages are dropped and flagged
     - ``protocol_errors``
     - ``cp_unexpected_go``, ``cp_unexpected_data``, ``cp_err_protocol``
     - Host coherence port
   * - Every snoop type is accepted and answered in order
     - ``snoop_table``, ``race_random``
     - ``cp_snp_inv``, ``cp_snp_data``, ``cp_snp_cur``
     - Host coherence port
   * - Every snoop and response pair of the snoop tables
     - ``snoop_table``, ``snoop_wbb_stalled``
     - ``cp_snpinv_rspi``, ``cp_snpinv_rspfwdm``, ``cp_snpdata_rspi``,
       ``cp_snpdata_rsps``, ``cp_snpdata_rspfwdm``, ``cp_snpcur_rspi``,
       ``cp_snpcur_rsps``, ``cp_snpcur_rspfwdm``
     - Host coherence port
   * - Eight snoops in flight, snoop channel held not ready
     - ``snoop_table``, ``snoop_wbb_stalled``, ``model_c3`` to ``model_c7``,
       ``race_random``
     - ``cp_snoops_in_flight_8``, ``cp_snp_stalled``
     - Host coherence port
   * - Back-pressure on the read lane, the evict lane and snoop responses
     - ``merge_ports``, ``snoop_evict_race``, ``snoop_interlock``,
       ``race_random``
     - ``cp_req_rd_stalled``, ``cp_req_ev_stalled``, ``cp_snprsp_stalled``
     - Host coherence port
   * - 128 misses open on the read lane, all 32 misses of one bank busy
     - ``measure_miss_bw_clean``, ``measure_miss_bw_dirty``,
       ``host_data_burst``, ``mshr_full_same_line``
     - ``cp_reads_open_128``, ``cp_bank_misses_full``
     - Miss tracker (128 MSHRs)
   * - Requests that find every MSHR of their bank busy get freed MSHRs
       oldest first, and no miss of the bank accepted after a waiting
       request reaches the host before it
     - ``park_oldest_first``, ``park_under_traffic``
     - ``cp_bank_misses_full``
     - Miss tracker (128 MSHRs)
   * - Invariant: the device holds E or M only after the matching GO
     - ``random``, ``race_random``, ``snoop_at_go``, ``snoop_table``
       (reference model and host agent check every grant)
     - ``cp_go_e``, ``cp_go_m``, ``cp_snpinv_after_data``
     - Invariant
   * - Invariant: every dirty line reaches the host exactly once
     - ``evictions``, ``snoop_evict_race``, ``race_random``,
       ``reconfig_random``, ``reconf_random`` (end checks after a whole-space
       flush)
     - ``cp_req_dirtyevict``, ``cp_snpinv_rspfwdm``, ``cp_dm_write``,
       ``cp_range_dirty_evict``, ``cp_flip_dm_write``
     - Invariant

Speculation and squash
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - Speculative delivery on every port, then commit at GO
     - ``merge_ports``, ``hit_pending_go``, ``random``
     - ``cp_spec_delivery_p0`` to ``cp_spec_delivery_p3``,
       ``cp_spec_commit``
     - Speculative read path
   * - Squash on late invalidation
     - ``hit_pending_go``, ``snpinv_before_go``, ``race_random``
     - ``cp_spec_squash``, ``cp_poison_after_spec``
     - Speculative read path
   * - A squash covers merged deliveries on other ports
     - ``snoop_at_go``, ``retry_after_spec``, ``merge_offsets``,
       ``measure_squash_replay_hot``
     - ``cp_squash_two_ports``
     - Speculative read path
   * - A hit on a line still awaiting GO is speculative
     - ``hit_pending_go``, ``spec_hit_poisoned``
     - ``cp_spec_after_data_before_go`` (port view: a read accepted after
       the data and before GO and delivered speculatively)
     - Speculative read path
   * - Same-line merging across ports, up to 4 requests, a fifth waits
     - ``merge_ports``, ``merge_offsets``, ``spec_ids_exhausted``,
       ``measure_merged_first_beat``
     - ``cp_merge_two_ports``, ``cp_merge_four``, ``cp_merge_over_limit``
     - Miss tracker
   * - Corner case: a merged request whose first requester has already
       committed
     - ``merged_first_committed``, ``merge_ports``, ``merge_offsets``
     - ``cp_merged_first_committed`` (port view: read of another port
       accepted before GO and delivered after the first requester's commit),
       ``cp_read_after_first_commit`` (read of another port accepted within
       16 cycles after that commit), ``cp_merge_after_go_before_data``
     - Corner case
   * - GO-Retry after speculative deliveries
     - ``retry_after_spec``, ``retry_repeat``, ``hit_pending_go``
     - ``cp_retry_after_spec``
     - Speculative read path
   * - Speculation IDs of a port used up, and the per-miss limit of 4
     - ``spec_ids_exhausted``
     - ``cp_spec_ids_full`` (64 IDs out on one port),
       ``cp_spec_per_miss_limit``
     - Speculation tracker
   * - A squash and a commit of one port ready together, squash first
     - ``spec_event_order``, ``race_random``
     - ``cp_squash_then_commit_p0`` to ``cp_squash_then_commit_p3``
     - Speculative read path
   * - Invariant: no committed read returns data that a snoop invalidated
       before its GO
     - ``snpinv_before_go``, ``spec_hit_poisoned``, ``merge_offsets``,
       ``race_random`` (the lookup engines check every committed value
       against the reference model)
     - ``cp_snpinv_after_data``, ``cp_spec_squash``
     - Invariant

Snoop races
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - Corner case: SnpInv in the same cycle as GO
     - ``snpinv_same_cycle_go``, ``snoop_at_go``
     - ``cp_snpinv_same_cycle_go``, ``cp_snoop_same_cycle_go``
     - Corner case
   * - SnpInv between data and GO poisons the miss, which is resent
     - ``snpinv_before_go``, ``write_miss_poison``, ``race_random``
     - ``cp_snpinv_after_data``, ``cp_poison_resend``
     - Host coherence port
   * - SnpInv before any data of the miss
     - ``snpinv_before_go``, ``write_miss_poison``, ``snoop_around_go_data``
     - ``cp_snpinv_before_data``
     - Host coherence port
   * - SnpInv in the same cycle as the data, before GO
     - ``snpinv_same_cycle_data``, ``random``, ``race_random``
     - ``cp_snpinv_same_cycle_data``
     - Host coherence port
   * - A poisoned GO-E or GO-M returns the line with CleanEvict before the
       resend
     - ``snoop_around_go_data``, ``snoop_wbb_stalled``
     - ``cp_poison_cleanevict``
     - Host coherence port
   * - SnpInv on an ownership request (RdOwn, RdOwnNoData) in flight
     - ``snoop_table``, ``write_miss_poison``, ``snpinv_before_go``
     - ``cp_snpinv_upgrade``
     - Host coherence port
   * - SnpData or SnpCur on a request in flight changes nothing
     - ``snoop_table``
     - ``cp_snoop_pending_keep``
     - Host coherence port
   * - Snoop after GO and before the data (waits for the install)
     - ``snoop_around_go_data``
     - ``cp_snoop_after_go_before_data``
     - Host coherence port
   * - A request of a snooped line that waited to be presented goes out only
       after the snoop's response
     - ``snoop_interlock``, ``snoop_evict_race``
     - ``cp_request_after_snoop`` (port view: presented within 64 cycles
       after the response of a snoop accepted while its lane was blocked)
     - Host coherence port
   * - Snoop to a line whose request is presented and not yet accepted
     - ``snoop_presented_request``
     - ``cp_snoop_presented_request``
     - Host coherence port
   * - A read of a line whose evict was held on the evict lane waits for
       the evict
     - ``snoop_evict_race``, ``race_random``
     - ``cp_read_after_held_evict``
     - Host coherence port
   * - GO-Retry resends the same tag, repeatedly
     - ``retry_repeat``, ``retry_after_spec``, ``model_c2``
     - ``cp_retry_resend``, ``cp_retry_twice``
     - Miss tracker
   * - Snoop to a line whose DirtyEvict or CleanEvict is presented and not
       yet accepted
     - ``snoop_evict_race``, ``snoop_wbb_stalled``, ``model_c4``
     - ``cp_snoop_presented_dirty_evict``,
       ``cp_snoop_presented_clean_evict``
     - Corner case (writeback buffer)
   * - Corner case: a snoop hitting a line in the writeback buffer that is
       not yet presented
     - ``snoop_wbb_stalled``, ``snoop_evict_race``, ``snoop_table``
     - ``cp_snoop_behind_stalled_evict`` (port view: snoop of a line the
       device owns while another evict of its bank is stalled)
     - Corner case
   * - Two snoops to one line in flight
     - ``snoop_table``
     - ``cp_two_snoops_same_line``
     - Host coherence port

Bias flips
----------

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - Host-to-device flip takes ownership of every line of the region
     - ``flip_to_device``, ``reconfig_random``, ``reconf_random``
     - ``cp_flip_to_device``, ``cp_flip_walk_rdownnodata``
     - Safe reconfiguration (bias flips)
   * - Device-to-host flip writes dirty lines back and holds hits
     - ``flip_to_host``, ``reconfig_random``, ``reconf_random``
     - ``cp_flip_to_host``, ``cp_flip_dm_write``
     - Safe reconfiguration (bias flips)
   * - Corner case: a bias flip with MSHRs to that region outstanding
     - ``flip_to_device`` (host to device), ``reconfig_random`` and
       ``reconf_random`` (both directions)
     - ``cp_flip_to_device_misses_outstanding``,
       ``cp_flip_to_host_misses_outstanding``,
       ``cp_flip_port_requests_outstanding``
     - Corner case
   * - A flip to the bias the region already has ends at once
     - ``regs_all``, ``reconf_random``
     - ``cp_flip_no_change``
     - Safe reconfiguration (bias flips)
   * - Requests to the flipping region and to other regions during a flip
     - ``flip_to_device``, ``flip_to_host``, ``reconf_case_1``,
       ``flip_region_traffic`` (one request in eight to the region on every
       port, through flips in both directions)
     - ``cp_flip_region_traffic``, ``cp_flip_other_traffic``
     - Safe reconfiguration (bias flips)
   * - A request into a device-to-host flip waits only for its own line. A
       line the bank does not hold goes to the host at once. A device-bias
       copy is flushed first (a clean one invalidated, a dirty one written
       to device memory before the host request), and a line with a miss or
       a writeback entry waits for it. Each test prints the wait of every
       such request and fails it past 2,000 cycles.
     - ``flip_req_absent``, ``flip_req_clean``, ``flip_req_dirty``,
       ``flip_req_victim`` (the line leaves as a victim just before its
       request), ``flip_req_dm_fill``, ``flip_req_wbb``
     - ``cp_flip_region_traffic``, ``cp_flip_dm_write``,
       ``cp_flip_to_host_misses_outstanding``
     - Safe reconfiguration (bias flips)
   * - The walk of a device-to-host flip leaves alone the host-bias lines
       filled during the flip. They stay cached with no message, and a dirty
       one later leaves with DirtyEvict.
     - ``flip_hostbias_walked``
     - ``cp_flip_to_host``
     - Safe reconfiguration (bias flips)
   * - Requests in the snapshot and drain phases of a device-to-host flip,
       and one accepted on nearly every cycle around its end
     - ``flip_req_phases``
     - ``cp_flip_region_traffic``, ``cp_flip_to_host_misses_outstanding``
     - Safe reconfiguration (bias flips)
   * - A device-to-host flip with traffic into its region ends, and a commit
       right after it is accepted
     - ``flip_commit_after_traffic``, ``flip_region_traffic``
     - ``cp_flip_region_traffic``
     - Safe reconfiguration (bias flips)
   * - A snoop response held through a host-to-device flip. The flip must
       not end before the host has accepted the RspFwdM of a line of the
       region, and the line then reads its written value.
     - ``flip_snoop_held`` (SnpCur and SnpData held until the walk has gone
       quiet, SnpCur held 1,000 cycles past the line)
     - ``cp_snpcur_rspfwdm``, ``cp_snpdata_rspfwdm``, ``cp_snprsp_stalled``
     - Safe reconfiguration (bias flips)
   * - A walk upgrade of an S line granted GO-M is installed device-bias E.
       While the region flips, the host snoops only lines whose request it
       has not ordered (SnpInv, SnpData and SnpCur, each before its miss's
       GO), and lines of HOST regions. The line reads its S value after the
       flip and leaves without a write or a message on a flip back to host.
     - ``flip_walk_upgrade_go_m``, ``reconf_random``
     - ``cp_flip_walk_rdownnodata``
     - Safe reconfiguration (bias flips)
   * - Evict lane stalled during a flip
     - ``flip_to_device``
     - ``cp_flip_evict_stalled``
     - Safe reconfiguration
   * - Device-memory write errors during a flip
     - ``flip_dm_write_error``
     - ``cp_op_dm_write_error``, ``cp_dm_write_retry``, ``cp_err_dm_write``
     - Safe reconfiguration
   * - Requests to device-bias regions never reach the host request channel
     - ``device_bias``, ``flip_to_device``, ``reconf_random`` (assertions
       of the testbench)
     - ``cp_dm_read``, ``cp_dm_write``
     - Safe reconfiguration (bias flips)

Way masks
---------

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - Way-mask commit with fills outstanding
     - ``way_mask_change``, ``reconfig_random``
     - ``cp_way_mask_commit``, ``cp_way_mask_commit_fill_outstanding``
     - Safe reconfiguration (way masks)
   * - Corner case: a way mask shrinking under a pending fill into a
       removed way
     - ``way_mask_change``
     - ``cp_way_mask_shrink_fill_outstanding``
     - Corner case
   * - One-way partitions
     - ``way_mask_change``, ``regs_all``, ``snoop_wbb_stalled``
     - ``cp_way_mask_one_way``
     - Safe reconfiguration (way masks)
   * - Partition change with requests in flight
     - ``way_mask_change``, ``regs_all``, ``reconfig_random``
     - ``cp_part_commit_traffic``
     - Safe reconfiguration (way masks)

Range operations
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - Range flush and invalidate under traffic
     - ``range_flush``, ``range_invalidate``, ``reconfig_random``
     - ``cp_range_flush``, ``cp_range_invalidate``,
       ``cp_range_dirty_evict``, ``cp_range_dm_write``
     - Safe reconfiguration (range flush and invalidate)
   * - A range operation ends within its bound while traffic keeps missing
       and evicting in its range, and a later commit is accepted
     - ``range_invalidate_traffic``, ``range_flush_traffic``,
       ``range_flush_write_traffic``
     - ``cp_range_flush``, ``cp_range_invalidate``, ``cp_range_dirty_evict``
     - Safe reconfiguration (range flush and invalidate)
   * - Range operation with misses to the range outstanding
     - ``range_flush``, ``range_invalidate``
     - ``cp_range_misses_outstanding``
     - Safe reconfiguration
   * - One-line and whole-space ranges
     - ``range_flush``, ``range_invalidate``, ``regs_all``
     - ``cp_range_one_line``, ``cp_range_whole_space``
     - Safe reconfiguration
   * - A range operation with nothing to do (``RANGE_CMD.OP`` 0 or 3)
     - ``range_nothing``
     - ``cp_range_nothing``
     - Safe reconfiguration

Registers and commit
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - Shadow registers applied at one commit point
     - ``regs_all``, ``way_mask_change``
     - ``cp_commit``
     - Safe reconfiguration (commit)
   * - Every refusal of a commit
     - ``regs_all``, ``reset_mid_traffic``, ``protocol_errors``,
       ``reconf_random``
     - ``cp_commit_refused_walk``, ``cp_commit_refused_busy``,
       ``cp_commit_refused_zero_mask``, ``cp_commit_refused_both_start``,
       ``cp_commit_refused_hdm``, ``cp_err_refused``
     - Registers
   * - Error flags and the interrupt
     - ``dmem_errors``, ``protocol_errors``, ``flip_dm_write_error``,
       ``regs_all``
     - ``cp_err_protocol``, ``cp_err_dm_read``, ``cp_err_dm_write``,
       ``cp_irq``
     - Registers
   * - Counters, clear, byte strobes, addresses outside the map
     - ``regs_all``
     - ``cp_counter_clear``, ``cp_counter_read_nonzero``,
       ``cp_apb_partial_strobe``, ``cp_apb_slverr``
     - Registers (counters)

Lookup ports and device memory
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - AR, AW, W, R and B back-pressure on each port
     - ``device_bias``, ``random``, ``race_random``, the measurements
     - ``cp_ar_stalled_p0`` to ``_p3``, ``cp_aw_stalled_p*``,
       ``cp_w_stalled_p*``, ``cp_r_stalled_p*``, ``cp_b_stalled_p*``
     - Port front end
   * - A port with all 64 response slots in use
     - ``measure_miss_bw_clean``, ``measure_miss_bw_dirty``,
       ``way_mask_change``, ``random``
     - ``cp_slots_full``
     - Port front end
   * - INCR and WRAP bursts, a burst across 4 KiB, unsupported bursts
     - ``read_hit_miss``, ``merge_ports``, ``unsupported_bursts``,
       ``random``
     - ``cp_burst_incr_long``, ``cp_burst_wrap``, ``cp_burst_4k_cross``,
       ``cp_burst_unsupported``, ``cp_rresp_slverr``, ``cp_bresp_slverr``
     - Port front end
   * - R beats of different IDs interleaved
     - ``random``, ``read_hit_miss``
     - ``cp_r_interleave``
     - Port front end
   * - Full-line and partial writes on each port
     - ``writes``, ``random``
     - ``cp_full_write_p*``, ``cp_partial_write_p*``
     - Port front end
   * - Device-memory reads and writes, read and write errors, retries
     - ``device_bias``, ``dmem_errors``, ``flip_dm_write_error``
     - ``cp_dm_read``, ``cp_dm_write``, ``cp_dm_read_error``,
       ``cp_dm_write_error``, ``cp_dm_write_retry``
     - Data array and eviction path
   * - A miss to a line just written to device memory reads it after the
       write response
     - ``random``, ``reset_mid_traffic``, ``reconfig_random``
     - ``cp_dm_read_after_write`` (port view: read within 64 cycles after
       the write response)
     - Data array and eviction path
   * - Back-pressure on every device-memory channel
     - ``device_bias``, ``random``, ``reset_mid_traffic``,
       ``reconfig_random``, ``dm_r_stalled`` (read data released in bursts
       into bank 0 while all four ports keep bank 0 busy with hits and
       fills)
     - ``cp_dm_ar_stalled``, ``cp_dm_aw_stalled``, ``cp_dm_w_stalled``,
       ``cp_dm_r_stalled``. The block never stalls the B
       channel, so an
       assertion of the testbench (``a_dm_bready``) checks ``o_dm_bready``
       in every test instead of a cover point.
     - Data array and eviction path

Way reservations and bank slots
-------------------------------

A miss reserves its victim way until its fill installs or its MSHR frees,
and fills, snoops, walk ops and port requests share the tag pipeline's slots
of a bank. These tests check both at the ports. A reservation that ended too
early would let a fill overwrite a valid line, which the reference model sees
as a lost or stale value and as a dirty line that never reached the host.

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - Misses that free and reallocate MSHRs in two or three sets of one
       bank, with reads, partial and full writes, host-bias and device-bias
       lines, GO 1 to 15 cycles after the request, data-to-GO gaps of up to
       8 cycles, a few GO-Retry and gap snoops, device-memory read errors,
       and way masks of one to three overlapping ways per port, changed
       twice under traffic. The test prints how many requests reached the
       host within 16 cycles of an attempt end in their set, and fails when
       none did. Every dirty line is snooped home at the end.
     - ``rsv_reuse_set``
     - ``cp_req_dirtyevict``, ``cp_way_mask_commit_fill_outstanding``,
       ``cp_way_mask_shrink_fill_outstanding``, ``cp_dm_read_error``
     - Two misses choosing victims in one set; way-mask commit and a
       pending fill
   * - A miss in a set whose invalid ways are reserved by pending fills and
       whose other ways are dirty takes a dirty way at once. The fills are
       held for 2,000 cycles, the later misses are answered within 48
       cycles, and each later miss must end within 112 cycles of its AR or
       AW handshake (``RSV_LATER_BOUND``). The test prints the wait of every
       later miss, split into the time to its request, its attempt and its
       completion, and checks that each later miss moved exactly one line
       out and that no held line was evicted. Four rounds use the full 16
       ways, 6 ways and 4 ways of a mask, with reads and writes held.
     - ``rsv_dirty_wait`` (design review DR-17)
     - ``cp_req_dirtyevict``
     - Two misses choosing victims in one set
   * - Per bank, host fills released on consecutive cycles, snoops
       (SnpInv, SnpData, SnpCur) to M, E and S lines and to lines whose
       fill is pending, device-memory fills released together, and reads
       and writes of all four ports to the same bank, with back-pressure on
       R, B, the host lanes, snoop responses and device memory. Four rounds
       run under a range flush and the last under a device-to-host flip of
       the device-bias region, so walk ops and demand flushes take slots
       too. The
       test prints, per round, the cycles in which a fill, a snoop, a
       device-memory beat and a port request of the bank fell within three
       cycles, and fails when fewer than half the rounds had one.
     - ``bank_slot_race``
     - ``cp_snp_inv``, ``cp_snp_data``, ``cp_snp_cur``,
       ``cp_snpinv_upgrade``, ``cp_snoop_pending_keep``, ``cp_dm_read``,
       ``cp_range_flush``, ``cp_flip_to_host_misses_outstanding``
     - Host coherence port (snoop order); fills, snoops and walk ops ahead
       of port requests

Reset
-----

The block has one clock and one reset, so "each reset" is ``i_rst_n``
applied in each kind of activity.

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - Reset in mid-traffic on the lookup ports, the host port and device
       memory
     - ``reset_mid_traffic`` (seeds 1 and 2)
     - ``cp_reset_port_traffic``, ``cp_reset_host_traffic``,
       ``cp_reset_snoops``, ``cp_reset_dm_traffic``
     - Reset
   * - Reset while a flip or range operation runs
     - ``reset_operation``
     - ``cp_reset_operation``
     - Reset
   * - Reset during the reset walk
     - ``reset_during_walk``
     - ``cp_reset_during_walk``
     - Reset
   * - An access in the first cycle after reset, accepted when the walk ends
     - ``reset_mid_traffic``, ``reset_operation``, ``reset_during_walk``
     - ``cp_ar_first_cycle``, ``cp_aw_first_cycle``,
       ``cp_ar_first_cycle_accepted``, ``cp_snoop_first_cycle``,
       ``cp_apb_first_cycle``
     - Reset
   * - Snoops during the walk are answered RspI, commits are refused
     - ``reset_mid_traffic``, ``regs_all``, ``reset_during_walk``
     - ``cp_snoop_walk_rspi``, ``cp_commit_refused_walk``
     - Reset

Targets
-------

The measurement tests print ``MEASURE`` lines that the test script collects,
and each fails when its figure misses its target.

.. list-table::
   :header-rows: 1
   :widths: 30 22 28 20

   * - Feature or case
     - Tests
     - Cover points
     - Requirement
   * - At least 2.6 lines per cycle on uniform random hits from four ports
     - ``measure_hit_throughput``
     - ``cp_r_all_ports``
     - Target
   * - Hit data within 6 cycles of acceptance, first miss beat within 4
       cycles of the data
     - ``measure_hit_latency``, ``measure_miss_first_beat``,
       ``measure_merged_first_beat``
     - ``cp_spec_delivery_p0``
     - Throughput and latency
   * - At least 18 GB/s of misses with a 400 ns host latency
     - ``measure_miss_bw_clean``, ``measure_miss_bw_dirty``
     - ``cp_reads_open_128``
     - Target
   * - Squash to replay under 10 cycles
     - ``measure_squash_replay_hot``, ``hit_pending_go``
     - ``cp_squash_two_ports``
     - Target
   * - Throughput to other regions drops by at most 10 % during a flip
     - ``measure_flip_impact_to_device``, ``measure_flip_impact_to_host``,
       ``flip_region_traffic`` (with one request in eight to the flipping
       region), ``flip_region_traffic_dirty`` (the same with every line
       the ports use in the region dirty before the device-to-host flip,
       and device-memory writes answered after 50 cycles)
     - ``cp_flip_other_traffic``
     - Target

Results
-------

The whole test list was run in the four-state simulator with the cover
module in place (``JOBS=3 dv/run_tests.sh sim``). All 82 runs passed, and
all 173 cover points (per-port points counted once per port) were hit.
``cp_snpinv_same_cycle_data`` is also hit by ``random``, ``race_random``,
``reset_mid_traffic`` and the reconfiguration tests, whose host agent now
places gap snoops in the cycle of the data too.

The six new tests were also run in the Verilator model (``JOBS=2
dv/run_tests.sh verilator`` with their names), whose C++ was compiled without
optimisation for this run. All six passed and hit the same five cover points.

The host agent keeps to the host rules for flipping regions. It drops a host
core or gap snoop to a line of a region that is not HOST, and refuses a test
snoop to a line of a TO_DEVICE or TO_HOST region, unless the line has an open
request whose GO waits for the snoop. The reference model reports any other
snoop of a flipping region that is accepted more than 256 cycles after the
flip's commit, and it installs a walk upgrade in E whatever its GO.
``reconf_case_1`` therefore checks that its host core read sends no snoop.
With these changes the whole list (85 runs, ``flip_walk_upgrade_go_m`` and
``dm_r_stalled`` included) passed in the four-state simulator
(``JOBS=2 dv/run_tests.sh sim``, run in two parts), among them
``reconf_random`` seeds 1 to 6 and ``reconfig_random`` seeds 1 and 2.
``dm_r_stalled`` hit ``cp_dm_r_stalled`` in 197 cycles of seed 1.
``flip_walk_upgrade_go_m``, ``dm_r_stalled`` and ``reconf_case_1`` also
passed in the Verilator model (``JOBS=2 dv/run_tests.sh verilator`` with
their names), where ``dm_r_stalled`` hit ``cp_dm_r_stalled`` in 195 cycles,
and so did ``reconf_random`` seeds 3 and 6. The rest of the list was not run
in Verilator with these changes.

``flip_region_traffic`` sends one request in eight to the flipping region
from every port and measures the hit rate to other regions as
``measure_flip_impact_to_device`` and ``measure_flip_impact_to_host`` do.
Each port of the test keeps at most 32 requests in flight, and the requests
to the flipping region count among them. ``flip_region_traffic_dirty`` runs
the same mix with every line that the ports use in the region written dirty
before the device-to-host flip, and with device-memory writes answered after
50 cycles. The figures below were measured by ``make test`` in the
four-state simulator, seed 1, after requests into a device-to-host flip
began to wait only for their own line. The drop during a device-to-host
flip misses the 10 % target in both tests.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Hit rate to other regions
     - ``flip_region_traffic``
     - ``flip_region_traffic_dirty``
   * - Before the host-to-device flip
     - 3.10 lines/cycle
     - 3.10 lines/cycle
   * - During it
     - 3.24 lines/cycle (4.5 % more)
     - 3.24 lines/cycle (4.5 % more)
   * - Before the device-to-host flip
     - 3.27 lines/cycle
     - 3.29 lines/cycle
   * - During it
     - 2.59 lines/cycle (20.6 % drop)
     - 2.49 lines/cycle (24.3 % drop)

The requests into a device-to-host flip are checked by ``flip_req_absent``,
``flip_req_clean``, ``flip_req_dirty``, ``flip_req_victim``,
``flip_req_dm_fill``, ``flip_req_wbb``, ``flip_hostbias_walked`` and
``flip_req_phases``. Each of them prints, for every request it sends into
the region, the cycles from AR or AW acceptance to the first R beat or the
B, and when the line went to the host. A wait past 2,000 cycles
(``FLIP_WAIT_BOUND``) fails the test, so a hang is caught before the
watchdog. Their lines lie in one set whose walk writes back 12 dirty lines
with device-memory writes answered after 250 cycles or more, so a request
that waited for the walk of its set, rather than for its own line, would
wait about 3,000 cycles. ``flip_hostbias_walked`` reads the set's last
write-back once the flip has ended and checks that it came after the
host-bias fills. The longest waits measured (``make test``, four-state
simulator, seed 1) were 43 cycles for absent lines, 35 for a clean
device-bias copy, 306 for a dirty one, 279 for a line that left as a victim,
215 behind a device-memory fill, 461 behind a writeback entry and 538 in
``flip_req_phases``. ``flip_commit_after_traffic`` checks that the flip ends
with traffic into its region and that a commit right after it is accepted.
All of them pass, and the whole list of 95 runs passed in the four-state
simulator (``dv/run_tests.sh sim``). The Verilator runs of the whole list
are those of ``make test``.

``cp_dm_b_stalled`` was dropped. The block keeps ``o_dm_bready`` at 1 from the
second cycle after reset on, as the interface specification now states, and
the assertions ``a_dm_bready`` and ``a_dm_bready_first_cycle`` of the
testbench check that in every test.

``range_nothing`` reads ``STATUS.BUSY`` as 1 on the first access after the
COMMIT write of a range command with ``RANGE_CMD.OP`` 0 or 3, and reads
``IRQ_STATUS.OP_DONE`` as 1 and ``BUSY`` as 0 from the next access on. The
test checks this as the interface specification gives it for every
operation: ``BUSY`` is 1 from the first access after the COMMIT write until
the operation ends.

The way reservation and bank slot tests passed with their list seeds in both
simulators (``dv/run_tests.sh sim`` and ``dv/run_tests.sh verilator`` with
their names). In the four-state simulator they also passed with seeds 2 to
11 of ``rsv_reuse_set``, 2 to 4 of ``rsv_dirty_wait`` and 2, 3, 5 and 6 of
``bank_slot_race``, and in Verilator with seeds 2 and 3 of ``rsv_reuse_set``
and 2 of ``bank_slot_race``. On an unloaded machine they take about 8, 12
and 15 seconds in the four-state simulator. In ``rsv_dirty_wait``, seed 1,
the longest waits of the later misses in its four rounds were 91, 72, 90 and
44 cycles, against the bound of 112. Writes wait longest: 16 to 30 cycles
pass between their AW handshake and the host request, which covers the W
beat, and about 20 between the attempt end and the B. In ``rsv_reuse_set``,
seed 1, 360 of the 804 host requests of the bank came within 16 cycles of an
attempt end in their set, 24 of them on the host tag of that attempt.
With the three tests in the list, the whole list of 103 runs passed in the
four-state simulator (``JOBS=2 dv/run_tests.sh sim``). The rest of the list
was not run in Verilator with them.
