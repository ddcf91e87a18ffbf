========
Coverage
========

Line and branch coverage is measured with Verilator on the top-level tests of
``dv/tests.list`` that carry the ``coverage`` flag, with the bound checkers
compiled in and their assertions on. Tests in ``dv/known_issues.list`` are
left out. Files under ``rtl/`` count, the checkers included. The cover points
of the test plan are ``cover property`` statements in the bound checkers and
in the testbench's cover module (``dv/tb/mz_tb_cov.sv``), and their hits are
read from the coverage data of every run.

Running it
==========

You run ``make coverage`` from the top of the repository. It builds the
testbench once, runs every flagged test on its seed, the longest first, and
merges the data into ``build/coverage/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - Lines and branches hit per file, and the totals
   * - ``cover_points.txt``
     - Every cover point by name with its hits, its status and the tests that reached it
   * - ``annotated/``
     - The sources with the count of each line
   * - ``logs/``
     - One log per run
   * - ``captures/``
     - The frames and key logs of each run, kept apart from those of ``make test``

The build takes most of the time. It splits the generated functions at 2,000 statements, so that no C++ file holds one huge function, compiles the per-cycle code at ``-O1`` on ``NPROC`` jobs, goes through ccache when ccache is on the path, and prints its wall and processor time. Set ``MZ_COVERAGE_CXX_OPT=-O0`` to compile
the testbench without optimization, which shortens the build on a loaded
machine and does not change what is counted. You can pass ``--list`` with a
shorter test list and ``--out`` with another folder to ``dv/scripts/coverage.py``
to check a few cover points without disturbing the full run.

Pass criteria
=============

``make coverage`` passes when every run passes with its assertions on, at
least 90% of the lines and 90% of the branches are hit, and every cover
point is reached at least once, except those listed in
``dv/coverage_known.list`` with their reasons, which are reported as known
misses. A run that fails, a missing data file and data without cover points
all fail the target. No line or branch is excluded. A known miss that is
reached, or that names no cover point, is reported so that the list can be
corrected.

Cover points
============

Each point is counted at the place where the event is visible. Points on the
event stream and the MAC port are in the testbench, and the others are in the
checker of the unit that decides the event.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Points
     - Where
     - Reached when
   * - ``c_install_tcp``, ``c_install_aes128``, ``c_install_aes256``
     - ``mz_sess_chk``
     - A SESS_INSTALL of that mode is written to the session table
   * - ``c_fire_tcp``, ``c_fire_aes128``, ``c_fire_aes256``
     - ``mz_sess_chk``
     - A FIRED event leaves the session unit for a session of that mode
   * - ``c_refused_<reason>``, one for each of the nine reasons
     - ``mz_tb_cov``
     - A REFUSED event with that reason is taken from the event stream
   * - ``c_handback_<reason>``, one for each of the seven reasons
     - ``mz_tb_cov``
     - A HANDBACK event with that reason is taken from the event stream
   * - ``c_patch_<kind>``, one for each of the five field kinds
     - ``mz_tmpl_chk``
     - A fired frame is patched with a field of that kind
   * - ``c_abort_beat0`` to ``c_abort_beat6``
     - ``mz_tb_cov``
     - A frame ends with ``tuser`` on that beat, beat 6 being the checksum beat
   * - ``c_variant_lead_commits``, ``c_variant_lead_aborts``
     - ``mz_txb_chk``
     - A fire prepared in two variants is taken after its lead frame committed, or after it aborted
   * - ``c_resend_ring_wrap``, ``c_resend_page_cross``
     - ``mz_rtx_chk``
     - A resend is read in two bursts, split at the ring end, or at a 4 KiB boundary inside the ring
   * - ``c_msg_start_held``
     - ``mz_sess_chk``
     - A host message start is held back for a hit queued on its session
   * - ``c_ack_backlog``, ``c_commit_backlog``, ``c_inst_backlog``
     - ``mz_tmr_chk``
     - The facts of two segments or two frame commits are merged into one record of a session in the timer unit, or two installs wait in its input queue at once
   * - ``c_tick_held``, ``c_update_after_tick``, ``c_tick_sees_update``
     - ``mz_trig_chk``
     - The trigger unit holds a tick, or a table update meets a tick in the compare pipeline

``c_msg_start_held`` counts a cycle in which a host message is offered and its
start is held only because a hit of its session is on its way, after the
confirmation delay has passed.

Results
=======

The last run of ``make coverage``, at commit ``8a5c829`` inside ``.ci/run``, ran 108 tests, all of which passed. They hit 98.2% of the lines (9,532 of 9,710) and 98.3% of the branches (5,674 of 5,772), and reached 43 of the 45 cover points. At that commit ``c_refused_desc`` was reached only by ``top_refuse_desc``, then a known issue that the run left out, and ``c_tick_held`` by no test. The late kill of ``top_abort_beat`` reaches ``c_abort_beat1`` and ``c_abort_beat3`` to ``c_abort_beat6``. ``top_tmr_backlog`` reaches ``c_ack_backlog`` and ``c_inst_backlog``, and ``top_refuse_cwnd`` reaches ``c_refused_cwnd``. ``c_commit_backlog`` is reached since the plain fire's payload lead let ``top_tmr_backlog_unpaced`` pass. The table below is of the earlier check by name and was not redone.

Since then, ``dv/scripts/coverage.py`` was run on nine tests only, at commit
``25d6028``: ``top_refuse_desc`` (without its host-segment step),
``top_refuse_cwnd``, ``top_tick_held``, ``top_tmr_backlog``,
``top_tmr_backlog_unpaced`` and the four cwnd and descriptor abort tests. All
nine passed in the coverage build. ``top_refuse_desc`` and the descriptor abort
tests reach ``c_refused_desc``, ``top_tick_held`` reaches ``c_tick_held``, the
two timer tests reach ``c_ack_backlog``, ``c_inst_backlog`` and
``c_commit_backlog``, and the cwnd tests reach ``c_refused_cwnd``. Every cover
point has now been reached by some test, so ``dv/coverage_known.list`` lists
none. The whole of ``make coverage`` was not run again, so the line and branch
figures above are those of ``8a5c829``.

Before that run, the cover points were checked in the simulator on every run of the
coverage list, with a copy of the sources in which each ``cover property``
printed its name when it matched. That run passed all 70 tests and reached
34 of the 45 points, and the table gives the tests that reached each one.
Those runs start from reset values, while the coverage runs start from random
register values, so a point that only one test reaches can differ there.
``make coverage`` reads the same points from the Verilator data and reports
them with their tests in ``cover_points.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reached by
   * - ``c_refused_peer_window``
     - ``top_dec3_fire_wait``, ``top_dr1_second_fire`` and 11 more
   * - ``c_refused_cwnd``
     - none (known miss)
   * - ``c_refused_ring``
     - ``top_resend_partial_ack_tls``
   * - ``c_refused_rate``
     - ``top_rate_limit``
   * - ``c_refused_kill``
     - ``top_kill_switch``
   * - ``c_refused_session``
     - ``top_ddr_error``, ``top_dr6_generation``, ``top_stale_session``
   * - ``c_refused_stale``
     - ``top_dec3_fire_wait``, ``top_sr3_slow_session``
   * - ``c_refused_queue_full``
     - ``top_dec3_fire_wait``, ``top_sr3_slow_session``
   * - ``c_refused_desc``
     - none (known miss)
   * - ``c_handback_host``
     - ``top_dr6_generation``, ``top_drain_drop`` and 5 more
   * - ``c_handback_rst``
     - ``top_dec5_handback``, ``top_rst_fin``
   * - ``c_handback_fin``
     - ``top_dec5_handback``, ``top_rst_fin``, ``top_sr5_handback_drain``
   * - ``c_handback_retries``
     - ``top_rto_backoff``
   * - ``c_handback_keepalive``
     - ``top_dec5_handback``, ``top_keepalive``, ``top_sr5_handback_drain``
   * - ``c_handback_ddr_error``
     - ``top_ddr_error``
   * - ``c_handback_drain_limit``
     - ``top_dec5_handback``, ``top_sr5_handback_drain``
   * - ``c_abort_beat0``
     - ``top_dr1_second_fire``, ``top_hs_between_arm_fire`` and 4 more
   * - ``c_abort_beat1``
     - none (known miss)
   * - ``c_abort_beat2``
     - ``top_dr1_second_fire``, ``top_late_abort`` and 4 more
   * - ``c_abort_beat3``
     - none (known miss)
   * - ``c_abort_beat4``
     - none (known miss)
   * - ``c_abort_beat5``
     - none (known miss)
   * - ``c_abort_beat6``
     - none (known miss)
   * - ``c_resend_ring_wrap``
     - ``top_dr9_multiburst``, ``top_ring_wrap_race``
   * - ``c_resend_page_cross``
     - ``top_dec6_resend``, ``top_dr9_multiburst`` and 2 more
   * - ``c_install_tcp``
     - ``top_ddr_error``, ``top_dec2_moves`` and 50 more
   * - ``c_install_aes128``
     - ``top_dec4_tls_fires``, ``top_dec5_handback`` and 14 more
   * - ``c_install_aes256``
     - ``top_dec4_tls_fires``, ``top_dec5_handback`` and 11 more
   * - ``c_fire_tcp``
     - ``top_ddr_error``, ``top_dec2_moves`` and 28 more
   * - ``c_fire_aes128``
     - ``top_dec4_tls_fires``, ``top_dr1_second_fire`` and 10 more
   * - ``c_fire_aes256``
     - ``top_dec4_tls_fires``, ``top_dr1_second_fire`` and 7 more
   * - ``c_msg_start_held``
     - ``top_hs2_start_order``, ``top_pm3_message_behind_abort`` and the random runs (``make coverage``)
   * - ``c_patch_bin_ctr``
     - ``top_ddr_error``, ``top_dec2_moves`` and 39 more
   * - ``c_patch_ascii_ctr``
     - ``top_ddr_error``, ``top_dec2_moves`` and 38 more
   * - ``c_patch_bcd_time``
     - ``top_ddr_error``, ``top_dec2_moves`` and 39 more
   * - ``c_patch_sum8``
     - ``top_ddr_error``, ``top_dec2_moves`` and 39 more
   * - ``c_patch_tick_bin``
     - ``top_ddr_error``, ``top_dec2_moves`` and 38 more
   * - ``c_ack_backlog``
     - none (known miss)
   * - ``c_commit_backlog``
     - none (known miss)
   * - ``c_inst_backlog``
     - none (known miss)
   * - ``c_tick_held``
     - ``top_sr3_slow_session``
   * - ``c_update_after_tick``
     - ``top_disarm_race``, ``top_dr2_two_ticks`` and 3 more
   * - ``c_tick_sees_update``
     - ``top_disarm_race``, ``top_dr2_two_ticks`` and 3 more
   * - ``c_variant_lead_commits``
     - ``top_dec4_tls_fires``, ``top_dr1_second_fire`` and 13 more
   * - ``c_variant_lead_aborts``
     - ``top_dr1_second_fire``, ``top_pm2_abort_follower`` and 2 more

Aborts and refusals
===================

The abort tests (``top_abort_beat`` and its TLS, follower and window forms) hold one
beat of a speculative fire frame at the MAC for 64 cycles and set the kill
switch during the hold, so that the next beat is the first one offered after
the kill. The beat before the target is held, from beat 0 for an abort on
beat 1 to beat 5 for an abort on the checksum beat, on a session without and
one with 802.1Q and timestamps. The follower form sends one tick to two
triggers of one session, the older one too long for the peer window. The
window form shuts the peer window before the tick and holds beat 0 from before
it is offered, so the window check settles while the frame waits on its first
beat. After
every abort the test checks that one REFUSED event and no FIRED event follow,
that no ring write is issued, that ``TX_ABORTS`` and ``REFUSALS`` move by one
and ``TX_FRAMES`` and ``FIRES`` do not, and that the next fire leaves with the
sequence number, record, IP identification and counters of the aborted one.
The capture goes through scapy, AESGCM and tshark.

The cwnd and descriptor forms (``top_abort_beat_cwnd``, ``top_abort_beat_desc``
and their TLS forms) fill the congestion window (ten segments of 110 bytes and a
floor of one segment) or the descriptors (30 fires, because three of the 32 are
kept for frames issued and not yet committed) with the acknowledgments held.
The next fire is then refused three times. With beat 0 held from before it is
offered, a plain frame must end on beat 1 and a TLS frame on beat 0. With the
MAC taking every beat, a plain frame must end on beat 2 and a TLS frame on beat
0. With a younger hit of the same tick behind it, the frame must run to its
checksum beat. After each refusal the test checks the events, the statistics
and the ring writes as above. The younger hit under cwnd, and the first fire
after the acknowledgment under the descriptors, must leave with the sequence
number, record and IP identification of the refused fires.

The table gives the abort tests by the beat that carries the abort flag. Every
test runs on a session without and one with 802.1Q and timestamps.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Beat
     - Plain
     - TLS
   * - 0
     - none, because a plain frame offers beat 0 in the cycle in which its checks are decided
     - cwnd and descriptors, beat 0 held or every beat taken
   * - 1
     - late kill; peer window, cwnd and descriptors with beat 0 held
     - late kill
   * - 2
     - late kill; cwnd and descriptors with every beat taken
     - late kill
   * - 3 to 5
     - late kill only, because no other check can end a frame there
     - late kill only
   * - 6
     - late kill; peer window, cwnd and descriptors with a fire behind
     - the same

The RING check ends frames only in ``top_random_refuse`` and
``top_resend_partial_ack_tls``, and has no form in this table.

The descriptor test (``top_refuse_desc``) holds the acknowledgments of a plain
and a TLS session, fires 30 times one at a time and expects the 31st fire to be
refused with DESC, with spec=header and with spec=none. It then races a fire
against the ACK that frees one descriptor, with the tick's last beat from 3
cycles before to 17 cycles after the ACK's last beat. The guide gives no delay
from an ACK to the descriptor check, so the wire decides between FIRED and DESC,
the test tells the model which (``desc_unseen``), and the test prints the
outcome for every offset.

The tick hold test (``top_tick_held``) arms 40 triggers of 20 sessions on one
instrument, stalls the MAC and sends ticks at the full tick rate until one is
not taken for 50 cycles. It checks that a tick is held within 14 ticks, that
``TICK_HOLDS`` moves by exactly the cycles in which the tick port held a tick,
that no hit is refused, and, once the MAC is released,
that every hit fires in arming order, tick after tick. The guide does not give
the size of the hit queue, so the test cannot say which tick must be held.

The reference model takes a kill that a test sets while a frame is on the
wire as a condition the test states, as it does for a stale or a full fire
queue. The test tells the model the beat that the kill reached
(``late_kill_beat``), and the model then refuses the fire with KILL and
expects its frame to end with the abort flag by that beat.

The random test draws all of its traffic from its own generator, seeded by
the ``+SEED`` plusarg that both test runners pass, so that the simulator and
the coverage build draw the same traffic. The MAC sink, the DDR model and the
event reader draw their stalls and latencies from generators of their own,
seeded from the same plusarg, so both builds also see the same timing.

The sessions that fire run as a host would set them up: a cwnd floor of 2 to
10 segments, and on one session in four a rate bucket of three to eight fires
refilled every 4 to 12 timer ticks. ``FIRE_WAIT_LIMIT`` is 4,000 to 12,000
cycles. While ticks arrive, the peer opens their windows partly (one to two
segments, rounded up to the window scale, so that no host segment waits for
the persist timer) or wholly again, and a kill race sets a session's kill bit
0 to 40 cycles into a burst of ticks on its triggers and clears it with ticks
held. Sessions with a
rate bucket take no kill race, because the guide does not say whether a hit
that meets a kill on its way takes a token.

Every third session (under network faults, session 9 in place of session 7)
is a refusal session. It has a cwnd floor of two segments, an unscaled peer
window and one trigger, template and instrument of its own that the other
steps leave alone. Its role, in turn, is a cwnd of ten segments of 100 to 160
bytes, a 4 KiB ring, the descriptors of a 1 MiB ring, or a rate bucket of one
to three fires, so every mode has each role. A refusal step waits until the
session has nothing queued, unacknowledged or predicted, and then runs one of:

* ticks with acknowledgments held until the role's check refuses one (CWND,
  RING, or DESC at 30 descriptors in use), or ticks each acknowledged until the
  bucket is empty (RATE),
  kept two timer ticks and 200 cycles clear of the bucket's refill edges;
* a peer window opened to between half and twice the segment;
* the kill bit or the global kill set ahead of the tick;
* the kill bit set 0 to 24 cycles after the tick starts, after which the
  model replays the tick with the wire's decision between a refusal at the
  hit, an abort by the checksum beat and a whole frame.

Every seed prints the count of each refusal reason and of aborted frames
that the traffic reached, runs refusal steps for any of PEER_WINDOW, CWND,
RING, DESC, RATE, KILL and the abort that it has not reached, and fails if one
is still missing.

Outcomes decided by the wire
----------------------------

Because the random ticks meet ACKs, window updates, kills and refill edges,
the model leaves the outcome of every fire of the random test open, and the
fire's FIRED or REFUSED event decides it. The event must give an outcome that
the guide allows for some state the session held over the fire's time, from
the tick's last beat to the event, and the scoreboard fails the run
otherwise. The frames of the fire wait at the scoreboard until then. A
refusal's aborted frame is expected only as the wire shows it, because the
event can come before the frame ends and a refusal decided before the frame
starts sends none. A kill read again up to the checksum beat can also end a
spec=none frame that has started. The bounds are these:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Outcome
     - Allowed when
     - Bound in the guide
   * - PEER_WINDOW, RING
     - The check fails for a window edge or ring tail current from 8 cycles
       before the tick's last beat on
     - Where requests meet, Retransmission
   * - CWND, DESC
     - The check fails for any congestion window, snd_una or descriptor count
       that the model still holds (its last 64 changes)
     - None stated
   * - FIRED
     - Every head check passes for some state in those ranges
     -
   * - KILL
     - The session's kill was on in some cycle from the tick to the event. A
       kill answered 3 cycles or more before the tick refuses at the hit
     - The fire path (late kill)
   * - RATE
     - The bucket is empty at the hit, or a refill edge lies within one timer
       tick of it
     - Refusals (rate)
   * - QUEUE_FULL
     - Every reserved fire of a session with a started or waiting message,
       counted as held, fills 4 places of the session or 6 of all
     - Refusals (queue)
   * - STALE
     - The event comes more than ``FIRE_WAIT_LIMIT`` cycles after the tick
     - Refusals (stale)

The model also checks the start rule from the other side. A message written
while the engine is idle (nothing expected on the wire or the event stream,
no earlier command and no hit of another session since, no ACK received, and
the start rule met with nothing in flight) is decided 11 cycles after its
HOST_SEND is taken. A fire that goes ahead of it must come from a tick whose
last beat was at most that decision cycle, or be seen by the start rule while
a hit ahead of it still held the start. Its frame starts at least 7 cycles
after it is taken, which bounds how long it held the start. Any other fire
ahead of the message is reported as a late start.

Assertions in Verilator
=======================

Verilator 5.052 gives every iteration of a generate loop the ``$past``
register of the first iteration, so ``$past`` and ``$stable`` inside a
generate loop compare each iteration with the first one. The simulator does
not share them. A checker that needs the previous value
per loop iteration keeps it in registers of its own, as ``mz_sess_chk`` does
for the committed sequence and record numbers.
