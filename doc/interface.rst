Rosella-DCOH interface
======================

Rosella-DCOH is a 1 MiB coherent device cache. It serves four 512-bit AXI4
lookup ports, keeps the lines it caches coherent with the host through a
message-level host coherence port, fetches and writes back device-biased lines
through an AXI4 master port to device memory, and is configured through APB4
registers. The whole block runs on one clock, ``i_clk`` (575 MHz in ASAP7),
with one synchronous active-low reset, ``i_rst_n``.

This document specifies what you see at the ports and registers. It is
written so that you can verify the block from it without reading the RTL.

Geometry and addresses
----------------------

A line is 64 bytes, so one 512-bit beat carries one line. Physical addresses
are 52 bits. Message and device-memory addresses that carry a line address
hold byte address bits [51:6].

The cache has 4 banks of 256 sets of 16 ways (1 MiB). The address is split as
follows.

============  =========  ==============================================
Field         Bits       Use
============  =========  ==============================================
line offset   [5:0]      ignored by the cache (whole lines)
bank          [7:6]      lines interleave across the four banks
set           [15:8]     256 sets per bank
tag           [51:16]    36 bits
region        [51:21]    2 MiB ownership regions
============  =========  ==============================================

Ports
-----

Parameter ``AXI_ID_W`` (default 8) sets the ID width of the lookup ports.
Signals marked [P] are packed arrays with one element per lookup port
(``[NUM_PORTS-1:0]``, four ports). Every port is sampled and driven on the
rising edge of ``i_clk``.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  ===  =====  ===========================================
Signal         Dir  Width  Description
=============  ===  =====  ===========================================
i_clk          in   1      clock
i_rst_n        in   1      synchronous reset, active low
o_irq          out  1      level interrupt
=============  ===  =====  ===========================================

Lookup port signals
~~~~~~~~~~~~~~~~~~~

==============  ===  ================  ========================================
Signal          Dir  Width             Description
==============  ===  ================  ========================================
i_axi_arvalid   in   [P]               read address valid
o_axi_arready   out  [P]               read address ready
i_axi_arid      in   [P][AXI_ID_W]     read ID
i_axi_araddr    in   [P][52]           byte address
i_axi_arlen     in   [P][8]            beats minus one
i_axi_arsize    in   [P][3]            must be 6 (64 bytes)
i_axi_arburst   in   [P][2]            0 FIXED, 1 INCR, 2 WRAP
o_axi_rvalid    out  [P]               read data valid
i_axi_rready    in   [P]               read data ready
o_axi_rid       out  [P][AXI_ID_W]     read ID
o_axi_rdata     out  [P][512]          one line
o_axi_rresp     out  [P][2]            0 OKAY, 2 SLVERR
o_axi_rlast     out  [P]               last beat of the burst
o_axi_ruser     out  [P][7]            {speculative, spec_id[5:0]}
i_axi_awvalid   in   [P]               write address valid
o_axi_awready   out  [P]               write address ready
i_axi_awid      in   [P][AXI_ID_W]     write ID
i_axi_awaddr    in   [P][52]           byte address
i_axi_awlen     in   [P][8]            beats minus one
i_axi_awsize    in   [P][3]            must be 6 (64 bytes)
i_axi_awburst   in   [P][2]            0 FIXED, 1 INCR, 2 WRAP
i_axi_wvalid    in   [P]               write data valid
o_axi_wready    out  [P]               write data ready
i_axi_wdata     in   [P][512]          one line
i_axi_wstrb     in   [P][64]           byte enables
i_axi_wlast     in   [P]               last beat of the burst
o_axi_bvalid    out  [P]               write response valid
i_axi_bready    in   [P]               write response ready
o_axi_bid       out  [P][AXI_ID_W]     write ID
o_axi_bresp     out  [P][2]            0 OKAY, 2 SLVERR
==============  ===  ================  ========================================

Sideband signals
~~~~~~~~~~~~~~~~

==============  ===  =========  ==============================================
Signal          Dir  Width      Description
==============  ===  =========  ==============================================
o_spec_valid    out  [P]        one event this cycle
o_spec_squash   out  [P]        1 squash, 0 commit
o_spec_id       out  [P][6]     speculation ID the event applies to
==============  ===  =========  ==============================================

Host port signals
~~~~~~~~~~~~~~~~~

================  ===  =====  ===================================================
Signal            Dir  Width  Description
================  ===  =====  ===================================================
o_req_rd_valid    out  1      read lane valid
i_req_rd_ready    in   1      read lane ready
o_req_rd_opcode   out  2      0 RdShared, 1 RdOwn, 2 RdOwnNoData
o_req_rd_addr     out  46     line address
o_req_rd_tag      out  8      host tag
o_req_ev_valid    out  1      evict lane valid
i_req_ev_ready    in   1      evict lane ready
o_req_ev_opcode   out  1      0 DirtyEvict, 1 CleanEvict
o_req_ev_addr     out  46     line address
o_req_ev_data     out  512    DirtyEvict data
i_rsp_go_valid    in   1      GO lane valid
i_rsp_go_tag      in   8      host tag
i_rsp_go_kind     in   2      0 GO-S, 1 GO-E, 2 GO-M, 3 GO-Retry
i_rsp_data_valid  in   1      data lane valid
i_rsp_data_tag    in   8      host tag
i_rsp_data        in   512    line data
o_rsp_ready       out  1      host response ready for both lanes
i_snp_valid       in   1      snoop valid
o_snp_ready       out  1      snoop ready
i_snp_opcode      in   2      0 SnpInv, 1 SnpData, 2 SnpCur
i_snp_addr        in   46     line address
i_snp_id          in   8      snoop ID
o_snprsp_valid    out  1      snoop response valid
i_snprsp_ready    in   1      snoop response ready
o_snprsp_opcode   out  2      0 RspI, 1 RspS, 2 RspFwdM
o_snprsp_id       out  8      ID of the snoop answered
o_snprsp_data     out  512    RspFwdM data
================  ===  =====  ===================================================

Device-memory signals
~~~~~~~~~~~~~~~~~~~~~

==============  ===  =====  ==============================================
Signal          Dir  Width  Description
==============  ===  =====  ==============================================
o_dm_arvalid    out  1      read address valid
i_dm_arready    in   1      read address ready
o_dm_arid       out  7      read ID
o_dm_araddr     out  52     line-aligned byte address
o_dm_arlen      out  8      always 0
o_dm_arsize     out  3      always 6
o_dm_arburst    out  2      always 1 (INCR)
i_dm_rvalid     in   1      read data valid
o_dm_rready     out  1      read data ready
i_dm_rid        in   7      read ID
i_dm_rdata      in   512    line data
i_dm_rresp      in   2      read response
i_dm_rlast      in   1      last beat (every beat is last)
o_dm_awvalid    out  1      write address valid
i_dm_awready    in   1      write address ready
o_dm_awid       out  7      write ID
o_dm_awaddr     out  52     line-aligned byte address
o_dm_awlen      out  8      always 0
o_dm_awsize     out  3      always 6
o_dm_awburst    out  2      always 1 (INCR)
o_dm_wvalid     out  1      write data valid
i_dm_wready     in   1      write data ready
o_dm_wdata      out  512    line data
o_dm_wstrb      out  64     always all ones
o_dm_wlast      out  1      always 1
i_dm_bvalid     in   1      write response valid
o_dm_bready     out  1      write response ready
i_dm_bid        in   7      write ID
i_dm_bresp      in   2      write response
==============  ===  =====  ==============================================

APB signals
~~~~~~~~~~~

The APB clock is ``i_clk``.

===============  ===  =====  =======================================
Signal           Dir  Width  Description
===============  ===  =====  =======================================
i_apb_psel       in   1      select
i_apb_penable    in   1      access phase
i_apb_pwrite     in   1      write
i_apb_paddr      in   12     byte address
i_apb_pwdata     in   32     write data
i_apb_pstrb      in   4      write byte strobes
i_apb_pprot      in   3      ignored
o_apb_pready     out  1      1 in every access phase outside reset
o_apb_prdata     out  32     read data
o_apb_pslverr    out  1      1 for an address outside the map
===============  ===  =====  =======================================

Lookup ports
------------

Bursts
~~~~~~

Every beat carries one whole line, so ``AxSIZE`` must be 6 and the address
bits [5:0] are ignored. A burst of ``AxLEN + 1`` beats becomes that many line
requests. INCR bursts of 1 to 256 beats step by one line per beat. The block
does not check the 4 KiB boundary, so an INCR burst that crosses it is served
at the incremented addresses. WRAP bursts of 2, 4, 8 or 16 beats wrap within
the naturally aligned block of that many lines, starting at the given line.

A burst that is FIXED, has ``AxSIZE`` other than 6, or is WRAP with another
length is unsupported. It does not touch the cache and is answered SLVERR on
every R beat (with ``RLAST`` on the last) or on its B, and its W beats are
accepted and dropped. Unsupported bursts keep their place in the per-ID order.

Responses and order
~~~~~~~~~~~~~~~~~~~

R beats of one ID leave in the order of their ARs, and the beats of a burst in
burst order. B responses of one ID leave in the order of their AWs. Responses
of different IDs can leave in any order, and R beats of different IDs can
interleave. A B is returned once every line of its burst has completed.
Write data must follow the AXI4 rule that W beats come in AW order. AR and AW
can be held not ready while the port's 64 response slots are in use.

``RRESP`` is SLVERR on a beat whose line could not be read from device memory
(see `Device-memory port`_). ``BRESP`` is SLVERR when any line of the burst
failed in this way. Such a line of a write burst is not written. Every other
beat and response of a supported burst is OKAY.

Speculative delivery
~~~~~~~~~~~~~~~~~~~~

A read miss to host memory can be delivered before the host has ordered it
(before GO). Such a beat is speculative: ``RUSER[6]`` is 1 and ``RUSER[5:0]``
holds a speculation ID from the port's pool of 64. A non-speculative beat has
``RUSER`` equal to 0 and its data is final. A speculative beat is final only
when its ID is committed on the sideband, and it must be discarded and
reissued by the master when its ID is squashed. A beat delivered before GO
that leaves after GO, behind older responses of its ID, is still
speculative, and its commit follows its R handshake. A hit on a line that is still
awaiting GO is also speculative, except a read hit on an S line whose upgrade
(RdOwn or RdOwnNoData) is outstanding, which returns the S value and is final.
A read merged into a partial-line write miss (RdOwn) is delivered before GO
from the host data with the write bytes over it, and is speculative like any
other merged read. A read merged into a full-line write miss
(RdOwnNoData) has no host data to be delivered from, so it is delivered after
GO and is not speculative. Device-memory fills are final on arrival, so their beats are not
speculative.

A miss serves at most 4 requests from all ports together, the one that
allocated it included. A further
request to the line waits until the line is installed and is then looked up
again, so it hits. A port has at most 4 speculative deliveries outstanding
against the current attempt of one miss. A delivery of an attempt that was
discarded (by poison or GO-Retry) does not count, even while its squash is
still to be emitted. When the port has no free speculation ID, a speculative
delivery waits until an ID frees or GO arrives, and after GO it is delivered
non-speculatively.

Commit and squash sideband
~~~~~~~~~~~~~~~~~~~~~~~~~~

For every R beat with ``RUSER[6]`` set the block emits exactly one event on
its port's sideband, with ``o_spec_id`` equal to the beat's ID, in a cycle
after the beat's R handshake. ``o_spec_squash`` tells whether the data was
discarded (1) or is final (0). There is no ready: each port emits at most one
event per cycle, and the master must take it. The ID is free again after its
event and can appear on a later beat.

An ID is committed when GO for its miss arrives and the miss is not poisoned.
An ID is squashed when a SnpInv poisons its miss or the host answers GO-Retry.
A squash covers every delivery made from the discarded data, on every port,
including requests merged from other ports. When a port has a squash and a
commit ready in the same cycle, the squash is emitted first.

Latency
~~~~~~~

A read hit has ``RVALID`` no later than the 6th cycle after its AR handshake
(handshake in cycle 0) when the bank is free and no older response of the same
ID is pending. The first beat of the read that allocated a miss is valid no
later than the 4th cycle after the host data handshake. Reads merged into the
miss before its data are served after it from the fill buffer, one per bank
and cycle. With every R channel free, the n-th of them is valid no later than
the (7 + n)-th cycle after the data handshake. A master that reissues a squashed read in
the cycle after the squash has its AR accepted fewer than 10 cycles after the
poisoning SnpInv or GO-Retry handshake, or after the R beat if that is later.

Miss bandwidth
~~~~~~~~~~~~~~

The block sustains at least 18 GB/s of read misses to host memory when the
host answers every read-type request 400 ns after its request handshake. At
575 MHz that is 230 cycles, and 18 GB/s is 0.489 lines per cycle. Every
miss holds one of the 128 MSHRs, and its host tag, from its allocation until
its fill is done. At 0.489 lines per cycle each MSHR must therefore start a
new miss every 262 cycles, which leaves about 30 cycles per miss outside the
host's 230 for the allocation, the request, the fill and waiting for the
next miss.

The sustained rate is measured by the top-level tests
``measure_miss_bw_clean`` and ``measure_miss_bw_dirty`` as follows.

* The cache is first filled with 16,384 lines, in E for the clean test and
  in M for the dirty test. Every measured miss therefore replaces a valid
  victim, which leaves with CleanEvict (clean test) or DirtyEvict with its
  data (dirty test).
* Each port then issues 2,500 single-line reads to lines that are not
  cached, in random banks and sets, 10,000 misses in all. The masters keep
  R ready and issue each AR as soon as the port accepts it.
* The host accepts every request at once, and sends GO and the data of each
  request in the same cycle, 230 cycles after its request handshake. It sends
  no snoop and no GO-Retry.
* A read completes when its data is final, at its R beat or, for a
  speculative beat, at its commit. The bandwidth is the 8,000 reads
  completed between the 10th and the 90th percentile completion divided by
  the cycles between these two completions, at 64 bytes per line and
  575 MHz. This leaves out the ramp at the start and the drain at the end.

The tests also report two figures taken from the host port alone, over the
window between the 10th and the 90th percentile attempt end: the mean number
of read-type requests open on the read lane (handshake done, GO or data still
due), and the cycles from the end of an attempt to the next request
handshake that carries its host tag. The figures
below were measured by ``make test`` in the four-state simulator, seed 1.

===============================================  ============  ============
Figure                                           Clean         Dirty
===============================================  ============  ============
Sustained miss bandwidth (target 18 GB/s)        18.73 GB/s    18.77 GB/s
Whole run, ramp and drain included               18.27 GB/s    18.26 GB/s
Mean open read-lane requests                     117.7         117.8
Attempt end to reuse of its tag, mean            20.2 cycles   20.1 cycles
Attempt end to reuse of its tag, least           12 cycles     12 cycles
===============================================  ============  ============

Flip impact
~~~~~~~~~~~

The flip-impact budget allows the hit throughput to other regions to drop
by at most 10 % while a flip runs (see `Flips`_). The drop is measured by
the top-level tests ``measure_flip_impact_to_device`` and
``measure_flip_impact_to_host``, which send nothing into the flipping
region, and by ``flip_region_traffic`` and ``flip_region_traffic_dirty``,
which send one request in eight into it, as follows.

* 4,096 lines outside the device-memory window are first read into the
  cache, four in every set. Every request to another region is a
  single-line read of one of them, chosen uniformly at random, so it hits.
  The masters keep R ready.
* Each port keeps 32 requests issued and not yet completed, and issues the
  next as soon as it has fewer. In the region tests one request in eight,
  counted among the 32, goes to one of 512 region lines spaced 61 lines
  apart. About one in ten of these is a write, the rest are reads.
* In ``measure_flip_impact_to_device`` the region is HOST and the cache holds
  none of its lines. In ``measure_flip_impact_to_host`` the region is set to
  DEVICE directly and its first 4,096 lines are written whole before the
  flip, so the walk finds 4,096 dirty device-bias lines, four in every set.
  The region tests flip one region to DEVICE and then back to HOST with
  their traffic running, so at each commit the cache holds the region lines
  that this traffic has reached, host-bias at the host-to-device flip and
  device-bias at the device-to-host flip. ``flip_region_traffic_dirty``
  writes all 512 of them whole before that flip, so every one is dirty.
* ``WALK_QUOTA`` is 4. The host sends GO 2 to 4 cycles after each request
  handshake and the data up to one cycle before or after the GO, and no
  snoop or GO-Retry. Device memory answers a read 4 to 12 cycles after its
  address handshake and a write 4 to 12 cycles after its address and data,
  both 50 cycles in ``flip_region_traffic_dirty``.
* The rate is the R beats of other-region reads per cycle. The base rate is
  taken over 3,000 cycles that start 300 cycles into the full traffic and
  end just before the COMMIT write that starts the flip. The rate during
  the flip is taken from about 50 cycles after that write, over about 3,100
  cycles or until a read of ``STATUS``, made every 50 cycles, finds
  ``BUSY`` at 0. A longer flip runs on past this window. The drop is one
  minus the ratio of the two rates.

Host coherence port
-------------------

The host coherence port carries messages on four channels. Every channel
transfers on a valid and ready handshake, except the two host response lanes,
which share ``o_rsp_ready``. ``o_rsp_ready`` is 0 during reset and in the
first cycle after reset, and 1 in every later cycle, so host responses are
never back-pressured. While ``i_rst_n`` is low every ready and
valid driven by the block is 0.

Device requests
~~~~~~~~~~~~~~~

The device request channel has a read lane and an evict lane, which are
independent.

=============  ====  ==========================================================
Message        Lane  Sent when
=============  ====  ==========================================================
RdShared       read  read miss to a line the device does not hold
RdOwn          read  partial-line write to a line the device holds in S or not
                     at all
RdOwnNoData    read  full-line write to a line held in S or not at all, and
                     every line of a host-to-device flip not held in E or M
DirtyEvict     ev    a modified line leaves the cache (data carried)
CleanEvict     ev    an unmodified E line leaves the cache
=============  ====  ==========================================================

A read-type request carries a host tag, ``{1'b0, bank[1:0], mshr[4:0]}``,
which names the miss. The device never uses a tag with bit 7 set, and it
reuses a tag only after the previous attempt on it has ended. A resend after
poison or GO-Retry uses the same tag. Evicts carry no tag and get no
response: they are posted.

Host responses
~~~~~~~~~~~~~~

=========  =========================================================
Response   Meaning for the device
=========  =========================================================
GO-S       line is ordered and may be held in S
GO-E       line is ordered and may be held in E (in M for a write)
GO-M       line is ordered and held in M, and must be written back
           (ownership requests only)
GO-Retry   the attempt is dropped and is sent again
data       512-bit line data for a tag, final only at its GO
=========  =========================================================

GO and data for one tag come in either order, and a GO and a data message
can arrive in the same cycle on the two lanes. An attempt ends when its GO
and the data it expects have both arrived. RdShared accepts GO-S or GO-E.
RdOwn and RdOwnNoData accept GO-E or GO-M. RdShared and RdOwn expect one
data message, RdOwnNoData none.

Line states
~~~~~~~~~~~

The device holds a host-bias line in I, S, E or M, as the host has granted
it. The device holds E or M only after the matching GO. A read installs the
state its GO grants. A write installs M. A write hit on E changes the line
to M without a message. An S line can be dropped without a message. An E
line leaves with CleanEvict and an M line with DirtyEvict.

Snoops
~~~~~~

The host snoops with SnpInv (invalidate), SnpData (read, keeping a shared
copy) and SnpCur (read the current value, keeping state). Each snoop is
answered with the snoop's ID, and responses leave in the order their snoops
were accepted. Up to 8 snoops are in flight. Snoop IDs are only echoed and
need not be unique.

For a line in the tags the answer depends on its state.

=======  =====  ===========  ===========  ================
Snoop    I      S            E            M
=======  =====  ===========  ===========  ================
SnpInv   RspI   RspI, to I   RspI, to I   RspFwdM, to I
SnpData  RspI   RspS, S      RspS, to S   RspFwdM, to S
SnpCur   RspI   RspS, S      RspS, E      RspFwdM, to E
=======  =====  ===========  ===========  ================

The state after the comma is the line's new state.

RspFwdM carries the line's latest data. After RspFwdM the line is clean:
the host owns the dirty data.

A snoop that finds its line in the writeback buffer, with the evict not yet
presented on the evict lane, is answered from the entry as follows.

=======  ==============================  ===============================
Snoop    dirty entry (DirtyEvict)        clean E entry (CleanEvict)
=======  ==============================  ===============================
SnpInv   RspFwdM, evict cancelled        RspI, evict cancelled
SnpData  RspFwdM, evict cancelled        RspS, evict cancelled
SnpCur   RspFwdM, becomes CleanEvict     RspS, CleanEvict kept
=======  ==============================  ===============================

An evict counts as sent from the cycle it is presented, because valid cannot
drop before the handshake. A snoop that finds its line in an evict that is
presented but not yet accepted holds its response, and every later snoop
response with it, until the evict has been accepted. It then answers RspI,
and the host takes the data from the evict. A snoop that finds its line in a
writeback entry bound for device memory holds its response until that write
has its response, then answers RspI.

A snoop that finds an outstanding read-type request for its line (presented,
no GO yet) is answered as follows.

==================  =========================  ================================
Snoop               Request was an S upgrade   Line was not held
==================  =========================  ================================
SnpInv              RspI, S line invalidated,  RspI, miss poisoned
                    miss poisoned
SnpData or SnpCur   RspS, line stays S         RspI, no change
==================  =========================  ================================

A snoop that finds a miss whose GO has arrived but whose line is not yet
installed waits for the install and is then answered from the tags. A snoop
to a line of a DEVICE region answers RspI, changes nothing and sets the
protocol error flag. The state of the region decides, not the bias of the
line: in a TO_HOST or TO_DEVICE region a device-bias line is snooped as in a
HOST region.

Poison and resend
~~~~~~~~~~~~~~~~~

A poisoned miss discards its host data, squashes every ID delivered from it,
and takes no new merge until fresh data arrives. Its write data and byte
mask are kept. When the poisoned attempt has ended, its data is thrown away
whenever it comes and nothing is installed:

* After GO-S, the device resends the request.
* After GO-E or GO-M, the device owes CleanEvict for the line, which is
  snooped as a clean E entry of the writeback buffer (see `Snoops`_). The
  request is resent once the CleanEvict has been accepted or cancelled.

A poisoned miss never holds E or M, and a write waiting on it returns B only
after a later attempt installs the line.

GO-Retry
~~~~~~~~

Any data for an attempt that the host answers with GO-Retry arrives before the
GO-Retry or in the same cycle, and none follows it. GO-Retry ends the attempt
at once: the device discards the host data, squashes every ID delivered from
it, keeps any write data, and resends the request no earlier than 16 cycles
later.

Unexpected messages
~~~~~~~~~~~~~~~~~~~

A host message that the receiving miss does not expect is dropped and sets the
protocol error flag. This covers a GO or data for a tag with no outstanding
attempt or with bit 7 set, a second GO or second data for one attempt, GO-S
for RdOwn or RdOwnNoData, GO-M for RdShared, and data for RdOwnNoData. A
miss that dropped a message goes on waiting for the messages it expects.

Rules for the host
~~~~~~~~~~~~~~~~~~

The host must:

* Answer every read-type request with exactly one GO of a kind the request
  accepts, and with data as the request expects, or with GO-Retry as above.
* Accept device requests on both lanes without waiting for any snoop
  response.
* Deliver a snoop that it sent before a GO no later than the cycle before
  that GO. A snoop accepted in the same cycle as a GO for its line is ordered
  after the GO and applies to the state the GO granted.
* After a snoop for a line with an outstanding device read-type request, send
  only that request's data and GO for the line, and no further snoop for it
  until that GO has been sent.
* Deliver an accepted evict to its home before any snoop response accepted
  after it.
* Keep the current value of a line that it granted with GO-M until it
  receives the line back, because a poisoned GO-M attempt returns it with
  CleanEvict, or with the response to a snoop that cancels that CleanEvict.
* Write any dirty copy of a line in the device-memory window to device
  memory before it answers RdOwnNoData for that line.
* Accept RdOwn and RdOwnNoData, while a host-to-device flip of the line's
  region runs, for a line that it granted in E or M and has not received
  back. The device drops a clean device-bias line without a message.
* Start no access of its own to a line of a region that is not HOST. While a
  region is TO_DEVICE or TO_HOST, the host snoops a line of it only for a
  device read-type request of that line that it has not yet ordered, and it
  never snoops a line of a DEVICE region.
* Treat the device as holding no line of a region from the commit of a
  device-to-host flip of that region, as after a reset. Lines that the
  device still holds are device-bias and leave through device memory.

Rules for the device
~~~~~~~~~~~~~~~~~~~~

The device:

* Has at most one read-type request outstanding per line, from the cycle it
  is presented until its attempt ends.
* Sends RdShared only for a line it does not hold, and RdOwn or RdOwnNoData
  only for a line it holds in S or not at all.
* Sends DirtyEvict or CleanEvict only for a line it holds in E or M, or
  CleanEvict for the line of a poisoned GO-E or GO-M, with the line's latest
  data in DirtyEvict.
* Presents an evict of a line before any later read-type request of that line.
  A read of a line in the writeback buffer waits until the evict is accepted.
* Presents no read-type request and no evict for a line from the cycle after
  a snoop of that line is accepted until the cycle after its response has
  been accepted.
* Sends nothing on the host request channel for a device-bias line.
* Delivers each dirty line's latest value to its home exactly once, by
  DirtyEvict, RspFwdM or a device-memory write.

Device-memory port
------------------

The device-memory port is an AXI4 master that reads and writes whole lines in
single beats. It carries the misses and writebacks of device-bias lines, and
writebacks of dirty lines during flips and range operations.

==========  ========================================  =========================
Transfer    ID                                        Outstanding
==========  ========================================  =========================
read        ``{bank[1:0], mshr[4:0]}``                one per miss, 128 in all
write       ``{3'b100, bank[1:0], wbb[1:0]}``         one per writeback entry,
                                                      16 in all
==========  ========================================  =========================

Responses can return in any order. A read of a line is issued only after the
write response of any earlier write of that line. A full-line write miss to a
device-bias line reads nothing and installs the line in M.

``o_dm_bready`` is 0 during reset and in the first cycle after reset, and 1 in
every later cycle. The block never holds a write response back.

A read response with ``RRESP[1]`` set is an error. The device answers
SLVERR to every request merged on that miss, installs nothing, frees the
miss, sets the device-memory read error flag and captures the address. A
write response with ``BRESP[1]`` set is an error. The line stays in its
writeback entry and is written again, up to 4 more times. If the last write
also fails, the line is dropped, the device-memory write error flag is set,
the address is captured, and a flip or range operation in progress reports
failure.

Ownership
---------

Bias regions
~~~~~~~~~~~~

Device memory appears in a 512 MiB window of the address space at a
programmable base (``HDM_BASE``), aligned to 512 MiB. Inside the window,
address bits [28:21] index a table of 256 entries, one per 2 MiB region.
Addresses outside the window are host memory and always host-bias.

Each region is in one of four states.

=========  ====  =============================================================
State      Code  Routing
=========  ====  =============================================================
HOST       0     misses to the host (RdShared, RdOwn, RdOwnNoData)
DEVICE     1     misses to device memory, filled in E (M for a write)
TO_HOST    2     device-to-host flip running (see `Flips`_)
TO_DEVICE  3     host-to-device flip running, misses to the host with RdOwn
                 or RdOwnNoData and filled device-bias
=========  ====  =============================================================

The code puts the target bias in bit 0 and a running flip in bit 1.

Every cached line is either host-bias or device-bias, and it leaves the cache
by its own bias, whatever its region's state is by then:

* A host-bias line leaves with DirtyEvict (M) or CleanEvict (E), or silently
  (S).
* A device-bias line is written to device memory when dirty and dropped when
  clean. The device sends nothing to the host for it.

A line filled from device memory, or from the host by a miss that was looked
up while its region was TO_DEVICE, is device-bias. A host-to-device flip also makes every E and M
line of its region device-bias (see `Flips`_). Every other line is
host-bias. Snoops to a line of a DEVICE region are handled as described in
`Snoops`_. Snoops to the other states, TO_HOST and TO_DEVICE included, are
handled as for HOST.

Setting bias directly
~~~~~~~~~~~~~~~~~~~~~

The bias table can be written through the shadow registers and applied at a
commit without any walk. You must do so only for a region that the cache
holds no line of and that no request targets, for example right after reset
and before traffic. The block does not check this. Use a flip otherwise.

Flips
~~~~~

A flip changes one region's bias with traffic running. It is started by a
commit with ``FLIP_CMD.START`` set, which puts the region in its transitional
state. A flip to the bias the region already has ends at once. Host software
should not access a region while it flips. The block keeps every request to
it correct, and a request that has to wait keeps its response slot. The
tables below give what a request sees in each phase and how long each wait
lasts. A request whose
AR or AW handshake is in the cycle after the COMMIT write or later is looked up
in the new state. Earlier requests can still be looked up in the old state, and
their misses are the ones that phase 1 drains. A GO-M to a walk request
(RdOwnNoData for a line the device does not hold) gives the device nothing to
write back, because nothing is installed.

Every flip and range operation runs in three phases in every bank:

1. Drain of the misses to the region (or range) that are outstanding at the
   commit, including misses allocated in the few cycles after it from
   lookups that saw the old state.
2. The walk.
3. For host-to-device flips, a drain of every miss and writeback entry of
   the region. For device-to-host flips, a drain of the region's
   device-memory writes. For range operations, a drain of the writeback
   entries that the walk created.

Host to device (TO_DEVICE) takes ownership of every line of the region so
that no host cache keeps a copy:

* Misses to the region send RdOwn (RdOwnNoData for full-line writes) for the
  whole flip. Their lines are installed device-bias.
* The walk steps through the region's 8,192 lines of each bank by address. A
  line the device holds in E or M is marked device-bias, with no message. An
  S line is upgraded with RdOwnNoData and becomes device-bias E at GO,
  unless it was snooped away first, in which case nothing is installed. A
  line the device does not hold gets RdOwnNoData and nothing is installed. A
  line with an outstanding miss needs nothing, because the miss sends RdOwn.
  A line in the writeback buffer is walked again once the entry has freed.
  A line for which a snoop is pending, from its acceptance until its response
  has been accepted, is left as it is and walked again afterwards. The
  response can carry the line's only current data (RspFwdM), and the region
  must not become DEVICE before the host has it.
* Requests to the region are held during phases 1 and 3, hits included, and
  are served in the walk phase.
* When the region has no miss and no writeback entry left, it becomes
  DEVICE.

Device to host (TO_HOST) walks the 256 sets of every bank and keeps a done bit
per set:

* The walk invalidates every device-bias line of the region in the set. A
  dirty one is written to device memory. The set is done when no
  device-bias line of the region is left in it. Host-bias lines brought in
  during the flip are left alone.
* A request to the region waits only for its own line, never for the walk
  of its set. If its bank holds no copy of the line (no tag entry, no
  miss, no writeback entry, in-flight ones included), it runs at once as a
  host-bias miss. A host-bias copy brought in during the flip is served as
  in a HOST region.
* Device-bias hits stay blocked. A request that finds a clean device-bias
  copy of its line runs as a host-bias miss in the copy's way, and the
  copy is dropped. Device memory already holds its data. The request
  falls back to the wait below when it could not miss at once (no free
  MSHR, a miss or writeback entry of the line, a way-mask change, or the
  copy's way outside the request's partition or reserved).
* A request that finds a dirty device-bias copy of its line waits for the
  line, and the bank flushes that line at once with a demand flush, an
  operation that takes the bank's next slot ahead of port requests (fills
  and snoops still go first). A demand flush uses any
  free writeback entry of the bank, outside ``WALK_QUOTA``, and is issued
  only after one was free in the cycle before. A flush that finds the entry
  taken is issued again. Once it has acted, whatever it found, the
  request is looked up again: it waits for the writeback entry if the line
  was dirty, and otherwise runs as a host-bias miss.
* A request whose line has an outstanding miss merges into it or waits for
  it, as in a HOST region, and is looked up again when it changes.
* A waiting request is woken only by an event of its own line, writeback
  entry or miss, or by a phase change. Every demand flush, and every walk
  operation, victim or request that takes a device-bias line, wakes the
  requests of that line.
* When every set of every bank is done and the region's device-memory
  writes have had their responses, the region becomes HOST. Host-bias
  misses and evicts of the region are not waited for, so traffic into the
  region cannot keep the flip from ending.

A waiting request keeps its response slot and its place in its ID's order.
It is looked up again when its wake event comes.

What a request to the flipping region sees, by phase. *L_dr* and *L_dw* are
the device-memory read and write latencies from the address handshake to
the response, and *L_h* the host's latency from request to GO and data. The
bounds count cycles from the lookup that decides the wait to the wake, for
one bank with no other region traffic ahead. The flip-impact budget assumes
device-memory writes answered within *L_dw* of about 50 cycles: four
writeback entries per bank then flush the 0.08 lines per bank-cycle that one
request in eight into the region brings.

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Phase
     - Request sees
     - Wait and its bound
   * - TO_DEVICE 1 (drain at the commit)
     - Held, hits included
     - Until the phase ends: the region's misses outstanding at the commit
       end, at most *L_h* + 20 cycles
   * - TO_DEVICE 2 (walk)
     - Hits served; misses send RdOwn or RdOwnNoData and fill device-bias
     - As in a HOST region
   * - TO_DEVICE 3 (drain)
     - Held, hits included
     - Until every miss and writeback entry of the region has drained, at
       most *L_h* + 20 cycles after the walk
   * - TO_HOST 1 (drain at the commit)
     - Held, hits included
     - Until the region's device-memory misses outstanding at the commit
       end, at most *L_dr* + 20 cycles
   * - TO_HOST 2 (walk), no copy
     - Host-bias miss at once
     - None
   * - TO_HOST 2, host-bias copy brought in during the flip
     - Hit, merge or upgrade as in a HOST region
     - As in a HOST region
   * - TO_HOST 2, clean device-bias copy in the tag array
     - Host-bias miss in the copy's way, the copy dropped
     - As a miss in a HOST region; in the fallback cases, as for a dirty
       copy
   * - TO_HOST 2, dirty device-bias copy in the tag array
     - Blocked, demand flush of the line
     - Until the flush acts: about 8 cycles when a writeback entry is
       free and no other flush is waiting, at most 4 x 6 cycles more for
       the flushes ahead of it (a bank lists four), and at most *L_dw* + 10
       cycles more while all four entries of the bank are busy. A freed
       entry can go first to the victim of a port miss issued up to three
       cycles before the flush, which then waits for the next. With more
       than four lines of a bank waiting at once, the line's set is walked
       next instead (four such sets are listed), and beyond that the line
       waits for the walk to reach its set.
   * - TO_HOST 2, line in a device-memory writeback entry (a dirty line
       flushed or walked)
     - Waits for the entry
     - Until the write response: *L_dw* + 10 cycles, plus up to 3 x 2
       cycles for other writes of the bank queued ahead
   * - TO_HOST 2, line with a host-bias miss
     - Merges (a read) or waits for the miss (a write, or a full merge list)
     - As in a HOST region, about *L_h*
   * - TO_HOST 3 (drain)
     - As in phase 2; no device-bias copy is left
     - A line still in a device-memory writeback entry waits for it, as
       above. The phase ends at most *L_dw* + 10 cycles after the walk.

A request that has waited for its line is looked up again and can find the
next case: a dirty line is flushed, then waited for in the writeback buffer,
then missed to the host. The whole chain takes about 8 + *L_dw* + 10 + *L_h*
cycles with free entries, so the request holds its response slot about as
long as a miss. A phase change also wakes every waiting request of the
region.

Range operations
~~~~~~~~~~~~~~~~

A range operation covers a naturally aligned power-of-two range, given by a
base and a log2 size from one line (6) to the whole address space (52). It
walks the 256 sets of every bank.

* Flush writes back dirty lines and invalidates them, and keeps clean lines.
* Invalidate writes back dirty lines and invalidates every line.

Lines leave by their own bias (see `Bias regions`_): a dirty host-bias line
with DirtyEvict, a clean host-bias E line with CleanEvict on invalidate, a
dirty device-bias line with a device-memory write.

An operation covers every line that is valid or being filled at the commit
that starts it. Lines brought in after the commit may or may not be
affected. Requests to the range are never held.

Flips and range operations use idle tag-pipeline slots, and at least one
slot in 32 when a bank is busy. With hits in every slot, a bank issues a
walk op at least every 36 cycles, and a device-to-host flip needs
at most 4,352 walk ops per bank (one per device-bias line of the region and
one per set that holds none), plus at most one repeat per line that finds no
free writeback entry within the quota and one for each demand flush that
takes the entry first. A demand flush of a device-to-host flip
takes the bank's next slot.

A range operation walks a set of a bank from the ways that hold a line of
the range when the walk reaches the set, and each walk op finishes one of
these ways. A set therefore needs one walk op per such way, at most 16, or
one op if it holds none, plus at most one repeat per way that finds no free
writeback entry within ``WALK_QUOTA``. After such a miss the bank keeps the
next entry that is free within the quota for the walk, away from port
victims, until the repeat has taken it. A range operation needs at most 32
walk ops per set and 8,192 per bank, however long traffic into the range
goes on. The bound holds while writeback entries keep freeing: the host
accepts and completes every evict offered on its evict lane, and device
memory answers every write. Each repeat waits for one entry of the bank to
free, at most *L_dw* + 10 cycles when the entries hold device-memory
writes. The walk of a bank uses at most
``WALK_QUOTA`` misses and at most ``WALK_QUOTA`` writeback entries at a time.
One operation runs at a time. ``STATUS.BUSY`` reads 1 from the first access
after the COMMIT write that starts it until it ends. ``IRQ_STATUS.OP_DONE``
is set when it ends, so it is already set when you first read ``BUSY`` as 0.
An operation with nothing to do (a flip to the bias the region already has,
or ``RANGE_CMD.OP`` 0 or 3) ends at once and still sets ``OP_DONE``.
``STATUS.BUSY`` reads 1 on the first access after its COMMIT write, and by
the next access the operation has ended with ``OP_DONE`` set. A
device-memory write that is dropped after its last try while an operation
runs sets ``STATUS.OP_FAIL`` when the operation ends.

Way masks and partitions
~~~~~~~~~~~~~~~~~~~~~~~~

Each port carries a 3-bit partition ID (``PORT_PART``), and each of the 8
partitions has a 16-bit way mask (``WAY_MASK0`` to ``WAY_MASK7``). A miss
chooses its victim among the ways of its partition's mask: invalid ways
first, then pseudo-LRU, never a way reserved by another pending fill.
Lookups search all 16 ways, so lines in ways removed from a mask stay valid
until they are replaced. A fill completes into the way reserved when its miss
was allocated, even if a later commit removed that way from the mask.

Registers
---------

The registers are 32 bits wide at word-aligned byte addresses. An address
with bits [1:0] not zero is outside the map. Writes honour
``PSTRB``. Reads and writes of addresses outside the map return 0, are
ignored and answer ``PSLVERR``. Writes to read-only registers are ignored.
Every access completes without wait states.

Configuration registers (marked S) are shadowed. A write changes the shadow
copy, a read returns the shadow copy, and the block uses the live copy,
which changes only at a commit.

=======  ==============  ======  ===========  ==========================================
Offset   Name            Access  Reset        Description
=======  ==============  ======  ===========  ==========================================
0x000    ID              RO      0x52444348   block identifier
0x004    VERSION         RO      0x00010000   major [31:16], minor [15:0]
0x008    CTRL            RW      0x00000001   counter control
0x00C    STATUS          RO      0x00000000   reset walk and operation status
0x010    HDM_BASE_LO     RW, S   0x00000000   window base, address bits [31:29]
0x014    HDM_BASE_HI     RW, S   0x00000000   window base, address bits [51:32]
0x018    PORT_PART       RW, S   0x00000000   partition ID of each port
0x01C    WALK_QUOTA      RW, S   0x00000002   walker resources per bank
0x020    WAY_MASK0..7    RW, S   0x0000FFFF   way mask of partitions 0 to 7 (4 apart)
0x040    FLIP_CMD        RW, S   0x00000000   flip region and target
0x044    RANGE_BASE_LO   RW, S   0x00000000   range base, address bits [31:6]
0x048    RANGE_BASE_HI   RW, S   0x00000000   range base, address bits [51:32]
0x04C    RANGE_CMD       RW, S   0x00000000   range size and operation
0x050    COMMIT          WO      0x00000000   apply the shadow registers
0x060    ERR_STATUS      W1C     0x00000000   error flags
0x064    ERR_ADDR_LO     RO      0x00000000   captured address bits [31:6]
0x068    ERR_ADDR_HI     RO      0x00000000   captured address bits [51:32]
0x070    IRQ_EN          RW      0x00000000   interrupt enables
0x074    IRQ_STATUS      RO/W1C  0x00000000   interrupt sources
0x080    HIT_P0..3       RO      0x00000000   hits of ports 0 to 3 (4 apart)
0x090    MISS_P0..3      RO      0x00000000   misses of ports 0 to 3 (4 apart)
0x0A0    SQUASH          RO      0x00000000   squash events
0x0A4    RETRY           RO      0x00000000   GO-Retry responses
0x100    BIAS0..15       RW, S   0x00000000   bias table, 16 entries per word
=======  ==============  ======  ===========  ==========================================

Unlisted bits read 0 and ignore writes.

Fields
~~~~~~

=============  =========  =========  ===========================================================
Register       Bits       Field      Description
=============  =========  =========  ===========================================================
ID             [31:0]     ID         "RDCH" in ASCII
CTRL           [0]        CNT_EN     counters count while 1
CTRL           [1]        CNT_CLR    write 1 to clear every counter, reads 0
STATUS         [0]        INIT_DONE  1 once the reset walk has finished
STATUS         [1]        BUSY       flip or range operation running (see `Range operations`_)
STATUS         [2]        OP_FAIL    the last operation lost a line to a device-memory write
                                     error, cleared by the next commit that starts one
HDM_BASE_LO    [31:29]    BASE       address bits [31:29] of the window base
HDM_BASE_HI    [19:0]     BASE       address bits [51:32] of the window base
PORT_PART      [4p+2:4p]  PART_p     partition ID of port p (p = 0 to 3)
WALK_QUOTA     [2:0]      QUOTA      misses and writeback entries per bank for the walker,
                                     1 to 4; reads back as written, and its use takes 0
                                     as 1 and values above 4 as 4
WAY_MASKn      [15:0]     MASK       ways partition n may fill
FLIP_CMD       [7:0]      REGION     region index (address bits [28:21])
FLIP_CMD       [8]        TARGET     0 HOST, 1 DEVICE
FLIP_CMD       [31]       START      start the flip at the commit, cleared by that commit
RANGE_BASE_LO  [31:6]     BASE       address bits [31:6] of the range base
RANGE_BASE_HI  [19:0]     BASE       address bits [51:32] of the range base
RANGE_CMD      [5:0]      LOG2       log2 of the size in bytes, 6 to 52; reads back as
                                     written, and its use takes smaller values as 6 and
                                     larger as 52; base bits below it are ignored
RANGE_CMD      [9:8]      OP         1 flush, 2 invalidate, 0 and 3 nothing
RANGE_CMD      [31]       START      start the operation at the commit, cleared by that commit
COMMIT         [0]        COMMIT     write 1 to commit, reads 0
ERR_STATUS     [0]        PROTOCOL   unexpected host message or snoop to a DEVICE region
ERR_STATUS     [1]        REFUSED    a commit was refused
ERR_STATUS     [2]        DM_READ    device-memory read error
ERR_STATUS     [3]        DM_WRITE   device-memory write dropped after its last try
ERR_ADDR_LO    [31:6]     ADDR       line address bits [31:6] of the captured error
ERR_ADDR_HI    [19:0]     ADDR       line address bits [51:32] of the captured error
IRQ_EN         [4:0]      EN         enable for each IRQ_STATUS bit
IRQ_STATUS     [3:0]      ERR        ERR_STATUS[3:0], cleared through ERR_STATUS
IRQ_STATUS     [4]        OP_DONE    flip or range operation ended (W1C)
BIASw          [2i+1:2i]  ENTRY_i    region 16w + i: read the live state code, write bit 0
                                     to the shadow bias (bit 1 of a write is ignored)
=============  =========  =========  ===========================================================

``o_irq`` is 1 while ``IRQ_STATUS & IRQ_EN`` is not zero.

``ERR_ADDR`` captures the line address of a device-memory read error, or of a
write dropped after its last try, when both ``DM_READ`` and ``DM_WRITE`` are clear, so it keeps the first
such error until you clear them.

Counters are 32 bits and wrap. Every line request of a supported burst
counts exactly once, in ``HIT_Pp`` of its port when its lookup completes it
without a miss, and in ``MISS_Pp`` when it allocates a miss or merges into an
outstanding one (an S upgrade counts as a miss). A request that waits and is
looked up again is counted once, at the lookup that decides it. ``SQUASH``
counts squash events on all four sideband ports. ``RETRY`` counts GO-Retry
responses taken by a miss.

Commit
~~~~~~

A write of 1 to ``COMMIT`` copies every shadow register to its live copy in
one cycle, the cycle after the COMMIT write completes, and starts the flip or
range operation whose ``START`` bit is set. That ``START`` bit is cleared.
Requests accepted from the cycle after the COMMIT write use the new
partition IDs, and victim choices made from the second cycle after it use the
new way masks. Every register access after the COMMIT write sees the outcome of the
commit: the live bias codes, the cleared ``START`` bit, ``STATUS.BUSY`` of
the operation it started and ``ERR_STATUS.REFUSED`` of a refused commit.
When a flip starts, the region takes its transitional state and its shadow
bias entry takes the target, so that a later commit does not undo the flip.

A commit is refused whole, changes nothing and sets ``ERR_STATUS.REFUSED``
when:

* the reset walk has not finished (``STATUS.INIT_DONE`` is 0),
* a flip or range operation is running (``STATUS.BUSY`` is 1),
* any of the 8 shadow way masks is zero,
* both ``FLIP_CMD.START`` and ``RANGE_CMD.START`` are set, or
* it changes ``HDM_BASE`` while any live bias entry is not HOST before the
  commit.

Reset
-----

Reset clears every control state and loses the cache's contents, dirty lines
included. The registers take their reset values. After reset the tag
pipeline walks the 256 sets of every bank to invalidate them, which takes 256
cycles. During reset and the walk, AR, AW and W are not ready and the block
sends no device request and no device-memory transfer. Snoops are accepted
during the walk and answered RspI. APB is usable from the first cycle after
reset. An AR or AW presented in the first cycle after reset is accepted when
the walk ends and completes correctly.

The block's reset must be applied together with a reset of the host link and
of device memory's outstanding transactions, which discard every message in
flight, so that no response to a request from before the reset arrives after
it. After the reset the host treats the device as holding no line.

Where requests meet
-------------------

The table gives the outcome wherever two requests can meet on one address or
one resource. "Order is free" means that either order can occur and both are
correct.

=============================================  ================================================
Case                                           Outcome
=============================================  ================================================
Writes of one port to one line                 Take effect in AW order.
Read and write of one port to one line         A read never sees a write whose AW was
                                               accepted after the read's AR, and always sees
                                               a write whose B came before its AR (or a
                                               later write). Otherwise order is free.
Reads and writes of different ports to one     Order is free. A read returns, byte by byte,
line                                           the value of a write that completed before the
                                               read was accepted and was not overwritten
                                               before then, or of a write that overlaps the
                                               read in time. Writes to different bytes of
                                               one line are both kept.
Responses of one ID on one port                R in AR order, B in AW order.
Read to a line with an outstanding miss        Merges and is served from the same fill,
                                               speculatively before GO.
Read merged into a write miss                  Sees the merged line (write bytes over host
                                               data), speculatively until GO.
Write to a line with an outstanding miss       Waits until the fill completes, then hits or
                                               upgrades.
Merged request whose first requester has       Served from the same fill, non-speculatively,
already committed                              when it merges after GO. A request merged
                                               before GO is delivered as in `Speculative
                                               delivery`_.
GO and data for one tag in one cycle           Both apply.
GO and snoop for one line in one cycle         GO first; the snoop applies to the state the
                                               GO granted.
SnpInv between data and GO                     RspI, the miss is poisoned and resent (see
                                               `Poison and resend`_).
SnpInv in the same cycle as data, before GO    Same as SnpInv between data and GO.
SnpInv to an S line that a waiting write will  RspI. The write's request follows the
upgrade                                        response and is for a line not held, so a
                                               snoop before its GO is answered RspI.
Snoop and a miss with GO but no install yet    The snoop waits for the install.
Snoop and a line in the writeback buffer       Answered from the entry if the evict is not
                                               presented, RspI after acceptance if it is.
Two snoops to one line                         Applied and answered in arrival order.
Snoop and a device request or evict of the     A request or evict presented by the cycle of
same line                                      the snoop's acceptance counts as sent before
                                               it. No other is presented until the cycle
                                               after the snoop's response has been accepted.
Evict and read of the same line                The evict is presented first, and the read
                                               request only after the evict is accepted.
Device-memory write and a miss to its line     The miss waits for the write response,
                                               retries included.
Two misses choosing victims in one set         Never the same way; a reserved way is never
                                               chosen.
Way-mask commit and a pending fill             The fill uses its reserved way.
Partition commit and requests in flight        Requests accepted after the commit use the
                                               new IDs.
Flip and outstanding misses to the region      Drained as described in `Flips`_.
Snoop pending on a line that a host-to-device  The walk leaves the line and takes it again
walk reaches                                   after the snoop's response has been accepted.
Range operation and outstanding misses         The operation waits for them before walking.
Range operation and later fills                Order is free: the line may or may not be
                                               written back or invalidated.
Device-memory read error on a merged miss      SLVERR to every merged requester.
Misses of one bank while its 32 MSHRs are      Freed MSHRs go to the waiting misses in the
busy                                           order of their AR or AW acceptance, across
                                               ports, the lower port first within a cycle.
                                               A later miss takes none while one waits. A
                                               younger miss can go first when an older one,
                                               sent for a freed MSHR, finds it taken by a
                                               walk or not yet free, or starts to wait in the
                                               few cycles in which an MSHR is handed on.
Host data for many misses of one bank on       All accepted, one per cycle, no back-pressure.
consecutive cycles
Speculation IDs of a port used up              The delivery waits for a free ID or for GO.
All misses of a bank busy                      The request waits; same-line order of a port
                                               is kept. The port's requests to other banks
                                               go on.
Commit during an operation or the reset walk   Refused.
Snoop during the reset walk                    RspI.
AR or AW in the first cycle after reset        Accepted when the walk ends.
=============================================  ================================================
