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
Clock ``clk``               1,739 ps, 40 ps uncertainty
Input delay                 350 ps maximum, 40 ps minimum, on every input but ``clk``
Output delay                350 ps maximum, 20 ps minimum, on every output
Input drive                 ``BUFx2_ASAP7_75t_R``
Output load                 2 fF
==========================  ========================================================

There is one timing exception. During synthesis the reset input is a false
path, because its net has no buffer tree before placement and its fan-out
would set the worst path. The timing report after synthesis and the layout
flow both time the reset.

Results
-------

The figures below were measured at the full size. ``make synth`` on the RTL as
it stands stops before mapping, because the session CAM of the receive path
(``entry_key`` in ``rtl/rx/mz_rx_cam.sv``) is an unpacked array of 6,144 bits
written at an index, which synthesis takes for a memory over the 4,096-bit
limit. Every figure here comes from the synthesis script of ``make synth`` run
on a copy of ``rtl/mz_full.f`` in which only that declaration was changed to a
packed array (``tuple_t [CfgSessions-1:0] entry_key;``). The CAM compares every
entry at once, so flops are the intended realization.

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
Registering the time once at the top level, and letting each unit use the
registered copy, removes the 350 ps input delay from all of them.

The 681 paths that start at ``rst`` run through logic because a synchronous
reset shares the data path of its registers. A registered copy of the reset
at the top level, fanned out by the layout flow, would start these paths at
a register.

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

What was not run
----------------

- The first run had the cipher units not yet connected; the second run
  includes them.
- Synthesis of the layout-size build, the layout itself (``make pnr``), hold
  timing, the fast corner and the equivalence check were not run.
- The per-path estimate of the layout was not read. Only its summary (the
  clock missed by) is quoted.
- No path was fixed, so every slack above is of the RTL as it stands, with the
  CAM declaration changed.
