Sign-off
========

This document describes how the coverage, synthesis and layout figures of
the README are measured, and gives the per-unit results behind them. The
tools that run each step are listed in ``tools/README.rst``.

Coverage
--------

Every Verilator build of the unit and top-level testbenches counts the line
and branch coverage of the RTL (``--coverage-line``) and the hits of the test
plan's cover properties (``--coverage-user``, per instance, so that a cover
point of each port counts on its own). Each run writes its own data file,
``build/unit/<testbench>.coverage.dat`` or
``build/tb/<test>.<seed>.coverage.dat``. ``make coverage`` runs
``dv/coverage/report.py``, which merges the data of the passing runs with
``verilator_coverage`` and prints the line and branch figures per unit and
in total, the largest unreached stretches of each unit, and the hit count of
every cover point named ``cp_*``. It writes the merged data, an lcov file,
the annotated sources and the list of every unreached line and branch
(``uncovered.txt``) to ``build/coverage/``.

Only ``rtl/`` is counted. The testbenches and the RAM macro models are left
out by ``dv/coverage/coverage.vlt``. A line is counted when a statement on it
has run, and a branch is an arm of an ``if``, a ``case`` or a ``?:``
operator. Continuous assignments without ``?:`` and the functions of the
packages carry no points. Exclusions are listed in
``dv/coverage/exclusions.txt`` with their reasons. Each names its lines by
their text rather than their numbers, and the report finds that text in the
current source and prints the line numbers it resolved. The report fails on
missing or stale data, a line it cannot parse, an exclusion whose text
matches no place of its file or more than one, an exclusion that removes no
point, a figure below 90 % and a cover point that was never hit, unless that
figure is listed in ``known_unmet`` in the script with its reason and in the
README's known issues.

The instrumentation makes the Verilator runs slower by about 22 % at the top
level (CPU time, best of six runs each of ``read_hit_miss`` and ``random``
with seeds 1 to 4, against the same build without coverage) and by about 5 %
in the unit testbenches, whose models are compiled unoptimised. The
generated C++ of the top level grows by 2.4 %.

Verilator 5.052 does not count a statement that returns from a function from
inside an ``if`` or a ``case``. Such statements are shown as unreached
although they run every cycle. They are not excluded.

Synthesis
---------

``make synth`` synthesizes the full-size design at 575 MHz (1739 ps) at the
slow corner with ``syn/rdc_top.sdc`` and reports the synthesis estimate of
the placed timing (wires, clock tree and port buffers) and the worst slack of
the netlist before buffering. It fails when an array above 4,096 bits is
left outside the RAM wrappers. The port constraints give every data input
and output, the reset (``i_rst_n``) included, a maximum delay of 520 ps
(30 % of the period) and a minimum delay of 0 ps. The reset is synchronous
and reaches every unit without a register, so it is a data input of every
register with a reset and is timed like any other input. Its net from the
pin is marked as an ideal network, because it has no buffer tree before
placement. The cells behind that net are timed as usual. When you time a
placed netlist with these constraints, remove the ideal network setting so
that the buffer tree counts. The unit constraints bound that tree (see
"Interface budgets"). The run writes the worst path from the reset to
``build/synth/top/reset_path.txt`` and fails when no path from the reset is
timed.

The table below gives the figures by unit, all instances together, with the
worst slack before buffering at registers and at macro pins. It comes from
``make synth`` on the tree that the README's results name.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (µm²)
     - Slack at registers (ps)
     - Slack at macros (ps)
   * - top-level glue
     - 37,217
     - 0
     - 0
     - 2,446
     - none
     - none
   * - ``rdc_data_bank`` x4
     - 19,048
     - 64
     - 128
     - 354,310
     - -2090
     - -70
   * - ``rdc_mshr_slice`` x4
     - 224,996
     - 51,996
     - 8
     - 41,896
     - -496
     - 235
   * - ``rdc_tag_bank`` x4
     - 177,530
     - 42,451
     - 12
     - 56,659
     - -451
     - -286
   * - ``rdc_wbb`` x4
     - 21,406
     - 9,360
     - 0
     - 3,801
     - -1
     - none
   * - ``rdc_port`` x4
     - 345,539
     - 49,281
     - 88
     - 59,033
     - -993
     - -531
   * - ``rdc_dispatch``
     - 493
     - 64
     - 0
     - 54
     - 238
     - none
   * - ``rdc_dmem_master``
     - 9,167
     - 1,687
     - 0
     - 1,203
     - 110
     - none
   * - ``rdc_host_req``
     - 14,651
     - 1,706
     - 0
     - 1,669
     - -181
     - none
   * - ``rdc_own``
     - 4,339
     - 1,225
     - 0
     - 591
     - 56
     - none
   * - ``rdc_regs``
     - 9,501
     - 1,866
     - 0
     - 1,122
     - -395
     - none
   * - ``rdc_snoop``
     - 18,581
     - 4,839
     - 0
     - 2,843
     - -204
     - none
   * - ``rdc_spec``
     - 38,672
     - 4,976
     - 0
     - 4,137
     - -404
     - none

The whole design has 921,140 cells, 169,515 of them registers, and an area
of 529,763 µm² with its macros (140 ``fakeram7_256x256``, 8
``fakeram7_64x256`` and 88 ``fakeregfile_64x64``). The synthesis estimate
meets the clock by 6 ps, on a path inside a tag bank from its C2 op register
(``c2_op_r``) to the direct-write flag of its array unit, and the estimate
moves by about 100 ps between nearby versions. The worst path from the
reset before buffering ends at a read data register of the register block,
at -124 ps. The figures before
buffering are dominated
by single gates that drive large unbuffered nets. The worst of them, in
``rdc_data_bank``, is the inverter of the write enable, which drives the
load enables of the 128 read-select registers.
Buffering removes such delays, which is why the estimate is the figure that
counts.

Interface budgets
-----------------

The units are laid out one at a time, so the port delays of each unit stand
in for its neighbours. ``syn/pnr/rdc_unit.sdc`` gives every signal between
two units a budget that adds up across the border, so that a set of units
that all pass ``make pnr`` also meets the 1739 ps clock between units. By
default the sender must have the signal valid 400 ps after the clock edge
(an output delay of 1339 ps), and the receiver gets it at 520 ps, which
leaves 120 ps for the wire. The block's own ports keep 520 ps outside the
block on each side.

The gates of the top level between units (the AND that accepts a snoop, the
AND of the banks' ``init_done``, the ORs of the ports' MSHR claimant reports
and the error collection) have a share of their own, ``top_logic``, of
100 ps ahead of the wire, and their nets keep the 100 ps of spare of a
named budget. The receivers of their nets get them at 720 ps where the
senders keep the default, and at 1080 ps for the read error line, whose
sender has it valid at 760 ps. The snoop engine's ready is a block output and also feeds the AND
that accepts a snoop, whose output the banks and the host request unit take
at 920 ps. Its constraint is the tighter of the two, valid by 600 ps, which
leaves the AND its share, 120 ps of wire and 100 ps before the receivers.
The top level is not laid out, so ``top_logic`` is a budget for its gates
rather than a measured figure. The unit is named by
``DESIGN_NAME``, which the layout flow and the synthesis script both set, and
the constraints list the block ports of each unit by name.

The reset has a budget of its own, ``reset_tree``. It is valid at the block
pin at 520 ps like every block input, and the buffer tree of the top level
from that pin to the reset pins of the 27 unit instances may take 300 ps, so
every unit receives the reset at 820 ps. That leaves 919 ps in each unit for
its own reset distribution to its registers, setup included. The share
assumes that the top level drives the reset from the block pin through one
buffer tree with no logic in it, and that the tree ends at the unit pins,
because the top level has no registers of its own. The top level is not
laid out, so the share is a budget for its tree rather than a measured
figure. In the unit synthesis of this version (``make pnr-synth``) every
unit meets the budget, with the least room in ``rdc_port`` (750 ps from the
pin to its latest register, 169 ps to spare) and the most in
``rdc_dmem_master`` (117 ps from the pin, 802 ps to spare). No unit has a path from the reset to an output.

Hold is budgeted the same way, with a minimum delay of 0 ps on every port.
A receiver must hold against an input that changes right at its clock edge,
and a sender passes hold only if its outputs do not change before the clock
edge at its registers, which is what its receivers assume. Block inputs, the
reset included, keep the block's minimum of 0 ps at the units, and block
outputs keep a minimum output delay of 0 ps. A set of units that all pass
hold at the fast corner therefore also holds on every path between units
and at every block port, as long as the clock at the receiving registers is
no later than at the sending registers by more than the receiver's hold
slack on that path. Each unit is timed against a clock aligned with its own
tree, so the skew between the trees of two units is the one term that these
budgets leave to the top-level clock tree. The
top-level wires and gates between units only add delay, which helps hold.
The margin is not moved to the senders' outputs, because the repairs of
layout time those against a port clock that spans both corners (see
"Layout"), so a margin there comes on top of the difference between the two
corners' trees and conflicts with the outputs' setup budgets.

A signal that cannot keep the default has a named budget, given in the
constraints as the time at which the input arrives or the output must be
valid, with a comment that names the budget. The shares of sender and
receiver, the wire and, where the path runs through a third unit, the time
through that unit leave at least 100 ps of the period unused. That reserve
covers the port buffers and the clock tree of layout, which the synthesis
estimate puts at 30 to 100 ps on a port path.

The figures below were measured by unit synthesis at the slow corner,
most of them on an earlier version by ``make pnr-synth`` and some on this
version (see below the table). The target runs the layout script with
``--synth``, which stops after synthesis and
writes the timing of each port signal to ``build/pnr/<unit>/ports.txt`` and
the time through the unit between port signals to ``through.txt``. A sender
share is the time from the clock edge to the output pin, a receiver share the
time from the input pin to the latest register or macro pin, setup included.
Both come from the synthesized netlist with an ideal clock and wires
estimated by fan-out. The left column is what remains of the 1739 ps period
once every share and wire of the path is counted. Synthesis relaxes the whole
unit around a path that it cannot meet, so ``rdc_dispatch``,
``rdc_mshr_slice`` and ``rdc_tag_bank``, which hold the misses, were
synthesized a second time with the missing signals left untimed
(``UNIT_UNTIMED_PORTS``), and the figures of their budgets come from that
run. The figures of the misses come from the runs with every port timed,
because a unit builds a path no faster than its constraint asks. Each row
gives the worst path of its budget.

.. list-table::
   :header-rows: 1

   * - Budget
     - Sender
     - Receiver
     - Sender share (ps)
     - Wire (ps)
     - Through (ps)
     - Receiver share (ps)
     - Left (ps)
     - Constraint (ps after the edge)
     - Status
   * - ``bias_lookup``
     - ``rdc_tag_bank`` (``o_bias_line``)
     - ``rdc_tag_bank`` (``i_bias``)
     - 263
     - 240
     - 404 in ``rdc_own``
     - 242
     - 590
     - bias valid 1040, arrives 1260 in the bank and the snoop engine
     - met
   * - ``mshr_cam``
     - ``rdc_tag_bank`` (``o_cam_line``)
     - ``rdc_tag_bank`` (``i_cam``)
     - 320
     - 240
     - 522 in ``rdc_mshr_slice``
     - 169
     - 488
     - result valid 1140, arrives 1360
     - met
   * - ``wbb_cam``
     - ``rdc_tag_bank`` (``o_wbb_cam_line``)
     - ``rdc_tag_bank`` (``i_wbb_cam``)
     - 320
     - 240
     - 492 in ``rdc_wbb``
     - 25
     - 662
     - snoop op valid 480, arrives 600, result valid 1100, arrives 1320
     - met
   * - ``wbb_data``
     - ``rdc_wbb`` (``o_ev``)
     - ``rdc_host_req`` (``i_wbb_ev``)
     - 440
     - 120
     -
     - 762
     - 417
     - evict valid 520, arrives 740; snoop and device-memory data valid 560, arrive 780
     - met
   * - ``victim_valid``
     - ``rdc_tag_bank`` (``o_vict_valid``)
     - ``rdc_wbb`` (``i_vict_valid``)
     - 109
     - 120
     -
     - 1047
     - 463
     - valid 250, arrives 470
     - met
   * - ``port_request``, ``bank_request``
     - ``rdc_port`` (``o_req``)
     - ``rdc_tag_bank`` (``i_req``)
     - 547
     - 240
     - 88 in ``rdc_dispatch``
     - 335
     - 529
     - valid 600, arrives 820, valid 1080, arrives 1300
     - met
   * - ``bank_write_data``
     - ``rdc_dispatch`` (``o_bank_wdata``)
     - ``rdc_tag_bank`` (``i_wdata``)
     - 693
     - 120
     -
     - 330
     - 596
     - valid 860, arrives 1080
     - met
   * - ``snoop_ready``
     - ``rdc_tag_bank`` (``o_snp_ready``, from its claim register)
     - ``rdc_snoop`` (``i_op_ready``), also ``rdc_wbb``
       (``i_snp_op_ready``)
     - 278
     - 120
     -
     - 517
     - 824
     - valid 700, arrives 920
     - met
   * - ``snoop_new_line``
     - block input (``i_snp_addr``)
     - ``rdc_host_req`` (``i_snp_new_line``)
     - 520 outside the block
     - 120
     -
     - 682
     - 417
     - arrives 920
     - met
   * - ``snoop_new_line`` (valid)
     - ``rdc_snoop`` (``o_snp_ready``)
     - ``rdc_host_req`` (``i_snp_new_valid``)
     - 443
     - 120
     - 100 in ``rdc_top`` (AND with ``i_snp_valid``)
     - 581
     - 495
     - valid 600, arrives 920
     - met
   * - ``init_done``
     - ``rdc_tag_bank`` (``o_init_done``)
     - ``rdc_regs`` (``i_init_done``), also ``rdc_port`` and
       ``rdc_snoop``
     - 302
     - 120
     - 100 in ``rdc_top`` (AND of the banks)
     - 160
     - 1057
     - valid 400, arrives 720
     - met
   * - ``mshr_report``
     - ``rdc_port`` (``o_mshr_oldest_valid``)
     - ``rdc_tag_bank`` (``i_mshr_claimant``)
     - 85
     - 120
     - 100 in ``rdc_top`` (OR of the ports)
     - 507
     - 927
     - valid 400, arrives 720
     - met
   * - ``error_report``
     - ``rdc_mshr_slice`` (``o_dm_rd_err``)
     - ``rdc_regs`` (``i_dm_rd_err``), also ``rdc_own``
       (``i_dm_wr_err``)
     - 84
     - 120
     - 100 in ``rdc_top`` (OR of the banks)
     - 457
     - 978
     - valid 400, arrives 720
     - met
   * - ``data_read``
     - ``rdc_data_bank`` (``o_rdata``)
     - ``rdc_tag_bank`` (``i_data_rdata``)
     - 511
     - 120
     -
     - 63
     - 1045
     - valid 600, arrives 820
     - met
   * - ``mshr_snoop_check``
     - ``rdc_mshr_slice`` (``o_snp_chk``)
     - ``rdc_snoop`` (``i_chk``)
     - 859
     - 120
     -
     - 449
     - 311
     - valid 960, arrives 1180
     - met
   * - ``read_error_line``
     - ``rdc_mshr_slice`` (``o_dm_rd_err_line``)
     - ``rdc_regs`` (``i_dm_rd_err_line``)
     - 102
     - 120
     - 100 in ``rdc_top`` (select of the error collection)
     - 73
     - 1344
     - valid 760, arrives 1080
     - met
   * - ``delivery_ready``
     - ``rdc_spec`` (``o_id_avail``)
     - ``rdc_mshr_slice`` (``i_dlv_ready``)
     - 318
     - 240
     - 241 in ``rdc_dispatch``
     - 564
     - 376
     - valid 880, arrives 1100
     - met
   * - ``result_crossbar``
     - ``rdc_spec`` (``o_id_avail``)
     - ``rdc_port`` (``i_res_data``)
     - 318
     - 240
     - 504 in ``rdc_dispatch``
     - 88
     - 589
     - valid 1160, arrives 1380
     - met
   * - ``spec_alloc``
     - ``rdc_spec`` (``o_id_avail``)
     - ``rdc_spec`` (``i_alloc_valid``)
     - 318
     - 240
     - 263 in ``rdc_dispatch``
     - 498
     - 420
     - valid 900, arrives 1120
     - met
   * - ``port_grant``
     - ``rdc_port`` (``o_req_valid``)
     - ``rdc_port`` (``i_req_grant``)
     - 270
     - 240
     - 281 in ``rdc_dispatch``
     - 549
     - 399
     - valid 880, arrives 1100
     - met
   * - ``read_beat``
     - ``rdc_port`` (``o_rbeat_valid``)
     - ``rdc_spec`` (``i_rbeat_valid``)
     - 783
     - 120
     -
     - 52
     - 784
     - valid 1000, arrives 1220
     - met
   * - ``partition_id``
     - ``rdc_regs`` (``o_cfg``)
     - ``rdc_tag_bank`` (``i_req``)
     - 105
     - 360
     - 58 in ``rdc_port``, 88 in ``rdc_dispatch``
     - 335
     - 793
     - valid 220, arrives 340, then as ``port_request``
     - met
   * - ``way_held``
     - ``rdc_mshr_slice`` (``o_way_held``)
     - ``rdc_tag_bank`` (``i_way_held``)
     - 84
     - 120
     -
     - 63
     - 1472
     - default
     - met
   * - ``request_valid``
     - ``rdc_port`` (``o_req_valid``)
     - ``rdc_tag_bank`` (``i_req_valid``)
     - 270
     - 240
     - 288 in ``rdc_dispatch``
     - 338
     - 603
     - valid 400, arrives 520, valid 880, arrives 1100
     - met
   * - ``request_ready``
     - ``rdc_tag_bank`` (``o_req_ready``)
     - ``rdc_tag_bank`` (``i_req_valid``)
     - 308
     - 240
     - 287 in ``rdc_dispatch``
     - 338
     - 566
     - default, then as ``request_valid``
     - met
   * - ``read_cancel``
     - ``rdc_port`` (``o_req_cancel``)
     - ``rdc_tag_bank`` (``i_req_cancel``)
     - 89
     - 240
     - 67 in ``rdc_dispatch``
     - 73
     - 1270
     - valid 200, arrives 320, valid 470, arrives 690
     - met
   * - AR handshake
     - block input (``i_axi_arvalid``)
     - ``rdc_port`` (burst split register)
     - 520 outside the block
     - 0
     -
     - 957
     - 262
     - block port
     - met (1247 and -28 before the handshake was registered)

The rows ``snoop_ready``, ``snoop_new_line``, ``init_done``,
``mshr_report``, ``error_report`` and ``read_error_line`` were measured on
this version, by the unit synthesis of its ``make pnr`` run for the units
whose constraints changed (see "Layout") and by ``make pnr-synth`` for
``rdc_host_req`` and ``rdc_mshr_slice``. The rows ``port_grant``,
``way_held``, ``request_valid``, ``request_ready`` and ``read_cancel`` come
from the version before, whose RTL is the same, and the other rows from
earlier versions. In the ``make pnr-synth`` run of this version no unit
printed a port signal that misses its budget.

Four borders missed on earlier versions, and no split of the period fitted
them until the RTL changed:

- The reserved ways: the tag bank sent the C2 set to the miss tracker, which
  looked up the reserved ways and returned them to the C2 way choice, 8 ps
  beyond the period. The bank now keeps the set and way of its own
  allocations per MSHR and takes from the slice only a registered bit per
  MSHR that still holds its way (``way_held``).
- The request valid: the ports' offers took 515 to 633 ps, against the
  default of 400 ps, and the bank needed 849 ps from the match valid to its
  C2 registers. The port now offers from registered bank, queue empty and
  yield flags (270 ps), and the bank only selects the port request with the
  valid at the end of its C1 path (338 ps). The match valid has a named
  budget through ``rdc_dispatch``, as the C1 request fields had.
- The request ready: the bank's readiness came from the fill and snoop
  valids of its neighbours and passed through the match into the request
  valid. Fills and snoops now claim their slot a cycle ahead, and the ready
  outputs come from the bank's registers.
- The AR handshake: ``i_axi_arvalid`` needed 1247 ps into the burst split
  register, 28 ps more than a block input has. The port registers the
  request at the handshake and drives both readies from registers (957 ps,
  262 ps to spare).

``rdc_wbb`` also missed in the first pass, which had only the default
budgets, on the victim fields from the tag bank (1395 ps in the buffer). That
figure came from a unit that synthesis had relaxed around its CAM path. With
the ``wbb_cam`` budget in place it is 1075 ps, and the victim fields keep the
default with 237 ps left.

Layout
------

``make pnr`` takes the design through synthesis and layout unit by unit,
proves each routed netlist equal to its RTL, and then runs the gate-level
checks of the whole netlist, in one run that goes on past a unit that
fails. It runs outside CI. ``PNR_UNITS="rdc_regs rdc_own"`` limits it to
some units, and ``NUM_CORES`` sets the cores of the layout flow for each
unit (2 by default). Several units are laid out side by side, the units
with macros first. Their number is ``PNR_JOBS`` where it is given, and
otherwise as many as the machine's cores allow at ``NUM_CORES`` each and its
available memory allows at ``PNR_JOB_MEMORY_MB`` each. The progress and
verdict of each unit are printed in one piece when it is done, and the table
of all units follows at the end. The script prints the port signals of each
unit that miss their budgets in synthesis before it starts the layout, and
``tools/pnr.sh --synth`` stops every unit there.

The whole design is about 770,000 cells, far past the 40,000 cells up to
which a block is laid out whole, so every leaf unit that ``rdc_top``
instantiates is laid out on its own, from one set of settings
(``syn/pnr/config.mk``) and one constraint file (``syn/pnr/rdc_unit.sdc``).
The units have no size parameters, so those that pass 40,000 cells after
layout (``rdc_port``, ``rdc_tag_bank``, ``rdc_mshr_slice`` and ``rdc_spec``)
are laid out whole. One instance stands for the four of each banked unit and
port (``BANK`` = 0). Units that hold SRAM macros get the ASAP7 fakeram
macros, as in ``make synth``. A unit whose pins do not fit along the edges of
a die at 45 % utilization is placed on a square die sized by its pin count
(``rdc_dispatch``, ``rdc_host_req`` and ``rdc_dmem_master``).

The constraints give a 1739 ps clock (575 MHz) on ``i_clk``, the port
budgets of the section above as maximum delays and the hold budgets as
minimum delays. The port delays count from a virtual clock of the same
period, which the router aligns with the clock at the unit's registers,
because a neighbouring unit launches and captures these signals on the same
balanced tree.

Each corner of the platform is timed in a mode of its own, in every step of
layout and in the sign-off report. The slow corner (WC) and the fast corner
(BC) each have their own libraries, and both have the same constraints. In
each mode the virtual clock follows that corner's tree, from the earliest
arrival at the unit's registers to the last late one. A unit and its
neighbours share the corner on one die, so every port is timed and repaired
against a neighbour at its own corner. The design database keeps no modes,
so each step sets them up again once it has loaded the design, and a unit
fails when the log of a step or of the report shows a virtual clock that
spans both corners or follows no tree. Timing is read at both corners from
the parasitics extracted after routing, and these figures are judged.
``signoff.txt`` also gives the latency of the virtual clock in each mode
(``port_clock_WC_ps`` and ``port_clock_BC_ps``), early and late.

Because the budgets add up across every border, a set of units that all pass
also meets the clock on the paths between units, within the 100 ps reserve
of each named budget, as long as the top level's wires keep to their
120 ps and its gates between units to their 100 ps. The top level is not
laid out, so no run checks those two shares. The estimate of ``make synth`` times those paths in
one netlist and remains the figure for the whole design.

A unit passes when its flow finishes, every net is routed, the router
reports no DRC violation, the sign-off report finishes with the setup and
hold figures of both corners, no setup or hold slack is negative at either
corner, and the equivalence checker proves the routed netlist equal to the
RTL. Cells and area count the placed cells with the buffers of layout and
the macros, without fill and tap cells. Slacks are in ps, as WNS / TNS.

The table gives the layouts of this version, with the constraints above.
Every unit passes. The rows of ``rdc_port``, ``rdc_tag_bank``, ``rdc_wbb``,
``rdc_snoop``, ``rdc_own`` and ``rdc_regs``, the units whose constraints
changed with the budgets of the top level's gates, come from one run of
``make synth`` and then ``make pnr PNR_UNITS="rdc_snoop rdc_port rdc_regs
rdc_own rdc_tag_bank rdc_wbb"`` on a clean clone, on 8 cores with four
units side by side (2.8 minutes, and 11 minutes with the gate-level
checks). The other six rows come from the ``make pnr`` run of the version
before, which had the same RTL, layout settings and constraints for those
six units. The margin of ``rdc_data_bank`` is described below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (µm²)
     - Routed
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Equivalence
   * - ``rdc_port``
     - 107,248
     - 22
     - 18,212
     - yes
     - 0
     - 59.8 / 0
     - 28.4 / 0
     - 130.3 / 0
     - 8.4 / 0
     - proved
   * - ``rdc_dispatch``
     - 29,255
     - 0
     - 3,071
     - yes
     - 0
     - 12.5 / 0
     - 46.7 / 0
     - 78.2 / 0
     - 18.2 / 0
     - proved
   * - ``rdc_tag_bank``
     - 56,880
     - 3
     - 15,725
     - yes
     - 0
     - 57.9 / 0
     - 12.4 / 0
     - 162.4 / 0
     - 6.7 / 0
     - proved
   * - ``rdc_data_bank``
     - 21,130
     - 32
     - 91,715
     - yes
     - 0
     - 0.4 / 0
     - 122.7 / 0
     - 165.8 / 0
     - 65.0 / 0
     - proved
   * - ``rdc_mshr_slice``
     - 81,066
     - 2
     - 13,545
     - yes
     - 0
     - 43.6 / 0
     - 19.5 / 0
     - 255.1 / 0
     - 2.3 / 0
     - proved
   * - ``rdc_wbb``
     - 15,148
     - 0
     - 1,926
     - yes
     - 0
     - 65.3 / 0
     - 18.1 / 0
     - 290.6 / 0
     - 5.0 / 0
     - proved
   * - ``rdc_host_req``
     - 17,893
     - 0
     - 2,041
     - yes
     - 0
     - 185.9 / 0
     - 16.9 / 0
     - 298.5 / 0
     - 4.2 / 0
     - proved
   * - ``rdc_dmem_master``
     - 11,155
     - 0
     - 1,341
     - yes
     - 0
     - 185.1 / 0
     - 16.2 / 0
     - 296.1 / 0
     - 4.1 / 0
     - proved
   * - ``rdc_spec``
     - 41,066
     - 0
     - 5,038
     - yes
     - 0
     - 240.7 / 0
     - 24.5 / 0
     - 322.7 / 0
     - 10.7 / 0
     - proved
   * - ``rdc_snoop``
     - 29,691
     - 0
     - 4,153
     - yes
     - 0
     - 19.4 / 0
     - 17.1 / 0
     - 209.3 / 0
     - 4.8 / 0
     - proved
   * - ``rdc_own``
     - 8,705
     - 0
     - 1,124
     - yes
     - 0
     - 52.7 / 0
     - 43.2 / 0
     - 282.2 / 0
     - 18.7 / 0
     - proved
   * - ``rdc_regs``
     - 11,979
     - 0
     - 1,464
     - yes
     - 0
     - 70.4 / 0
     - 18.0 / 0
     - 147.4 / 0
     - 4.0 / 0
     - proved

The data bank has layout settings of its own in ``syn/pnr/config.mk``. Its
32 macros are placed by ``syn/pnr/rdc_data_bank_macros.tcl`` in quads of
four on a die of 384 by 386 µm, with two columns and two rows of quads for
each tile. The macros of a quad face a channel and are flipped so that
their read pins meet at its centre. The two ways that face each other
across a channel are gated and ORed in a module that synthesis keeps whole
(``rdc_data_bank_group``), so each read bit leaves such a pair as one
signal and only the OR of the eight pairs crosses the die. Flattened, half
of the first gates of the read OR took ways of two quads, with a long wire
ahead of the gate.

The port clock of each corner runs from the earliest to the last arrival of
that corner's tree, so the read data (``o_rdata``, valid by 600 ps, held for
0 ps) loses the skew between the earliest register and the macro that
launches it. The macro's 218 ps from clock to data, the read OR and about
240 µm of wire to the pin leave little beside it. The clock tree is
therefore built without skew on purpose (``-max_skew 0``), so that repair
keeps it as built, from large buffers (``BUFx12f`` to ``BUFx24``) that each
drive a few macro clock pins. Routing still adds skew to it, about 40 ps at
the slow corner, and the stock flow repairs timing last on global routes.
After detailed routing, the hook ``tools/pnr_routed_repair.tcl`` evens out
the routed tree against the worst slack and repairs timing on extracted
wires, which took the worst slack from -18 ps to 0 ps. With these settings
the data bank meets setup at the slow corner by 0.4 ps and hold at the fast
corner by 65 ps, and a second layout of the same netlist gave the same
figures. That margin is well within the 20 ps or so by which layouts of
similar settings differ, so a change to the unit or its settings can make
it fail again.

Gate-level checks
-----------------

The gate-level checks run a flat synthesis of the whole design (with
``syn/rdc_top.sdc``) in the four-state simulator, with the platform's cell
models and their timing left out. Every register and macro word starts at
X. The reset check (``dv/gate/rdc_gate_reset_tb.sv``) holds reset for 8
cycles with every input idle. It then checks that every control output (the
AXI valids and readies, the sideband valids, the host and device-memory
channel valids and readies, ``o_apb_pready``, ``o_apb_pslverr`` and
``o_irq``) is 0 or 1 on each of the next 600 cycles, which cover the reset
walk of the tag banks. The second check runs the top-level test
``read_hit_miss`` (seed 1) on the netlist in place of the RTL. The synthesis
for these checks turns register bits that no reset sets and that never
change into constants. The results below come from the ``make pnr`` run
of this version described in "Layout".

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - Reset from X, every control output known
     - pass
   * - ``read_hit_miss``, seed 1, on the netlist
     - pass, 142 reads checked
