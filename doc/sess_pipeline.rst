=======================
Session unit pipeline
=======================

``mz_sess`` is restructured so that no decision of one cycle depends on a signal that another block computes in the same cycle. Every block of the unit (table, control, host sends, fire pool, scheduler, commit, events, prepare IDs) hands its results to the others from registers, and the hit interface to ``mz_trig`` runs on credits. Picks across sessions read registered eligibility vectors, and allocation of a shared resource reads registered counts. The fire path keeps every figure of the specification, and each stage that the restructure adds is paid for by a stage that it removes elsewhere on the same path. This guide is the plan for that work. It is for you if you write or review any file of ``rtl/sess``, the hit or job interface, or the parts of ``mz_trig`` and ``mz_txb`` named below. Read the architecture's timing rules (section "Timing structure") and the guide to fire prepare buffers first.

Why the unit misses the clock
=============================

The sixth synthesis run of the merged design (``make synth``, see the synthesis guide, "Sixth run, merged design") missed 1,739 ps by 301.9 ps, with 1,723 of its 1,968 failing endpoints in ``mz_sess``. Its worst paths share one shape: a register in one block, a decision in a second block and a write in a third, all in one cycle.

.. table:: Worst paths of the sixth run and the register that cuts each

   ======  =======================================  ====================================  ==========================================
   Slack   From                                     To                                    Cut by
   ======  =======================================  ====================================  ==========================================
   -301.9  ``u_sched.out_job``                      ``u_prep.req``                        Stamp check from the job register
   -261.9  ``u_ctl.state``                          ``u_prep.req``                        Registered ``fire_go``, give from counts
   -244.9  ``u_ctl.state``                          ``u_prep.want``                       Registered ``fire_go``, give from counts
   -217.2  ``u_sched.u_build``                      ``u_sched.spare_job``                 Job register after the build
   -216.6  ``u_sched.u_build``                      ``u_sched.out_job``                   Job register after the build
   -198.5  ``u_sched.u_build``                      ``u_sched.c_chk``                     Job register after the build
   -196.6  ``u_ctl.state``                          ``u_prep.out_id``                     Registered ``fire_go``, give from counts
   -179.2  ``u_ctl.state``                          ``u_prep.flight_prep``                Registered release
   -177.2  ``u_fire.hit_entry``                     ``u_trig.u_use.use_count``            Hit credits
   -112.1  ``frame_q.id``                           ``u_prep.req``                        Registered release
   -101.1  ``u_ctl.timer_hb_sid``                   ``u_ctl.drain_msg``                   Handback split
   -96.5   ``u_ctl.sweep``                          ``u_ctl.state``                       Sweep read a cycle ahead
   ======  =======================================  ====================================  ==========================================

The unit alone, synthesized at commit ``13112bc`` with ``make synth TOP=mz_sess NPROC=2``, shows the same shape. Its worst setup slack with an ideal clock is -223.2 ps, its total negative slack -169,293 ps, and 1,351 endpoints fail, nearly all of them in ``u_prep`` and nearly all of those from ``u_ctl.state``. The estimate of the layout in the same run meets the clock by 33 ps, which you should not read as closure, because the ideal-clock figure is the one the project signs off.

.. table:: Failing endpoints of the unit run, by start and end register (``make synth TOP=mz_sess NPROC=2``)

   ==========================  ============================  =========  ================
   From                        To                            Endpoints  Worst slack (ps)
   ==========================  ============================  =========  ================
   ``u_ctl.state``             ``u_prep.req``                1,205      -223.2
   ``u_ctl.state``             ``u_prep.want``               4          -176.3
   ``u_ctl.state``             ``u_prep.round``              6          -128.9
   ``u_ctl.state``             ``u_prep.life``               14         -124.9
   ``u_ctl.state``             ``u_prep.reserved``           3          -107.4
   ``u_ctl.state``             ``u_prep.out_id``             2          -106.7
   ``u_ctl.state``             ``u_prep.flight_prep``        32         -97.5
   ``frame_q.pass_id``         ``u_prep.req``                32         -71.9
   ``tmr_req.sid``             ``u_sched.probe_pend``        10         -48.6
   ``u_ctl.state``             ``u_sched.a_hot``,            18         -41.1
                               ``a_hazard``, ``a_fire_hot``
   ``u_hsend.seg_total``       ``u_hsend.host_req``          1          -32.1
   ``u_commit.back_len``       ``u_commit.iss_nxt``,         5          -29.3
                               ``nxt_carry``
   ``u_sched.u_build.hdr_q``   ``u_commit.flight``           3          -5.1
   ==========================  ============================  =========  ================

In the unit run no endpoint in ``spare_job``, ``out_job`` or ``c_chk`` fails, but the build's header register reaches the flight entries of ``u_commit`` with -5.1 ps. The build paths of the merged run are cut as well, because the unit run does not show the loads that the merged design puts on them. The control state reaches the prepare requests through ``fire_go``, the direct hit and the give, and the scheduler's stage A through the request pick. The timer request reaches the probe flags through the session decode of ``tmr_req.sid``, which is registered on entry in the new plan like the handback request.

With the prepare-ID registers of the fire side in (section `Prepare IDs`_) and the scheduler unchanged, the same unit run gives a worst slack of -113.1 ps, a total negative slack of -1,355 ps and 35 failing endpoints, none of them in ``mz_sess_prep`` or ``mz_sess_fire``. The request pick, the timer request and the install words remain.

.. table:: Failing endpoints with the prepare-ID registers in (``make synth TOP=mz_sess NPROC=2``)

   ==========================  ==========================================  =========  ================
   From                        To                                          Endpoints  Worst slack (ps)
   ==========================  ==========================================  =========  ================
   ``u_sched.c_valid``         ``u_sched.a_req``                           7          -113.1
   ``tmr_req.sid``             ``u_sched.probe_pend``                      3          -52.0
   ``u_sched.c_valid``         ``u_table.u_hdr_ram`` (header read)         20         -47.4
   ``u_ctl.words``             ``u_ctl.order_next``                        3          -45.3
   ``u_ctl.state``             ``u_sched.c_chk``                           2          -17.3
   ==========================  ==========================================  =========  ================

With the scheduler side's active and live bits, its registered fire vector and its control requests registered on entry, and the fire side unchanged, the unit run at commit ``4bdebfa`` gives a worst slack of -173.8 ps, a total negative slack of -84,041 ps and 1,220 failing endpoints. No path starts at ``u_ctl.state`` any more. What fails is the scheduler's take into the prepare requests, which the fire side's registered take (section `Prepare IDs`_) cuts.

.. table:: Failing endpoints with the registered fire vector in (``make synth TOP=mz_sess NPROC=2``)

   ==========================  ============================  =========  ================
   From                        To                            Endpoints  Worst slack (ps)
   ==========================  ============================  =========  ================
   ``u_sched.c_valid``         ``u_prep.req``                1,082      -173.8
   ``u_sched.a_valid``         ``u_prep.req``                34         -139.8
   ``u_sched.c_valid``         ``u_prep.flight_prep``        32         -120.3
   ``u_sched.c_valid``         other ``u_prep`` registers    21         -129.2
   ``u_commit.take_len``       ``u_commit.iss_nxt``,         32         -28.8
                               ``nxt_carry``
   ``tmr_req.sid``             ``u_sched.probe_pend``        9          -50.1
   ``u_sched.out_job``         ``u_prep.req``                6          -52.8
   Other                                                     4          -30.1
   ==========================  ============================  =========  ================

The path from ``tmr_req.sid`` is cut by the entry register of the control requests, which came after that run. With that register in, at commit ``06f8a4e``, the unit run gives a worst slack of -183.7 ps, a total negative slack of -73,783 ps and 1,250 failing endpoints. No endpoint in ``probe_pend`` fails. The take into the prepare requests is still the worst path (919 endpoints from ``u_sched.a_valid``, 216 from ``frame_q.id``), and 54 endpoints of the stage C check register fail with -100.2 ps, which the run before did not show.

With the fire side's RTL of commit ``5393776`` added to the scheduler side's commit ``540053f``, the same unit run gives a worst slack of -193.0 ps, a total negative slack of -11,242 ps and 168 failing endpoints. The prepare requests and ``u_ctl.state`` no longer appear. What fails is the request pick into stage A, from the resend port's session (an input with 350 ps of delay) through the session's live, hazard, crowding and pending bits, and from the stage C check through ``b_advance`` into the issue. The registered resend, control and host vectors and the stage A buffer of two entries (section `Stage A entry`_) are meant to cut these, and are not built yet.

.. table:: Failing endpoints with both sides' registers in (``make synth TOP=mz_sess NPROC=2``)

   ==========================  ============================  =========  ================
   From                        To                            Endpoints  Worst slack (ps)
   ==========================  ============================  =========  ================
   ``u_sched.c_chk``           ``u_sched.a_req``             95         -113.2
   ``u_commit.back_len``       ``u_commit.nxt_carry``,       58         -61.7
                               ``iss_nxt``
   ``resend.rdy_sid``          ``u_sched.a_req``,            10         -193.0
                               ``a_hot``, ``go_q``,
                               ``probe_pend``, header RAM
   ``u_ctl.words``             ``u_ctl.order_next``,         4          -35.8
                               ``u_table.setup_floor``
   ``u_sched.out_job``         ``u_sched.a_req``             1          -39.6
   ==========================  ============================  =========  ================

With both sides merged as committed (commit ``8b48692``), the same unit run gives a worst slack of -193.0 ps, a total negative slack of -11,241.6 ps and 168 failing endpoints, the figures of the run above. The worst path starts at the resend port's session (``resend.rdy_sid``), an input that carries 350 ps of input delay in a unit run and comes from a register of the ring manager in the whole design. The tick order of the fire pool, merged after that run, gave -99.4 ps, -4,121.8 ps and 99 endpoints on the fire side's RTL alone, and was not synthesized merged.

With the scheduler side's changes of section `Scheduler side as built`_ (commit ``6fcc56a``), the same unit run gives a worst slack of -90.1 ps, a total negative slack of -2,092.5 ps and 103 failing endpoints. The resend port and the stage C check no longer reach the pick. The synthesis guide, section "Session unit, scheduler side", gives every run and the paths that remain.

With the skid register of the hit interface in (section `Hit credits`_), at commit ``9af6136``, the same unit run gives a worst slack of -84.3 ps, a total negative slack of -984.9 ps and 39 failing endpoints. None of them is in ``mz_sess_fire``, ``mz_sess_prep`` or ``mz_sess_give``, and no path that starts at the hit interface comes within 50 ps of the clock. Two endpoints of the fire side have less than 50 ps to spare, the entry registers of the scheduler's take in ``u_prep`` (``take_pair_q`` with 3.9 ps and ``take_early_q`` with 23.5 ps), and both paths lie in the scheduler's take and end in a plain register of ``mz_sess_prep``. The synthesis estimate of the layout meets the clock by 33 ps.

.. table:: Failing endpoints with the skid register in (``make synth TOP=mz_sess NPROC=2``)

   ==========================  ============================  =========  ================
   From                        To                            Endpoints  Worst slack (ps)
   ==========================  ============================  =========  ================
   ``rst``                     ``u_ctl.order_next``          14         -84.3
   ``u_sched.a_req``           ``u_sched.a_req``             10         -51.8
   ``u_sched.spare_job``       ``u_sched.a_req``             4          -49.3
   ``u_hsend.seg_total``       ``u_hsend.host_req``          1          -21.9
   ``u_commit.back_len``       ``u_commit.nxt_carry``,       9          -20.8
                               ``iss_nxt``
   ``u_ctl.sweep``             ``u_ctl.sess_live``           1          -3.2
   ==========================  ============================  =========  ================

Block boundaries
================

Every output of a block is a flop, or a fixed function of flops of that block alone (a decode of a registered state, say). A take, pop or ready that crosses a block boundary is registered too. The block that gave the offer therefore learns of the take one cycle late, and the taker masks the taken item for the cycles in which the offer can still show it.

.. table:: Outputs that move into registers

   =========  ============================================  ================================================================
   Block      Output today                                  Output after the change
   =========  ============================================  ================================================================
   table      Edges and windows                             Unchanged (registered today)
   ctl        ``state`` array, decoded by every reader      ``sess_active``, ``sess_live``, ``sess_stop`` vectors, registered
                                                            with the state, and ``state`` for the checker only
   ctl        Handback request decoded in one cycle         Request, session and that session's state sampled in one
                                                            cycle, applied in the next
   hsend      ``host_valid`` (offer and registered hold)    Unchanged, plus ``host_fits``, the copy-room test, registered
   fire       ``fire_valid``, ``fire_req`` from the pool    ``fire_ready_single`` and ``fire_ready_pair`` per entry, the
              pick and the registered hit                   entry fields, and ``fire_busy``, all registered
   fire, evt  ``hit.ready`` from the refusal queue          ``hit.credit``, registered
   sched      ``fire_take``, ``host_take``, ``raw_take``    Registered take pulses with the taken entry or session
   sched      ``fire_go``, ``pipe_busy`` from the stage     Registered vectors, computed a cycle ahead
              registers and the commit counts
   commit     ``pend``, ``undecided``, ``lead_valid``       Unchanged (registered today)
   prep       ``early_ok``, ``pair_ok`` from the free       Registered from the next free and reserve counts
              vector
   prep       ``job_prep_*`` read by the job index          Registered with the job in the output register
   evt        ``ref_room`` from the queue pointers          Registered count of free refusal places
   =========  ============================================  ================================================================

Hit credits
===========

The hit interface loses its ready. ``mz_sess`` gives ``mz_trig`` ``HitCredits`` = 4 credits at reset, one for each place of a hit buffer on its own side. ``mz_trig`` sends a hit whenever its registered credit count is not zero, and decrements the count as it sends. ``mz_sess`` returns one credit (``hit.credit``, a registered pulse) in the cycle after a hit leaves its buffer, whatever became of it. ``mz_trig``'s hit take, and with it the use counts of ``u_use``, then depend on its own count only.

.. table:: Hit interface after the change

   ==============  =========  =================================================================
   Signal          Direction  Meaning
   ==============  =========  =================================================================
   ``valid``       to sess    A hit is sent in this cycle. It is never held back by ``mz_sess``
   ``credit``      to trig    One place of the hit buffer was freed in the cycle before
   ``busy``        to sess    Sessions with a hit from the select stage to the output register,
                              now registered in ``mz_trig`` (computed from the next state)
   other fields    to sess    Unchanged
   ==============  =========  =================================================================

A credit goes round in three cycles: the hit is sent in cycle t, sits in the buffer in t + 1 and leaves it at the earliest then, the credit pulse is in t + 2, and ``mz_trig``'s count has it back in t + 3. Four places therefore let one hit through every cycle, which is the rate of the hit queue. On an idle engine all four credits are at home, so the first hit of a tick is never held, and the tick-to-wire figure does not see the credit loop. A hit waits in ``mz_trig`` only when the buffer is full, which happens only behind a full fire pool, when the port is busy with older fires.

A hit leaves the buffer in one of three ways, each decided from registers:

* It is taken by the scheduler as it arrives (see below), and never uses its place beyond one cycle.
* It is refused (refusal from ``mz_trig``, session, peer window, or QUEUE_FULL for a fire held behind a started message). This needs a free place in the refusal queue, read from the registered count of ``u_evt``.
* It joins the fire pool. This needs a free pool place, read from the registered free count of the pool.

The head waits in the buffer while its way out has no room. A full pool therefore fills the buffer, the credits run out, and the hits stay in ``mz_trig``'s hit queue, which holds ticks while it cannot take a full tick's hits. This is the full-pool hold that the architecture describes (section "Fire path"), and no hit on an idle session is refused for lack of room. Such a hit waits until a pool fire leaves, which the slot build of the waiting fires (160 cycles) or ``FIRE_WAIT_LIMIT`` bounds.

The credits and the hit buffer are not built. What is built instead is a skid register on the receiving side, as the architecture allows. ``hit.ready`` is the inverted valid bit of a one-place skid register in ``mz_sess_fire``, so the trigger unit's take, and with it the use counts of ``u_use``, read one flop of the session unit. A hit sent while the skid register is empty enters the hit register at once if the pool and the refusal queue have room, exactly as the registered ready allowed before, and otherwise waits in the skid register, which drops ``hit.ready`` from the next cycle. The room test is the one of the ready before: the free places of the pool must outnumber the registered hit and the hit that enters, and the refusal queue's registered count must have room. A hit that enters from the skid register gets no hit-time ID and is given its IDs when it is taken, because the hit-time give reads the hit's fields on the interface. This happens only behind a full pool or a full refusal queue, where the tick-to-wire figure does not apply. ``fire_busy`` includes the session of a hit in the skid register. A hit is refused with QUEUE_FULL only when it must wait behind a started message while 4 fires of its session, or ``HeldPlaces`` = 6 of all sessions, already wait in the pool.

Fire pool
=========

The pool keeps ``FirePoolDepth`` = 8 places for all sessions. The limit of 4 places a session applies only to fires held behind a started message, and such fires may take at most ``HeldPlaces`` = 6 places in all, so that at least two places stay open for fires that can go. A fire of an idle session may take any free place. The place of a fire is freed when the scheduler takes it, except for an abort-only follower, whose place is kept until the frame builder takes its job. A fire held behind its own message is taken when the frame builder has the message's last segment and reports the port free in at most ``HeldLead`` = 9 cycles (``port_free_in``). Its place is kept until that segment has left, so that it still counts as held for QUEUE_FULL, and a hit of such a session always enters the pool. The kept place also holds the start of the session's next message, as a waiting fire does, so the next message starts only after the segment has left and never while the fire's place is kept. A fire ages from its entry into the pool until its frame starts. The pool refuses a fire that becomes late there with STALE. Once the scheduler takes it, every stage that holds the job counts its age on, the job carries it to the frame builder (``job.age``), and the frame builder counts it on in the job's slot, so a fire that waits for the port or for ``CTRL.enable`` is dropped there when it becomes late. A fire taken from the hit register starts from age 0. The wait in the hit queue and the hit buffer does not count towards ``FIRE_WAIT_LIMIT``.

A held fire taken in this way is checked as if the segment on the wire had committed. The segment's bytes, sequence space, IP ID and record are issued numbers by then, so the window, congestion and ring checks and the fire's own numbers count them, as the commit variant of a follower counts the frame ahead. The segment's descriptor is pushed only when the segment commits at its end. The build therefore marks a ``spec = header`` fire that it samples while ``msg_held`` of its session is set (``desc_late``) and lets it pass DESC in stage C. The commit block holds the verdict of such a frame until ``msg_held`` falls, which is one cycle after ``desc_avail`` has taken in the segment's push, and then fails both variants with DESC unless the session has a free descriptor. The verdict still reaches the frame builder before the fire's checksum beat.

A fire with ``spec = none`` must not start before its DESC outcome is sure. The commit block counts, for every session, the frames in flight that will push a descriptor and can no longer abort (host segments, and fires past their checksum beat), and registers whether a descriptor is still free once they have pushed (``held_desc``). The ring manager gives the room after one and after two further pushes (``desc_after_one``, ``desc_after_two``) beside ``desc_avail``, and the count lags the flight table by the cycle by which ``desc_avail`` lags a commit, so a frame that ends is counted once. The build samples ``held_desc`` for a ``spec = none`` fire taken while its session is held. If it is set, the fire passes DESC in stage C and starts as soon as the port frees. If it is clear, the build marks the job (``desc_wait``, also ``desc_late``), the fire passes DESC in stage C, and its flight entry takes a verdict as a ``spec = header`` fire does. The verdict passes as soon as ``held_desc`` of the session is set while the entry has had no open frame ahead for two cycles (``held_desc`` counts the flight table of two cycles earlier), or once the session has stopped. Otherwise it is given after the segment has committed, with the same DESC check as for ``spec = header``. The frame builder keeps the job's frame from starting until a passing verdict has come (``desc_hold_q`` of its slot). On a failing verdict it drops the job without a beat, and the fire is reported REFUSED with DESC, which gives back its prepare ID, its template counters and its issued numbers as an aborted fire does. A waiting fire does not go ahead of a frame of another session. Such a fire is prepared as it is taken, like a ``spec = header`` fire, because it is taken before the port frees. If stage C refuses a fire prepared in this way, its prepare request is withdrawn and its ID freed. A last segment can be lost only by a stop of its session before its first beat, and the fire behind it is then dropped and reported with SESSION.

The start of a waiting fire follows from the registers on its way, with the segment's last beat in cycle L. When ``held_desc`` is set in cycle H, the verdict is picked in H, the frame builder sees it in H + 1, its slot's hold clears in H + 2 and the first beat leaves in H + 3, so the fire starts within 3 cycles of the last beat when the freeing ACK has reached ``held_desc`` by L. Without such an ACK, the segment's end reaches the commit block in L + 1, releases the entry in L + 2 and L + 3, where the verdict is picked with ``desc_avail`` holding the segment's push, and the first beat leaves in L + 6.

An entry is ready only as the oldest entry of its session in the pool. The pool registers, with each entry as it is written, which older entries belong to the same session, so the test reads registers only. Fires of one session therefore leave in arming order, even when an older entry waits for its template's slot and a younger one's slot is current.

Readiness is computed a cycle ahead. For every entry the pool registers two bits: ready as its session's only frame (``fire_ready_single``), and ready as a follower of one undecided frame (``fire_ready_pair``). A follower is ready when every outcome whose record slot is current can be prepared, and at least the outcome for an abort of the frame ahead can. The record of each outcome and the state of its slot are registered on their own (``slot_commit_ok`` and ``slot_abort_ok``), so the scheduler learns which variants a follower will carry.

The oldest ready entry is found by one function, ``oldest_pick`` in ``mz_sess_pkg``, which ``mz_sess_prep`` uses for its waiting requests too. It takes a ready vector and an age matrix of ``OldestWidth`` = 8 entries and returns a valid bit and an index. The prepare IDs pass their 4 entries with the upper four ready bits clear.

Scheduler
=========

Eligibility vectors
-------------------

The scheduler picks from four registered per-session vectors and from the fire pool's registered entry bits:

.. table:: Eligibility

   ===========  =======================================================================================
   Vector       Set for a session that
   ===========  =======================================================================================
   fire         is active, has no started message, no hazard, is not crowded or pending, and has
                fewer than ``MaxAhead`` fires ahead (``fire_go``). While its message's last segment
                has not ended, also the output register is empty and ``port_free_in`` is at most
                ``HeldLead``
   resend       is live, has no hazard, is not crowded or pending
   control      has an ACK or probe pending and is live, with no hazard, not crowded or pending
   host         has no hazard, is not crowded or pending, and is not a TLS session with an open frame
   ===========  =======================================================================================

A pool entry is offered when its own ready bit and its session's fire bit are both set. Crowding and the fires ahead count the fires in stages A, B and C as well as the registered undecided counts. Each vector is formed in cycle t - 1 from registered facts (hazard, crowding from the registered undecided counts, ``pend``, ``sess_live``, ``sess_active``, ``msg_started``) and registered at the edge into cycle t. Two kinds of change reach a fact after the vector was formed, and both must be masked for as long as the vector can still show the old fact:

* The scheduler's own take in cycle t - 1 shows in its stage A bits only in cycle t. The register input is therefore masked with the one-hot session of the job taken in the same cycle.
* Every other block changes a fact at the edge into cycle t: ``u_ctl`` when it installs, hands back or stops a session (``sess_active``, ``sess_live``), ``u_hsend`` when it confirms a message start (``msg_started``), and ``u_commit`` when an allocation, a lead's outcome or an abort's rewind touches the session (``pend``). Each of these blocks registers the change in the flop of the fact itself, so the vector read in cycle t is masked with those flops, one AND gate a session. ``pend`` masks the register input as well, because the undecided counts lag an allocation by one cycle more than ``pend`` does.

A session masked in this way is not eligible for one or two cycles, which delays a second job of the same session by at most two cycles. A change that makes a session eligible (an install, a decided lead) needs no mask and shows a cycle later. The bound checker asserts in every cycle that a set bit of the registered fire vector is also set in the vector formed from the facts of that cycle.

Picks across 64 sessions are two-level trees: eight groups of eight, each with an any bit and a first index, then a pick among the groups. The control and host picks and the resend and host checks all read these registered vectors.

Stage A entry
-------------

The scheduler issues into a stage A buffer of two entries, and issues while the buffer's registered occupancy is below two. A stall in stage B fills the second entry instead of reaching the pick, so the pick never reads a ready from stage B, C or the job port.

A hit can go straight into stage A in the cycle it arrives (the hit take), if it could be taken from the pool in that cycle: as its session's only frame, or as a follower with both slots current. It is taken when no pool entry is offered and stage A has room, because a fire goes ahead of every other kind of job. An entry is offered when its ready bit and its session's fire bit are both set, and the eight entries' fire bits are selected from the registered vector beside the slot lookup, so the test adds no depth to the take's longest path. An entry that is ready but not offered, such as a fire held behind a started message, never holds the hit of another session. The hit is also taken only if no older hit of its session waits in the hit buffer or the pool. The buffer and the pool register a per-session vector of waiting hits, which leaves out a hit taken in the cycle before, so the second fire of the cycle tables is not delayed. The take reads ``mz_trig``'s output register, the scheduler's registered fire vector, the pool's registered ready bits, and for the slot lookup the GHASH unit's registered slot bits, the pool's registered stale marks and the commit block's issued record parity. The lookup is the same package function, ``judge_slots`` in ``mz_sess_pkg``, that the pool uses for its entries, and the 512-to-1 select of the template's slot bits is expected to be the longest part of the take. It is the first path to read in the unit run. The buffer sees the take as a registered pulse in the next cycle and gives the hit no pool place. A hit that is not taken is classified from the buffer as described under `Hit credits`_.

Build split
-----------

.. table:: Scheduler stages

   =====  ==========================================================================================
   Stage  Work
   =====  ==========================================================================================
   Pick   Registered vectors, two-level trees, priority, request into stage A
   A      Header read in flight. Every per-session number the job needs (issued numbers, edges,
          ``snd_una``, ``rcv_nxt``, ``ts_recent``, descriptors, the lead's flight fields) is selected by
          the request's session and registered as the snapshot
   B      The job and its check record are formed from the snapshot (sums, ends and both variants) and
          registered in the job register
   Alloc  Lead outcome and counter commits applied to the job register, stamp check of the prepare
          requests, frame slot from the registered free count. Unchecked jobs go to the output
          register, checked jobs to stage C
   C      Window, cwnd, ring and descriptor checks, unchanged
   Out    Output register and spare entry, read by the frame builder
   =====  ==========================================================================================

The snapshot replaces today's sample of stage A. It is used only if no frame event touched the session in stage A or B, and otherwise it is taken again. The snapshot must read the table's edges at the same distance from the check as the current build does, so that the check still uses the window state of four cycles earlier (interface guide, "Where requests meet"). A bound checker asserts that distance. The job register cuts the build from the output register, the spare entry and stage C (today -217.2, -216.6 and -198.5 ps). Lead outcomes (``resolve``) and counter commits (``settle``) are applied to the job register, the stage C register and the output registers from registered frame events, never between the build and a register.

Prepare IDs
===========

``mz_sess_prep`` registers the scheduler's take and the allocated job on entry, so no request register, round, age bit or life count reads the scheduler's pick of the same cycle. The request registers are written only from registers: a hit's request and an allocation's are registered first and written a cycle later, and the request output reads them from those registers in the cycle of the write. The free IDs, the free count and the reserve are formed from the registers of ``mz_sess_prep`` alone, and an ID given by the registered take is left out of the free IDs until its own bit is set. ``early_ok`` and ``pair_ok`` compare the free count with the reserve, which counts the registered take as already booked.

.. table:: Gives

   ===========  ====================  =========================================================
   Give         ID                    Request
   ===========  ====================  =========================================================
   Hit time     Highest free          Registered from the issued numbers as the hit arrives
                                      and written one cycle later. The output reads the
                                      register in that cycle, so the request is presented in
                                      the cycle after the hit
   Take time    Second highest free   Written one cycle after the take from the taken entry,
                (the highest when     which the pool reads by a registered index, and
                only one is free)     presented in the next cycle
   Allocation   Two lowest free       Chosen in the alloc stage, written from the registered
                                      job one cycle later. The output reads the registered job
                                      while the write is due, so the request is presented in
                                      the cycle after the allocation
   ===========  ====================  =========================================================

* Hit-time give. In the cycle a hit with ``spec = header`` arrives unrefused and the fire bit of its session is set, an ID is given if the free count exceeds the reserve. While the pool or the registered hit can offer a fire in the same cycle (``fire_may``, from registers of the pool), the hit needs three free IDs beyond the reserve instead, which leaves room for any give or reserve of that fire. The give therefore never waits for the take of the same cycle. If the hit is not taken in the next cycle, the ID is dropped one cycle later, when the registered take shows it unused.
* Take-time give. A fire taken from the pool on its own gets the second highest free ID, so that a hit-time give in the same cycle, which takes the highest, never meets it.
* Allocation give. A follower's IDs are given in the alloc stage from the two lowest free IDs, reserved when the scheduler took the fire.

The stamp check compares the registered job with the request of its early ID in the cycle after the allocation. A mismatch replaces the request in that cycle, and sends it again under the next round if the template unit has already taken it. The frame builder can take a job in the cycle after its allocation, while its IDs and rounds are being written, so in that cycle it reads them from the registered allocation, and a take in that cycle releases IDs given in it.

A waiting request is settled with the counter commit of the cycle before. The template unit receives that commit on the counter port in the same cycle, so a request is presented as it is stored. A bound checker asserts that the counter port carries exactly the commit of the cycle before.

An ID is released in the cycle after the frame builder's take of its job. The take is registered (``job_take_q``) with the job's IDs, which now travel in the output register, and the release updates the free count from that register. An ID is therefore free one cycle later than today. None of the cycle tables below needs an ID in the cycle after its release.

A waiting fire is prepared from the beats left. The frame builder knows the beats left of the frame on the wire and of every job it has taken ahead, and the cycle in which a taken frame may send its beat 0. From these it reports two registered counts, saturated at 31:

.. table:: Counts from the frame builder

   =================  =================================================================================
   Count              Cycles from the present cycle until the port is free, if the MAC takes every beat
   =================  =================================================================================
   ``port_free_in``   With every taken frame sent whole
   ``abort_free_in``  With the last undecided frame ending at its checksum beat
   =================  =================================================================================

Every request, the hit-time one included, waits in ``mz_sess_prep`` until the frame builder has taken every job ahead of its own and the count of its variant is at most ``PrepLead`` = 9. A job marked ``alt_only`` does not count as a job ahead. A request behind it is presented on ``port_free_in``, which counts the lead sent whole and the ``alt_only`` job withdrawn. If the lead aborts and the frame builder takes the ``alt_only`` job, every request behind it is sent again under the next round of its ID, as after a MAC hold. The abort variant of a follower reads ``abort_free_in`` and every other request reads ``port_free_in``. On an idle port both counts are 0, so the first fire is requested at once. The request is then taken by ``mz_tmpl`` one or two cycles later (P), its time of day is sampled at P - 3, and the port frees 8 or 7 cycles after P. The field is therefore 10 or 11 cycles old at beat 0, ``BeatLead`` is met, and the tag and sum arrive at P + 11, no later than beat 4, which is two cycles before the checksum beat as the frame builder needs. If the MAC holds ``tready`` while the count is still 8 or more, the request is sent again under the next round of the same ID, so only the holds of the last 7 cycles before the port frees age the field.

Control and timer split
=======================

The drain sweep reads the state, ``drain_done`` and deadline of session ``sweep + 1`` one cycle ahead and registers them. The write in the next cycle is skipped if a handback request or an install wrote that session in between, and the sweep comes back to it 64 cycles later, which the drain limit (counted in timer ticks of 575 cycles) absorbs. A timer handback is registered with its session's state and ``msg_started`` and ``flight_busy`` bits, sampled in the cycle of the request, and applied in the next cycle. ``drain_msg`` is therefore written from registers only (today -101.1 ps).

Cycle tables
============

Every table counts from cycle 0, the cycle in which the tick's last beat is accepted, with ``spec = header``, the MAC taking a beat every cycle and frames of the shortest TLS length (10 beats) where noted. A cycle that a new register costs is marked, with the cycle that pays for it.

Plain and TLS fire on an idle port
----------------------------------

.. table:: First fire

   =====  ============================================================================================
   Cycle  Step
   =====  ============================================================================================
   3      The hit is on ``mz_trig``'s output register and is sent on a credit. The hit take puts it into
          stage A and gives ID 3 from the registered counts. Today the hit is registered in ``mz_sess``
          first and taken in cycle 4.
   4      Stage A. The snapshot is selected. The request of ID 3 is registered.
   5      Stage B. The job is formed into the job register (new stage, paid for by the hit take in 3).
          ``mz_tmpl`` takes the request (P = 5).
   6      Alloc. Stamp check against ID 3, frame slot, output register loaded.
   7      The job is valid on the job port.
   8      The frame builder takes the job, as today.
   10     Beat 0 of a plain fire, as today.
   12     Beat 0 of a TLS fire (P + ``BeatLead``), as today.
   16     The tag and TCP payload sum reach the frame builder.
   18     Beat 6 with the TCP checksum.
   =====  ============================================================================================

Tick to wire stays at 10 cycles plain and 12 cycles TLS. The credit loop, the registered eligibility and the registered counts cost no cycle here, because the first hit finds all four credits, an idle session's bits set a cycle ahead and the counts settled.

Second fire of one tick
-----------------------

Two hits of one TLS session, F1 and F2, leave ``mz_trig`` two cycles apart. Both templates have valid slots on records r and r + 1.

.. table:: Second fire, the first frame commits

   =====  ============================================================================================
   Cycle  Step
   =====  ============================================================================================
   3-12   F1 as above. The frame builder takes F1 in cycle 8.
   5      F2 is sent. F1 is in stage B and counts as a frame ahead, so F2 is a follower, and both
          slots are current. The hit take puts F2 into stage A. ID 2 is given at its arrival with the
          issued numbers of this cycle, which are still F1's (abort variant, record r). Its request
          waits for F1's take.
   8      Alloc. ID 0 is given for the commit variant (record r + 1). Its request waits as well.
   9      F2's job is on the job port and waits for F1's checksum beat.
   10     ``abort_free_in`` reads 9 (an abort of F1 frees the port after beat 6, in cycle 19).
          ID 2 is taken at P = 11.
   13     ``port_free_in`` reads 9 (F1 ends in cycle 21). ID 0 is taken at P = 14.
   18     F1 passes its checksum beat and commits. The frame builder takes F2 on ID 0.
   21     F1's last beat.
   22     F2's beat 0. Its time of day is that of cycle 11. ID 0's tag comes in at P + 11 = 25,
          one cycle before it is due for F2's beat 6 at 28.
   =====  ============================================================================================

.. table:: Second fire, the first frame aborts

   =====  ============================================================================================
   Cycle  Step
   =====  ============================================================================================
   10-12  F1's verdict fails. The frame builder takes F2 on ID 2, the abort variant.
   12-18  F1 runs to its checksum beat and ends there with the abort flag, because a fire of its
          session waits behind it.
   19     F2's beat 0, one cycle after F1's last beat. ID 2 allowed a beat 0 from P + 7 = 18, and its
          time of day is that of cycle 8.
   =====  ============================================================================================

Third fire after an aborted second
----------------------------------

A third hit F3 of the same session is sent in cycle 7, two cycles after F2. Today it waits until both slots of its follower variants are built, and record r + 2 is rebuilt only after F1's checksum beat, so it starts 12 cycles after an aborted F2 (``top_ht1_third_after_abort``). The new rule prepares a follower for every outcome whose slot is current, and lets it wait only for an outcome whose slot is not built.

.. table:: Third fire, the second frame aborts

   =====  ============================================================================================
   Cycle  Step
   =====  ============================================================================================
   7-8    F3 joins the pool. Two frames ahead of it are undecided, so it is not ready and has no ID.
   18     F1 commits, record r is given, and record r + 2 starts its rebuild. F2 is now the only
          undecided frame ahead of F3.
   19-20  The pass is registered, and the pool's entry bits show F3 as a follower with
          ``slot_abort_ok`` (record r + 1, current) and without ``slot_commit_ok`` (record r + 2).
   21     F3 is taken as an abort-only follower. Its abort variant ID is given at the take, with
          F2's numbers from F2's flight entry. ``abort_free_in`` reads 8 (an abort of F2 frees the
          port in cycle 29).
   22     The request of F3's abort variant is registered, as in the first-fire table, where the
          ID given in cycle 3 is taken in 5. F2's beat 0. A fire of F2's session waits in
          ``mz_sess`` (``job.follow`` set), so an abort of F2 runs to its checksum beat.
   23     ``mz_tmpl`` takes the request (P = 23, or 24 if the request port is busy).
   25     F3's job, marked ``alt_only``, is valid on the job port.
   28     F2 fails its verdict and ends at its checksum beat with the abort flag. The frame builder
          takes F3 on its abort variant.
   30     F3's beat 0 (P + 7), two cycles after F2's last beat. With P = 24 it comes in 31, three
          cycles after, and the tag (P + 11 = 35) arrives exactly at beat 4.
   =====  ============================================================================================

The busy case meets the 3-cycle figure with no cycle to spare. Any further cycle on this path, such as a later pool bit or a later take, misses it.

If F2 commits instead, ``mz_sess`` withdraws F3's job in the cycle after it sees F2's pass. The frame slot and ID are released, and F3 stays in the pool with its age, because the pool keeps the place of an abort-only follower until the frame builder takes its job. It becomes ready again when record r + 2's slot is built, and starts then, as today.

Fire behind a host record
-------------------------

A fire of an idle session arrives while a host segment of another session has 40 beats left on the wire (cycles 1 to 40).

.. table:: Waiting fire

   =====  ============================================================================================
   Cycle  Step
   =====  ============================================================================================
   3-8    The fire is taken by the hit take, its ID is given, and its job is built and waits on the
          job port. Its request waits in ``mz_sess_prep``.
   32     ``port_free_in`` reads 9, for the beats of cycles 32 to 40.
   33     The request is presented and taken (P = 33). Its time of day is that of cycle 30.
   41     The fire's beat 0, in the cycle after the host segment's last beat, 11 cycles after its
          time of day. ``P + BeatLead`` = 40 is met. With the request port busy for one cycle,
          P = 34 and the field is 10 cycles old.
   =====  ============================================================================================

Message start against a hit
---------------------------

A HOST_SEND's message is read from its session's queue in cycle d = 0, the cycle of the tick's last beat.

.. table:: Start confirmed against a hit

   =====  ============================================================================================
   Cycle  Step
   =====  ============================================================================================
   0      The start is decided.
   2-3    The hit is in ``mz_trig``'s select stages and output register. ``hit.busy``, now registered
          from the next state, names the session from cycle 3.
   3      ``start_hold`` is computed from ``hit.busy``, ``fire_busy`` and the scheduler's fire bits.
   4      The start is confirmed and held, because the hit is seen. The hit is in stage A.
   4-6    The session stays named while the fire is in the buffer or the pool (``fire_busy``) or in
          stages A and B (``fire_pipe``), until its allocation moves the issued numbers.
   =====  ============================================================================================

The confirmation stays at d + 4 and every tick accepted in or before cycle d still fires first. ``fire_busy`` is registered from the hits on the interface, the buffer and the pool, so it names a session from the cycle after its hit was sent. ``fire_pipe`` is the scheduler's registered vector of sessions with a fire in stage A or B, which the new stage B makes necessary.

Refused hit
-----------

.. table:: Hit refused by the rate limit

   =====  ============================================================================================
   Cycle  Step
   =====  ============================================================================================
   3      The hit is sent with ``refuse`` set, on a credit.
   4      The hit is at the head of the buffer. The refusal queue has room in its registered count, so
          the refusal is written and the hit leaves.
   5      ``hit.credit`` is returned. The refusal is in the queue, and the event follows as today.
   6      ``mz_trig``'s count has the credit back.
   =====  ============================================================================================

A tick whose hits are all refused must not hold a later tick, and the trigger unit's order stage passes at most one hit every other cycle. ``mz_trig`` therefore makes the SESSION, KILL and RATE checks of every candidate in its compare stage, from its per-session registers (``killed`` and ``drained`` of ``u_rate``, with ``active`` and ``cur_gen``), and registers the result with the compare. A hit that fails them is written into its tick's slot beside the hits in arming order, and never enters the order stage. ``mz_trig_order`` picks such a hit a cycle ahead, from the oldest slot that holds one, and sends it in a cycle in which its stage 1 holds no hit, with ``refuse`` and its reason set and ``tick_first`` and ``tick_last`` clear. The pick is not renewed in the cycle of a send, so these hits leave at most one every other cycle, and the pick reads registers only. A slot is freed in order once its ordered hits and its refused hits have all left, and a tick whose hits were all refused is passed over by the order stage at once. This is built, and ``unit_trig_refused_ahead`` and ``top_ht2_refused_ahead`` pass with it (12 cycles on the TLS session, limit 12). Hits that pass the early checks are checked again at the output as before, so a bucket with fires left at the compare still gives them to a tick's hits in arming order.

Rules of the specification that change
======================================

Every other rule of the interface guide stays as written, the cycle table of a TLS fire included.

.. table:: Changes to the interface guide

   ====================================  ======================================================================
   Section                               Change
   ====================================  ======================================================================
   Refusals, reason QUEUE_FULL           "The fire queue was full" becomes: the fire had to wait behind a
                                         started message while 4 fires of its session, or 6 of all sessions,
                                         already waited behind one
   Refusals, Queue                       "4 places or all 8" becomes "4 places, or 6 places in all". A hit is never
                                         refused for lack of a pool place. It waits in the hit queue instead
   Limits, Fires queued                  "4 per session, 8 in all" becomes "8 in all; behind started messages,
                                         4 per session and 6 in all"
   Time, BCD time field                  The patch cycle lies at most 12 cycles before the cycle in which the
                                         frame's first beat is valid, plus one cycle for every cycle in which
                                         the MAC holds ``tready`` in the last 7 cycles before the port frees
   The fire path, waiting fires          "prepared when it is chosen as the next job" becomes "prepared when the
                                         port will be free in at most 9 cycles, or at once if it is chosen
                                         later"
   The fire path, frames that fail       A fire frame that fails a check before its checksum beat runs to that
                                         beat while a fire of its session waits anywhere in the engine after its
                                         hit, not only behind it in the frame builder or on the job port
   The fire path, followers              A fire behind an undecided frame is prepared for every outcome whose
                                         slot is current. It starts within 3 cycles of that frame's last beat
                                         when the frame ends in such an outcome, and waits for the slot's build
                                         otherwise
   ====================================  ======================================================================

The third fire's figure (``top_ht1_third_after_abort``) and the full tick (``top_full_tick``) come off the known issues once they pass. ``top_ht5_send_time`` holds its 12-cycle limit only when its MAC holds ``tready`` in none of the last 7 cycles before the host segment ends. The pacing of the testbench MAC in that test was not read for this plan.

Splitting the work
==================

Two engineers can write the change at once. One owns the fire side (hit credits, pool, prepare IDs), the other the scheduler side (stages, eligibility, control, commit, the wiring of ``mz_sess.sv`` and the job interface).

.. table:: Files

   ============  ===============================================================================
   Owner         Files
   ============  ===============================================================================
   Fire side     ``rtl/sess/mz_sess_fire.sv``, a new ``rtl/sess/mz_sess_hitbuf.sv``,
                 ``rtl/sess/mz_sess_prep.sv``, ``rtl/sess/mz_sess_prep_chk.sv``,
                 ``rtl/sess/mz_sess_give.sv``, ``rtl/sess/mz_sess_pkg.sv``, ``rtl/if/mz_hit_if.sv``,
                 ``rtl/if/mz_prep_if.sv``, ``rtl/trig/mz_trig.sv``, ``rtl/trig/mz_trig_order.sv``,
                 and the hit checker in ``rtl/trig/mz_trig_chk.sv``
   Sched side    ``rtl/sess/mz_sess.sv``, ``rtl/sess/mz_sess_sched.sv``, ``rtl/sess/mz_sess_build.sv``,
                 ``rtl/sess/mz_sess_admit.sv``, ``rtl/sess/mz_sess_ctl.sv``,
                 ``rtl/sess/mz_sess_commit.sv``, ``rtl/sess/mz_sess_hsend.sv``,
                 ``rtl/sess/mz_sess_table.sv``, ``rtl/sess/mz_sess_evt.sv``,
                 ``rtl/sess/mz_sess_tsclk.sv``, ``rtl/sess/mz_sess_chk.sv``,
                 ``rtl/if/mz_job_if.sv``, and in ``rtl/txb`` the job take, the two port counts
                 and the follow hold (``mz_txb_ctl.sv``, ``mz_txb_chk.sv``)
   ============  ===============================================================================

The fire side lands ``oldest_pick``, ``judge_slots``, ``HitCredits``, ``HeldPlaces`` and ``PrepLead`` in ``mz_sess_pkg`` in its first commit, and the sched side only reads that package. Every signal below is registered in the block that drives it.

.. table:: Signals between the two sides

   ===========================  =========  ================================================================
   Signal                       From       Meaning and timing
   ===========================  =========  ================================================================
   ``fire_ready_single[8]``     fire       Entry ready as its session's only frame, for use next cycle
   ``fire_ready_pair[8]``       fire       Entry ready as a follower
   ``slot_commit_ok[8]``,       fire       Outcome slots current, with the entry's bits
   ``slot_abort_ok[8]``
   ``fire_entry[8]``            fire       Entry fields (session, trigger, template, spec, mask, tick,
                                           length) and the age matrix
   ``fire_busy[64]``            fire       Sessions with a hit sent last cycle, in the buffer or the pool
   ``slot_stale[64][2]``        fire       Stale marks of each session's two slots, read by the hit take
   ``fire_take_q``,             sched      Take of the last cycle and the entry taken (or the hit take),
   ``fire_take_entry_q``                   one-hot. The pool pops it in the cycle it sees it
   ``fire_withdraw_q``          sched      Abort-only job withdrawn last cycle. The entry becomes waiting
                                           again
   ``fire_go[64]``              sched      Session can take a fire, registered a cycle ahead
   ``pipe_busy[64]``            sched      Session has a job in stages A to Out
   ``early_ok``, ``pair_ok``,   prep       Registered give facts
   ``early_id``, ``low_id[2]``
   ``stamp_ok``,                prep       Stamp check result for the job in the alloc stage, registered
   ``prep_round_next``                     with the job in the next cycle
   ``job_take_q``,              sched      Frame builder's take of last cycle and the job's IDs, for the
   ``job_ids_q``                           release
   ``port_free_in``,            sched      From ``mz_txb``, registered, passed to prep unchanged
   ``abort_free_in``
   ``pool_free``, ``ref_free``  fire, evt  Registered free counts read by the hit buffer
   ===========================  =========  ================================================================

Changes of the job interface, owned by the sched side: ``alt_only`` (the job has no commit variant, and the frame builder takes it only after its lead aborted; ``valid`` may fall without a take once the lead has passed its checksum beat), ``follow[CfgSessions]`` (sessions with a fire waiting in ``mz_sess``, registered), and ``port_free_in`` and ``abort_free_in`` from the frame builder. The hit interface change (``credit`` replaces ``ready``, ``busy`` registered) is owned by the fire side. Each side can be simulated against the other's current RTL with a thin adapter until both are in, and the merge needs no change of a signal's cycle.

Scheduler side as built
=======================

Part of the scheduler side is in the RTL. Every figure of the fire path is unchanged: in ``top_tick_to_wire`` and ``top_tls_tick_to_wire`` a plain fire reaches the wire in 10 cycles and a TLS fire in 12, and in ``top_second_fire`` the second fire of one tick follows its first frame's last beat by 1 cycle.

.. table:: Scheduler side in the RTL

   ============================  ================================================================================
   Part                          As built
   ============================  ================================================================================
   Port counts                   ``port_free_in`` and ``abort_free_in`` are registers of ``mz_txb_ctl``, saturated
                                 at 31, on the job interface. The session unit does not read them yet.
   Stage A entry                 The pick issues while a waiting entry in front of stage A is empty, which is a
                                 register. A request enters stage A at once when stage A frees in the same cycle,
                                 and otherwise waits in the entry.
   Resend offer                  Registered on entry in a skid buffer, so the pick reads the offer's session from
                                 a register. A resend is taken one cycle later than before (197 cycles in
                                 ``top_fast_retransmit``, limit 220). An offer of a stopped session is dropped,
                                 and its slot goes back to the ring manager in a register (``drop_valid``,
                                 ``drop_slot``). The ring manager frees the slot once all its lines are in.
   ``pipe_busy``                 Registered from the stages and the job taken in the same cycle
   Control pick                  Two-level tree of eight groups of eight
   Timer handback                Session decoded as it is registered on entry, and applied in each session from
                                 that session's own state
   Issued and committed numbers  Low half of ``snd_nxt`` added by carry select. The committed record steps one
                                 cycle after its commit
   Build and stage C             Ends added and compared with the edges by carry select. The stage C entry is formed
                                 from stage B and from itself apart, and the advance only picks one
   ============================  ================================================================================

The port counts follow the frame builder's slots. A taken frame counts the beats of its header (54 bytes, 12 more with timestamps and 4 more with a VLAN tag, none for a raw frame) and payload, and the job taken in the same cycle counts too. The frame at the head of the slots adds the cycles that a fire still waits for its tag or payload lead, and the beats that it has sent come off. A fire before its checksum beat is undecided, and ``abort_free_in`` ends the last undecided frame after 7 beats. A host segment or resend at the head that waits for its staging or its DDR read adds no cycles, so the counts can be low while such a frame waits. The bound checker of the frame builder asserts that ``abort_free_in`` never exceeds ``port_free_in`` and that both read 0 in the cycle after the slots were empty and no job was taken.

The waiting entry counts in every test that reads the pipeline (hazard, crowding, fires ahead, busy sessions and the ring-copy test of host segments), and the pipeline stays in order, because the entry only feeds stage A. On an idle scheduler a request still enters stage A in the cycle of its pick. A registered ``pipe_busy`` shows a session's job one cycle after it has left, which makes a fire of that session a follower or holds its handback for that cycle. The committed record of a session is read only by the handback, several cycles after its last commit, and two commits of one session are a whole frame apart.

The following parts of the plan are not built:

* The registered resend, control and host vectors. These picks still read the hazard, crowding, pending and live bits, which are all flops, in the cycle of the pick.
* The build split (`Build split`_). The job register costs a cycle on the fire path, which only the hit take of the fire side wins back.
* The drain sweep read-ahead, ``alt_only``, the wider ``follow`` rule and the job port's withdrawal.
* The bound checkers of the credits and of ``alt_only`` jobs.

The unit run after these changes is described in the synthesis guide, section "Session unit, scheduler side", and still misses the clock. The host pick compares the ring-copy room, an input of the unit run, with the segment length in the cycle of the pick. The fire pool's oldest ready entry and its early ID reach the request registers of the scheduler (``a_req``, ``q_req``), which the registered ready bits of the pool (section `Fire pool`_) are meant to cut. The build of a checked job reaches the stage C register, which the build split cuts, and the adds of the issued ``snd_nxt`` miss in some runs.

Checks before the change is done
================================

* ``make synth TOP=mz_sess NPROC=2`` with 50 ps of slack, then ``make synth TOP=mz_trig NPROC=2`` and the whole design.
* Bound checkers: credits never exceed ``HitCredits`` and are never lost, an ``alt_only`` job is never taken before its lead aborted, and the job port's ``valid`` falls only for such a job.
* In the unit run, no path through the logic of a third block between the two blocks whose registers it joins.
* The tests of the fire path (``top_tick_to_wire``, ``top_tls_tick_to_wire``, ``top_second_fire``, ``top_tls_second_fire_abort``, ``top_ht1_third_after_abort``, ``top_ht5_send_time``, ``top_full_tick``, ``top_rearm_after_host_send``) and the message-start tests, with the figures compared to the README's results table.
* The mutant table rows of every RTL line that moves.
