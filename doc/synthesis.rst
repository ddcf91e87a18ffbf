Synthesis
=========

The block is synthesized whole at the full size (64 sessions, 4,096 triggers,
512 templates) for the ASAP7 slow corner with the RVT standard cells and the
platform's fakeram macros. The RAM wrappers place every array of more than
4,096 bits in macros and keep smaller ones in flops. One clock of 1,739 ps
(575 MHz) runs the whole design. The tools that run each step and their
versions are listed in ``tools/README.rst``.

Running it
----------

You run the checks and synthesis from the top of the repository:

.. list-table::
   :header-rows: 1
   :widths: 15 60 20

   * - Make target
     - What it does
     - Output
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the full, layout and formal builds, then on the full build with its checkers
     - ``build/lint/``
   * - ``make elab``
     - Design rule check of ``rtl/mz_full.f``: latches, combinational loops, undriven and multiply driven nets
     - ``build/elab/``
   * - ``make synth``
     - Full-size synthesis, then timing of the netlist under ``syn/mz_top.sdc``
     - ``build/synth/``

``make synth`` writes the netlist, the cells and area (``area.txt``), the worst
paths (``timing.txt``) and a summary with the area, the worst setup slack and
the synthesis estimate of the layout. The slack of ``timing.txt`` takes an
ideal clock and wires by fan-out. The estimate adds wires, the clock tree and
port buffers, so it is the better guide before layout.

Lint waivers are in ``lint/waivers.vlt``, each with its reason. slang runs with
its default warnings as errors (``lint/slang.f``).

Constraints
-----------

The constraints are in ``syn/mz_top.sdc``. Times are in picoseconds.

==========================  ========================================================
Item                        Value
==========================  ========================================================
Clock ``clk``               1,739 ps, 40 ps uncertainty (100 ps while synthesis builds)
Input delay                 350 ps maximum, 40 ps minimum, on every input but ``clk``
Output delay                350 ps maximum, 20 ps minimum, on every output
Input drive                 ``BUFx2_ASAP7_75t_R``
Output load                 2 fF
==========================  ========================================================

There is one timing exception. During synthesis the reset input is a false
path, because its net has no buffer tree before placement and its fan-out
would set the worst path. The timing report after synthesis and the layout
flow both time the reset.

Synthesis builds the netlist for 100 ps of clock uncertainty, 60 ps more than
the timing report and the layout take. Synthesis trades every picosecond of
slack for area, so without this margin a unit that meets the clock alone by a
few picoseconds loses up to 150 ps in the merged design, where its high
fan-out nets are buffered only in layout. The worst slack of ``timing.txt``
is timed at 40 ps. The estimate of the layout in the summary is the one that
synthesis reports, and so it is taken at 100 ps.

On the RTL of commit ``29fdcaf`` the margin changed the figures of ``make
synth NPROC=2`` (whole design) and ``make synth TOP=mz_tmr NPROC=2`` as
follows.

==========================================  ==================  ==================
Figure                                      Without the margin  With the margin
==========================================  ==================  ==================
Whole design, worst slack (ps)              -244.2              -202.3
Whole design, total negative slack (ps)     -42,041.8           -37,611.0
Whole design, failing endpoints             946                 618
Whole design, estimate of the layout        met, 5 ps (at 40)   missed by 39 ps (at 100)
Whole design, cells                         1,420,205           1,424,340
Timer unit alone, worst slack (ps)          96.3                100.8
==========================================  ==================  ==================

In the whole design without the margin, the timer unit's install pick in
front of its acknowledgment subtract failed by 244.2 ps, 61 endpoints in
all, although the unit alone met the clock by 96.3 ps. With the margin no
timer endpoint fails.

Merged design with the synthesis margin
---------------------------------------

The whole design was synthesized twice with the margin, with ``make synth
NPROC=2`` on two cores of a machine that other jobs shared. The seventh run is
of commit ``04397c8``, which merges the unit changes of the sections below
(trigger, template, frame builder, session unit, cipher and GHASH units). The
eighth run is of commit ``bb4364b``, which adds one change to the session
scheduler: the hazard and fire bits of stage C are formed from its one-hot
session and two flags instead of vectors loaded behind the late advance of
stage B, which had failed in the seventh run. Every failing endpoint of the
seventh run was gone in the eighth, but other paths failed instead, as they
move from run to run.

==========================================  ==================  ==================
Figure                                      Seventh run         Eighth run
==========================================  ==================  ==================
Commit                                      ``04397c8``         ``bb4364b``
Worst slack, ideal clock (ps)               -32.1               -110.3
Total negative slack (ps)                   -2,260.8            -3,888.9
Failing endpoints                           107                 124
Estimate of the layout (at 100 ps)          met, 72 ps          met, 32 ps
Cells                                       1,464,687           1,463,658
Registers                                   283,831             283,703
Area (um²)                                  436,774.9           436,666.3
Run time (2 threads)                        14 min 41 s         21 min 11 s
Memory                                      not measured        7.7 GiB
==========================================  ==================  ==================

The clock is missed in both runs. The best figure is the seventh run's
-32.1 ps, against -244.2 ps for commit ``29fdcaf`` without the margin and
-301.9 ps in the sixth run.

.. table:: Failing endpoints by unit, seventh run

   ==========  =========  ================  =====================
   Unit        Endpoints  Worst slack (ps)  Total negative (ps)
   ==========  =========  ================  =====================
   mz_sess     106        -32.1             -2,254.6
   mz_txb      0          met               0
   mz_trig     0          met               0
   mz_tmpl     0          met               0
   mz_ghash    1          -7.5              -7.5
   mz_aes      0          met               0
   mz_rtx      0          met               0
   mz_tmr      0          met               0
   mz_rx       0          met               0
   mz_host     0          met               0
   ==========  =========  ================  =====================

.. table:: Failing endpoints by unit, eighth run

   ==========  =========  ================  =====================
   Unit        Endpoints  Worst slack (ps)  Total negative (ps)
   ==========  =========  ================  =====================
   mz_sess     25         -65.5             -548.6
   mz_txb      1          -8.2              -8.2
   mz_trig     68         -81.3             -2,709.5
   mz_tmpl     27         -37.9             -391.3
   mz_ghash    0          met               0
   mz_aes      0          met               0
   mz_rtx      0          met               0
   mz_tmr      0          met               0
   mz_rx       3          -110.3            -230.3
   mz_host     0          met               0
   ==========  =========  ================  =====================

In the seventh run 106 of the 107 failing endpoints were the stage C hazard
and fire bits of the session scheduler, from the admission check of stage C
through the advance of stage B. In the eighth run the worst paths are the
oldest-entry pick of the trigger unit's order stage (68 endpoints, including
28 from the session unit's skid register through the order stage's aside
slot), the template stream's data register from the MAC's ``tready`` input,
the issued ``snd_nxt`` carry of the session commit block, and one checksum
pair of the receive unit (-110.3 ps), which met in the seventh run. After the
scheduler change, the session unit alone (``make synth TOP=mz_sess NPROC=2``)
gave -30.8 ps with 19 failing endpoints, all from the host command words of
the control block into the write pointers of the host-send block.

.. table:: The 20 worst endpoints of the eighth run

   ======  ==========================================================  ==========================================
   Slack   Endpoint                                                    Start
   ======  ==========================================================  ==========================================
   -110.3  ``u_rx.u_csum.ip_pair[1][15]``                              ``u_rx.u_parse.held_last``
   -81.3   ``u_trig.u_order.pick_onehot[8]``                           ``u_trig.u_order.oldest[0]``
   -81.3   ``u_trig.u_order.pick_onehot[19]``                          ``u_trig.u_order.oldest[0]``
   -81.3   ``u_trig.u_order.pick_onehot[22]``                          ``u_trig.u_order.oldest[0]``
   -81.3   ``u_trig.u_order.pick_onehot[26]``                          ``u_trig.u_order.oldest[0]``
   -81.3   ``u_trig.u_order.pick_onehot[29]``                          ``u_trig.u_order.oldest[0]``
   -81.3   ``u_trig.u_order.pick_onehot[33]``                          ``u_trig.u_order.oldest[0]``
   -81.3   ``u_trig.u_order.pick_onehot[35]``                          ``u_trig.u_order.oldest[0]``
   -81.3   ``u_trig.u_order.pick_onehot[38]``                          ``u_trig.u_order.oldest[0]``
   -81.3   ``u_trig.u_order.pick_onehot[5]``                           ``u_trig.u_order.oldest[0]``
   -75.6   ``u_trig.u_order.pick_onehot[1]``                           ``u_trig.u_order.oldest[0]``
   -75.6   ``u_trig.u_order.pick_onehot[3]``                           ``u_trig.u_order.oldest[0]``
   -75.6   ``u_trig.u_order.pick_onehot[9]``                           ``u_trig.u_order.oldest[0]``
   -75.6   ``u_trig.u_order.pick_onehot[17]``                          ``u_trig.u_order.oldest[0]``
   -75.6   ``u_trig.u_order.pick_onehot[27]``                          ``u_trig.u_order.oldest[0]``
   -71.2   ``u_trig.u_order.pick_onehot[30]``                          ``u_trig.u_order.oldest[0]``
   -70.9   ``u_trig.u_order.pick_onehot[7]``                           ``u_trig.u_order.oldest[0]``
   -70.9   ``u_trig.u_order.pick_onehot[10]``                          ``u_trig.u_order.oldest[0]``
   -70.9   ``u_trig.u_order.pick_onehot[18]``                          ``u_trig.u_order.oldest[0]``
   -70.9   ``u_trig.u_order.pick_onehot[21]``                          ``u_trig.u_order.oldest[0]``
   ======  ==========================================================  ==========================================

Merged design after the slot, wait limit and held spec = none fixes
-------------------------------------------------------------------

The eleventh run is of commit ``6f54a84``. It adds the frame builder's head
move when a drop meets a fire, the wait of a fire counted into the frame
builder's slots with the drop of a late fire, the count of descriptors owed
by the frames ahead of a held fire and the DESC wait of a held ``spec =
none`` fire. It was made with ``make synth NPROC=2`` on a machine that other
jobs shared, and took about 10 minutes. The clock is missed again, and the
best figure stays the seventh run's -32.1 ps.

==========================================  ==================
Figure                                      Eleventh run
==========================================  ==================
Commit                                      ``6f54a84``
Worst slack, ideal clock (ps)               -80.2
Total negative slack (ps)                   -18,099.2
Failing endpoints                           575
Estimate of the layout (at 100 ps)          met, 18 ps
Cells                                       1,500,947
Registers                                   288,460
Area (um²)                                  442,081.4
==========================================  ==================

.. table:: Failing endpoints by unit, eleventh run

   ==========  =========  ================  =====================
   Unit        Endpoints  Worst slack (ps)  Total negative (ps)
   ==========  =========  ================  =====================
   mz_sess     6          -42.5             -110.2
   mz_txb      1          -7.2              -7.2
   mz_trig     3          -28.5             -68.2
   mz_tmpl     0          met               0
   mz_ghash    134        -80.2             -5,788.3
   mz_aes      0          met               0
   mz_rtx      428        -62.6             -12,060.4
   mz_tmr      1          -3.0              -3.0
   mz_rx       2          -34.5             -60.8
   mz_host     0          met               0
   ==========  =========  ================  =====================

The worst endpoints are the keystream open bits of the GHASH unit's
precompute (``u_ghash.u_pre.ks_open``) from ``ev_load_sid``, and the ring
manager's write packer lines (``u_rtx.u_wpack.u_lines.mem``) from the write
FIFO, neither of which this change touched. The ring manager alone meets the
clock by 99.1 ps. The session unit's stage C and stage A paths, which failed
982 endpoints in the tenth run, fail 6 here, in ``u_ctl.state`` from
``host_hb_sid``. The paths that fail move with the netlist from run to run.

The changed units were also synthesized alone with ``make synth TOP=unit
NPROC=2`` on the RTL of ``6f54a84``.

==========  ========  ================  ==============================================================
Unit        Commit    Worst slack (ps)  Worst path
==========  ========  ================  ==============================================================
mz_txb      6f54a84   +16.9             ``u_ctl.pid_q`` through the prepare age and the port count to
                                        ``job.port_free_in``
mz_sess     6f54a84   -56.0             ``u_sched.tail_near_q`` to the stage A request ``u_sched.a_req``
mz_rtx      43decf5   +99.1             to ``u_desc.u1_sid`` of the ring-edge refresh pick
==========  ========  ================  ==============================================================

The frame builder keeps no 50 ps margin after two attempts on this change
(+3.0 ps and +16.9 ps), on a path that the change did not touch. The session
unit misses the clock on the stage A request pick, which the fire's age
reaches. A form of the held ``spec = none`` change that refused the fire at
its take gave -72.8 ps on the same pick.

Merged design after the timer, descriptor and held-fire fixes
-------------------------------------------------------------

The tenth run is of commit ``97363fb``. It adds the timer unit's turns for
installs, DDR errors and visits, the descriptor pop test that is dropped with
its head, the session table's ACK beside an install, the template stream's
row pointer, the stale-slot mark on four record bits and the held fire that
is prepared while its message's last segment is on the wire. It was made with
``make synth NPROC=3`` on a machine that other jobs shared, and took about 9
minutes. The clock is missed again, and the best figure stays the seventh
run's -32.1 ps.

==========================================  ==================
Figure                                      Tenth run
==========================================  ==================
Commit                                      ``97363fb``
Worst slack, ideal clock (ps)               -181.4
Total negative slack (ps)                   -64,198.5
Failing endpoints                           1,042
Estimate of the layout (at 100 ps)          met, 43 ps
Cells                                       1,484,797
Registers                                   287,977
Area (um²)                                  441,169.5
==========================================  ==================

.. table:: Failing endpoints by unit, tenth run

   ==========  =========  ================  =====================
   Unit        Endpoints  Worst slack (ps)  Total negative (ps)
   ==========  =========  ================  =====================
   mz_sess     982        -181.4            -62,606.5
   mz_txb      0          met               0
   mz_trig     4          -52.4             -98.9
   mz_tmpl     0          met               0
   mz_ghash    39         -56.6             -1,398.9
   mz_aes      0          met               0
   mz_rtx      0          met               0
   mz_tmr      6          -12.9             -26.8
   mz_rx       11         -38.7             -68.4
   mz_host     0          met               0
   ==========  =========  ================  =====================

The session unit's worst endpoints are the prepare requests of ``u_prep``
from the stage C checks of the scheduler, and the stage A request bits from
the registered held-fire port test. The ring manager's write packer, which
failed 500 endpoints in the ninth run, meets the clock here, so those paths
moved with the netlist rather than with its RTL.

Each changed unit was also synthesized alone with ``make synth TOP=unit
NPROC=2`` on the RTL its own change left.

==========  ========  ================  ==============================================================
Unit        Commit    Worst slack (ps)  Worst path
==========  ========  ================  ==============================================================
mz_tmr      7b79bf2   +26.0             ``u_state.s2_sample`` to ``u_rtt.error_a``, not changed
mz_rtx      fddc420   +69.4             ``hold_q`` to ``u1_sid`` of the ring-edge refresh pick, not changed
mz_tmpl     00151be   -110.7            ``u_store.init_done`` to ``u_ctr.set_bcd``, not changed
mz_txb      4cebe75   +82.9             ``job.alt_lead_id`` to ``u_ctl.tag_q``
mz_sess     97363fb   -97.3             ``u_table.ack_wnd`` to ``u_table.wnd_edge``
==========  ========  ================  ==============================================================

The first form of the timer unit's change missed the clock by 15.2 ps on
the take path, from the read address through the busy test into the record
picker. The busy test now reads a registered one-hot of the pick, and the
take path has 102.3 ps of slack. The unit misses the 50 ps margin on the
round-trip estimator, which it met by 105 ps in a run of the earlier RTL.
The session unit alone, with the held-fire port test still read from the
port count in the cycle of the read, missed the clock by 329.8 ps from that
input. The test is now registered, and no input port or the output register
reaches the fire vector.

The frame builder and the session unit were synthesized alone again after
the frame builder began to drop fires that wait past ``FIRE_WAIT_LIMIT`` and
to move its head only once when a drop meets a fire (commit ``3010eb6``,
``make synth TOP=unit NPROC=2``). The frame builder meets the clock by
3.0 ps, on the path from ``job.prep_alt_id`` through ``job.ready`` and the
accept into ``u_ctl.pay_sum_q``, which is short of the 50 ps margin. A run
of the earlier RTL on the same machine gave 82.9 ps. The copy room of a
taken job now adds the job's whole payload length and lets the job's kind
pick the room at the end, and the tag registers pick their variant with a
copy of their own. Before these two changes the unit missed the clock by
8.8 ps on the copy room, and after the first it met the clock by 0.9 ps on
the tag registers. The session unit misses the clock by 51.4 ps from the
``rst`` port, which has no buffer tree before placement, and by 40.3 ps
from ``u_sched.tail_near_q`` to the stage A request ``u_sched.a_req``, with
a total negative slack of -280.8 ps on 20 endpoints. A run of the earlier
RTL on the same machine gave -97.3 ps, -12,856.1 ps and 271 endpoints, with
-17.9 ps on the stage A path. The fire's age joins the fire pool's take and
the stage A registers, so the stage A path is one that the change reaches.

Merged design after the port fixes
----------------------------------

The ninth run is of commit ``115f662``, which merges the fixes of the tick
framing, the enable hold, the trigger placement, the late fire data, the
fire pool, the handback's DDR wait, the resend slots and the timer unit's
session records. It was made with ``make synth NPROC=3`` on a machine that
other jobs shared. The clock is missed again, and the best figure stays the
seventh run's -32.1 ps.

==========================================  ==================
Figure                                      Ninth run
==========================================  ==================
Commit                                      ``115f662``
Worst slack, ideal clock (ps)               -136.4
Total negative slack (ps)                   -20,478.6
Failing endpoints                           678
Estimate of the layout (at 100 ps)          met, 3 ps
Cells                                       1,485,682
Registers                                   286,978
Area (um²)                                  440,312.4
Run time (3 threads)                        8 min 22 s
==========================================  ==================

.. table:: Failing endpoints by unit, ninth run

   ==========  =========  ================  =====================
   Unit        Endpoints  Worst slack (ps)  Total negative (ps)
   ==========  =========  ================  =====================
   mz_sess     174        -136.4            -4,907.4
   mz_txb      0          met               0
   mz_trig     0          met               0
   mz_tmpl     0          met               0
   mz_ghash    0          met               0
   mz_aes      0          met               0
   mz_rtx      500        -106.5            -15,545.8
   mz_tmr      4          -16.5             -24.9
   mz_rx       0          met               0
   mz_host     0          met               0
   ==========  =========  ================  =====================

The session unit's worst endpoints are the stage A request bits of the
scheduler, from the started-message bits of the host-send block. The ring manager's 500 endpoints are
the line registers of the write packer, loaded from the write FIFO's output
register through an enable of high fan-out. The ring manager alone met the
clock by 145.8 ps on nearly the same RTL (``make synth TOP=mz_rtx NPROC=2``),
so its miss here comes from the loads of the whole design.

The session unit was synthesized alone on commit ``fd755ac``, which only
names the failing check of a job by one function in its admission
(``make synth TOP=mz_sess NPROC=3``). It misses the clock by 167.5 ps, with
a total negative slack of -16,915.7 ps on 420 endpoints, again the stage A
request bits from the started-message bits, and its estimate of the layout
is met by 77 ps.

Fourth run, as committed
------------------------

This was the figure of the whole design until the sixth run below. After the third run, every unit's failing paths were fixed in the RTL and each unit was synthesized alone (sections below), and then ``make synth`` was run on the whole design at commit ``c65ed19``, with TLS host sends built. Later commits changed the session unit's job builder and commit pipeline (the issued ``snd_nxt`` is sampled with its pending carry); they were synthesized with ``make synth TOP=mz_sess`` only. The run took 16 minutes on 4 threads.

================================================  ===================  ===================
Figure                                            Third run            Fourth run
================================================  ===================  ===================
Cells                                             1,321,653            1,369,854
Registers                                         248,834              260,162
Area (um²)                                        not recorded         422,891.7
Worst setup slack, ideal clock (ps)               -3,021.1             -189.2
Total negative slack (ps)                         -4,116,969           -65,015
Endpoints with negative slack                     4,830                1,193
Estimate of the layout                            met, 18 ps to spare  met, 23 ps to spare
================================================  ===================  ===================

The design still misses 1,739 ps by 189 ps at the slow corner with an ideal clock. This is the second attempt at closing it, so the miss stands in the README's known issues with this figure. The synthesis estimate of the layout, which buffers the remaining high-fanout nets, meets the clock.

.. table:: Failing endpoints per unit, fourth run

   =========  ==========  ================  ================
   Unit       Failing     Total negative    Worst slack (ps)
              endpoints   slack (ps)
   =========  ==========  ================  ================
   mz_sess    1,043       -53,241           -189.2
   mz_ghash   128         -10,686           -173.4
   mz_tmr     20          -1,018            -120.3
   mz_rtx     2           -66               -39.3
   mz_trig    0           0                 met
   mz_tmpl    0           0                 met
   mz_txb     0           0                 met
   mz_rx      0           0                 met
   mz_aes     0           0                 met
   mz_host    0           0                 met
   =========  ==========  ================  ================

The 20 worst paths, one for each pair of start and end register groups, and the fix each needs:

.. table:: Worst paths, fourth run

   ======  ===============================================  ===============================================  ========================================================
   Slack   From                                             To                                               Fix
   ======  ===============================================  ===============================================  ========================================================
   -189.2  ``u_sess.u_sched.a_valid``                       ``u_sess.u_sched.a_hot``                         Register the stage-B advance and decode the hazard
                                                                                                             session a stage earlier
   -173.4  ``u_aes.u_keyexp.rk_waddr_q``                    ``u_ghash.u_pre.u_pow.key_wait``                 Register the hash key write and its session decode before
                                                                                                             the per-session key store
   -124.3  ``u_aes.u_keyexp.rk_waddr_q``                    ``u_ghash.u_pre.u_pow.pow_valid``                Same register as above
   -120.3  ``u_tmr.u_state.c6``                             ``u_tmr.u_state.c7``                             Split the stage-7 sum over two stages of the sweep
   -104.7  ``u_sess.u_sched.u_tsclk.state``                 ``u_sess.u_sched.u_tsclk.acc_sum``               Carry-save the timestamp accumulator
   -103.3  ``u_sess.u_hsend.sel_started``                   ``u_sess.u_hsend.host_req``                      Register the started-message selection
   -100.6  ``u_sess.frame_q.id``                            ``u_sess.u_commit.msg_com``                      Decode the frame's job one-hot when it is registered
   -96.5   ``u_tmr.u_state.u_rtt.rttvar4_b``                ``u_tmr.u_state.u_rtt.rto_raw_c``                Carry-select the RTO sum
   -95.3   ``u_sess.u_sched.u_tsclk.state``                 ``u_sess.u_sched.u_tsclk.state``                 Same as the accumulator above
   -91.8   ``u_tmr.u_state.s2_cur``                         ``u_tmr.u_state.u_cc.cwnd_less_acked_a``         Subtract from both candidate words before the pick
   -80.4   Timer state RAM read                             ``u_tmr.u_state.s2_ka_age``                      Register the read data before the keepalive age
   -72.5   ``u_ghash.u_pre.u_chain.next``                   ``u_ghash.u_pre.u_pass.u_fin.count``             Take the finish count from a register
   -72.0   ``u_sess.u_sched.a_valid``                       ``u_sess.u_sched.a_req``                         Same as the stage-B advance above
   -62.0   ``u_sess.u_hsend.rr_ptr``                        ``u_sess.u_hsend.rr_ptr``                        Two-level round-robin pick over the 64 sessions
   -47.4   ``u_sess.u_commit.used``                         ``u_sess.u_sched.a_req``                         Register the used count as a flag
   -42.1   ``u_sess.u_sched.u_tsclk.ts_clock``              ``u_sess.u_sched.u_build.take_tsval``            Register the timestamp per session before the job build
   -39.3   ``u_rtx.u_rd.cur_off``                           ``u_rtx.u_rd.arlen``                             Size both burst lengths before the pick
   -35.3   ``u_ghash.u_pre.u_scan.match``                   ``u_ghash.u_pre.u_scan.match``                   Split the group scan over two stages
   -34.8   ``u_sess.u_sched.a_valid``                       ``u_sess.u_sched.ack_pend``                      Same as the stage-B advance above
   -32.4   ``u_sess.u_sched.u_tsclk.state``                 ``u_sess.u_sched.u_tsclk.acc_carry``             Same as the accumulator above
   ======  ===============================================  ===============================================  ========================================================

Several of these paths met in the unit runs, in which synthesis had less to do. The unit figures differ from run to run by up to about 150 ps, because synthesis spends spare time on area once its estimate of the layout meets the clock.


Fifth run, unit by unit
-----------------------

The session and GHASH units were changed for the paths of the fourth run that start and end in them. Each unit was synthesized alone after each change with ``make synth TOP=mz_sess NPROC=2`` or ``make synth TOP=mz_ghash NPROC=2``, and the whole design was not synthesized again. In a unit run the unit is the top, so its inputs carry the 350 ps input delay of ``syn/mz_top.sdc``, and the timing report times the ``rst`` port, which has no buffer tree before placement. In the whole design these inputs come from registers of other units and of ``mz_top``. The worst slack and the total negative slack are those of ``timing.txt``, and the failing endpoints are the lines of ``endpoints.txt``. The run time is the wall time of the make call on a machine shared with other jobs.

.. list-table:: Unit runs, fifth run
   :header-rows: 1

   * - Unit and run
     - RTL
     - Worst slack (ps)
     - Total negative slack (ps)
     - Failing endpoints
     - Of them from ``rst``
     - Run time
   * - ``mz_sess`` 1
     - As committed before these changes
     - -174.6
     - -199,541.8
     - 2,484
     - 1,727
     - 3 min 29 s
   * - ``mz_sess`` 2
     - Message count, timestamp step, scheduler hazards
     - -221.9
     - -82,780.8
     - 1,077
     - 0
     - 8 min 12 s
   * - ``mz_sess`` 3
     - Fires in the pipeline per session
     - -224.6
     - -53,934.5
     - 621
     - 0
     - 5 min 57 s
   * - ``mz_sess`` 4
     - Copy kinds per stage, tick from the fire request
     - -133.0
     - -3,603.2
     - 80
     - 0
     - 5 min 11 s
   * - ``mz_sess`` 5
     - ``snd_nxt`` sampled after its carry
     - -240.2
     - -16,526.9
     - 216
     - 79
     - 14 min 29 s
   * - ``mz_sess`` 6
     - Stages A and C load only when empty, tick period and flight count in registers, timestamp sum resolved by shifting
     - -141.9
     - -9,376.7
     - 182
     - 32
     - 6 min 18 s
   * - ``mz_sess`` 7
     - Record step formed both ways, next second from the register
     - -161.0
     - -3,082.8
     - 70
     - 1
     - 6 min 7 s
   * - ``mz_sess`` 8
     - Timestamp offset added after the header register, both remainder steps side by side
     - -144.4
     - -137,200.4
     - 2,245
     - 1,855
     - 13 min 7 s
   * - ``mz_sess`` 9
     - Stages A and C take a job in the cycle their job leaves again
     - -179.7
     - -17,763.3
     - 430
     - 153
     - 10 min 8 s
   * - ``mz_ghash`` 1
     - As committed before these changes
     - -32.2
     - -5,887.4
     - 203
     - 0
     - 3 min 23 s
   * - ``mz_ghash`` 2
     - Hash key write registered
     - +14.0
     - 0
     - 0
     - 0
     - 14 min 22 s

The estimate of the layout met the clock in every run but ``mz_sess`` 6, 7 and 8, which it missed by 31, 43 and 64 ps. In run 9 it met the clock with 35 ps to spare. The runs show how far the slack of unchanged paths moves between runs. The path from ``u_commit.take_rec`` to ``iss_rec`` missed by 6.0 ps in run 2 and by 111.7 ps in run 6 with the same logic on that path, and the ``rst`` port failed 1,727 endpoints in run 1 and none in run 2.

The paths of the fourth run and the unit runs were changed as follows.

.. list-table:: Paths changed
   :header-rows: 1

   * - Path
     - Slack before (ps)
     - Change
   * - ``u_sched.a_valid`` to ``a_hot``, ``a_req`` and ``ack_pend``
     - -189.2, -72.0, -34.8 (fourth run)
     - The hazard of every session, the fires in stages A and C and the copy kind of each stage sit in registers of their own. The session of each request is decoded apart, the control pick stays one-hot, and the tick is loaded from the fire request without the pick. Runs 6 to 8 also loaded stages A and C only when they were empty, so that neither load waited for the checks of stage C. That change was taken back, because the extra cycles delayed the second fire after an aborted first from 3 to 5 cycles (``top_tls_second_fire_abort``, limit 3).
   * - ``u_aes.u_keyexp.rk_waddr_q`` to ``u_pow.key_wait`` and ``pow_valid``
     - -173.4, -124.3 (fourth run)
     - The key write is registered with its session decoded, and its session register loads only with a new key, so that synthesis no longer merges it with the round-key address of the key expander.
   * - ``u_tsclk.state`` to ``acc_sum``, ``state`` and ``acc_carry``
     - -104.7, -95.3, -32.4 (fourth run), -78.0 from ``chunk`` to ``acc`` (run 5)
     - The carry-save sum is resolved by shifting both halves and the result, with no indexed chunk. The load cycle is flagged a cycle ahead.
   * - ``u_tsclk.ptp_q`` to ``diff_q`` and ``wrap_q``
     - -20.6, -36.5 (run 1)
     - A step is decided on the low 12 bits with compares of the high bits, and the next second is formed from the register of the cycle before.
   * - ``frame_q.id`` to ``u_commit.msg_com``
     - -100.6 (fourth run), -161.6 on 679 endpoints (run 1)
     - The end of a host segment is registered with its session decoded, and its bytes are added a cycle later. A completion in the cycle between reads the pending sum.
   * - ``u_commit.used`` to ``u_sched.a_req`` and ``c_chk``
     - -47.4 (fourth run), -79.2 (run 2)
     - The count of frames in flight is kept in a register, and a checker assertion compares it with the entries in use.
   * - ``u_sched.a_req`` to ``u_build.take_nxt``
     - -133.0 (run 4)
     - The builder samples ``snd_nxt`` only when no carry waits for its high half, so the sample needs no adder. A job of a session whose issued numbers changed two cycles earlier waits one cycle more.
   * - ``cfg.timer_tick`` to ``u_ctl.tick_count``
     - -42.1 (run 4)
     - The tick period is registered on entry.
   * - ``u_commit.take_rec`` to ``iss_rec``
     - -111.7 (run 6)
     - The record number is stepped up and down from the value alone, and the direction picks at the end.
   * - The header RAM to ``u_build.take_tsval``
     - -87.5 (run 7)
     - The session's timestamp offset is added to the sampled clock after the header register, in the job build.
   * - ``u_tsclk.same_sec_q`` to ``carry_q``
     - -84.7 (run 7)
     - The remainder is stepped by both kinds of step side by side, and the second decides at the end.

Paths left
~~~~~~~~~~

The GHASH unit met the clock in its last run (``mz_ghash`` 2, +14.0 ps). The session unit still misses the clock in its last run (``mz_sess`` 9, the RTL as committed). Of its 430 failing endpoints 153 start at the ``rst`` port. The others are these:

- The stage-B advance of the scheduler into the stage C registers and the stage C hazards (-179.7 ps on 91 endpoints of ``c_chk``, -88.3 ps on 127 endpoints of ``c_hazard`` and ``c_fire_hot``), from the session states of ``u_ctl`` through the checks of stage C. Loading stage C only when it is empty removed these paths in runs 6 to 8, but cost the second fire after an aborted first two cycles, so the stage C checks must be shortened instead.
- The host-send unit, ``u_hsend`` (-92.2 ps, 44 endpoints).
- The template setup of ``u_table`` from the install words of ``u_ctl`` (-89.8 ps) and its window edges (-0.2 ps).
- The remainder of the timestamp clock into ``carry_q`` (-16.9 ps).

In run 8 the completion of a cut message in ``u_commit`` (-64.6 ps) and the timestamp sum of the job build into the flight table and the output registers (-48.3 ps) also missed. They met in run 9.

These paths of the fourth run were not changed:

- The started-message selection and the round-robin pick of host sends in ``u_hsend`` (-103.3 and -62.0 ps in the fourth run). In the unit runs the host-send unit missed by up to 161.0 ps, from its queue RAM and from the ``tmr_req`` port.
- The finish count of ``u_pass`` (-72.5 ps) and the group scan of ``u_scan`` (-35.3 ps) in the fourth run. Both met in the unit runs of the GHASH unit.
- The install session of the precompute engine (``u_pre.ev_inst_sid``) into the chain state (-29.4 ps in ``mz_ghash`` 1), which met in ``mz_ghash`` 2.
- The drain limit of ``u_ctl`` (up to -27.3 ps) and the issued ``snd_nxt`` adders of ``u_commit`` (up to -12.6 ps) in earlier unit runs.
- Paths from input ports of the unit (``hs.sid`` into ``u_hs.count``, -32.2 ps in ``mz_ghash`` 1), which carry the 350 ps input delay of a unit run.



Sixth run, merged design
------------------------

After the fifth run the hit-time start of fires (prepare IDs in ``u_sess.u_prep``, per-ID buffers in the template unit and the frame builder), the message-start confirmation and drain end in the session unit, the timer and ring-manager pipeline changes and the module splits were merged. ``make synth NPROC=4`` was then run on the whole design at commit ``7a7291a``. Two later commits are not in it: the resend reader fix with the registered ring size of ``mz_rtx_desc`` (``make synth TOP=mz_rtx`` meets the clock by 0.1 ps) and the last flags of the output streams qualified with their valid in ``mz_top``.

================================================  ===================
Figure                                            Sixth run
================================================  ===================
Cells                                             1,429,697
Registers                                         273,724
Area (um²)                                        431,567.8
Worst setup slack, ideal clock (ps)               -301.9
Total negative slack (ps)                         -221,307
Endpoints with negative slack                     1,968
Estimate of the layout                            missed by 158 ps
================================================  ===================

This is the third attempt at closing the clock, and the design misses 1,739 ps at the slow corner. The miss stands in the README's known issues with this figure. The fourth run's -189.2 ps is the best whole-design figure so far, of RTL without the hit-time start.

.. table:: Failing endpoints per unit, sixth run

   =========  ==========  ================  ================
   Unit       Failing     Total negative    Worst slack (ps)
              endpoints   slack (ps)
   =========  ==========  ================  ================
   mz_sess    1,723       -209,966          -301.9
   mz_trig    128         -7,286            -177.2
   mz_ghash   11          -661              -125.7
   mz_rtx     10          -299              -91.2
   mz_txb     28          -1,527            -77.4
   mz_tmr     18          -530              -73.8
   mz_tmpl    49          -1,026            -55.5
   mz_rx      1           -15               -15.2
   mz_aes     0           0                 met
   mz_host    0           0                 met
   =========  ==========  ================  ================

Most of the new negative slack is in the prepare-ID logic of the session unit. The job allocation of the scheduler and the session states of ``u_ctl`` reach the request and release registers of ``u_prep`` in one cycle. Registering the release at the job's take, and the session state that the give reads, are the first fixes for a fourth attempt.

.. table:: Worst paths, sixth run

   ======  ===========================================  ===========================================
   Slack   From                                         To
   ======  ===========================================  ===========================================
   -301.9  ``u_sess.u_sched.out_job``                   ``u_sess.u_prep.req``
   -261.9  ``u_sess.u_ctl.state``                       ``u_sess.u_prep.req``
   -244.9  ``u_sess.u_ctl.state``                       ``u_sess.u_prep.want``
   -217.2  ``u_sess.u_sched.u_build``                   ``u_sess.u_sched.spare_job``
   -216.6  ``u_sess.u_sched.u_build``                   ``u_sess.u_sched.out_job``
   -198.5  ``u_sess.u_sched.u_build``                   ``u_sess.u_sched.c_chk``
   -196.6  ``u_sess.u_ctl.state``                       ``u_sess.u_prep.out_id``
   -179.2  ``u_sess.u_ctl.state``                       ``u_sess.u_prep.flight_prep``
   -177.2  ``u_sess.u_fire.hit_entry``                  ``u_trig.u_use.use_count``
   -169.0  ``u_trig.u_upd.scan``                        ``u_trig.u_upd.scan_free``
   -125.7  ``u_ghash.u_pre.u_pow``                      ``u_ghash.u_pre.u_pow``
   -112.1  ``u_sess.frame_q.id``                        ``u_sess.u_prep.req``
   -101.1  ``u_sess.u_ctl.timer_hb_sid``                ``u_sess.u_ctl.drain_msg``
   -96.5   ``u_sess.u_ctl.sweep``                       ``u_sess.u_ctl.state``
   ======  ===========================================  ===========================================


Trigger, template and GHASH units alone
---------------------------------------

The merged design of the sixth run lost up to 150 ps against the unit runs, so
the trigger, template and GHASH units are each to keep at least 50 ps of slack
when they are synthesized alone at the full size. Each unit was synthesized
with ``make synth TOP=mz_trig NPROC=2`` (or ``TOP=mz_tmpl``, ``TOP=mz_ghash``)
on the RTL before these changes (commit ``13112bc``) and after them, on a
machine shared with other jobs. As in the fifth run, the unit is the top, its
inputs carry the 350 ps input delay of ``syn/mz_top.sdc``, and the report times
the ``rst`` port. The worst slack and the total negative slack are those of
``timing.txt``, the failing endpoints are the lines of ``endpoints.txt``, and
the run time is the wall time of the make call.

The order stage that passed one hit a cycle (the first change of ``mz_trig`` in the table) was taken out again after these runs, because it delayed later fires of a tick in the merged design. The ``mz_trig`` figures below are therefore of RTL with that stage, Without it, at commit ``dd8e2ed``, ``make synth TOP=mz_trig NPROC=3`` gives a worst slack of -44.5 ps and a total negative slack of -188.6 ps on 8 endpoints, all of them ``u_rate.old_gen``, and the layout estimate meets the clock by 2 ps.

With the early refusals of the compare stage and the order stage's pick of refused hits (commit ``0529b1a``), ``make synth TOP=mz_trig NPROC=2`` gives a worst slack of -49.4 ps and a total negative slack of -197.6 ps on 4 endpoints, all of them ``u_rate.old_gen`` from the ``install.gen`` input, and the layout estimate meets the clock by 1 ps. No endpoint in ``u_order`` and no path from the compare stage's refusal registers comes within 50 ps of the clock. The path from the output register's session (``u_order.out_rec``) through the refusal of ``u_rate`` to its token counts keeps 12.9 ps. The first version of the refused-hit pick (commit ``147ac24``), which chose a slot and a hit in the cycle of the send, missed by 242.2 ps on ``u_order.out_rec`` with a total negative slack of -4,753.2 ps.

.. list-table:: Unit runs after the sixth run
   :header-rows: 1

   * - Unit and RTL
     - Worst slack (ps)
     - Total negative slack (ps)
     - Failing endpoints
     - Of them from ``rst``
     - Run time
   * - ``mz_trig``, ``13112bc`` (before)
     - +3.7
     - 0
     - 0
     - 0
     - 3 min 44 s
   * - ``mz_trig``, ``7d5e7bc``
     - -86.4
     - -3,792.4
     - 119
     - 0
     - 7 min 40 s
   * - ``mz_trig``, ``6e6e9de``
     - +21.4
     - 0
     - 0
     - 0
     - 8 min 13 s
   * - ``mz_trig``, ``28306da`` (after)
     - -36.3
     - -262.4
     - 11
     - 0
     - 7 min 42 s
   * - ``mz_tmpl``, ``13112bc`` (before)
     - -425.6
     - -61,722.6
     - 424
     - 0
     - 2 min 25 s
   * - ``mz_tmpl``, ``a303595``
     - -100.2
     - -3,415.2
     - 75
     - 0
     - 8 min 19 s
   * - ``mz_tmpl``, ``6e6e9de``
     - -215.3
     - -10,592.2
     - 236
     - 78
     - 5 min 12 s
   * - ``mz_tmpl``, ``efedeed``
     - -211.4
     - -29,995.5
     - 339
     - 1
     - 3 min 27 s
   * - ``mz_tmpl``, ``2faf416`` (after)
     - -100.2
     - -3,415.2
     - 75
     - 0
     - 3 min 55 s
   * - ``mz_ghash``, ``13112bc`` (before)
     - -124.6
     - -3,181.9
     - 176
     - 0
     - 4 min 47 s
   * - ``mz_ghash``, ``8a43c78`` (after)
     - -3.5
     - -6.7
     - 3
     - 0
     - 10 min 1 s

No unit reaches the 50 ps margin. A run of the same RTL gives the same figures
(``mz_tmpl`` at ``a303595`` and at ``2faf416``, which differ only in an
argument name), but the figures move by up to 150 ps between RTL that differs
only in paths far from the worst ones (``mz_trig`` at ``6e6e9de`` and
``28306da``). Paths that met in one run missed in the next, so the table gives
every run, not the best. The template unit was returned at ``2faf416`` to the
form of ``a303595``, its best run, because the later changes of its patch
stages, correction and CTR_SET sequence gave worse runs.

The changes, with the path that each one takes on:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Change
   * - ``u_trig.u_upd.scan`` to ``scan_free`` (-169 ps in the sixth run)
     - The move scan fetches and hashes a resident into registers of its own,
       reads the free ways of its other bucket from them in the next cycle,
       and decides in the third. The free-way read runs in every cycle.
   * - ``u_trig.u_use.use_count`` from the hit, ARM and free decodes
     - Every decode of a template fills a register, and the changes of a
       cycle are summed into one small signed step before a single add. ARMs
       and freed entries are counted a cycle later than before.
   * - ``u_trig.u_rate.old_gen`` from ``install.gen``
     - Both outcomes of an install are formed from registers, and the
       install's generation test only picks one.
   * - ``u_trig.u_cmp.beats`` from ``u_upd.commit_loc`` (CAM entries)
     - The CAM entries are matched against the update's places a cycle ahead,
       as the bank rows were.
   * - Bank way write addresses from ``u_upd.commit_loc``
     - Each way keeps its own copy of the places for its write address.
   * - ``u_ghash.u_pre.u_pow`` to itself (-125.7 ps in the sixth run)
     - The next session for the hash key powers is picked by reduction trees
       in groups of eight, not by a 64-bit two's complement carry.
   * - ``u_ghash.u_hs.count`` from ``hs.sid``
     - Each session steps its own block count, and the session only enables
       the write.
   * - ``u_tmpl.u_patch.s2_value`` from the counter RAM
     - The carry of a counter brought forward, and each BCD digit's step, are
       found by reductions over the bits or digits below.
   * - ``u_tmpl.u_patch.s3_word_sum`` from ``s2_high_even``
     - The even and odd bytes of each field are summed apart and placed in
       the last add, so the placement select drives two operands and not
       every byte.
   * - ``u_tmpl.u_fix.gh_fix.blocks`` from ``u_patch.s3_desc``
     - The SUM8 base and parts are added as one sum.
   * - ``u_tmpl.u_tod.day_rem`` from ``sync_state``
     - The remainder step of every state is formed on its own and the state
       picks the result.
   * - ``u_tmpl.u_ctr.set_extra`` from ``u_ctr.zero_pending``
     - The pending count is formed for both outcomes of the late issue.

The paths that still miss:

* ``mz_trig``: the forwarding of the update's places into the stamp compare
  (``u_upd.commit_place`` to ``u_cmp.beats``, -36.3 ps) and the reservation
  snoop of ``u_upd.commit_entry`` from ``u_upd.old_loc`` (-28.0 ps). In
  ``6e6e9de`` both met.
* ``mz_tmpl``: the even and odd byte sums of the field pairs
  (``u_patch.s2_value`` to ``s3_word_sum``, 62 endpoints, -100.2 ps) and the
  SUM8 digits into the patched blocks (``u_patch.s3_desc`` to
  ``u_fix.gh_fix.blocks``, 13 endpoints, -30.4 ps). Other runs also missed on
  the address pins of the template row macros (from ``u_stream``), on
  ``u_tod.track_sec`` and ``track_sec_next`` from ``u_tod.sync_state``, and on
  the template sum ``u_patch.s4_sum``.
* ``mz_ghash``: three endpoints within 3.5 ps (``u_pre.u_pass.total``,
  ``u_fix.tag_sum_q``, ``u_pre.u_scan.match``). The precompute pass paths
  from ``u_pre.u_pass.cur_ctx`` (-124.6 ps before) met in the run after.

The path from the session unit's fire pool into ``u_trig.u_use.use_count``
(-177.2 ps in the sixth run) crosses the hit interface, so a unit run of
``mz_trig`` does not contain it, and it was not measured here.

Unit runs for a 50 ps margin
----------------------------

The merged design lost up to 150 ps against the unit runs in the sixth run, so each unit must meet the clock alone with at least 50 ps to spare. The frame builder, ring manager, timer, receive and cipher units were synthesized alone at full size with ``make synth TOP=mz_txb NPROC=2`` (and ``TOP=mz_rtx``, ``mz_tmr``, ``mz_rx``, ``mz_aes``), first on the RTL of commit ``13112bc`` and then after each change below. The runs were made one or two at a time on a machine shared with other jobs, so the run time is the wall time under load. The worst slack and the total negative slack are those of ``timing.txt``, and the failing endpoints are the lines of ``endpoints.txt``, as in the fifth run. Inputs carry the 350 ps input delay of ``syn/mz_top.sdc`` in a unit run. The first run of each unit is of the same RTL as the earlier unit figures (``mz_rtx`` met by 0.1 ps, ``mz_tmr`` by 24.8 ps), and differs from them by up to 83 ps.

.. list-table:: Unit runs for a 50 ps margin
   :header-rows: 1

   * - Unit and run
     - RTL
     - Worst slack (ps)
     - Total negative slack (ps)
     - Failing endpoints
     - Run time
   * - ``mz_txb`` 1
     - As committed before these changes
     - -124.7
     - -2,516.7
     - 39
     - 27 s
   * - ``mz_txb`` 2
     - Checksum with a late sum picked at the end, ring rooms kept whole
     - -92.6
     - -1,420.8
     - 54
     - 1 min 51 s
   * - ``mz_txb`` 3
     - Also the ring bytes in flight picked by the writer's ready, and the late checksum as one carry-select add
     - -119.6
     - -23,811.8
     - 468
     - 2 min 42 s
   * - ``mz_txb`` 4
     - The carry-select add taken out again
     - -92.6
     - -4,770.1
     - 203
     - 1 min 26 s
   * - ``mz_txb`` 5
     - Staged segments of a stopped session dropped unread
     - -92.5
     - -3,045.5
     - 70
     - 5 min 3 s
   * - ``mz_txb`` 6
     - Skid entry of the register slice loaded with every accepted word (as committed)
     - -141.0
     - -8,285.2
     - 77
     - 3 min 7 s
   * - ``mz_rtx`` 1
     - As committed before these changes
     - -83.2
     - -687.2
     - 17
     - 59 s
   * - ``mz_rtx`` 2
     - Ring edge by an incrementer, grouped search of dirty edges (as committed)
     - +107.9
     - 0
     - 0
     - 2 min 14 s
   * - ``mz_tmr`` 1
     - As committed before these changes
     - +37.7
     - 0
     - 0
     - 21 s
   * - ``mz_tmr`` 2
     - Error of a held RTT sample worked out apart
     - -18.7
     - -18.7
     - 1
     - 20 s
   * - ``mz_tmr`` 3
     - Both errors kept whole
     - +32.8
     - 0
     - 0
     - 2 min 44 s
   * - ``mz_tmr`` 4
     - Keepalive start set a stage after the decision
     - +12.5
     - 0
     - 0
     - 3 min 5 s
   * - ``mz_tmr`` 5
     - Error picks moved to stage B, ahead of its adder
     - -40.5
     - -73.3
     - 2
     - 35 s
   * - ``mz_tmr`` 6
     - Stage B adder written as a plain sum
     - -1.0
     - -1.0
     - 1
     - 24 s
   * - ``mz_tmr`` 7
     - One pick ahead of the stage B adder
     - -36.3
     - -48.9
     - 2
     - 14 s
   * - ``mz_tmr`` 8
     - RTT estimator as before these changes, keepalive start of run 4
     - +35.3
     - 0
     - 0
     - 24 s
   * - ``mz_tmr`` 9
     - Keepalive limit picked a stage ahead of its compare (as committed)
     - +96.3
     - 0
     - 0
     - 33 s
   * - ``mz_rx`` 1
     - As committed before these changes
     - -4.0
     - -4.0
     - 1
     - 1 min 11 s
   * - ``mz_rx`` 2
     - rcv_nxt advanced behind the state register (as committed)
     - +156.3
     - 0
     - 0
     - 51 s
   * - ``mz_aes`` 1
     - As committed before these changes
     - -372.7
     - -2,608.6
     - 7
     - 2 min 22 s
   * - ``mz_aes`` 2
     - Rebuilds sized to the templates, fill reports loaded only with a block
     - -44.4
     - -44.4
     - 1
     - 1 min 41 s
   * - ``mz_aes`` 3
     - Round-robin pointer kept as a registered mask (as committed)
     - +71.7
     - 0
     - 0
     - 2 min 15 s

The paths and their fixes:

.. table:: Paths of the unit runs

   ======  ==============================  ==================================  ==============================================================
   Slack   From                            To                                  Fix
   ======  ==============================  ==================================  ==============================================================
   -372.7  ``u_ksbuf.fill_sid_q``          port ``ks_pre.fill_sid``            Synthesis had merged the fill reports with the buffer's write
                                                                               address, which drives the macro pins. They now load only with
                                                                               a block.
   -44.4   ``u_ksbuf.pointer``             ``u_ksbuf.pick_q``                  The slots at and above the pointer are a registered mask.
   -124.7  port ``job.alt_lead_id``        ``u_ctl.job.copy_room``             Synthesis shared one subtractor between the rooms with and
                                                                               without the job and fed the accept into its carry chain. Both
                                                                               rooms are kept whole and the accept picks one.
   -96.2   port ``tag.id``                 ``g_slot.u_hdr.tcp_csum_q``         Both checksums are formed and the late-sum load picks one.
   -79.2   port ``ring_wr.ready``          ``u_copy.inflight``                 The count less the head's bytes is kept whole and the ready
                                                                               picks it.
   -83.2   ``u_desc.u3_tail``              ``u_desc.edge_seq``                 The ring size is a power of two, so the edge is the tail with
                                                                               the bits above the ring mask incremented.
   -80.1   ``u_desc.edge_dirty``           ``u_desc.u1_sid``, ``u1_hot``       The lowest dirty edge is found in groups of eight.
   -4.0    state RAM of ``u_ack``          ``u_ack.s3_rcv_advanced``           The payload is added a stage later, from the registered state.
   +32.8   ``u_state.s2_cur``              ``u_state.c3`` (keepalive start)    The decision only flags the new start, and the start is set
                                                                               from the flag a stage later. No stage reads the carried state
                                                                               before the write.
   +35.3   ``u_state.s2_cur``              ``u_state.c3`` (probe count)        The keepalive limit is picked from the probe count at stage 1,
                                                                               so stage 2 only compares the age with it.
   -29.3   port ``hs_tag.ready``           ``u_seal.u_hs_out``                 The skid entry of ``mz_skid`` loads with every accepted word,
                                                                               so that the ready drives only the output's enable.
   ======  ==============================  ==================================  ==============================================================

The RTT estimator's path from the sample's top bit (``u_state.s2_sample`` to ``u_state.u_rtt.error_a``, +37.7 ps in run 1) was changed four ways in runs 2 to 7, working out the error of a held sample apart and moving the picks into stage B. None gained against the estimator as it was, so run 8 has it back, with the keepalive changes only.

A ``keep`` attribute on a wire ends a sum there in synthesis. The frame builder and the timer unit use it on two candidate values, so that a select that settles late stays at the end of the path instead of entering a shared carry chain. No change adds a cycle to the fire path, and the fire-path tests were run again (README, Measured results).

The cipher, ring manager, timer and receive units now meet the clock alone with more than 50 ps to spare, by 71.7, 107.9, 96.3 and 156.3 ps. The frame builder still misses, by 141.0 ps in its last run and by 92.5 ps in the run before it. All its failing paths start at input ports. The job's ``prep_alt_id`` and ``alt_lead_id`` reach the job's accept, which loads the payload sums of ``u_ctl`` and ``g_slot.u_hdr`` (65 endpoints in run 6, -141.0 ps), and the late sums ``tag.tcp_sum`` and ``tpl_rd.info_sum`` reach the checksum (12 endpoints). These ports carry the 350 ps input delay here and come from registers of the session and GHASH units in the whole design. Taking the accept off the payload sums' data, so that a free slot loads them with every offered job, is the next fix. The carry-select add of run 3 made the checksum path worse and was taken out. Runs 4 to 6 show how far the frame builder's figure moves between runs of nearly the same RTL.

Cipher and GHASH units after the keystream spans
------------------------------------------------

The cipher and GHASH units were synthesized alone again with ``make synth TOP=mz_ghash NPROC=2`` and ``make synth TOP=mz_aes NPROC=2``, on the working tree as it stood at each run, while the machine ran other jobs at a load average of about 60 on 8 cores. The runs were not timed. GHASH run 0 is of the RTL before these changes, and each later run adds to the one before it. The GHASH figures moved by up to 110 ps between runs, and the worst paths of runs 1 to 4 lie mostly in logic that the run did not change, so the table gives every run.

.. list-table:: Unit runs of the cipher and GHASH units
   :header-rows: 1

   * - Unit and run
     - RTL
     - Worst slack (ps)
     - Total negative slack (ps)
     - Failing endpoints
   * - ``mz_ghash`` 0
     - As committed before these changes
     - -3.5
     - -6.7
     - 3
   * - ``mz_ghash`` 1
     - Scan pick by a prefix OR, tag summed as eight words in one adder tree, both first-row sums of the pass formed
     - -52.3
     - -200.4
     - 8
   * - ``mz_ghash`` 2
     - Readiness of a slot by its span, spare finish operand, slot sum folded apart from the tag sum
     - -62.7
     - -945.0
     - 40
   * - ``mz_ghash`` 3
     - Slot sum folded a cycle ahead and added in the tag stage, patched blocks summed a stage ahead, slot readiness registered, pass addend picked a cycle ahead
     - -88.0
     - -87,021.5
     - 1,047 (1,024 from the ``rst`` port)
   * - ``mz_ghash`` 4
     - Pass total as in run 0 (as committed)
     - -113.1
     - -847.1
     - 20
   * - ``mz_ghash`` 5
     - Run 4 without the spare finish operand
     - -112.7
     - -1,066.9
     - 35
   * - ``mz_aes`` 4
     - Keystream spans, extensions and their slot state, reset to a long slot
     - +17.7
     - 0
     - 0
   * - ``mz_aes`` 5
     - Extensions only of slots rebuilt since the install, so the slot state needs no reset
     - +10.3
     - 0
     - 0
   * - ``mz_aes`` 6
     - No check of a give in the cycle of an extension's take (as committed)
     - +116.8
     - 0
     - 0

Each change took the path it was made for off the list of the run after it: the tag sum (``u_fix.tag_sum_q``, -2.7 ps in run 0), the operand of the key powers into the build start (``u_pow.pow_valid`` to ``u_chain.next``, -42.5 ps in run 2, which came with the readiness by span), and the scan's match from itself (-0.5 ps in run 0). The pass total written with its addend picked a cycle ahead (run 3) missed by 88 ps and was taken back. In run 4 the worst paths end in the keystream blocks that the pass's current template waits for (``u_pass.cur_need`` from ``u_pass.cur_ctx``, 9 endpoints down to -113.1 ps), in the finish operand from the head's valid bit (down to -30.4 ps), and in the template list count (-7.1 ps). The first was not changed by these runs and met by more than 60 ps in run 0. The second runs through the spare operand register of run 2. Run 5, with the finish operand as in run 0, missed by as much on the pass total (``u_pass.total`` from ``u_pass.c2_info``, -112.7 ps), the same RTL that missed by 3.5 ps in run 0, so the spare register was kept. The GHASH unit therefore misses the 50 ps margin, and the power chain that the architecture names was not among the paths of these runs. Run 3 also failed on 1,024 endpoints of ``u_pre.tmpl_sid`` from the ``rst`` port, whose unbuffered net the run drove through one gate of 512 loads, which no later run repeated.

In ``mz_aes`` run 4 every path within 50 ps starts at the ``rst`` port (``u_ksbuf.from_pointer``, +17.7 ps), whose load had grown by the 640 reset flops of the slot state. Run 5 keeps only a live bit per slot under reset, and its worst paths ran from the port ``rec.give_sid`` through a check that held an extension back in the cycle of a give to its slot, into the host-send job registers of ``u_sched`` (+10.3 ps). The check guarded nothing, because a give writes the record table a cycle after it arrives, so run 6 has it out and the cipher unit meets the clock by 116.8 ps.


Trigger and template units at full size
---------------------------------------

The trigger and template units must each keep at least 50 ps of slack when
they are synthesized alone at the full size (4,096 triggers, 512 templates, 64
sessions), under ``syn/mz_top.sdc`` as it is. You reproduce the figures with
``make synth TOP=mz_trig NPROC=2`` and ``make synth TOP=mz_tmpl NPROC=2``. The
runs below were made with the output folder of each run moved, so that a
trigger run and a template run could go at once on a machine shared with
other jobs. As in the earlier unit runs, the inputs of the unit carry the
350 ps input delay and the report times the ``rst`` port. The worst slack and
the total negative slack are those of ``timing.txt``, the failing endpoints
are the lines of ``endpoints.txt``, and the run time is the wall time of the
make call.

Synthesis sizes each netlist against its estimate of the layout, and stops
once the estimate meets the clock. The estimate buffers nets of high fan-out,
and the written netlist does not, so a path that passes several nets of 100
or more loads can miss in ``timing.txt`` while the estimate meets. Most of the
changes below therefore take a wide select or enable from a register of its
own, or keep it apart from the nets that reach the macros, rather than
shorten the logic. The paths that fail also move from run to run, because a
change in one place moves how synthesis sizes the rest.

.. list-table:: Unit runs, trigger and template units
   :header-rows: 1

   * - Unit and run
     - RTL
     - Worst slack (ps)
     - Total negative slack (ps)
     - Failing endpoints
     - Run time
   * - ``mz_trig`` 1
     - As committed before these changes
     - -44.5
     - -188.6
     - 8
     - 2 min 44 s
   * - ``mz_trig`` 2
     - Install registered for the entry counts, generations passed on in the cycle between
     - -5.9
     - -5.9
     - 1
     - 5 min 26 s
   * - ``mz_trig`` 3
     - Arming stamps ordered by a compare tree
     - -8.9
     - -19.5
     - 4
     - 11 min 14 s
   * - ``mz_trig`` 4
     - Generations loaded from the install at once, a delayed copy for the entry counts
     - -48.5
     - -1,539.7
     - 88
     - 11 min 4 s
   * - ``mz_trig`` 5
     - Entry snoop and row fetch of the update unit flagged a cycle ahead (as committed)
     - +59.4
     - 0
     - 0
     - 5 min 43 s
   * - ``mz_tmpl`` 1
     - As committed before these changes
     - -100.2
     - -3,415.2
     - 75
     - 1 min 49 s
   * - ``mz_tmpl`` 2
     - Field bytes placed a stage later, SUM8 parts picked as the byte sums are registered
     - -245.5
     - -42,161.8
     - 309
     - 5 min 26 s
   * - ``mz_tmpl`` 3
     - Also the load's blocks from the loader's mask, the row port without the sweep, the offset division flagged ahead
     - -292.9
     - -10,116.9
     - 58
     - 8 min 27 s
   * - ``mz_tmpl`` 4
     - Also field bytes placed as they are registered, SUM8 digits one-hot, the next time of day by digit reductions
     - -250.7
     - -8,589.6
     - 53
     - 8 min 55 s
   * - ``mz_tmpl`` 5
     - Also the row address select from registers of its own, OR reductions, the day remainders added in every cycle
     - -49.8
     - -384.8
     - 20
     - 4 min 58 s
   * - ``mz_tmpl`` 6
     - Also the loader resets its control state alone, CTR_SET fields taken before their check, the zeroing flag
     - -86.9
     - -563.0
     - 12
     - 2 min 5 s
   * - ``mz_tmpl`` 7
     - Also the command sequencer resets its control state alone, field and byte of each block byte one-hot
     - -209.0
     - -18,385.1
     - 156
     - 9 min 46 s
   * - ``mz_tmpl`` 8
     - Also host buffer words registered in the loader, the byte number decoded from a register
     - -75.8
     - -693.9
     - 25
     - 9 min 40 s
   * - ``mz_tmpl`` 9
     - Also the SUM8 parts added in pairs in stage 2 (as committed)
     - -46.9
     - -429.9
     - 29
     - 12 min 16 s

The estimate of the layout met the clock in every run, by 2 to 83 ps.

.. list-table:: Changes and the paths they take on
   :header-rows: 1
   :widths: 30 70

   * - Path
     - Change
   * - ``install.gen`` port to ``u_rate.old_gen`` (-44.5 ps, ``mz_trig`` 1),
       then ``u_rate.install_gen_q`` to ``u_rate.tokens`` (-8.9 ps,
       ``mz_trig`` 3)
     - The entry counts take the session install a cycle later, against
       their own copy of the generations. The generations and active flags
       that hits and the update unit read are still loaded from the install
       at once, so no cycle figure at the ports changes. Run 2 passed the
       registered generation on to the hits through a select, which reached
       the token buckets through the refusal, so run 4 loads the generations
       from the install again. ``install_block``
       follows the install a cycle later than before, which is far inside the
       handback that must come between two installs of a session.
   * - ``u_upd.commit_place`` to ``u_cmp.beats`` (-5.9 ps, ``mz_trig`` 2 and 3)
     - The arming stamp order takes the borrow below the top bit from a
       compare tree instead of a subtraction.
   * - ``u_upd.state`` to ``u_upd.current`` (-48.5 ps, ``mz_trig`` 4)
     - The snoop of the update's entry copies and the row fetch are flagged a
       cycle ahead, from the fixed order of their states.
   * - ``u_patch.s2_value`` to ``u_patch.s3_word_sum`` (-100.2 ps, ``mz_tmpl`` 1)
     - The even and odd bytes of each field are summed and placed high or low
       as they are registered, and the high and low bytes of all fields are
       added apart and joined in the next stage.
   * - ``u_patch.s3_desc`` to ``u_fix.gh_fix.blocks`` (-30.4 ps, ``mz_tmpl`` 1)
     - The SUM8 parts of every field are picked as the byte sums are
       registered, the SUM8 digits go to the correction blocks without the
       field select, and the field and byte of each block byte are held
       one-hot, so the late values pass only an AND-OR.
   * - ``u_store.init_done`` or ``u_stream.dropping`` to the row macro
       addresses (+8.4 ps ``mz_tmpl`` 1, -292.9 ps ``mz_tmpl`` 3)
     - The descriptor sweep no longer gates the row port (a checker asserts
       that no row write comes before it ends), and the row address select
       comes from a copy of the stream's read enable registers, apart from
       the enable pins of the macros.
   * - ``u_tod.sync_state`` to ``off_rem``, ``day_sum`` and ``day_rem``
     - The offset division steps are flagged a cycle ahead, the two day
       remainders are added in every cycle, and the remainder steps carry the
       ``keep`` attribute so that synthesis shares no adder among them.
   * - ``u_tod.bcd_next`` to ``bcd_after``
     - Each digit of the next time of day steps when the digits below are at
       their top values, found by its own reduction.
   * - ``u_load.patch`` to ``load_blocks``
     - The patched blocks of a load come from the loader's registered block
       mask.
   * - ``rst`` port to ``u_load.cut_low`` and ``done.opcode``
     - The loader and the command sequencer reset their control state alone.
   * - ``u_store.init_done`` to ``u_ctr.set_bcd``, ``u_ctr.zero_pending`` to
       ``set_extra``
     - CTR_SET takes its fields before their check, and whether any zeroing
       waits is a register of its own.
   * - ``hbuf.rvalid`` port to ``u_load.row_q`` (-209.0 ps, ``mz_tmpl`` 7)
     - The loader registers each host buffer word before it keeps it, which
       adds a cycle to each 16-byte word of a TMPL_LOAD.
   * - ``u_patch.s3_part`` to ``u_fix.gh_fix.blocks`` (-75.8 ps, ``mz_tmpl`` 8)
     - The SUM8 parts are added in pairs in stage 2, the first pair with the
       base, so that stage 3 adds four terms.

No change adds a cycle on the fire path or the precompute path. In the whole
test run on the RTL of commit ``a587179`` (``make test NPROC=2``), every
figure of the trigger and template unit tests and of top_tick_to_wire,
top_tls_tick_to_wire, top_tls_tick_to_wire_variants, top_dr10_churn,
top_tls_precompute_load, top_tod_step and the host-send line rate tests
equals its figure before these changes. That run had finished 135 of its 186
test runs, with no failure outside the known issues, when these figures were
taken. The later template changes (runs 7 to 9) were run with unit_tmpl,
unit_tmpl_rinit, top_second_fire, top_tick_to_wire, top_tod_step and
top_dr7_tmpl_in_use, whose figures are unchanged too.

The trigger unit keeps 59.4 ps in its last run. Its worst paths start at the
``rst`` port, which has no buffer tree before placement, and end at the
generation counts of ``u_rate``, which are control state and keep their reset.
The order stage paths from ``u_order.head`` belong to ``mz_trig_order`` and
were not changed.

The template unit still misses the clock, by 46.9 ps in its last run, which
is also its best. These paths remain in the last run:

- The SUM8 digits of stage 3 of ``u_patch`` into the fire slot buffers of
  ``u_prep`` (4 endpoints, -46.9 ps) and into the correction blocks of
  ``u_fix`` (12 endpoints, -32.3 ps). The add and the digit table are
  followed by nets of up to 51 loads, because each digit can land in any of
  the 64 block bytes.
- The seconds-of-day division of ``u_tod`` into ``day_rem`` (6 endpoints,
  -11.4 ps), the pair sums of the SUM8 parts in stage 2 (6 endpoints,
  -7.6 ps) and the payload sum of stage 4 (-5.8 ps).

The CTR_SET engine of ``u_ctr`` missed in ``mz_tmpl`` 8, from its state to
the BCD value stepped by each queued commit (-71.1 ps) and at its 64-bit
increment of ``set_bin`` (-13.8 ps), and met in run 9 with the same logic.
CTR_SET has no cycle figure, so stepping the value every other cycle would
cost nothing visible.

Every run's estimate of the layout met the clock, so synthesis did not work
on these paths further. Paths that met in one run missed in the next with
their logic unchanged (the row macro addresses at +8.4 ps and -292.9 ps, the
loader's word register above 60 ps in ``mz_tmpl`` 1 and at -209.0 ps in
``mz_tmpl`` 7), so a single run
that reaches 50 ps does not show that the next one will.

.. table:: 20 worst paths of mz_trig, run 5

   ======  ===================  =========================
   Slack   From                 To
   ======  ===================  =========================
   59.4    port rst             ``u_rate.old_gen[150]``
   59.4    port rst             ``u_rate.old_gen[151]``
   59.4    port rst             ``u_rate.old_gen[149]``
   59.4    port rst             ``u_rate.old_gen[148]``
   75.9    ``u_order.head[0]``  ``u_order.sel1_rec[24]``
   84.4    ``u_order.head[0]``  ``u_order.sel1_rec[1]``
   102.4   port rst             ``u_rate.old_gen[193]``
   102.5   port rst             ``u_rate.old_gen[192]``
   102.6   port rst             ``u_rate.old_gen[194]``
   102.6   port rst             ``u_rate.old_gen[195]``
   111.2   ``u_order.head[0]``  ``u_order.sel1_rec[9]``
   131.5   port rst             ``u_rate.old_gen[132]``
   131.5   port rst             ``u_rate.old_gen[133]``
   131.5   port rst             ``u_rate.old_gen[134]``
   131.5   port rst             ``u_rate.old_gen[135]``
   132.6   ``u_order.head[0]``  ``u_order.sel1_rec[208]``
   134.5   ``u_order.head[0]``  ``u_order.sel1_rec[215]``
   134.5   ``u_order.head[0]``  ``u_order.sel1_rec[214]``
   134.5   ``u_order.head[0]``  ``u_order.sel1_rec[216]``
   135.2   port rst             ``u_rate.old_gen[58]``
   ======  ===================  =========================


.. table:: 20 worst paths of mz_tmpl, run 9

   ======  =========================  ============================
   Slack   From                       To
   ======  =========================  ============================
   -46.9   ``u_patch.s3_part[129]``   ``u_prep.fill_buf[3][642]``
   -46.7   ``u_patch.s3_part[129]``   ``u_prep.fill_buf[0][642]``
   -46.7   ``u_patch.s3_part[129]``   ``u_prep.fill_buf[1][642]``
   -46.7   ``u_patch.s3_part[129]``   ``u_prep.fill_buf[2][642]``
   -32.3   ``u_patch.s3_part[129]``   ``u_fix.gh_fix.blocks[466]``
   -18.9   ``u_patch.s3_part[129]``   ``u_fix.gh_fix.blocks[490]``
   -16.2   ``u_patch.s3_part[129]``   ``u_fix.gh_fix.blocks[178]``
   -11.9   ``u_patch.s3_part[129]``   ``u_fix.gh_fix.blocks[298]``
   -11.4   ``u_tod.sod_div[0]``       ``u_tod.day_rem[9]``
   -11.4   ``u_tod.sod_div[0]``       ``u_tod.day_rem[11]``
   -11.4   ``u_tod.sod_div[0]``       ``u_tod.day_rem[12]``
   -11.4   ``u_tod.sod_div[0]``       ``u_tod.day_rem[13]``
   -9.8    ``u_tod.sod_div[0]``       ``u_tod.day_rem[7]``
   -9.8    ``u_tod.sod_div[0]``       ``u_tod.day_rem[8]``
   -9.0    ``u_patch.s3_part[129]``   ``u_fix.gh_fix.blocks[402]``
   -7.9    ``u_patch.s3_part[129]``   ``u_fix.gh_fix.blocks[370]``
   -7.9    ``u_patch.s3_part[129]``   ``u_fix.gh_fix.blocks[258]``
   -7.9    ``u_patch.s3_part[129]``   ``u_fix.gh_fix.blocks[474]``
   -7.6    ``u_patch.s2_value[889]``  ``u_patch.s3_part[55]``
   -7.6    ``u_patch.s2_value[889]``  ``u_patch.s3_part[87]``
   ======  =========================  ============================



Frame builder runs
------------------

The frame builder was taken from -102.5 ps to +25.2 ps at full size with ``syn/mz_top.sdc`` as it is, with no exception added. Each run below is one ``make synth TOP=mz_txb NPROC=2`` after one more change, made one at a time on a machine shared with other jobs, so the run time is the wall time of the make call under load. The worst slack and the total negative slack are those of ``timing.txt``, and the failing endpoints are the lines of ``endpoints.txt``. As in the runs above, inputs carry the 350 ps input delay, and the first run differs from the last one of the table above (-141.0 ps) on the same RTL.

.. list-table:: Frame builder runs
   :header-rows: 1

   * - Run
     - Change
     - Worst slack (ps)
     - Total negative slack (ps)
     - Failing endpoints
     - Run time
   * - 1
     - As committed before these changes
     - -102.5
     - -2,158.1
     - 45
     - not timed
   * - 2
     - Checksum add by a cyclic prefix tree, free slot loads the offered payload sum
     - -49.8
     - -3,080.5
     - 118
     - 1 min 8 s
   * - 3
     - Tag arrivals flagged a cycle ahead, free slot loads the offered tag
     - -90.2
     - -23,016.7
     - 412
     - 31 s
   * - 4
     - Free slot captures the offered job's fields
     - -100.2
     - -1,433.5
     - 31
     - 34 s
   * - 5
     - Payload pop for the ring room taken only from an active frame
     - -11.1
     - -12.6
     - 2
     - 50 s
   * - 6
     - Ring room formed with and without the payload beat
     - -131.7
     - -1,668.8
     - 16
     - 43 s
   * - 7
     - Ring room by a carry-save step and prefix sums
     - -43.6
     - -3,983.9
     - 238
     - 1 min 26 s
   * - 8
     - Tag arrivals decoded apart for the offered job and each slot
     - -71.8
     - -958.6
     - 32
     - 46 s
   * - 9
     - Ring room from all its terms in one carry-save tree
     - -68.0
     - -1,001.0
     - 16
     - 1 min 25 s
   * - 10
     - Payload beat's bytes as a term of their own
     - -49.9
     - -149.1
     - 7
     - 20 s
   * - 11
     - Slot copy lengths registered, ring copy count picked by push and ready
     - -6.4
     - -8.7
     - 128
     - 24 s
   * - 12
     - An occupied slot's tag loaded only as it arrives
     - -56.3
     - -134.1
     - 6
     - 20 s
   * - 13
     - Beat's bytes from both candidates of the bytes left (as committed)
     - +25.2
     - 0
     - 0
     - 32 s

The changes follow one pattern. Signals that settle late in a unit run (the job's accept, the variant pick from ``alt_lead_id``, the tag port's ID, the MAC's ready through the payload pop) were taken off wide register loads and long sums, and where a value depends on them, every outcome is formed and the late signal picks one at the end.

* A free job slot captures the offered job's header fields, payload sum and TLS tag in every cycle, taken or not. The accept sets only the slot's state bits, and nothing reads a free slot's fields.
* The tag of a prepare ID is due at a fixed age, so a flag set a cycle ahead leaves only the tag port's valid and ID in front of an arrival. The arrival is decoded apart for the offered job, for each slot and for the ID buffers, whose 145-bit loads otherwise shared its net.
* The TCP checksum adds the header sum and the payload sum by a prefix tree whose carry wraps around (ones' complement), because synthesis built two ripple adders from the fold. The tree was compared with the fold for every pair of 16-bit words.
* The ring room offered to the session unit is worked out for both outcomes of the accept and of this cycle's payload beat. Each room sums five terms (room, bytes in flight, both slots' payloads, the beat and the job) by four carry-save steps and one prefix sum, from registered slot lengths and a beat byte count picked from two registered candidates. The ring copy count is formed with and without the beat and the writer's take in the same way.

No change adds a cycle at a port. After the last change ``make test`` passed the frame builder's unit tests and the top-level tests of the fire path, aborts, host sends, handback and random traffic: tick to wire is 10 cycles plain and 12 on TLS (top_tick_to_wire, top_tls_tick_to_wire), a second fire follows in 1 cycle (top_second_fire, top_tls_second_fire_abort), and host sends leave no idle cycle (top_host_send_line_rate, top_tls_host_send_line_rate).

The unit still misses the 50 ps margin. The worst endpoints of run 13, from the timing report of its netlist, are below. Of the first 600 endpoints, 19 load the sealing unit's output register from ``hs_tag.ready``, and the next groups are ``u_ctl.pay_sum_q`` from ``job.alt_lead_id`` (+31.3 ps), ``u_ctl.job.copy_room`` from ``ring_wr.room_bulk`` (+61.0 ps) and ``u_ctl.tag_q`` from ``job.alt_lead_id`` (+72.9 ps).

.. table:: Worst endpoints of run 13

   ======  ==========================================  ========================
   Slack   Endpoint                                    Startpoint
   ======  ==========================================  ========================
   +25.2   ``u_seal.u_hs_out.out_data[189]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[216]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[217]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[218]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[220]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[224]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[225]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[233]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[240]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[241]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[248]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[249]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[250]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[251]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[252]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[253]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[254]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[255]``           port ``hs_tag.ready``
   +25.2   ``u_seal.u_hs_out.out_data[187]``           port ``hs_tag.ready``
   +31.3   ``u_ctl.pay_sum_q[0][12]``                  port ``job.alt_lead_id[2]``
   ======  ==========================================  ========================

The ready of ``hs_tag`` enables the 264-bit output register of the sealing unit's register slice. Synthesis drives those loads through four inverters in series, each with 170 to 265 loads, which take 1.2 ns of the path. The path failed in run 3 as well (-23.3 ps), and the reports of the other runs do not give its slack. The fix is an output register whose enable does not take the ready, such as a slice that takes the ready a cycle late into a second entry, or loads split so that synthesis cannot chain them. The payload sum of a free slot waits for the variant pick from ``alt_lead_id``. Loading the sums of both variants and picking with a registered variant bit would take that pick off the path. Neither was built.



Results
-------

The figures below were measured at the full size. The session CAM of the
receive path (``entry_key`` in ``rtl/rx/mz_rx_cam.sv``) is a packed array, so
synthesis keeps its 6,144 bits in flops. This is intended, because the CAM
compares every entry at once. When the first run was made the declaration was
still an unpacked array written at an index, which synthesis took for a memory
over the 4,096-bit limit, so that run used a copy of ``rtl/mz_full.f`` in which
only the declaration was packed. The second and third runs and the unit runs were
made on the RTL as committed.

Whole design
~~~~~~~~~~~~

Two runs were made. The flat run is what ``make synth`` does. The second run
kept each unit as a module of its own, so that area and slack can be read per
unit. It is not a make target.

================================================  ===============  ===============
Figure                                            Flat             Units kept
================================================  ===============  ===============
Cells                                             717,883          731,199
Registers                                         153,879          154,100
Area (um²)                                        249,572.9        250,780.2
Of which macros (um²)                             146,675.3        146,675.3
Worst setup slack, ideal clock (ps)               -2,209.0         -2,093.9
Total negative slack (ps)                         -36,280,172      -10,323,512
Endpoints with negative slack                     51,669           37,772
Endpoints of those that start at ``rst``          681              362
Estimate of the layout, clock missed by (ps)      1,562            526
Run time (8 and 6 threads)                        5 min 43 s       4 min 13 s
================================================  ===============  ===============

The macros are 22 ``fakeram7_256x256`` (template store), 16
``fakeram_256x128`` (host transmit buffer) and 233 ``fakeregfile_128x64``.

The design misses the clock. Because the worst path misses it by far,
synthesis stops pushing the other paths once it gives up on the worst one, so
their slack in the flat run is no guide to what each would reach alone. This
is why the two runs differ by up to 1.4 ns in one unit. Note that the paths
through the combinational loop described under `Design rule check`_ are cut
at an arbitrary point for timing.

Per unit
~~~~~~~~

Area, registers and slack come from the run with the units kept. The last
column gives the worst slack of the unit's endpoints in the flat run.

=========  =========  ===========  ============  ==========  ===========  ===========  ===========
Unit       Cells      Area (um²)   Macros (um²)  Registers   Worst slack  Failing      Flat worst
                                                             (ps)         endpoints    slack (ps)
=========  =========  ===========  ============  ==========  ===========  ===========  ===========
mz_host    16,702     28,239.9     25,867.7      3,972       met          0            -229.5
mz_trig    220,310    67,052.6     36,324.8      41,156      -916.6       5,931        -1,880.0
mz_tmpl    59,663     70,128.7     61,917.4      9,730       -732.3       1,223        -2,141.8
mz_sess    254,286    38,378.8     1,926.3       55,573      -922.8       23,408       -1,944.8
mz_txb     15,248     3,284.8      1,100.8       3,316       -1,009.9     889          -1,184.8
mz_rtx     83,177     23,724.2     11,557.9      18,554      -2,093.9     5,888        -2,209.0
mz_rx      60,237     13,840.6     5,228.6       14,548      -440.5       74           -1,183.6
mz_tmr     21,254     6,108.1      2,751.9       7,251       -514.4       359          -1,317.4
=========  =========  ===========  ============  ==========  ===========  ===========  ===========

The session unit holds most of the per-session state in flops (about 55,000
registers), because its tables are read by many sessions at once. Its
failing endpoints are mainly the issued and committed copies in
``mz_sess_commit``, reached from ``ptp_time``, ``m_axis_tx_tready`` and the
flight table.

Worst paths
-----------

These are the 20 worst paths of the flat run, one for each pair of start and
end registers (the bits of one bus count as one). Levels are the cells on
the path.

.. list-table::
   :header-rows: 1
   :widths: 10 7 40 43

   * - Slack (ps)
     - Levels
     - Start and end
     - RTL change needed
   * - -2,209.0
     - 54
     - ``u_rtx.u_desc.head_len`` to the descriptor RAM read address (also to its read enable, ``rrow_q`` and ``refill_valid``, -1,632 to -1,573)
     - Keep each session's head end sequence in a register when the head loads, register ``can_pop`` and the picked session, and issue the refill read one cycle later
   * - -2,141.8
     - 77
     - ``u_tmpl.u_patch.s2_desc`` to ``s3_cut_sum``
     - Form the byte mask from ``cut_low`` in stage 2 and add the bytes in a balanced tree, or split the field sums over two stages
   * - -2,109.9
     - 11
     - ``u_rtx.u_rd.u_track.rptr`` to the slot RAM write address
     - Register the write address before the RAM. One adder output drives 18 macro pins unbuffered (3.0 ns in one cell)
   * - -1,944.8
     - 64
     - ``ptp_time`` to ``u_sess.u_sched.u_tsclk.rem``
     - Register ``ptp_time`` on entry, then compute the step, its check and the remainder sum in successive cycles
   * - -1,923.1
     - 59
     - ``ptp_time`` to ``u_sess.u_commit.iss_nxt``
     - The path runs through the time-window check behind ``tpl_rd.req_ready`` in ``mz_tmpl`` (10 levels), then through the job handshake into the issued-copy update of ``mz_sess_commit`` (about 40 levels). Compare against a registered ``ptp_time`` and register the check, so that ``req_ready`` comes from a register
   * - -1,889.7
     - 56
     - ``ptp_time`` to ``u_sess.u_commit.iss_rec``
     - As above
   * - -1,880.0
     - 69
     - ``u_trig.u_upd.trg`` to ``u_trig.query_waiting_q``
     - ``query_count`` of ``mz_trig_order`` compares the trigger against 3 x 40 waiting hits and counts them in a serial chain. Register the match vector and count it with a tree in the next cycle
   * - -1,727.6
     - 46
     - ``ptp_time`` to ``u_sess.u_commit.iss_ip_id``
     - As for ``iss_nxt``
   * - -1,726.0
     - 53
     - ``u_rtx.u_desc.head_seq`` to ``head_len``
     - As for the first path (same pick of the popped session)
   * - -1,690.0
     - 53
     - ``u_sess.u_sched.u_tsclk.step`` to ``acc``
     - The addend is the seconds shifted by ``step`` in the same cycle as the add. Keep the shifted seconds in a register and shift it by one place per step
   * - -1,668.0
     - 50
     - ``ptp_time`` to ``u_sess.u_sched.u_tsclk.ts_clock``
     - As for ``rem``
   * - -1,649.0
     - 53
     - ``u_rtx.u_desc.head_seq`` to ``head_sum``
     - As for the first path
   * - -1,641.3
     - 54
     - ``u_tmpl.u_tod.day_div`` to ``day_rem``
     - Narrow the compare and subtract of the day-remainder division, or give the compare and the subtraction separate cycles
   * - -1,641.3
     - 58
     - ``u_trig.u_use.out_valid`` to ``u_trig.u_order.slot_rem``
     - ``out_room`` of ``mz_trig_use`` counts its free entries and gates the slot update of ``mz_trig_order`` in the same cycle. Keep the free count in a register
   * - -1,632.0
     - 55
     - ``u_rtx.u_desc.head_len`` to the RAM read enable
     - As for the first path
   * - -1,584.5
     - 53
     - ``u_rtx.u_desc.head_seq`` to ``head_seq``
     - As for the first path
   * - -1,577.8
     - 55
     - ``u_rtx.u_desc.head_len`` to ``rrow_q`` of the RAM
     - As for the first path
   * - -1,573.1
     - 55
     - ``u_rtx.u_desc.head_len`` to ``refill_valid``
     - As for the first path
   * - -1,527.4
     - 47
     - ``u_sess.u_sched.a_req`` to ``c_chk``
     - The scheduler selects the session's issued copies out of 64 and adds the payload length in one cycle. Register the selected copies before the additions
   * - -1,505.6
     - 50
     - ``u_sess.u_commit.flight`` to ``iss_rec``
     - The ending flight entry is selected and its session's issued copy rewritten in one cycle. Register the selected entry first

Paths that start at ``ptp_time`` end at 10,739 endpoints of the flat run.
The top level now registers the time once and every unit uses the registered
copy, which removes the 350 ps input delay from all of them.

The 681 paths that start at ``rst`` run through logic because a synchronous
reset shares the data path of its registers. The top level now registers the
reset once as well, so inside the block these paths start at a register.

Design rule check
-----------------

``make elab`` fails with one finding. A combinational loop runs between the
frame builder and the ring manager:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Loop
     - Fix
   * - ``resend.data_valid`` (``mz_rtx_rd.sv`` line 332) through ``pay_valid``, ``gen`` and ``pay_pop`` of the frame builder to ``resend.data_ready`` (``mz_txb_ctl.sv`` line 297) and back through ``dry_now``
     - ``dry_now`` in ``mz_rtx_rd.sv`` depends on ``resend.data_ready``, so the valid of the resend data depends on its ready. Drive ``resend.data_valid`` from ``beat_ok`` alone, drop ``resend.data_ready`` from ``dry_now``, and mark a read as dry at ``rd_done`` when ``bytes_left`` is not zero. The frame builder already aborts a resend frame whose data is missing

The loop has two stable solutions. In one the resend data never shows
``dry``, so the ring manager never learns that the frame was aborted. In the
other a dry beat is taken as payload with ``tlast`` and no abort flag.

The check also warns of reads that may pass the end of an array. The pointers
of ``mz_trig_order`` wrap at the last of three slots, and ``step`` in
``mz_sess_tsclk`` stops at 29, so those reads stay in range. The reads in
``mz_rx_opt`` (``opt_bytes``) and in the one-read one-write macro wrapper
(``row_rdata``) were not analyzed.

It further warns that ``held()`` in ``mz_tmr_state.sv`` (line 142) reads
``busy``, ``issued_valid`` and ``issued_op`` from the module, not through its
arguments. The continuous assignments that call it are then evaluated in
simulation only when the argument changes, while the netlist follows every
change. Pass the three as arguments, or compute the ``*_ok`` terms in an
``always_comb`` block.

Lint findings
-------------

``make lint`` fails on two findings, both left unwaived:

- The combinational loop above, which Verilator reports as ``UNOPTFLAT``.
- ``w0`` in ``mz_sess_commit.sv`` (lines 84 and 89) is assigned and never read.
  Remove both lines.

slang passes on all four builds.

Second run with the cipher units
--------------------------------

After the fixes of the first run's worst paths in the ring manager and the timestamp clock, and with ``mz_aes`` and ``mz_ghash`` connected, ``make synth`` was run again on the whole design as committed. It completes without the CAM change described above, which is now in the RTL.

==============================================  ===================
Figure (``make synth``, second run)             Value
==============================================  ===================
Cells                                           1,093,228
Registers                                       208,072
Area (um²)                                      363,546.2
Worst setup slack, ideal clock (ps)             -5,127.6
Estimate of the layout, clock missed by (ps)    297
==============================================  ===================

The worst paths now start in the template unit's fire correction (``u_tmpl.u_fix``) and end in the GHASH unit's stale check (``u_ghash.u_fix.s1_stale``, -5,128 ps), and in the precompute slot table of the GHASH unit (``u_ghash.u_pre.slot_valid``, -4,144 ps), which compares a slot tag against every template in one cycle. Both need their compares registered before the use. The clock is missed after these two runs, and the README's known-issues list carries the miss with these figures.

Third run, after the per-unit fixes
-----------------------------------

Every unit's worst paths of the second run were then fixed in the RTL, each unit was synthesized on its own (sections below), and ``make synth`` was run on the whole design as committed. The reports ``endpoints.txt`` and ``paths.txt`` of that run list every failing endpoint, and the unit figures below are those endpoints grouped by the unit that holds them.

==============================================  ===================
Figure (``make synth``, third run)              Value
==============================================  ===================
Cells                                           1,321,653
Registers                                       248,834
Area (um²)                                      409,902.0
Worst setup slack, ideal clock (ps)             -3,021.1
Total negative slack (ps)                       -4,116,969
Endpoints with negative slack                   4,830
Estimate of the layout                          met, 18 ps to spare
==============================================  ===================

The macros are 26 ``fakeram7_256x256`` (template store and the patched-block store), 16 ``fakeram_256x128`` (host transmit buffer) and 474 ``fakeregfile_128x64``. The register count rose by 40,762 over the second run, mostly from the GHASH build contexts, the registered inputs of the session unit and the pipeline registers added for the clock. Every table read one entry at a time is behind a RAM wrapper. The arrays left in flops, and why, are listed per unit in the sections below.

.. table:: Failing endpoints per unit, third run

   =========  ================  ===================  ==========
   Unit       Worst slack (ps)  Total negative (ps)  Endpoints
   =========  ================  ===================  ==========
   mz_ghash   -3,021.1          -3,849,744           1,809
   mz_trig    -1,402.5          -185,409             988
   mz_sess    -347.8            -65,432              1,627
   mz_tmpl    -239.8            -5,631               44
   mz_txb     -201.6            -3,768               24
   mz_tmr     -195.9            -2,563               62
   mz_rx      -162.3            -830                 9
   mz_rtx     -32.3             -3,593               267
   mz_host    met               0                    0
   mz_aes     met               0                    0
   =========  ================  ===================  ==========

These are the 20 worst paths, one for each pair of start and end registers (the bits of one bus count as one), with the fix that each needs.

.. list-table::
   :header-rows: 1
   :widths: 10 8 40 42

   * - Slack (ps)
     - Ends
     - Start and end
     - Fix
   * - -3,021.1
     - 792
     - ``u_ghash.u_fix.slot_pipe`` to the read address of the slot and power RAMs (``u_slots``, ``u_tpow``)
     - One register drives 132 macro pins through one inverter. Register the address once per macro column inside the RAM wrapper
   * - -2,358.6
     - 1
     - ``u_ghash.u_fix.open_pipe`` to itself
     - The open pipe's next value is formed from the registered lookup in the same cycle as its fan-out. Split the lookup and the pipe update over two cycles
   * - -1,777.3
     - 96
     - ``u_ghash.u_fix.open_pipe`` to the slot RAM read address
     - As the first path, plus the read enable from ``open_pipe``. Register the address per macro column
   * - -1,771.1
     - 672
     - ``u_ghash.u_pre.w2_addr`` to the slot RAM write address
     - One register drives 672 macro pins. Register the write address per macro column in the wrapper
   * - -1,402.5
     - 8
     - ``u_trig.read_bucket`` to the free-way bits ``u_trig.u_table.valid_q``
     - The registered row address fans out to the free-way bits and 672 macro pins. Keep a copy of the row address for each consumer
   * - -1,012.9
     - 14
     - ``u_trig.read_bucket`` to itself
     - As above, the load of the row address
   * - -962.2
     - 14
     - ``u_trig.read_bucket`` to ``u_trig.tick_bucket``
     - As above
   * - -595.5
     - 48
     - ``u_ghash.u_fix.slot_pipe`` to the slot RAM read enable
     - As the first path
   * - -562.4
     - 152
     - ``u_ghash.u_pre.ev_load_blocks`` to the write data of the descriptor RAMs
     - Register the compacted patched-block list once more before the RAM writes
   * - -439.3
     - 672
     - ``u_trig.read_bucket`` to the bank RAM read address
     - As for the free-way bits
   * - -347.8
     - 5
     - ``u_sess.u_fire.entry`` to ``u_sess.u_fire.built``
     - Fire admission writes the pool from the scheduler's take in the same cycle. Take it from a register
   * - -239.8
     - 16
     - ``u_ghash.u_pre.u_pass.cur_ctx`` to the template store's chip enable
     - Register the row request of the precompute before the template store
   * - -201.6
     - 16
     - ``u_rtx.u_rd.byte_pos`` to ``u_txb.u_ctl.job.copy_room``
     - Register the ring room offered to the frame builder
   * - -199.2
     - 113
     - ``u_sess.u_commit.take_len`` to ``u_sess.u_commit.iss_nxt``
     - Split the issued-number adders over two cycles, or carry-select them
   * - -195.9
     - 6
     - ``u_tmr.u_state.s1_op`` to ``u_tmr.u_state.s2_acked``
     - Decode the operation a stage earlier
   * - -184.9
     - 5
     - ``u_tmr.u_state.s1_op`` to ``u_tmr.u_state.s2_flight``
     - As above
   * - -182.8
     - 2
     - ``u_rtx.u_rd.byte_pos`` to ``u_txb.u_ctl.ring_ok_q``
     - As for ``copy_room``
   * - -169.6
     - 13
     - ``u_tmpl.u_tod.sync_state`` to ``u_tmpl.u_tod.bcd_next``
     - Register the synchronization decision before the BCD step
   * - -169.4
     - 29
     - ``u_trig.u_rate.alloc_gen_q`` to ``u_trig.u_rate.old_count``
     - Compare the generations a cycle ahead of the count update
   * - -162.3
     - 8
     - ``u_rx.u_parse.vlan`` to ``u_rx.u_csum.ip_pair``
     - Select the checksum lanes from a registered tag flag

Most of the negative slack sits on registers that drive many macro pins. Synthesis leaves their buffer trees to the layout flow, so this report times each such net behind a single small cell, while the estimate of the layout buffers them and meets the clock. The clock is still missed in this report, and the README's known-issues list carries the figure.

Trigger unit alone
------------------

The trigger unit was synthesized on its own with ``make synth TOP=mz_trig
NPROC=2``, on the RTL before and after the changes below. The SDC fits the
unit's ports as it is. The worst slack and the failing endpoints come from
the timing report of the written netlist, with an ideal clock and wires by
fan-out. Synthesis leaves the buffer trees of nets that fan out to many
macro and register pins to the layout flow, so such a net is timed there
behind a single small cell. The estimate of the layout includes those trees.

==============================================  ===============  ===============
Figure (``make synth TOP=mz_trig``)             Before           After
==============================================  ===============  ===============
Cells                                           215,744          227,813
Registers                                       43,683           45,267
Area (um²)                                      67,105.8         68,764.2
Worst setup slack, ideal clock (ps)             -809.2           -1,328.5
Total negative slack (ps)                       -576,701         -221,510
Endpoints with negative slack                   1,546            1,823
Estimate of the layout                          met, 15 ps       met, 20 ps
==============================================  ===============  ===============

The 41,156 registers of the per-unit table above come from the whole-design
run with the units kept, on older RTL.

Before the changes, 672 of the failing endpoints were bank macro address
pins reached from ``tick.tdata`` through the bucket hash (-809 ps). The rest
were the location map address (-169 ps), the entry counts of the rate unit
(-165 ps), the template use counts reached from ``hit.ready`` (-81 ps) and
registers whose enable held the reset (-83 ps). The serial count of
``query_count`` and the free count of ``out_room`` did not fail in this run,
but both were changed as the flat run of the whole design asked.

These changes were made:

- Beat 0 is registered at the port, and the bank row address is a register,
  loaded with the hash of beat 0 as it is taken or with the rows of an
  update read. The first hit of a tick
  therefore comes four cycles after its last beat instead of three, and tick
  to wire is 8 cycles.
- The fire query registers its match vector and counts it in a tree a cycle
  later (``mz_trig_count``). The free count of fires out is a register.
- Map writes are registered before the macros, and the map is read from the
  registered trigger ID.
- Entry counts per session take their changes a cycle late, each step as one
  signed increment. Template use counts take a taken hit a cycle late.
- The update sequence and the rate unit apply the reset last, to control
  state only, so the reset gates no data register.

After the changes the failing endpoints fall into three groups:

- The registered row address ``read_bucket`` drives the free-way
  multiplexers, its own hold path, ``tick_bucket`` and 624 macro address
  pins behind a single small inverter (-1,329 ps at ``u_table.g_valid``,
  -316 ps at the macros). This is a net that the layout buffers.
- The rate unit (-252 ps from ``install.valid`` to ``tokens``, -236 ps from
  the reset to ``elapsed``, -194 ps from the registered entry changes to
  ``old_gen``). These paths failed by up to 165 ps before, and the changes
  above did not make them shorter in this report.
- The placement decision of the update unit (-34 ps to ``commit_loc``).

Synthesis sizes the netlist against its estimate of the layout. Where that
estimate meets the clock, as in both runs here, the time to spare is spent on
area, so the slack of the timing report moves between runs for paths that did
not change. The target of no negative slack at the full size is therefore
not reached in this report, while the estimate meets the clock.
Session unit and top level
--------------------------

The top level registers ``rst`` and ``ptp_time`` once (``unit_rst`` and
``ptp_q`` in ``mz_top``), and every unit takes the registered copies. The
ports are held closed while ``unit_rst`` is high, so no port accepts a
transfer while the logic behind it is in reset. The top level was not
synthesized after this change.

The session unit was synthesized alone with ``make synth TOP=mz_sess NPROC=2``
on the RTL before and after the changes below. The slack is the ideal-clock
slack of ``timing.txt``, and the endpoints were counted by timing the netlist
with one path per endpoint.

================================================  ===================  ===================
Figure (``make synth TOP=mz_sess NPROC=2``)       Before               After
================================================  ===================  ===================
Worst setup slack, ideal clock (ps)               -924.0               -220.5
Total negative slack (ps)                         -4,482,547           -155,701
Endpoints with negative slack                     21,296               2,435
Registers                                         57,619               64,124
Area (um²)                                        40,491.1             44,304.3
Estimate of the layout                            missed by 241 ps     met, 13 ps to spare
================================================  ===================  ===================

The worst path before started at the ``rst`` port and ended in the timestamp
clock's sum. The paths left after the changes start at the job builder's
request register (``u_sched.a_req``), run through the hazard checks into fire
admission, and end in the writes of the fire pool (``u_fire.late``, ``age``
and ``entry``, -220.5 ps) and of the refusal queue (-148.7 ps). Admission
takes the scheduler's take of a direct fire in the cycle in which it writes
the pool, and it needs that take from a register. The issued-number adders of
``u_commit`` miss by up to 118.2 ps. Two endpoints of ``u_ctl`` miss on paths
from the ``rst`` port (-66.2 ps), which carry the port's 350 ps input delay;
inside the block the reset now comes from a register.

The changes follow the worst paths of the flat run.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Change
   * - ``u_sched.u_tsclk``
     - The clock resynchronises by carry-save steps over a shifted copy of the
       seconds and a shifted copy of 10^9, and resolves the sum in four 20-bit
       pieces. While tracking, the step, its check with the remainder, and the
       clock increment take successive cycles. The clock runs six cycles behind
       ``ptp_time``.
   * - ``u_commit``
     - Frame progress from the frame builder is registered on entry. The issued
       numbers change one cycle after their event, each session with its own
       adder whose high half is picked by the carry of the low half. The
       per-session views of the frames in flight are registered. A session
       touched by a frame event in the last cycle is marked in ``pend``.
   * - ``u_sched``
     - The job builder samples the session a cycle before it builds the job,
       and builds it only when no frame event touched the session in either
       cycle. Jobs leave through a two-entry output, so a new job never waits
       on the frame builder's ready in its own cycle.
   * - ``u_fire``
     - The hit is registered on entry, with its session decoded. Slot lookups,
       the wait limit and the refusal of waiting fires are taken from
       registers. The refusal queue keeps a third entry free for the hit.
   * - ``u_table``
     - The receive facts are registered on entry. The install sums, the cwnd
       edge and the ring edge after a released hold each take a pick, an
       operand and a sum cycle.
   * - ``u_ctl``
     - The drain limit and a host handback request are registered before use,
       and the HANDBACK event is built from sampled session state a cycle
       after the flush.

Tick to wire on a plain session rose from 7 to 9 cycles (``make test``,
top_tick_to_wire, top_dr10_churn and top_dr12_reserves). The second fire
stays at 1 cycle (top_second_fire), and host sends keep the line with 0 idle
cycles (top_host_send_line_rate).

Session unit with TLS host sends
--------------------------------

The session unit was synthesized alone again with ``make synth TOP=mz_sess
NPROC=2``, on the RTL before TLS host sends were added and on the RTL with
them and the changes below. The figures are read as in the section above.

================================================  ===================  ===================
Figure (``make synth TOP=mz_sess NPROC=2``)       Before               After
================================================  ===================  ===================
Worst setup slack, ideal clock (ps)               -153.5               -64.5
Total negative slack (ps)                         -22,198              -1,156
Endpoints with negative slack                     494                  60
Registers                                         63,037               64,879
Area (um²)                                        43,679.8             44,275.6
Estimate of the layout                            met, 21 ps to spare  met, 0 ps to spare
================================================  ===================  ===================

Before the changes the worst paths ran from the evaluated session of the
host-send queues through its message state into the segment request
(-153.5 ps), from the timers' handback request into the handback state of
``u_ctl`` (-55.3 ps) and through the issued-number adders of ``u_commit``
(-101.6 ps). After them the worst path is in the timestamp clock (-64.5 ps),
which was not changed and missed by only 0.1 ps in the run before, so its slack
moves between runs as the section above describes. The other failing
endpoints are the scheduler's decoded session and check stage (-36.9 ps) and
one fire pool register (-43.5 ps).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Change
   * - ``u_commit``
     - The low half of each issued snd_nxt takes the frame's bytes and the
       aborted frame's bytes back in one cycle, and its carry or borrow moves
       the high half in the next. A session touched by a frame event stays in
       ``pend`` for two cycles, until both halves have settled.
   * - ``u_hsend``
     - The message state of the evaluated session is registered while its
       queue entry is read, so the segment is sized from registers. The
       record length of a TLS message is formed when the send is queued.
   * - ``u_ctl``
     - The timers' handback requests are registered before they select a
       session.
   * - ``u_sched``
     - The session and kind of the requests in stages A and C are decoded as
       they are registered, because every session's hazard reads them. The
       job builder (``u_build``) and the checks (``u_admit``) are modules of
       their own.

Issued snd_nxt sampled with its carry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second TLS fire behind an aborted first started 4 cycles after the
aborted frame's last beat, because ``pend`` held the session for two cycles
after every frame event and the job builder waited out both. The job builder
now adds the carry that has not yet reached the high half of the issued
snd_nxt as it samples the session, and ``pend`` marks a session for the one
cycle after the event again. The second frame now starts 3 cycles after the
aborted one on both key sizes (top_tls_second_fire_abort).

Both runs below are of ``make synth TOP=mz_sess NPROC=2`` in the same tool
version, before and after the change.

================================================  ============  ============
Figure (``make synth TOP=mz_sess NPROC=2``)       Before        After
================================================  ============  ============
Worst setup slack, ideal clock (ps)               -146.0        -126.8
Total negative slack (ps)                         -11,405.7     -3,578.3
Endpoints with negative slack                     557           77
Area (um²)                                        44,795.9      44,786.7
Estimate of the layout                            met, 15 ps    met, 6 ps
Slack into the builder's snd_nxt sample (ps)      620.8         206.8
Slack into ``pend`` (ps)                          235.4         196.1
Slack from ``pend`` into stage A (ps)             73.5          42.8
================================================  ============  ============

In both runs the worst path goes from ``a_valid`` through the stage B advance
into the decoded session of stage A (``a_hot``), which the change does not
touch.

Arrays in flops
~~~~~~~~~~~~~~~

The bank ways (2 x 4 RAMs of 512 x 177 bits), the location map (4,096
entries) and the template bindings (512 entries) are in macros behind
``mz_ram_1r1w``. The arrays below stay in flops. None of them is a large
table read one entry at a time, so none was moved.

==========================  =======  =================================================================
Array                       Bits     Reason
==========================  =======  =================================================================
Overflow CAM                5,696    All 32 entries are compared with every tick
Free-way bits               4,096    Read at several buckets in one cycle (tick, placement, drain)
Hit slots                   13,436   A whole slot is read at once, every trigger ID of every slot is
                                     matched by the fire query, and four entries would use 4 of the
                                     128 rows of each macro
Template use counts         6,656    Up to four counts change in one cycle, and every busy bit is an
                                     output
Rate and generation state   6,400    Every session's refill counter moves on each timer tick
Compare and select stages   6,000    Pipeline registers of 40 candidates
Update copies               2,300    Rows and entries held by an update, each following reservations
==========================  =======  =================================================================

GHASH unit after the precompute rebuild
---------------------------------------

``make synth TOP=mz_ghash NPROC=2`` was run on the GHASH unit alone at the full size, before and after the precompute engine was rebuilt (doc/ghash_precompute.rst). Failing endpoints are those with negative setup slack at the slow corner with an ideal clock.

==============================================  ==============  ==============
Figure (``make synth TOP=mz_ghash``)            Before          After
==============================================  ==============  ==============
Cells                                           177,348         314,191
Registers                                       26,617          55,548
Area (um²)                                      73,513.4        95,931.4
Worst setup slack, ideal clock (ps)             -3,994.4        -4,269.2
Total negative slack (ps)                       -7,704,506      -2,107,590
Failing endpoints                               4,800           1,981
Estimate of the layout, clock met by (ps)       29              69
==============================================  ==============  ==============

The precompute's own slot-table paths are gone: the slot, part and power writes now pass registered stages with predecoded template indices, and no stage both selects one of 512 templates and fans out to all of them. The worst path is now the fire correction's stale check (``u_fix.s1_stale`` from ``fix.tmpl``, -4,269 ps), which is fixed by registering the slot address first, as the fire-time correction is being changed to do. The engine's remaining failing paths are the slot RAM write address, one register driving 672 macro pins (-1,760 ps, to be split per macro column in the RAM wrapper or left to buffering in the layout), the descriptor RAM writes behind the patched-block compaction (-949 ps, to be registered once more), the scanner's first group after a queue pop (-404 ps), the finish queue count (-205 ps) and the ARM pick (-146 ps). The clock is therefore still missed for this unit.

Every table of the engine that is read one entry at a time sits behind ``mz_ram_1r1w``: the slots (2 x 512 entries), the template parts and fire-time powers, the session powers (64 x 19), the two descriptor copies, the session keys H and H^2, and the record numbers of the keystream slots. The rest stays in flops because it is read whole or many entries at once: the slot, part, pairing and armed bits and the load counts of all 512 templates (scanned 32 a cycle and updated for a whole session in one cycle), and the 4 build contexts' keystream blocks and chain values (about 18,000 flops), of which the row pass reads four blocks a cycle and the finish any chain value. These contexts and the 32-entry finish queue account for most of the added registers.
The unit holds 64,124 registers. The session header written at install is
the one table in a RAM wrapper (``u_table.u_hdr_ram``), because it is read
for one session per job. The other arrays stay in flops for the reasons
below. An array of at most 4,096 bits would stay in flops inside the wrapper
as well.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Array
     - Bits
     - Why in flops
   * - ``iss_rec``
     - 4,096
     - Bit 0 of every session's issued record picks the precompute slot that
       fire admission checks for all sessions at once, and up to three
       sessions change in one cycle.
   * - ``iss_nxt``, ``iss_ip_id``, ``iss_ahead``
     - 2,048, 1,024, 256
     - Up to three sessions change in one cycle (a new frame, an abort and a
       commit), each with its own adder.
   * - ``com_rec``, ``com_nxt``
     - 4,096, 2,048
     - ``com_rec`` is read only by the handback, but it is within 4,096 bits.
       Joined with ``com_nxt`` it would pass that size, but ``com_nxt`` is
       also read by the commit report in the same cycle. The session checker
       compares both copies of every session in every cycle.
   * - ``snd_una``
     - 2,048
     - Read by the job builder, the cwnd edge, the ring edge and the handback
       in the same cycle.
   * - ``wnd_edge``, ``cwnd_edge``, ``ring_edge``
     - 2,048 each
     - Written by the receive facts, the cwnd edge and the ring catch-up for
       different sessions in one cycle. Each is also within 4,096 bits.
   * - ``rcv_nxt``, ``ts_recent``, ``peer_wnd``
     - 2,048 each
     - Read by the job builder and the handback in the same cycle, or (for
       ``peer_wnd``) within 4,096 bits.
   * - ``cwnd``, ``floor_bytes``, ``ring_size``, ``mss``
     - 2,048, 2,048, 2,048, 1,024
     - ``mss`` is read by the host-send queues of several sessions at once.
       The others are each within 4,096 bits.
   * - Flight table, fire pool
     - 2,840, 2,656
     - Searched across all entries in every cycle.

No table qualified for a move to RAM: every array above 4,096 bits is read
for several sessions at once or by two readers in one cycle.
GHASH unit timing closure
-------------------------

The GHASH unit was synthesized alone with ``make synth TOP=mz_ghash NPROC=2``
on the RTL before and after the changes below. Its ports carry the 350 ps
input and output delays of ``syn/mz_top.sdc``. Slack, total negative slack
and the failing endpoints come from the timing report of the written netlist
(``timing.txt``, ``endpoints.txt`` and ``paths.txt``), with an ideal clock
and wires by fan-out.

==============================================  ===============  ===============
Figure (``make synth TOP=mz_ghash NPROC=2``)    Before           After
==============================================  ===============  ===============
Worst setup slack, ideal clock (ps)             -3,006.3         -133.0
Total negative slack (ps)                       -3,887,937       -45,292
Endpoints with negative slack                   2,410            801
Cells                                           312,661          314,093
Registers                                       55,195           57,168
Area (um²)                                      95,675.4         96,845.0
Estimate of the layout                          met, 44 ps       met, 71 ps
==============================================  ===============  ===============

Before the changes the failing endpoints were these.

.. list-table::
   :header-rows: 1
   :widths: 10 10 45 35

   * - Slack (ps)
     - Endpoints
     - Start and end
     - Change
   * - -3,006.3
     - 888
     - ``u_fix.slot_pipe`` to the read address of ``u_slots`` and ``u_tpow``, 132 macro pins behind one inverter
     - Both RAMs register their ports once per macro column
   * - -2,345.8
     - 1
     - ``u_fix.slot_pipe`` to ``u_fix.open_pipe``
     - Synthesis had merged the record bit of ``open_pipe`` with the slot address register, so it sat on the same net. The column registers remove that register
   * - -1,760.3
     - 672
     - ``u_pre.w2_addr`` to the write address of ``u_slots``
     - As the read address
   * - -781.2
     - 152
     - ``u_pre.ev_load_blocks`` to the write data of both descriptor RAMs
     - The patched-block list is compacted over two stages and written three cycles after the load event
   * - -587.5 to -149.1
     - 49
     - ``u_fix.slot_pipe`` to the read enables and the read row of ``u_slots``
     - As the read address
   * - -508.9 to -222.8
     - 437
     - ``u_pre.arm_group`` to ``arm_q``, ``arm_sid_q`` and ``arm_pend``
     - The ARM pick is registered and its template looked up a cycle later
   * - -137.2
     - 7
     - ``u_pre.u_pow.pow_valid`` to ``u_pre.build_pick_q``
     - The build pick takes the lowest slot of each group of eight, then the lowest group
   * - -107.0 to -3.2
     - 95
     - ``u_pre.u_part.group`` to the part pick, the descriptor read and ``started``
     - The needs of a group are registered before the pick, with the session lookup in a stage of its own
   * - -77.4
     - 12
     - ``u_fix.tag_q`` to ``tag.tcp_sum``
     - The tag's byte sums are added in the tag stage and folded in the next
   * - -59.3
     - 1
     - ``u_pre.u_scan.active`` to ``u_pre.u_scan.match``
     - The first group of a new scan and the next group of the current one are formed side by side
   * - -33.2
     - 96
     - ``u_pre.u_pass.c2_info`` to the finish queue
     - The TLS header words start each template's sum, formed a cycle ahead

Each later run showed a few new paths within about 250 ps of the clock, which
were changed as well. The finish queue got a head register, is written on a
decision from registers, and leaves the last row sum to be added as an entry
leaves it. The part scan skips to the next group that holds an armed template
without a part, from a group register of its own. The hash key powers pick
their next session two cycles ahead. The chain takes a product's return from
a count of its grants (checked by ``a_chain_return``), so the next chain step
does not wait for the lane's tag. A slot write looks up its template's load
count and armed state a stage earlier, and a disarm in the next stage blocks
the set through a registered clear.

The column registers carry the ``keep`` attribute, because synthesis
otherwise merges registers that load the same value and the one merged
register would again drive every macro of the array. Users of
``mz_ram_1r1w`` without ``InputRegs`` keep their timing and behaviour.

After the changes none of the paths above misses the clock. The endpoints
that still show negative slack in this report are these.

.. list-table::
   :header-rows: 1
   :widths: 10 10 45 35

   * - Slack (ps)
     - Endpoints
     - Start and end
     - Reason
   * - -133.0
     - 448
     - The ``rst`` port to ``u_pre.slot_built``
     - The port carries 350 ps of input delay and has no buffer tree before placement. In the whole design the unit takes the registered reset of ``mz_top``
   * - -59.2 to -0.3
     - 14
     - ``u_pre.u_pass.cur_ctx`` to the template list pop and the row masks
     - One row's keystream check decides the row issue and the take of the next template in the same cycle
   * - -26.8 to -17.2
     - 146
     - ``u_pre.u_chain.next`` to the finish head, the finish queue count and the part powers
     - The chain request sets the lane grants, and a finish or part step leaves on its grant in the same cycle
   * - -24.6 to -17.9
     - 193
     - The ``hs.sid`` port to ``u_hs.count`` and ``u_hs.rec_blocks``
     - Host-send GHASH (``mz_ghash_hs.sv``), not changed here

The runs in between, each on RTL that differed only in a few paths, gave worst
slacks from -242 ps to -48 ps. Synthesis spends the time that its estimate of
the layout leaves on area, so paths that did not change moved by up to about
100 ps from run to run. The estimate of the layout met the clock in every run.

The latencies that the tests measure are kept or shortened.

================================================  ========  =======  ==================================================
Figure                                            Before    After    Test (``make test``)
================================================  ========  =======  ==================================================
Rebuild of 16 templates after a consumed record   131       131      unit_ghash_load, rearm_16_templates_cycles
Slowest rebuild under fires on 64 sessions        121       121      unit_ghash_load, load_64_sessions_slowest_rebuild_cycles
ARM to fireable on both records, idle session     152       127      unit_ghash_load, arm_to_fireable_cycles
Tick to wire on a TLS session                     15        15       top_tls_tick_to_wire
Second TLS fire after the first frame             1         1        top_dec4_tls_fires, tls_second_fire_gap_cycles
================================================  ========  =======  ==================================================

The whole design was not synthesized again after these changes.

Ring manager and timers alone
-----------------------------

The ring manager and the timer unit were synthesized alone with ``make synth
TOP=mz_rtx NPROC=2`` and ``make synth TOP=mz_tmr NPROC=2``, under
``syn/mz_top.sdc`` as it stands, so their ports carry the 350 ps input and
output delays of the top level. The figures below are the worst slack of
``timing.txt`` (ideal clock) and, from a report of every endpoint of the same
netlist, the total negative slack and the failing endpoints. "Before" is the
RTL ahead of the changes described here, "after" the RTL as committed.

=====================================  ============  ===========  ============  ===========
Figure                                 mz_rtx        mz_rtx       mz_tmr        mz_tmr
                                       before        after        before        after
=====================================  ============  ===========  ============  ===========
Worst setup slack (ps)                 -2,386.4      32.2         -87.9         9.7
Total negative slack (ps)              -2,616,286    0            -312.3        0
Endpoints with negative slack          7,596         0            8             0
Cells                                  87,004        92,519       23,247        25,498
Registers                              20,719        21,833       7,941         8,694
Area (um²)                             24,987.5      25,846.5     6,443.5       6,774.7
``fakeregfile_128x64`` macros          44            44           10            10
=====================================  ============  ===========  ============  ===========

The netlist carries no buffers for fan-out before placement, so a select or
decoder that drives all 64 sessions, or an address that reaches every macro of
a RAM, costs more than a nanosecond in one cell. Most fixes therefore remove
fan-out rather than logic levels.

In ``mz_rtx`` the worst paths ran from the head descriptors through the pick
of the session to pop, the count of that session and the next index, into the
descriptor RAM address (-2,386 ps). Session numbers are now decoded once into
one-hot registers (the push, the pop and the ring-edge pick), the pop is picked
a cycle ahead, and every pin of the descriptor RAM is driven by a register of
its own, so a refill read is issued one cycle after its pop and a write lands
one cycle after its push. The commit is registered before its segment end is
added. A resend request is registered before it meets the head descriptors,
and a slot is sized from its own registers in the cycle after it is taken.
The burst sizes of the resend reader and the ring writer are registered with
the burst address. The slot RAM address was already registered. These cost
the retransmit latency 0 to 2 cycles (``make test``: 192 cycles in
top_fast_retransmit, 195 in top_dr9_multiburst, 199 in top_sr6_resend_1460).
The per-session state that remains in flops is read by every session at
once (head end, acknowledged point and queue counters for the pop test) or is
under the 4,096-bit limit of the RAM wrapper (written-through points, ring
base and mask, 2,048 to 2,560 bits each), so no table read one entry at a
time was left to move into a RAM. The descriptor queues (2,048 by 96 bits, 32
macros), the ring write FIFO (8 macros) and the resend slots (4 macros) are
in RAMs already.

In ``mz_tmr`` the failing paths started at timer settings on the ports
(``PERSIST``, ``DELACK``, ``TIMER_TICK``) and at the install's floor product.
The settings are now registered on entry, the floor product is taken in two
halves over two stages, and the 33- and 34-bit sums of the RTT estimator and
the byte count are formed by a carry-select adder (``mz_tmr_add``), because
synthesis builds a plain sum of that width as a ripple chain of about 1.7 ns.
The session state (64 words of up to 640 bits) stays in its RAM of 10 macros.
Only the per-session pending bits of DDR errors and the pipeline busy bits are
flops.

Fire path units
---------------

The units of the fire path were synthesized alone, each with ``make synth
TOP=<unit> NPROC=2``, before and after the changes of the fire path. A unit
synthesized alone has ports where the whole design has wires, and the
constraints give every port 350 ps of input or output delay. A path that
starts at another unit therefore has 350 ps less here than in the whole
design. The whole design was not synthesized again.

.. list-table::
   :header-rows: 1
   :widths: 22 18 14 16 14

   * - Unit (``make synth TOP=``)
     - RTL
     - Worst slack (ps)
     - Total negative slack (ps)
     - Failing endpoints
   * - ``mz_tmpl``
     - before
     - -267.0
     - -46,708
     - 707
   * - ``mz_tmpl``
     - after
     - -128.1
     - -4,504
     - 141
   * - ``mz_txb``
     - before
     - -189.9
     - -2,604
     - 16
   * - ``mz_txb``
     - after
     - -141.5
     - -4,812
     - 52
   * - ``mz_ghash_fix``
     - after
     - -23.9
     - -24
     - 1

The template unit (``mz_tmpl``) holds 26 ``fakeram7_256x256`` macros (16 for
the template rows, 6 for the descriptors and 4 for the template bytes of the
patched blocks, which the TLS correction reads with each fire) and 5
``fakeregfile_128x64`` macros for the application counters, in 92,278 um² with
17,695 registers. The arrays left in flops are the row FIFO of the payload
stream (eight rows of 64 bytes, exactly the 4,096-bit limit, split from its
tags so that it stays there) and the two fire slots, which the stream reads
byte by byte at every lane at once. The patch pipeline registers its field
values at every stage, 1,280 bits each, because the TLS correction places
them into the patched blocks in parallel with the payload. The cut sum of the
patch engine, the day division of the time-of-day unit and the ready of the
template request no longer fail. The remaining failures are the field word sums
of the patch engine (-128 ps, 39 endpoints), the body sum of the load engine,
which still holds the reset in front of its adder (-103 ps), and the SUM8 digits
placed into the patched blocks (-68 ps, 97 endpoints).

The frame builder (``mz_txb``) holds 4 ``fakeregfile_128x64`` macros for its
staging buffer in 4,100 um² with 4,511 registers. Its arrays in flops are the
header and checksum state of its two job slots, which the beat formatter reads
whole. The template and tag sums now go straight into the TCP checksum in the
cycle they arrive, which lets a TLS fire start with its tag still on the way.
That path fails by 141 ps (30 endpoints) from the tag's job ID, a port of the
unit. The ring room offered to the session table fails by 115 ps from
``job.alt_lead_id``, as it did before.

The fire-time correction (``mz_ghash_fix``) looks up the slot valid bit from a
registered address, which removes the -5,128 ps stale check of the second run.
Alone it misses by 24 ps, in the last add of the tag to the TCP sum. It holds
no arrays; the slots and powers stay in the GHASH unit's RAMs.

Template unit and fire admission
--------------------------------

After the third run, the paths of that run that ended in the template unit
and in the fire admission of the session unit (``u_fire``) were fixed in the
RTL. Both units were then synthesized alone, with ``make synth TOP=mz_tmpl
NPROC=2`` and ``make synth TOP=mz_sess NPROC=2``. The whole design was not
synthesized again.

In the third run, the template unit failed on paths that start in the GHASH
unit's precompute: its late row request reached the chip enables of the
template store (-239.8 ps), the row select of the store's macro wrapper and
the word index of the load. These paths do not exist in a run of the
template unit alone, where the request is a port. The table therefore gives
the unit alone on the RTL before the changes and on the RTL as committed.

.. table:: Template unit alone

   ==============================================  ================  ================
   Figure (``make synth TOP=mz_tmpl NPROC=2``)     Before            After
   ==============================================  ================  ================
   Worst setup slack, ideal clock (ps)             -128.1            -93.9
   Total negative slack (ps)                       -4,504            -5,522
   Endpoints with negative slack                   141               167
   Cells                                           149,932           150,963
   Registers                                       17,695            17,829
   Area (um²)                                      92,278.4          92,511.5
   Estimate of the layout                          met, 38 ps        met, 62 ps
   ==============================================  ================  ================

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Change
   * - ``u_store``
     - The precompute's row is read in every cycle that the payload stream
       and the load leave free, while the precompute has asked within the last
       seven cycles, and its request is granted only with such a read. Load
       writes now go ahead of precompute reads. The late request reaches
       neither the macro enables nor the load's grant.
   * - ``u_stream``
     - The room of the row FIFO is judged a cycle ahead, without the pop of
       that cycle, so the store's read enable comes from registers. The store
       picks between the load and the precompute address before the select of
       the stream read.
   * - ``u_tod``
     - Synthesis had folded the step enable of the tracker into the carry
       input of the BCD increment, so the state decode ran through the carry
       chain (-169.6 ps in the third run). The next step is formed into a
       register in every cycle, and the first step after a lock in the state
       before the lock.
   * - ``u_load``
     - The body sum takes no reset (-103.5 ps from ``rst`` before).
   * - ``u_patch``
     - The word sum of a field is one sum of its ten byte pairs, in place of
       two lane sums and a final add (-128.1 ps before).

After the changes the template unit fails on the SUM8 digits placed into the
patched blocks (``u_fix``, -93.9 ps, 207 endpoints), the field word sums
(-40.9 ps, 10 endpoints) and the reset into the counter engine's CTR_SET
value (-3.2 ps). The first path is the same as before, and its slack moved
from -68.4 ps although it did not change. Two further changes were
synthesized and taken back. A one-hot select of the SUM8 digit added 1,536
registers and failed itself. A counter engine that registers the read word
before its update gave -201.9 ps on 335 endpoints, with new failures on paths
that it did not touch (the store address, the time-of-day step). The counter
write data from
the register file read (-37.6 ps in the third run) therefore stays as it
was, and it does not fail in the unit run.

The session unit alone has no failing endpoint in fire admission.

.. table:: Session unit alone

   ==============================================  ================  ================
   Figure (``make synth TOP=mz_sess NPROC=2``)     Before            After
   ==============================================  ================  ================
   Worst setup slack, ideal clock (ps)             -153.5            -171.6
   Endpoints with negative slack                   494               149
   Of those in or from ``u_fire``                  263               0
   Worst slack into ``u_fire`` (ps)                -43.3             +110.4
   Worst slack from ``u_fire`` (ps)                -141.0            +88.5
   Estimate of the layout                          met, 21 ps        missed by 17 ps
   ==============================================  ================  ================

The third run's path from ``u_fire.entry`` to ``built`` (-347.8 ps) picked a
template's slot bit with the record parity as the lowest select bit. Both
slot bits of the template are now picked from the registered entry first and
meet the session terms at the end (``built_one`` and ``built_pair``, +505.4
and +513.9 ps). The count of the hit's session in the pool starts from
compares registered as the hit arrives. Every registered hit is written into
the free pool entry, and its age order is set there, so the late push of a
hit that the scheduler does not take sets only the valid bit. A free entry
holds its age at zero, which keeps the push and the reset out of the age
adders. The worst paths into and out of ``u_fire`` now run from the
scheduler's check stage through the take of a fire, and from the registered
hit through the fire request into the scheduler's first stage. The unit's
worst slack is in the issued-number adders of ``u_commit``, which these
changes did not touch. The unit was synthesized four times during the
changes, and the slack of paths outside fire admission moved by up to about
150 ps between runs.

Unit runs
---------

You synthesize one unit with ``make synth TOP=mz_rx NPROC=2`` (or ``mz_host``,
``mz_aes``). The unit is then the top, its ports take the delays of
``syn/mz_top.sdc``, and the timing report times the reset. The table gives
the receive path, the host unit and the cipher unit before and after the
changes described below. Note that the flat run of the whole design gave
other slack for the same units (-1,184 ps in ``mz_rx``, -230 ps in
``mz_host``), because it gave up on paths elsewhere.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack before (ps)
     - TNS before (ps)
     - Failing endpoints before
     - Worst slack after (ps)
     - TNS after (ps)
     - Failing endpoints after
     - Registers after
     - Macros
   * - ``mz_rx``
     - -394.3
     - -1,458.2
     - 8
     - +41.6
     - 0
     - 0
     - 14,810
     - 19 ``fakeregfile_128x64``
   * - ``mz_host``
     - -149.4
     - -224.8
     - 3
     - +105.6
     - 0
     - 0
     - 4,520
     - 16 ``fakeram_256x128``, 10 ``fakeregfile_128x64``
   * - ``mz_aes``
     - -645.1
     - -4,467,714
     - 8,934
     - +50.7
     - 0
     - 0
     - 16,694
     - 69 ``fakeregfile_128x64``

``mz_rx``
  The receive path missed the clock on the entry count of its receive FIFO,
  where the write pointer drove the address pins of 16 macros as well as the
  full test. The FIFO write is now registered before its RAM, and a frame's
  entry count has a register of its own. Later runs showed the RST window
  test, the event room test, the checksum adders and the option walker
  missing by up to 178 ps. The scaled receive window is kept in the session
  state, each of the two tests takes one carry chain, the event room is
  registered on entry, and rcv_nxt advances after the stage register. The
  checksum unit adds whole windows and chooses by lane marks afterwards, and
  its accumulators fold their carries as they go. The option walker follows
  its links by one-hot lane marks. The ACK latency of ``unit_rx`` stays at 6
  cycles. In flops are the session CAM (6,144 bits, every entry compared at
  once), the committed snd_nxt copy (2,048 bits) behind the RAM wrapper, and
  the event reader's descriptor queue (2,576 bits) and output queue. Each of
  these is under the 4,096-bit limit of the wrapper or is read whole. The
  receive FIFO and the session state are in the macros.

``mz_host``
  The host unit missed on its event space count, whose subtraction and
  compare fed the arbiter that moves it. The free beats and the beats
  outside the fire reserve now have registers of their own, stepped by one
  with carries formed from the counts alone, and the event FIFO data
  register loads every cycle, so that the late write decision reaches only a
  few gates. The event room leaves unregistered and the receive path
  registers it. Later runs showed three more paths near the clock. The
  1,024-bit command word register was steered by the prefetch pop in the
  cycle it was decided, so each word is now staged for a cycle, which adds a
  cycle to every command. The register file applies each AXI4-Lite write a
  cycle after it is accepted, which keeps the address decode off the reset
  of the registers. The write data channel of the command window passes a
  register slice, so its ready no longer depends on ``wlast`` in the same
  cycle, and a 256-beat window write takes 261 cycles (``unit_host``, limit
  270). In flops are the command words, read whole by the units, the
  register file and the small queues of the AXI4 slave. The host transmit
  buffer, the command queue and the event FIFO are in the macros.

``mz_aes``
  The cipher unit missed by far because the session number of the key
  expander (``sid_q``) reached the address pins of the 14 round-key RAMs,
  the session state and the record tables through one unbuffered net. The
  round-key writes and the session state writes are now registered a cycle
  later from copies that load under their own conditions, because
  synthesis merges registers that load the same value. The keystream read
  registers its request before the RAM instead of the data after it, which
  keeps the read latency of 2 cycles. The rebuild pick runs its two
  searches side by side, the record tables add after their write register,
  and a take forwards a write still in that register. The S-box stage was
  within 50 ps of the clock in some rounds, so each round maps its next
  state into the composite field in its second stage and the S-box stage of
  the next round starts after the map, at 128 more registers a round. In flops are
  the two record tables (4,096 bits each, at the limit of the wrapper) and
  the session flags, which are read for many sessions at once. The round
  keys, the nonce bases, the keystream buffer and the job queue are in the
  macros.

What was not run
----------------

- The first run had the cipher units not yet connected; the second run
  includes them.
- Synthesis of the layout-size build, the layout itself (``make pnr``), hold
  timing, the fast corner and the equivalence check were not run.
- The per-path estimate of the layout was not read. Only its summary (the
  clock missed by) is quoted.
- The slacks of the first two runs are of the RTL before the unit fixes, with
  the CAM declaration changed in the first run. The third run is of the RTL
  after them.
- The unit runs were each made on their unit's own changes, before the units
  were put together, so their figures can differ from the third run's.

Trigger unit after the third run
--------------------------------

You reproduce these figures with ``make synth TOP=mz_trig NPROC=2``. The
worst slack and the total negative slack are those of ``timing.txt`` (ideal
clock, wires by fan-out), and the failing endpoints are the lines of
``endpoints.txt``. Before is the RTL of the third run, after is the RTL as
committed.

==============================================  ===============  ===============
Figure (``make synth TOP=mz_trig NPROC=2``)     Before           After
==============================================  ===============  ===============
Worst setup slack, ideal clock (ps)             -1,328.5         -46.7
Total negative slack (ps)                       -221,510         -1,159
Failing endpoints                               1,823            69
Registers                                       45,267           46,883
Area (um²)                                      68,764.2         69,519.7
==============================================  ===============  ===============

In the third run the unit failed by 1,402.5 ps, because the registered row
address ``read_bucket`` drove the free-way lookups and the address pins of all
96 bank macros behind one small inverter. Each of the eight bank ways now
holds two copies of the row address, one for the address pins of its own 12
macros and one for its free-way lookup. The copies carry the ``keep``
attribute, because synthesis otherwise joins registers that load the same
value. ``read_bucket`` itself now loads only ``tick_bucket``.

The paths that surfaced next were fixed as follows:

- The rate unit registers the rate settings of an install and loads them a
  cycle later. The token bucket fields are no longer reset, because every
  install loads them. A refill and a take form one step of -1, 0 or +1, and
  the empty, full and limited flags are registers kept beside the counts, so
  the refusal reads one bit per session. The kill switch is registered on
  entry, so a kill refuses hits one cycle later than before.
- Entries made and freed are classified per session in a stage of their own
  and reach the generation counts two cycles after the update unit. The zero
  tests of an install come from the counts and the steps, not from the step
  adders.
- The CAM drain keeps the two bucket indexes of every CAM entry, hashed as it
  is placed, and a one-hot copy of its pointer. The buckets of the entry it
  points at are held in a register.
- The buckets of the entry to place are hashed as the command is checked (or
  taken from the stored CAM buckets for a drain), the free ways of both
  buckets are read two cycles ahead of the decision, and the pick of the
  bucket and way is registered before the decision.
- The compare stage takes the matches of the update's places against the
  rows a tick reads, and the states that show the update, from registers
  loaded a cycle ahead.
- The update unit holds the place of the entry it changes one-hot as well,
  which picks that entry's reservation without a decoder.
- The fire report table has one copy of the reported trigger per group of
  eight entries.

No stage was added on the tick path. Tick to wire stays at 10 cycles
(top_tick_to_wire and top_dr10_churn, limit 12), and top_tick_update_rate
holds no tick.

The unit still misses the clock in this report, by 46.7 ps at 69 endpoints.
Each of these paths met the clock in an earlier run of this series:

- the free ways of a resident's other bucket, read in the first scan stage
  (-46.7 ps, 3 endpoints)
- the template use counts, which take the arm and free strobes decoded from
  the update state (-41.3 ps, 63 endpoints)
- the head of the hit order, from the second select stage (-35.5 ps, 2
  endpoints)
- the stamp compare of a forwarded place (-14.8 ps, 1 endpoint)

Synthesis sizes the netlist against its estimate of the layout, which meets
the clock here with 6 ps to spare, so the slack of a path that did not change
moves by up to about 50 ps between runs. The next changes would register the
arm and free strobes before the use counts and hash the other buckets of the
rows as they are fetched. Neither was made. The whole design was not
synthesized again after the changes of these four units.

Timer unit after the third run
------------------------------

You reproduce these figures with ``make synth TOP=mz_tmr NPROC=2``. The
columns are as for the trigger unit. The third run of the whole design
failed in this unit by 195.9 ps (62 endpoints), from ``s1_op`` to the stage 2
differences. The unit alone met the clock before the change.

==============================================  ===============  ===============
Figure (``make synth TOP=mz_tmr NPROC=2``)      Before           After
==============================================  ===============  ===============
Worst setup slack, ideal clock (ps)             +9.7             +6.1
Total negative slack (ps)                       0                0
Failing endpoints                               0                0
Registers                                       8,694            8,700
Area (um²)                                      6,774.7          6,769.9
==============================================  ===============  ===============

The install is now decoded as the operation is issued, and the stage 2
differences (acknowledged bytes, flight, RTT sample and keepalive age)
subtract from both the installed word and the RAM word before the pick. The
runs after that change missed by up to 38.5 ps at the RTT error and at the
cwnd of the congestion stage, although neither had changed. The RTT error
now subtracts both ways in carry-select adders and takes the borrow of one
as the pick, and the cwnd sums of the congestion stage use the carry-select
adder, with the action taken one-hot. The pipeline keeps its depth.

Receive path after the third run
--------------------------------

You reproduce these figures with ``make synth TOP=mz_rx NPROC=2``. The third
run of the whole design failed in this unit by 162.3 ps (9 endpoints), from
the VLAN flag of the parser to the IP checksum pairs. The unit alone met the
clock before the change.

==============================================  ===============  ===============
Figure (``make synth TOP=mz_rx NPROC=2``)       Before           After
==============================================  ===============  ===============
Worst setup slack, ideal clock (ps)             +41.6            +154.5
Total negative slack (ps)                       0                0
Failing endpoints                               0                0
Registers                                       14,810           14,814
Area (um²)                                      13,834.4         13,830.7
==============================================  ===============  ===============

The VLAN flag picked the alignment of the IP window in front of the checksum
adders. The parser now passes the window in both alignments, the checksum
unit adds the pairs of both and picks by the flag afterwards, and the place of
each window in the IP header is registered as its beat is held. The ACK
latency of ``unit_rx`` is unchanged.

Ring manager after the third run
--------------------------------

You reproduce these figures with ``make synth TOP=mz_rtx NPROC=2``. The
third run of the whole design failed in this unit by 32.3 ps (267
endpoints), from the byte position of the resend stream to its held lines,
and from the pop mark to the popped session. The unit alone met the clock
before the change.

==============================================  ===============  ===============
Figure (``make synth TOP=mz_rtx NPROC=2``)      Before           After
==============================================  ===============  ===============
Worst setup slack, ideal clock (ps)             +32.2            +20.3
Total negative slack (ps)                       0                0
Failing endpoints                               0                0
Registers                                       21,833           21,828
Area (um²)                                      25,846.5         25,834.2
==============================================  ===============  ===============

The resend stream keeps its two-line test in a register, set with the byte
position, so the beat handshake that steers the held lines no longer waits
for the position adder. The descriptor queues encode the popped session from
the one-hot pop mark after its register. The ring write packer tests for a
full line on both starts before the start pick. A later run showed the
length of a ring write burst near the clock, so the burst is sized for both
takes (the page end needs no adder) and the compare picks one. The
retransmit figures are unchanged: 199 cycles in top_fast_retransmit, 196 in
top_dr9_multiburst, 198 in top_sr6_resend_1460 and 179 in
top_gbn_three_drops (limit 220).

Layout-size build
-----------------

The layout-size build (``rtl/mz_layout.f``: 8 sessions, 512 triggers, 64
templates) was synthesized whole on RTL commit 339735d with the same script
and constraints as ``make pnr-synth PNR_TOP=mz_top`` uses, by ``make synth
TOP=mz_top FULL_F=rtl/mz_layout.f NPROC=4``. The run wrote the netlist, the
area and the list of failing endpoints, and then stopped before
``paths.txt`` because its output folder was moved to
``build/pnr/mz_top/synth`` while it ran. The total negative slack below is
the sum of the endpoint list.

==============================================  ===================
Figure (layout size, whole block)               Value
==============================================  ===================
Cells                                           933,363
Registers                                       195,553
Area (um²)                                      187,771.8
Worst setup slack, ideal clock (ps)             -244.3
Total negative slack (ps)                       -8,011.5
Endpoints with negative slack                   154
Estimate of the layout                          met, 66 ps to spare
Run time on 4 threads, shared machine           11 min 30 s
==============================================  ===================

The failing endpoints are in mz_rx (41), mz_rtx (33), mz_trig (27), mz_tmr
(27), mz_sess (10), mz_tmpl (10), mz_ghash (3) and mz_txb (3). The worst is
the IP checksum pair of ``mz_rx_csum`` reached from ``held_last`` of the
parser through a chain of full adders. The whole block was not laid out.
Past 40,000 cells a block is laid out at reduced sizes or unit by unit, and
this one is laid out unit by unit (``doc/layout.rst``).

Session unit, scheduler side
----------------------------

The session unit was synthesized alone with ``make synth TOP=mz_sess NPROC=2``
before the scheduler side of the session unit pipeline and after each step of
it (the session unit pipeline guide, section "Scheduler side as built"). The
ports carry the 350 ps input and output delays of ``syn/mz_top.sdc``. The worst
slack and the total negative slack are those of ``timing.txt`` (ideal clock),
and the failing endpoints are the lines of ``endpoints.txt``. The machine was
shared with other jobs, and a run took 10 to 20 minutes.

=======================================  ===========  ===========  ===========  ===========
Figure                                   Run 0        Run 1        Run 2        Run 3
=======================================  ===========  ===========  ===========  ===========
RTL                                      ``29fdcaf``  uncommitted  ``e709589``  ``6fcc56a``
Worst setup slack (ps)                   -193.0       -299.5       -142.0       -90.1
Total negative slack (ps)                -11,241.6    -65,709.3    -2,056.5     -2,092.5
Endpoints with negative slack            168          1,058        79           103
Cells                                    338,536      339,406      337,057      342,346
Registers                                68,799       69,572       69,829       69,979
Area (um²)                               49,994.9     50,262.8     50,167.9     50,545.0
Estimate of the layout, spare (ps)       44           22           28           59
=======================================  ===========  ===========  ===========  ===========

Run 0 is the unit as merged, with the figures of the last run in the session
unit pipeline guide. Run 1, made on RTL between ``bd01978`` and ``4291f00``
that was not committed as such, had the waiting entry in front of stage A, the
registered resend offer and the carry select of ``snd_nxt``, but not yet the
registered ``pipe_busy``. The stage C check then no longer reached the pick
through the stage advance, but ``pipe_busy`` still carried stage C's valid
into the ready bits of the fire pool, and from there through the pool's pick
and early ID into the request registers (829 endpoints from
``u_sched.c_valid``, -299.5 ps). The timer's handback reason (70 endpoints,
-130.6 ps) and the committed record (150 endpoints from ``frame_q.id``,
-93.4 ps) failed as well. Run 2 registered ``pipe_busy``, decoded the timer's
session on entry and stepped the committed record a cycle later, and those
paths met. Run 3 added the carry select of the job's ends, of the window
compares, of the drain limit and of the message count.

What fails in run 3 falls in four groups:

.. table:: Failing endpoints of run 3, by start and end register

   ==============================  ====================================  =========  ================
   From                            To                                    Endpoints  Worst slack (ps)
   ==============================  ====================================  =========  ================
   ``job.copy_room``               ``u_sched.a_req``, ``q_req``,         7          -90.1
                                   header RAM
   ``u_fire.entry_session``        ``u_sched.a_req``, ``q_req``,         35         -88.5
                                   ``go_q``, ``a_hot``,
                                   ``u_prep`` take registers
   ``u_sched.a_req``               ``u_sched.c_chk``                     16         -62.5
   ``u_commit.back_len``           ``u_commit.iss_nxt``,                 45         -56.5
                                   ``nxt_carry``
   ==============================  ====================================  =========  ================

The ring-copy room (``job.copy_room``) is an input here, with 350 ps of
input delay, and a register of the frame builder in the whole design. The host
pick compares it with the segment length. The fire pool's pick of its oldest
ready entry and the early ID of that entry reach the request registers, which
the pool's registered ready bits are to cut. The build of a checked job
reaches the stage C register, which the build split cuts. The adds of the
issued ``snd_nxt`` met with 3 ps to spare in run 2 and missed by 56.5 ps in run
3 on the same RTL, so these figures move by about 60 ps between runs whose RTL
differs only elsewhere. The unit misses the clock by 90.1 ps, against the
50 ps of slack that it must keep.

.. table:: The 20 worst endpoints of run 3

   ====  ================================  ======================================  ============
   Rank  From                              To                                      Slack (ps)
   ====  ================================  ======================================  ============
   1     ``job.copy_room[3]``              ``u_sched.a_req[422]``                  -90.1
   2     ``u_fire.entry_session[0][36]``   ``u_sched.a_req[3]``                    -88.5
   3     ``u_sched.a_req[427]``            ``u_sched.c_chk[245]``                  -62.5
   4     ``u_commit.back_len[1]``          ``u_commit.iss_nxt[687]``               -56.5
   5     ``u_commit.back_len[1]``          ``u_commit.nxt_carry[42]``              -55.3
   6     ``u_fire.entry_session[0][36]``   ``u_sched.a_req[2]``                    -52.2
   7     ``u_commit.back_len[1]``          ``u_commit.nxt_carry[43]``              -51.9
   8     ``u_commit.back_len[1]``          ``u_commit.nxt_carry[112]``             -51.2
   9     ``u_sched.a_req[427]``            ``u_sched.c_chk[251]``                  -49.4
   10    ``u_sched.a_req[427]``            ``u_sched.c_chk[253]``                  -46.9
   11    ``u_sched.a_req[427]``            ``u_sched.c_chk[243]``                  -46.9
   12    ``u_fire.entry_session[0][36]``   ``u_sched.q_req[3]``                    -45.3
   13    ``u_sched.a_req[427]``            ``u_sched.c_chk[254]``                  -44.1
   14    ``u_sched.a_req[427]``            ``u_sched.c_chk[244]``                  -44.1
   15    ``u_sched.a_req[427]``            ``u_sched.c_chk[250]``                  -43.9
   16    ``u_commit.back_len[1]``          ``u_commit.nxt_carry[118]``             -43.1
   17    ``u_sched.a_req[427]``            ``u_sched.c_chk[241]``                  -42.3
   18    ``u_commit.back_len[1]``          ``u_commit.iss_nxt[1903]``              -40.7
   19    ``u_commit.back_len[1]``          ``u_commit.nxt_carry[44]``              -39.9
   20    ``u_sched.a_req[427]``            ``u_sched.c_chk[249]``                  -37.8
   ====  ================================  ======================================  ============

Trigger unit with immediate retirement and the ordered drain
-------------------------------------------------------------

These runs follow the changes that free a trigger's place when its last fire
is reserved, drain the lowest CAM entry that fits, drop a tick beat 0 that
carries ``tlast`` and hold ticks while ``CTRL.enable`` is 0. You reproduce
them with ``make synth TOP=mz_trig NPROC=2``. Slack is that of ``timing.txt``
(ideal clock), and the estimate is the layout estimate of ``synth.log``.

.. list-table:: Unit runs, trigger unit
   :header-rows: 1

   * - Run
     - RTL
     - Worst slack (ps)
     - Estimate meets the clock by (ps)
     - Cells
     - Area (um²)
   * - Before
     - At ``4f9a740``
     - +86.4
     - 3
     - 269,217
     - 74,374.8
   * - 1
     - Trigger ID compared against the fetched entry in the decision cycle
     - -14.5
     - 11
     - 276,187
     - 75,225.7
   * - 2
     - ID compared as the entry is fetched, against a kept copy
     - +4.9
     - 15
     - 276,239
     - 75,248.3
   * - 3
     - Session check of a forwarded place made on its own and selected last
       (as committed)
     - +99.9
     - 20
     - 278,640
     - 75,570.6

In run 1 the update unit's trigger ID, which also drives the fire count
compares of the hit order and the fire table (240 loads), reached the
decision registers through the new ID compare. In run 2 the worst paths ran
from the forward selects of the update's places into the session lookup of
the compare stage (``aside_code``), which had kept 170 to 300 ps in the run
before. Run 3 looks up the session of each place on its own and picks it
after the lookup. The worst path of run 3 ends in the update unit's
``commit_entry`` (+99.9 ps), and the order stage keeps 102.2 ps.
Timer unit with session records
-------------------------------

You reproduce these figures with ``make synth TOP=mz_tmr NPROC=2``. The
before column is the RTL of commit ``4f9a740``, the after column that of
commit ``34a1ace``. The unit no longer queues segment facts and commits in
two 4-entry input queues. It keeps one record of each for every session, into
which every broadcast is merged, and the state pipeline picks a session from
the registered vector of records. The flags of the records are registers,
and their words (snd_una with the window, and snd_nxt) are two RAMs, which go
to register-file macros at the full size.

==============================================  ===============  ===============
Figure (``make synth TOP=mz_tmr NPROC=2``)      Before           After
==============================================  ===============  ===============
Worst setup slack, ideal clock (ps)             +100.8           +64.6
Total negative slack (ps)                       0                0
Failing endpoints                               0                0
Cells                                           28,731           35,791
Registers                                       10,607           11,643
Register-file macros                            10               12
Area (um²)                                      7,399.6          8,820.5
Estimate of the layout, spare (ps)              4                1
==============================================  ===============  ===============

The worst path now runs from the registered candidate session of the records
through the multiplexers of their flags to the operation issued at stage 0
(``u_state.issued_op``). The RTT error of stage 3 did not change and moved
from +100.8 ps to +67.8 ps between the two runs. The unit keeps the 50 ps of
slack that it must keep, now with 14.6 ps to spare against 50.8 ps before.
