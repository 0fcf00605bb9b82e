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
``dv/coverage/exclusions.txt``, one a line with its reason. The report fails
on missing or stale data, a line it cannot parse, an exclusion that matches
nothing, a figure below 90 % and a cover point that was never hit, unless
that figure is listed in ``known_unmet`` in the script with its reason and in
the README's known issues.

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
and output a maximum delay of 520 ps (30 % of the period) and a minimum
delay of 0 ps. The reset input is not timed, because its net is not
buffered before placement.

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
     - 36,116
     - 0
     - 0
     - 2,640
     - none
     - none
   * - ``rdc_data_bank`` x4
     - 2,653
     - 176
     - 128
     - 352,402
     - -1740
     - -85
   * - ``rdc_mshr_slice`` x4
     - 222,305
     - 51,547
     - 8
     - 41,468
     - -647
     - 177
   * - ``rdc_tag_bank`` x4
     - 184,605
     - 39,074
     - 12
     - 56,327
     - -406
     - -217
   * - ``rdc_wbb`` x4
     - 21,279
     - 9,360
     - 0
     - 3,789
     - -353
     - none
   * - ``rdc_port`` x4
     - 246,664
     - 42,956
     - 88
     - 49,069
     - -500
     - -135
   * - ``rdc_dispatch``
     - 432
     - 50
     - 0
     - 48
     - 212
     - none
   * - ``rdc_dmem_master``
     - 9,084
     - 1,686
     - 0
     - 1,199
     - -100
     - none
   * - ``rdc_host_req``
     - 14,656
     - 1,706
     - 0
     - 1,666
     - -222
     - none
   * - ``rdc_own``
     - 3,635
     - 1,225
     - 0
     - 566
     - 85
     - none
   * - ``rdc_regs``
     - 13,307
     - 1,867
     - 0
     - 1,456
     - -478
     - none
   * - ``rdc_snoop``
     - 18,755
     - 4,841
     - 0
     - 2,773
     - -281
     - none
   * - ``rdc_spec``
     - 38,039
     - 4,980
     - 0
     - 4,100
     - -434
     - none

The whole design has 811,530 cells, 159,468 of them registers, and an area
of 517,503 µm² with its macros (140 ``fakeram7_256x256``, 8
``fakeram7_64x256`` and 88 ``fakeregfile_64x64``). The synthesis estimate
misses the clock by 270 ps, on the path from ``i_axi_arvalid`` into the
burst split register of a port. The figures before buffering are dominated
by single gates that drive large unbuffered nets. The worst of them, in
``rdc_data_bank``, is the inverter of the write enable, which drives the
load enables of the 128 read-select registers (1698 ps for 176 fF).
Buffering removes such delays, which is why the estimate is the figure that
counts.

Layout
------

``make pnr`` takes the design through synthesis and layout unit by unit,
proves each routed netlist equal to its RTL, and then runs the gate-level
checks of the whole netlist. It runs outside CI. ``PNR_UNITS="rdc_regs
rdc_own"`` limits it to some units, and ``NUM_CORES`` sets the cores of the
layout flow (2 by default).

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

The constraints give a 1739 ps clock (575 MHz) on ``i_clk`` and, on every
other port, the reset included, a maximum delay of 520 ps (30 % of the
period) and a minimum delay of 50 ps on inputs and 0 ps on outputs. The port
delays count from a virtual clock of the same period, which the router
aligns with the clock at the unit's registers, because a neighbouring unit
launches and captures these signals on the same balanced tree. Timing is
read at the slow (WC) and fast (BC) corners of the platform, from the
parasitics extracted after routing. Note that the port budgets stand in for
the neighbouring units, so the unit results do not time the paths between
units. The estimate of ``make synth``, which does, remains the figure for the
whole design.

A unit passes when its flow finishes, every net is routed, the router
reports no DRC violation, no setup or hold slack is negative at either
corner, and the equivalence checker proves the routed netlist equal to the
RTL. Cells and area count the placed cells with the buffers of layout and
the macros, without fill and tap cells. Slacks are in ps, as WNS / TNS.

The units below were laid out by the layout script on their RTL of this
version, one unit at a time, several side by side on a shared machine,
rather than in one run of ``make pnr``.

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
     - 78,815
     - 22
     - 14,973
     - yes
     - 0
     - 178 / 0
     - 42 / 0
     - 383 / 0
     - 10 / 0
     - proved
   * - ``rdc_dispatch``
     - 29,531
     - 0
     - 3,065
     - yes
     - 0
     - 29 / 0
     - 51 / 0
     - 296 / 0
     - 15 / 0
     - proved
   * - ``rdc_tag_bank``
     - 64,984
     - 3
     - 16,126
     - yes
     - 0
     - 268 / 0
     - 34 / 0
     - 432 / 0
     - 16 / 0
     - proved
   * - ``rdc_data_bank``
     - 18,463
     - 32
     - 91,165
     - yes
     - 0
     - 104 / 0
     - 26 / 0
     - 453 / 0
     - 46 / 0
     - proved
   * - ``rdc_mshr_slice``
     - 90,407
     - 2
     - 14,296
     - yes
     - 0
     - 32 / 0
     - 32 / 0
     - 304 / 0
     - 15 / 0
     - proved
   * - ``rdc_wbb``
     - 15,077
     - 0
     - 1,903
     - yes
     - 0
     - 47 / 0
     - 14 / 0
     - 357 / 0
     - 10 / 0
     - proved
   * - ``rdc_host_req``
     - 21,031
     - 0
     - 2,273
     - yes
     - 0
     - 504 / 0
     - 22 / 0
     - 819 / 0
     - 11 / 0
     - proved
   * - ``rdc_dmem_master``
     - 12,892
     - 0
     - 1,469
     - yes
     - 0
     - 797 / 0
     - 13 / 0
     - 938 / 0
     - 5 / 0
     - proved
   * - ``rdc_spec``
     - 41,351
     - 0
     - 5,101
     - yes
     - 0
     - 653 / 0
     - 30 / 0
     - 888 / 0
     - 15 / 0
     - proved
   * - ``rdc_snoop``
     - 31,548
     - 0
     - 4,299
     - yes
     - 0
     - 483 / 0
     - 19 / 0
     - 563 / 0
     - 7 / 0
     - proved
   * - ``rdc_own``
     - 7,925
     - 0
     - 1,074
     - yes
     - 0
     - 107 / 0
     - 22 / 0
     - 376 / 0
     - 9 / 0
     - proved
   * - ``rdc_regs``
     - 12,166
     - 0
     - 1,464
     - yes
     - 0
     - 626 / 0
     - 10 / 0
     - 876 / 0
     - 9 / 0
     - proved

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
change into constants. The results below come from the version before the
last round of timing work. The gate-level checks were not run on this
version.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - Reset from X, every control output known
     - pass
   * - ``read_hit_miss``, seed 1, on the netlist
     - pass, 142 reads checked
