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

The figures below were measured at the full size. The session CAM of the
receive path (``entry_key`` in ``rtl/rx/mz_rx_cam.sv``) is a packed array, so
synthesis keeps its 6,144 bits in flops. This is intended, because the CAM
compares every entry at once. When the first run was made the declaration was
still an unpacked array written at an index, which synthesis took for a memory
over the 4,096-bit limit, so that run used a copy of ``rtl/mz_full.f`` in which
only the declaration was packed. The second run and the unit runs were made on
the RTL as committed.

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
- The two whole-design runs were made before the fixes of the unit runs, so
  their slack in ``mz_rx``, ``mz_host`` and ``mz_aes`` is of the earlier RTL.
