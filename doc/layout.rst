Layout
======

The block is laid out at the layout size (8 sessions, 512 triggers, 64
templates, ``rtl/mz_layout.f``) on ASAP7 with the stock OpenROAD flow. At
this size synthesis gives 933,363 cells (``doc/synthesis.rst``, Layout-size
build). A block past 40,000 cells is laid out at reduced sizes or unit by
unit, and this one is laid out unit by unit. Every unit is synthesized on its
own from ``rtl/mz_layout.f`` and placed and routed from the same settings
(``syn/config.mk``) and constraints (``syn/mz_top.sdc``) as the whole block
would be, but for the minimum delays at the unit's ports (Settings). The
tools that run each step are listed in ``tools/README.rst``.

Running it
----------

You run the layout from the top of the repository. Give the flow at most
three cores on a shared machine (``NPROC=3``).

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Make target
     - What it does
     - Output
   * - ``make pnr``
     - Every unit of ``PNR_UNITS`` in turn, each through the five steps below; stops at the first failure
     - ``build/pnr/UNIT/``
   * - ``make pnr-unit PNR_TOP=UNIT``
     - The five steps for one unit, or for the whole block with ``PNR_TOP=mz_top``
     - ``build/pnr/UNIT/``
   * - ``make pnr-synth PNR_TOP=UNIT``
     - Synthesis of the unit at the layout size
     - ``synth/``
   * - ``make pnr-flow PNR_TOP=UNIT``
     - Floorplan, placement, clock tree, routing, fill and GDS
     - ``flow/``, ``flow.log``
   * - ``make pnr-signoff PNR_TOP=UNIT``
     - Sign-off checks on the routed layout, and the routed netlist
     - ``signoff/``, ``signoff.log``
   * - ``make pnr-equiv PNR_TOP=UNIT``
     - Equivalence of the routed netlist with the RTL
     - ``equivalence/``
   * - ``make pnr-report PNR_TOP=UNIT``
     - Figures read from the reports of the steps above
     - ``figures.txt``
   * - ``make gate-test``
     - ``fire_basic`` on the whole synthesized netlist of the layout size
     - ``build/gate/fire/``
   * - ``make gate-reset``
     - The same netlist started from unknown state through reset
     - ``build/gate/reset/``

Each step writes its wall-clock time to ``build/pnr/UNIT/times/``, also when
it fails. Synthesis writes the last commit that changed ``rtl/`` to
``build/pnr/UNIT/rtl_commit.txt``, with a line for each file of ``rtl/`` that
differs from it.

Settings
--------

=====================  ==========================================================
Setting                Value
=====================  ==========================================================
Corners                WC (SS, 0.63 V, 100 C) for optimization, WC and BC for sign-off
Libraries              RVT standard cells and the fakeram macros, NLDM
Core utilization       45%, aspect ratio 1, 2 um margin
Placement density      0.60
Macro halo             5 um on each side
Hold repair margin     20 ps after the clock tree and global routing, 5 ps after detailed routing
Hold buffers           up to 60% of the cells after the clock tree (``syn/cts_repair.tcl``), 20% after global routing
Register-file macros   abstracts with the M4 blockage over the pins (Register-file pins)
Constraints            ``syn/mz_top.sdc``, as for synthesis, with the reset timed and the hold budget at the ports of a unit
=====================  ==========================================================

Every input but ``clk`` has a maximum (350 ps) and a minimum (40 ps) input
delay, and every output a maximum (350 ps) and a minimum (20 ps) output
delay, all from the clock port. The layout times the reset, which synthesis
leaves out. Synthesis and a run of the whole block (``PNR_TOP=mz_top``) keep
these delays.

Hold budget between units
~~~~~~~~~~~~~~~~~~~~~~~~~

A unit is laid out and timed alone, so a hold path from one unit to another
is split at the boundary into two checks that share one figure, the hold
budget of 110 ps after the edge at the clock port. In a unit run every
output has a minimum output delay of -110 ps, so the unit meets hold only
when each output changes no earlier than 110 ps after the edge. Every input
has a minimum input delay of 110 ps, so the unit counts on its inputs
holding until then. Both checks carry the 40 ps clock uncertainty as well.
A run of a small case in the static timer confirmed the sign: a minimum
output delay of -60 ps with the 40 ps uncertainty sets the required time of
the output at 100 ps after the edge at the clock port, and a port takes no
clock latency.

The budget is the earliest time at which a registered output can change at
BC:

=============================================================  ========
Term                                                           Value
=============================================================  ========
Earliest clock at a register of ``mz_host`` at BC              79.3 ps
Clock to QN of ``DFFHQNx1`` at BC, driving a ``BUFx2``         31.1 ps
Budget, the sum rounded down to 5 ps                           110 ps
=============================================================  ========

The earliest clock was read from the first routed layout of ``mz_host``
under the budget, made with the stock hold repair. The earliest clock of
every unit laid out since is given in `Results`_.

Inputs that come straight from ports of the block keep the block's 40 ps,
because no register of another unit drives them. These are the AXI and
AXI-Lite ports and ``evt_out.tready`` of ``mz_host``, ``ddr`` of ``mz_rtx``,
``mac_rx`` of ``mz_rx``, ``tick`` of ``mz_trig`` and ``mac_tx.tready`` of
``mz_txb``. The constraints stop with an error when one of these names
matches no port of the unit. Outputs that leave the block keep the budget,
which is stricter than the block's 20 ps.

Port delays are the same at both corners, but the unit's own clock tree is
three to four times later at WC than at BC (about 350 ps against 80 ps in
``mz_host``). At WC every input path therefore needs about 300 ps of hold
buffers to meet the budget, although the driving unit's tree would give
that delay in the block. The stock repair after the clock tree stops when
its buffers reach 20% of the cells, and it stopped there in ``mz_host`` and
``mz_rx``. The layout therefore skips that step and repairs timing after the
clock tree in ``syn/cts_repair.tcl``, with room for 60%. Hold repair that
stops at its limit in any stage fails the layout report.

The sign-off writes the worst hold slack of the paths from the inputs and
of the paths to the outputs at each corner, and the earliest clock at a
register (``figures.txt``). A unit whose earliest clock and clock-to-QN add
up to less than the budget meets it by delaying its outputs, which its
output hold slack shows.

What the budget signs off
~~~~~~~~~~~~~~~~~~~~~~~~~

A path between two units meets hold when the driving unit meets its output
check and the receiving unit meets its input check. Hold between units is
therefore signed off only when every unit has been laid out under the
budget and has passed sign-off at WC and BC. For a unit that was not laid
out under it, hold on the paths into and out of that unit is not signed
off. The units laid out under the budget are listed in `Results`_.

The budget does not cover these:

- The clock of each unit is taken from the unit's own ``clk`` port, so the
  budget holds in the block only if the block's clock tree reaches the
  ``clk`` pins of all units at the same time. Skew between those pins must
  fit in the clock uncertainty that each side carries.
- The registers of ``mz_top`` itself (``unit_rst`` and ``ptp_q``) and its
  glue logic are timed only in a run of the whole block, which has not
  been made. Their outputs are assumed to meet the budget.
- The maximum input delay is still taken from the clock port, so the setup
  slack of an input path includes the tree's latency, and that of an output
  path lacks the latency of the receiving unit's tree. Only a layout of the
  whole block times these paths exactly.

Note that a path between two units carries the clock uncertainty twice,
once on each side, and the WC corner carries the budget of BC. Both cost
hold buffers but never hide a miss.

After detailed routing the router repairs setup and hold once more on the
extracted wires, with a 5 ps hold margin for the fill cells that go in
later. It is a hook of the flow (``POST_DETAIL_ROUTE_TCL``, see
``tools/README.rst``). If it routes again, it rewrites the router's
violation report.

Sign-off checks
---------------

``syn/signoff.tcl`` runs in the flow's environment on the final database
with the extracted parasitics. A unit passes when all of these hold:

- setup and hold slack are not negative at WC and at BC, with propagated
  clocks,
- every signal net with two or more pins has wires,
- the router's violation report exists and lists no violation,
- a design rule check of the final layout finds no violation,
- every input and output has an input or output delay, and no endpoint is
  unconstrained.

The script writes its verdict to ``signoff/result.txt``, because the flow's
``run`` step does not pass on an exit code. ``scripts/pnr_report.py`` then
reads the flow's metrics, the sign-off log and the step times into
``figures.txt``. It fails when a report, a metric, a corner's slack line or
a stage's run time is missing, or when the sign-off log holds a line it
cannot parse. It also fails, after writing the figures, when the hold
repair of any stage of the flow stopped at its buffer limit
(``hold_repair_limit_stops``).

The routed netlist, without fill, tap and decap cells, is checked against
the RTL of the same unit. Only a proof of equivalence passes. No answer
within the wall-clock budget (3,600 s) fails.

The check starts both designs from two cycles with ``rst`` high, and a
value that the RTL leaves unknown may match any value of the netlist. The
RTL reads some per-session arrays with a session number that is wider than
the layout size needs, and such a read past the end is unknown in the RTL
and an arbitrary value in the netlist. Without these two settings the check
of the routed ``mz_rtx`` found no relation between the registers and ended
with no answer. Units checked before the change (``mz_txb``, ``mz_tmr`` and
``mz_host``) were proved without them, which is the stronger claim.

Results
-------

Every unit of ``PNR_UNITS`` was laid out under the hold budget, each with
``make pnr-unit PNR_TOP=UNIT NPROC=3`` and one at a time, on the RTL of the
commit given in the table (``rtl_commit.txt``, with no file of ``rtl/``
changed). The session unit and the frame builder were laid out on the RTL
of commit 6f54a84 and the ring manager on that of 43decf5, and no file of
these units changed after them. The template and timer units were laid out
on the RTL of the commits named, and their files did not change after
them. The trigger and GHASH units were laid out on the RTL of commit dead661. The routed
netlists of the host, receive and cipher units, laid out on earlier RTL,
were checked again with ``make pnr-equiv`` against the RTL of dead661 and
proved equal to it. The files of these five units, the package, the
interfaces they use and the shared blocks did not change after dead661. Every step
of each run passed, and the hold repair reached its margin in every stage.
The machine was shared with other jobs at a load average of 10 to 45 on 8
cores.

=============  =======  ==========  ==========  ==========  ==========  ==========  ============  ========
Unit           RTL      Setup WC    Hold WC     Setup BC    Hold BC     Router      Equivalence   Sign-off
                        (ps)        (ps)        (ps)        (ps)        violations
=============  =======  ==========  ==========  ==========  ==========  ==========  ============  ========
``mz_host``    16cf7ab  +188.2      +44.0       +741.4      +9.6        0           proved        passed
``mz_rx``      16cf7ab  +284.6      +49.6       +886.1      +12.2       0           proved        passed
``mz_aes``     16cf7ab  +223.5      +51.8       +831.8      +10.9       0           proved        passed
``mz_txb``     6f54a84  +186.4      +48.7       +635.2      +14.4       0           proved        passed
``mz_tmr``     fba4360  +245.0      +56.9       +904.5      +12.1       0           proved        passed
``mz_rtx``     43decf5  +130.7      +55.6       +760.2      +13.8       0           proved        passed
``mz_trig``    dead661  +296.1      +71.3       +729.2      +12.0       0           proved        passed
``mz_tmpl``    f0deb00  +65.7       +63.5       +764.9      +14.5       0           proved        passed
``mz_ghash``   dead661  +75.5       +30.2       +693.4      +14.8       0           proved        passed
``mz_sess``    6f54a84  +96.7       +73.2       +729.7      +16.6       0           proved        passed
=============  =======  ==========  ==========  ==========  ==========  ==========  ============  ========

The next table gives the hold slack of the paths from the inputs and to the
outputs, which carry the budget, the earliest register clock at BC and the
hold buffers that each stage added.

=============  ==========  ==========  ==========  ==========  ==========  ===========================
Unit           Inputs WC   Outputs WC  Inputs BC   Outputs BC  Earliest    Hold buffers after clock
               (ps)        (ps)        (ps)        (ps)        clock (ps)  tree, global and detailed
                                                                           routing
=============  ==========  ==========  ==========  ==========  ==========  ===========================
``mz_host``    +123.5      +217.8      +45.4       +85.3       78.7        15,221, 1,608 and 0
``mz_rx``      +49.6       +186.5      +40.0       +30.4       82.4        14,673, 1,098 and 151
``mz_aes``     +96.0       +258.0      +52.4       +73.9       96.0        36,731, 2,770 and 0
``mz_txb``     +48.7       +82.7       +20.7       +20.7       84.1        21,650, 2,534 and none logged
``mz_tmr``     +56.9       +162.2      +37.7       +18.4       80.3        20,063, 864 and none logged
``mz_rtx``     +68.0       +216.1      +23.2       +56.8       54.1        16,643, 1,320 and none logged
``mz_trig``    +81.5       +245.6      +43.6       +69.8       129.2       36,364, 3,798 and none logged
``mz_tmpl``    +98.6       +258.8      +55.3       +79.4       163.7       41,010, 6,577 and none logged
``mz_ghash``   +143.6      +410.6      +71.1       +161.7      145.0       98,915, 33,161 and 1,165
``mz_sess``    +103.2      +244.6      +50.2       +66.3       160.1       52,348, 7,724 and none logged
=============  ==========  ==========  ==========  ==========  ==========  ===========================

Every unit's outputs change at least 13 ps later at BC than the budget
asks, also in the units whose earliest register clock lies before that of
``mz_host`` (54.1 ps in ``mz_rtx``). "None logged" means that the router's
log of the repair after detailed routing names no hold buffer. The count of hold buffers follows from
the budget that the inputs carry at WC (`Hold budget between units`_), and
the buffers cost setup slack there. The worst setup path of ``mz_host`` at
WC passes 30 hold buffers, and its slack is 93 ps below that of its earlier
layout.

``mz_txb``, ``mz_tmr`` and ``mz_tmpl`` were also laid out under the budget
on the RTL of commit 16cf7ab, and ``mz_txb`` on that of commit 133267d.
``mz_rtx``, ``mz_trig`` and ``mz_ghash`` were laid out on 16cf7ab,
``mz_sess`` on 133267d and 97363fb, ``mz_txb`` on e25ab1e and ``mz_rtx``
on 961315a before their final runs. Every step of these runs
passed, with the figures below.

=============  =======  ==========  ==========
Unit           RTL      Setup WC    Hold BC
                        (ps)        (ps)
=============  =======  ==========  ==========
``mz_txb``     16cf7ab  +183.0      +14.3
``mz_tmr``     16cf7ab  +212.0      +11.5
``mz_tmpl``    16cf7ab  +164.6      +14.3
``mz_txb``     133267d  +156.8      +11.1
``mz_rtx``     16cf7ab  +158.9      +15.4
``mz_trig``    16cf7ab  +287.3      +12.8
``mz_ghash``   16cf7ab  +75.5       +14.8
``mz_sess``    133267d  +154.0      +13.6
``mz_txb``     e25ab1e  +195.2      +12.0
``mz_rtx``     961315a  +134.6      +13.1
``mz_sess``    97363fb  +117.8      +11.8
=============  =======  ==========  ==========

Unit-to-unit hold is signed off on every path whose driving and receiving
units both appear in the first table, within the limits given in `What the
budget signs off`_. Some of these paths pass through OR and AND gates of
``mz_top`` (``stat_in`` and ``units_init_done`` of ``mz_host``), which can
only delay them. As every unit appears there, this covers every path
between two units.

The size of each layout is given below.

=============  ===========  ==========  ======  ==========  ==========  ===========
Unit           Cells after  Standard    Macros  Cell and    Die area    Utilization
               synthesis    cells               macro area  (um²)
                                                (um²)
=============  ===========  ==========  ======  ==========  ==========  ===========
``mz_host``    19,371       47,419      18      14,184.1    28,427.0    52.4%
``mz_rx``      32,905       56,982      16      11,167.7    22,072.7    53.6%
``mz_aes``     122,080      174,647     9       24,506.4    46,591.2    54.7%
``mz_txb``     39,672       71,171      4       9,265.2     16,165.9    61.3%
``mz_tmr``     30,810       57,667      10      9,842.7     18,142.2    57.8%
``mz_rtx``     29,884       56,565      16      10,848.1    20,860.3    55.2%
``mz_trig``    153,979      222,110     28      34,855.4    68,291.8    52.7%
``mz_tmpl``    157,387      230,940     7       41,116.4    80,460.2    52.6%
``mz_ghash``   268,902      444,128     31      61,038.0    107,466.0   58.3%
``mz_sess``    133,371      211,880     0       26,113.8    45,014.4    60.4%
=============  ===========  ==========  ======  ==========  ==========  ===========

Run times are wall-clock seconds (``times/`` and the flow's logs).

=============  =========  =========  =========  ======  ======  ========  ========  =====  ========  ===========
Unit           Synthesis  Floorplan  Placement  Clock   Global  Detailed  Fill and  Whole  Sign-off  Equivalence
                                                tree    route   route     report    flow
=============  =========  =========  =========  ======  ======  ========  ========  =====  ========  ===========
``mz_host``    4          10         25         41      20      19        9         192    6         13
``mz_rx``      8          13         34         22      20      47        13        218    7         31
``mz_aes``     27         18         45         58      54      77        29        347    14        69
``mz_txb``     14         12         33         29      25      29        15        205    10        40
``mz_tmr``     4          6          11         9       6       8         6         88     4         19
``mz_rtx``     5          5          13         9       7       11        7         89     5         12
``mz_trig``    36         24         153        195     91      97        51        712    32        146
``mz_tmpl``    33         15         80         66      46      55        26        357    10        62
``mz_ghash``   46         24         83         278     69      115       37        692    19        208
``mz_sess``    37         17         121        95      60      87        43        509    18        104
=============  =========  =========  =========  ======  ======  ========  ========  =====  ========  ===========

Earlier layouts
~~~~~~~~~~~~~~~

The layouts below were made before the hold budget, with the minimum input
delay of a unit taken from the clock pin of one of its flip-flops and the
outputs at 20 ps from the clock port. Their inputs were credited with the
unit's own tree latency and no run checked the driving side, so they sign
off no unit-to-unit hold. ``mz_txb``, ``mz_tmr``, ``mz_host`` and ``mz_aes``
were laid out on the RTL of commit 13112bc (last change to ``rtl/`` in
39da42c), ``mz_rtx`` on that of commit 29fdcaf, and ``mz_rx`` on that of
commit 7964755 with the input delays from the clock port, without the
routed repair and the check of the final layout.

=============  ==========  ==========  ==========  ==========  ==========  ============  ========
Unit           Setup WC    Hold WC     Setup BC    Hold BC     Router      Equivalence   Sign-off
               (ps)        (ps)        (ps)        (ps)        violations
=============  ==========  ==========  ==========  ==========  ==========  ============  ========
``mz_txb``     +171.9      +45.2       +703.8      +11.1       0           proved        passed
``mz_tmr``     +323.2      +29.3       +942.3      +7.9        0           proved        passed
``mz_host``    +281.0      +38.2       +752.5      +14.1       0           proved        passed
``mz_rtx``     +127.4      +13.1       +738.1      +12.6       0           proved        passed
``mz_aes``     +204.5      +48.2       +816.5      +8.6        0           not finished  passed
``mz_rx``      +256.9      +45.5       +849.7      +1.7        0           no result     passed
=============  ==========  ==========  ==========  ==========  ==========  ============  ========

The hold repair of ``mz_tmr`` stopped at its buffer limit after the clock
tree (6,700 buffers) and after global routing (8,041 buffers), which the
layout report now counts as a failure.

Earlier attempts
^^^^^^^^^^^^^^^^

Before the fix of the input delays and the routed repair, on the RTL of
commit 7964755, the three units met setup but missed hold at sign-off:

==============================================  ==========  ==========
Run                                             Hold WC     Hold BC
                                                (ps)        (ps)
==============================================  ==========  ==========
``mz_host``, no hold repair margin              +32.9       -6.5
``mz_host``, 20 ps hold repair margin           +21.5       -11.4
``mz_tmr``, margin from global routing on       +16.1       -14.1
``mz_txb``, no margin                           -54.5       -62.1
==============================================  ==========  ==========

The ``mz_txb`` misses started at input ports, whose minimum delay was
taken from the clock port, and ended at registers that the clock tree
reached 217 ps later. Its hold repair found 5,745 such endpoints after the
clock tree and stopped at its buffer limit after 8,544 buffers. The
``mz_host`` and ``mz_tmr`` misses were register-to-register paths with 14 to
21 ps of clock skew, which met hold on the global-route estimate and
missed it on the extracted wires, because the stock flow repairs hold last
after global routing.

The runs that set up the register-file abstracts and the macro halo, on
``mz_host`` and ``mz_txb``, are in the next table. Its slacks are the flow's
metrics after global routing (``globalroute__timing__setup__ws`` and
``__hold__ws``), with wires estimated from the global route. The router
counts are those of its passes.

==  =========  ==========================================  =========  =========  ==================================
#   Unit       Change                                      Setup      Hold       Router violations
                                                           (ps)       (ps)
==  =========  ==========================================  =========  =========  ==================================
1   mz_host    2 um macro halo                             +180.5     +0.1       2,608 to 771 in 6 passes, stopped
2   mz_host    5 um macro halo                             +311.9     +3.4       2,452 to 849 in 5 passes, stopped
2   mz_txb     5 um halo, M4 blockage beside the pins      +19.0      -86.1      6,006 to 2,824 in 2 passes, stopped
3   mz_host    macros kept in synthesis                    +102.7     +0.4       4,131 to 1,860 in 3 passes (capped)
4   mz_host    register-file abstracts of the layout       +59.7      +0.0       1,806 to 0 in 6 passes
5   mz_host    20 ps hold repair margin                    see above  see above  0 at the end
==  =========  ==========================================  =========  =========  ==================================

Attempt 3 was rerun from its global route with the router capped at three
iterations on the command line, so that its routed netlist could be
checked. Its routed netlist was proved equivalent to the RTL in 41 s, but
the flow's final report stopped, because extraction refuses a layout with
shorts (60 of them).

Register-file pins
------------------

In the platform's ``fakeregfile_*`` abstracts every signal pin is a
0.024 um square on M4 at the left edge of the macro, and the M4 blockage
starts 0.1 um in. The router ended pin wires inside the 0.076 um strip
between them and reported spacing and end-of-line faults against the
blockage and the neighbouring pins. In attempt 3, 1,812 of the 1,860
violations lay on register-file macros, 3 on the ``fakeram_256x128``
macros and 45 elsewhere. In the ``fakeram*`` abstracts the M4 blockage
covers the pins.

``make pnr-flow`` therefore gives the router a copy of each register-file
abstract, made by ``scripts/regfile_abstract.py`` in ``build/pnr/lef``, in
which the M4 blockage starts at the pin edge. The blockage only grows, so
the copy claims no routing space that the macro leaves free. An M4
blockage laid over the strip by a script before routing (attempt 2 of
``mz_txb``) did not help and was taken out again.

Gate-level runs
---------------

Both runs take the whole block, synthesized at the layout size into
``build/pnr/mz_top/synth``, with the kit's cell models and the
testbench's own macro models. Timing checks are off.

``make gate-test`` runs the top-level testbench with ``+TEST=fire_basic``
(two sessions, two fires each, four frames checked against the reference
model). ``make gate-reset`` holds reset for 16 cycles from an unknown
start, watches 4,400 cycles after it with quiet inputs (the initialization
sweep takes at most 4,200), and fails when a valid output is high in reset
or when a valid, ready, ``tlast``, ``rlast``, ``wlast`` or ``irq`` output is
unknown from the third reset cycle on.

The first two runs were made on RTL commit 339735d, on the netlist of
933,363 cells described in ``doc/synthesis.rst`` (Layout-size build), before
the last flags of the four output streams were qualified with their valid.

=====================  ==============================================================  ============
Run                    Result                                                          Time, memory
=====================  ==============================================================  ============
``make gate-test``     Passed: 4 frames matched, 10 events matched, 12 checks, no      101 s, 2.3 GB
                       mismatch
``make gate-reset``    Failed: ``s_axi_rlast``, ``m_axis_evt_tlast``,                  143 s, 2.0 GB
                       ``m_axis_tx_tlast`` and ``m_axi_ddr_wlast`` are unknown in
                       every cycle from the third reset cycle to the end of the
                       watch. Every valid, ready and ``irq`` output is known, and
                       every valid output is low in reset.
=====================  ==============================================================  ============

The same reset testbench on the RTL of the layout size fails the same way
on the same four outputs, so the netlist is not at fault. Each of them is
read from storage that no reset clears while its valid is low: the head of
the read and event FIFOs of the host unit (``mz_host_axi``,
``mz_host_evt``), the skid buffer of the MAC output (``mz_txb_beat``) and the
burst-length FIFO of the ring writer (``mz_rtx_wr``).

Commit 39da42c qualifies these four flags with their valid in ``mz_top``.
On that RTL (commit 13112bc) both runs were made again on a new netlist of
the layout size, 964,691 cells and 192,932.4 um², which the Makefile's rule
for ``build/pnr/mz_top/synth/mz_top.v`` synthesized. A first synthesis run was
stopped by the machine's out-of-memory handler after 27 minutes at 4.9 GB.
The second wrote the netlist after 61 minutes on two threads, and its
timing report of the netlist was then stopped, because the gate-level runs
do not read it.

=====================  ==============================================================  ============
Run                    Result on commit 13112bc                                        Time
=====================  ==============================================================  ============
``make gate-test``     Passed: 4 frames matched, 10 events matched, 8 frames with      227 s
                       correct IPv4 and TCP checksums in the capture, 12 checks, no
                       mismatch
``make gate-reset``    Passed: every valid output low in reset, and every control      184 s
                       output known from the third reset cycle to the end of the
                       4,400-cycle watch
=====================  ==============================================================  ============

What was not run
----------------

- ``make pnr`` over all of ``PNR_UNITS`` was not run as one command. Each
  unit passed ``make pnr-unit`` on its own, on the RTL commits given in
  `Results`_.
- The whole block was not laid out, so the registers and glue logic of
  ``mz_top`` and the skew between the ``clk`` pins of the units are not
  timed, and the setup of paths between units is timed only against the
  350 ps port delays.
- The timing report of the whole-block netlist for the gate-level runs
  (``timing.txt``, ``summary.txt``) was not written.
