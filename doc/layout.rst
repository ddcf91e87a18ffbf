Layout
======

The block is laid out at the layout size (8 sessions, 512 triggers, 64
templates, ``rtl/mz_layout.f``) on ASAP7 with the stock OpenROAD flow. At
this size synthesis gives 933,363 cells (``doc/synthesis.rst``, Layout-size
build). A block past 40,000 cells is laid out at reduced sizes or unit by
unit, and this one is laid out unit by unit. Every unit is synthesized on its
own from ``rtl/mz_layout.f`` and placed and routed from the same settings
(``syn/config.mk``) and constraints (``syn/mz_top.sdc``) as the whole block
would be. The tools that run each step are listed in ``tools/README.rst``.

Running it
----------

You run the layout from the top of the repository. Give the flow at most
four cores on a shared machine (``NPROC=4``).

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
Hold repair margin     20 ps
Register-file macros   abstracts with the M4 blockage over the pins (Register-file pins)
Constraints            ``syn/mz_top.sdc``, as for synthesis, with the reset timed
=====================  ==========================================================

Every input but ``clk`` has a maximum (350 ps) and a minimum (40 ps) input
delay, and every output a maximum (350 ps) and a minimum (20 ps) output
delay. The layout times the reset, which synthesis leaves out.

Sign-off checks
---------------

``syn/signoff.tcl`` runs in the flow's environment on the final database
with the extracted parasitics. A unit passes when all of these hold:

- setup and hold slack are not negative at WC and at BC, with propagated
  clocks,
- every signal net with two or more pins has wires,
- the router's violation report exists and lists no violation,
- every input and output has an input or output delay, and no endpoint is
  unconstrained.

The script writes its verdict to ``signoff/result.txt``, because the flow's
``run`` step does not pass on an exit code. ``scripts/pnr_report.py`` then
reads the flow's metrics, the sign-off log and the step times into
``figures.txt``. It fails when a report, a metric, a corner's slack line or
a stage's run time is missing, or when the sign-off log holds a line it
cannot parse.

The routed netlist, without fill, tap and decap cells, is checked against
the RTL of the same unit. Only a proof of equivalence passes. No answer
within the wall-clock budget (3,600 s) fails.

Results
-------

The figures were made on the RTL of commit 7964755, the last commit that
changed ``rtl/`` (``rtl_commit.txt``). The machine was shared and heavily
loaded (a load average of 70 to 100 on 8 cores) during every run, so the
run times are long for the design sizes.

Four units were taken through every step. ``mz_rx`` passes sign-off. The
other three have clean layouts and meet setup, but miss hold.

==============  ==========  ==========  ==========  ==========  ===========  ============  ===========
Unit            Setup WC    Hold WC     Setup BC    Hold BC     Router       Equivalence   Sign-off
                (ps)        (ps)        (ps)        (ps)        violations
==============  ==========  ==========  ==========  ==========  ===========  ============  ===========
``mz_rx``       +256.9      +45.5       +849.7      +1.7        0            no result     passed
``mz_host``     +90.7       +32.9       +702.4      -6.5        0            proved        failed
``mz_tmr``      +187.8      +16.1       +881.2      -14.1       0            proved        failed
``mz_txb``      +34.7       -54.5       +557.0      -62.1       0            proved        failed
==============  ==========  ==========  ==========  ==========  ===========  ============  ===========

Every one of them has no unrouted net and no port or endpoint without
constraints. ``mz_rx`` was laid out with the settings above. The
``mz_host`` row is of its run without the hold repair margin (attempt 4).
With the margin (attempt 5) it met setup by 90.3 ps at WC and 680.5 ps at
BC, met hold at WC by 21.5 ps and missed it at BC by 11.4 ps. ``mz_tmr``
had the margin only from global routing on, and ``mz_txb`` not at all,
because the margin was added while they ran.

``mz_rx`` (``make pnr-unit PNR_TOP=mz_rx NPROC=4``):

==============================================  ===================
Figure (``mz_rx``)                              Value
==============================================  ===================
Cells after synthesis, macros kept              32,971
Standard cells and macros                       58,824 and 16
Cell and macro area (um²)                       11,394.9
Die area (um²)                                  22,112.9
Utilization                                     54.5%
Router violations after the first pass, final   2,471, 0
Synthesis, flow and sign-off (s)                97, 2,205 and 21
==============================================  ===================

The equivalence check of the routed ``mz_rx`` was still searching after
1,080 s of its 3,600 s budget when these figures were written, so it has
no result here and ``make pnr-unit PNR_TOP=mz_rx`` has not passed.

``mz_host``, attempt 4 (``make pnr-unit PNR_TOP=mz_host NPROC=4``, ``figures.txt``):

==============================================  ===================
Figure (``mz_host``)                            Value
==============================================  ===================
Cells after synthesis, macros kept              19,367
Instances in the layout (with fill and taps)    92,744
Standard cells and macros                       42,997 and 18
Cell and macro area (um²)                       13,833.7
Die area (um²)                                  28,417.5
Utilization                                     51.2%
Router violations                               0
Unrouted signal nets                            0
Worst setup slack at WC (ps)                    +90.7
Worst hold slack at WC (ps)                     +32.9
Worst setup slack at BC (ps)                    +702.4
Worst hold slack at BC (ps)                     -6.5
Ports or endpoints without constraints          none
Equivalence of the routed netlist with the RTL  proved
==============================================  ===================

The failing hold path runs between two registers of the command queue
(``u_cmdq.stage_word`` to ``u_cmdq.words``) with 21 ps of clock skew and the
40 ps uncertainty.

================================  =========
Step of ``mz_host``               Seconds
================================  =========
Synthesis                         77
Floorplan and macro placement     55
Placement                         122
Clock tree                        145
Global route                      203
Detailed route                    167
Fill and final report             98
GDS merge                         230
Whole flow                        1,419
Sign-off checks                   57
Equivalence                       157
================================  =========

The stage logs of the flow add up to 1,026 s of its 1,419 s.

``mz_txb`` went through the same flow, settings and abstracts, but for the
hold repair margin, which was added after its clock tree was built. Its
layout has no router violation (3,233 after the first pass), no unrouted
net and no unconstrained port, and meets setup, but misses hold at both
corners on paths from its input ports:

==============================================  ===================
Figure (``mz_txb``)                             Value
==============================================  ===================
Cells after synthesis, macros kept              35,770
Standard cells and macros                       61,611 and 4
Cell and macro area (um²)                       8,512.0
Die area (um²)                                  14,830.4
Utilization                                     61.6%
Worst setup slack at WC and BC (ps)             +34.7 and +557.0
Worst hold slack at WC and BC (ps)              -54.5 and -62.1
Equivalence of the routed netlist with the RTL  proved
Synthesis, flow, sign-off, equivalence (s)      73, 2,106, 82 and 705
==============================================  ===================

The worst hold path starts at the input ``resend.data[62]``, whose minimum
delay of 40 ps is taken from the ideal clock edge, and ends at a register
that the clock tree reaches 217 ps later. The flow's hold repair found
5,745 such endpoints after the clock tree and stopped at its buffer limit
after 8,544 buffers. In the whole block these inputs come from registers
of other units on the same clock tree, so the unit's minimum input delay
leaves out the launching clock's own latency. The fix belongs in the
port delays of the unit runs, and it was not made.

``mz_tmr`` had the hold repair margin from global routing on, but not
during clock tree synthesis. Its layout is clean (1,017 router violations
after the first pass, none at the end), meets setup, and misses hold at BC
on a register-to-register path with 14 ps of clock skew
(``u_state.c4`` to ``u_state.c5``):

==============================================  ===================
Figure (``mz_tmr``)                             Value
==============================================  ===================
Cells after synthesis, macros kept              24,593
Standard cells and macros                       43,474 and 10
Cell and macro area (um²)                       8,231.3
Die area (um²)                                  15,911.6
Utilization                                     55.4%
Worst setup slack at WC and BC (ps)             +187.8 and +881.2
Worst hold slack at WC and BC (ps)              +16.1 and -14.1
Synthesis, flow and sign-off (s)                59, 2,005 and 25
==============================================  ===================

In ``mz_host`` and ``mz_tmr`` hold is met at WC and missed at BC. The flow
optimizes at WC (``CORNER = WC``), and its hold repair did not close the
fast corner. The 20 ps margin did not close it in ``mz_tmr`` or
``mz_host``, and ``mz_rx`` met hold at BC with it by 1.7 ps only.

Earlier attempts
~~~~~~~~~~~~~~~~

The slacks in this table are the flow's metrics after global routing
(``globalroute__timing__setup__ws`` and ``__hold__ws``), with wires
estimated from the global route. The router counts are those of its passes.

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

The two runs were made on RTL commit 339735d, on the netlist of 933,363
cells described in ``doc/synthesis.rst`` (Layout-size build).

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

What was not run
----------------

- ``mz_tmpl`` and ``mz_aes`` were synthesized but not placed, and
  ``mz_rtx``, ``mz_ghash``, ``mz_trig`` and ``mz_sess`` were not laid out
  with the settings above, so ``make pnr`` over all of ``PNR_UNITS`` has not
  passed. The whole block was not laid out.
- The equivalence check of ``mz_host`` after attempt 5 was not run, because
  its sign-off failed first, and that of ``mz_rx`` had not ended.
- The unit runs time their input ports against an ideal launching clock,
  which is the cause of the ``mz_txb`` hold misses. The port delays of the
  unit runs were not changed.
