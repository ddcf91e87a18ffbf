=============
Formal proofs
=============

The formal proofs check, at the formal build size, the properties that simulation misses most easily: that a trigger never fires more often than it was armed for, that sequence and record numbers move only with whole frames, that a TLS record number is never used for two records and every byte of ciphertext is encrypted with the keystream of its own record, that the retransmit ring is never overwritten ahead of the acknowledgments, that the MAC stream never stalls inside a frame, and that the frame builder's two job slots keep their pointers and start the jobs of a session in order. The formal size has 4 sessions, 4 templates, one bucket of two ways in each bank and a 4-entry overflow CAM, and is chosen with the define ``MZ_CFG_FORMAL``. Trigger IDs run to the number of places in the two banks (2 × buckets × ways), so the formal size has 4 trigger IDs and 8 table places (4 in the banks and 4 in the CAM). The requirements ask for 8 triggers, which would need four ways or two buckets in each bank of the formal size.

Each proof is a SymbiYosys job in ``formal/``, and ``make formal`` runs them all, with logs and traces in ``build/formal/``. A job reads the whole formal file list, ``rtl/mz_formal.f``, and elaborates a harness ``formal/mz_*_fv.sv``. The harness instantiates one unit with real interface instances, drives every input of the unit from a free input of the harness, and narrows those inputs with ``assume`` to what the neighbouring units promise in their interface comments and in the interface guide. Yosys takes immediate assertions and a clocked ``assert property`` of one expression, so every property of a harness is written that way. The same properties are written as concurrent SVA in the unit's bound checker (``rtl/<unit>/mz_<unit>_chk.sv``), so that every simulation checks them too.

A job passes only with ``DONE (PASS)``. A failed, undecided or timed-out job fails ``make formal``, and its counterexample is in ``build/formal/<job>/engine_0/``. For the frame builder harness the conversion of an ``abc bmc3`` counterexample into a trace stops with an error in ``yosys-witness``, so the job ends with ``DONE (ERROR)`` and no trace. Its log still names the frame, and the failing assertion is the output of that number in the list of ``model/design_aiger.ywa``. A run with ``smtbmc yices`` gives a trace, but takes far longer at these depths.

Jobs
====

.. table:: Formal jobs

   ===================  =======  =====================================================================================================  ===================  ==================  =======  ==========
   Job                  Unit     Property                                                                                               Engine               Mode                Limit    Run time
   ===================  =======  =====================================================================================================  ===================  ==================  =======  ==========
   ``trig_fires``       mz_trig  A trigger fires no more than its armed count, and a DISARM wins or loses cleanly                       ``abc bmc3``         bounded, 28 cycles  3,600 s  1,748 s
   ``sess_seq``         mz_sess  snd_nxt and the record number move only with whole frames                                              ``abc bmc3``         bounded, 11 cycles  1,800 s  562 s
   ``sess_rec``         mz_sess  A record number is never used for two records                                                          ``abc bmc3``         bounded, 11 cycles  1,800 s  415 s
   ``sess_ring``        mz_sess  A payload copied to the ring lies within one ring size of snd_una                                      ``abc bmc3``         bounded, 10 cycles  1,800 s  522 s
   ``rtx_ring_addr``    mz_rtx   Byte seq goes to ring_base + (seq mod ring size), and no burst leaves the ring                         ``smtbmc yices``     k-induction, k = 4  1,800 s  16 s
   ``rtx_ring_hold``    mz_rtx   The ring edge keeps every byte of a partly acknowledged or resent segment                              ``abc bmc3``         bounded, 10 cycles  1,800 s  285 s
   ``txb_tvalid``       mz_txb   tvalid never drops inside a frame                                                                      ``abc bmc3``         bounded, 20 cycles  3,600 s  not timed
   ``txb_tvalid_ctrl``  mz_txb   The same for control segments and resends alone                                                        ``smtbmc yices``     k-induction, k = 3  1,800 s  11 s
   ``txb_nonce``        mz_txb   Every byte of ciphertext uses the keystream of the frame's own record, and an aborted fire sends none  ``abc bmc3``         bounded, 17 cycles  3,600 s  1,078 s
   ``txb_queue``        mz_txb   The two job slots stay a ring behind the head, and jobs start in their session's order                 ``abc bmc3``         bounded, 14 cycles  1,800 s  141 s
   ``aes_ks_nonce``     mz_aes   A fire reads keystream written for its session, generation and record                                  ``smtbmc bitwuzla``  bounded, 12 cycles  1,800 s  63 s
   ===================  =======  =====================================================================================================  ===================  ==================  =======  ==========

The run times are wall-clock times of one ``make formal FORMAL_JOBS=2`` run on the development machine, which was shared with other work at a load average of 30 to 60 on 8 cores, so each job had a small part of a core. The whole run took 53 minutes and ended with 7 jobs passed and 3 failed. ``sess_seq`` and ``txb_tvalid`` ran out of their former limit of 600 s, and ``txb_nonce`` failed on a harness that left keystream grants free (see `Frame builder and keystream`_). The times of these three jobs are from runs of each alone after the limits were raised and the harness was corrected, beside other work at the same load. The elaboration before the engine takes several minutes of wall time on such a machine, and ``sess_seq`` ran out of its former limit of 600 s before its engine started, with 41 s of processor time. Every limit is therefore at least twice the longest time seen and never less than 30 minutes. A time limit is still a weakness, because a job that runs out of it on a loaded machine fails without a result.

A bounded job shows that no input sequence of that many cycles from reset breaks the property. It says nothing about longer sequences, and the sections below say what the depth reaches.

Trigger fires and DISARM
========================

The harness ``mz_trig_fv`` watches one trigger ID, chosen freely by the solver and then held. It counts the fires granted to that ID by every ARM and MODIFY the unit takes, and gives the count back when the command completes with a status other than OK. It counts every hit of the ID on ``mz_hit_if``. The properties are:

* ``a_fires_bound``: the hits never outnumber the fires granted.
* ``a_disarm_clean``: after a DISARM of the ID completes with OK, the hits that still come, until the ID is armed again, are no more than the outstanding fires that the DISARM reported (bits [15:8] of its detail). After a WON outcome none come (``a_disarm_won_quiet``).
* ``a_done_for_command``: every completion answers a command that was taken, in order.

The granted count is cumulative, so a MODIFY adds its new count to what earlier armings granted. This matches the rule that fires reserved before a MODIFY are not taken from its new count, but it means that the bound is tight only for the fires of one arming. The fires are credited when the command is taken, because a hit of a new arming may leave the unit before the DONE of the ARM does.

Ticks, commands, installs, bindings and reports are free, with these assumptions: a source holds valid and payload until ready, commands are ARM, DISARM or MODIFY with the right word count, sessions and templates are within the build, and a fire is reported only while a hit of that trigger is unreported. The initialization sweep ends after 5 cycles, and an ARM takes 14 cycles from the cycle it is taken to its completion, because it reads the rows in a cycle that no tick uses and enters the tick order between two ticks. The unit takes one command at a time, so a DISARM or MODIFY of a trigger is taken no earlier than the cycle after the completion of its ARM and completes 14 cycles later. A DISARM or MODIFY that completes after a hit of its own trigger therefore needs at least 35 cycles from reset.

The job runs 28 cycles with every input free, which covers one ARM, its first hits and the start of a second command, but no DISARM or MODIFY that completes after a hit of the same trigger. Those races are reached by race runs, which narrow the inputs with ``MZ_FV_RACE``:

* the watched trigger alone, on instrument 0, side 0 and price 0, with the condition EQ, header speculation, template 0 and 1 to 3 fires,
* one ARM, then one DISARM or MODIFY, and no further command,
* one install of session 0 without a rate limit and one binding of template 0, both in the cycle in which the initialization sweep ends,
* ticks of two beats on instrument 0 at price 0, so every tick after the ARM hits,
* a session table that takes every hit and completion at once and reports a fire of the watched trigger at any time while one is unreported, and no kill and no rate timer tick.

A DISARM that ends WON after a hit needs that hit's fire to be reported before the DISARM enters the tick order, because WON means that no fire of the ID is outstanding. The race runs therefore let the session table report fires. Earlier race runs reported none, so they could not reach WON after a hit.

Every input sequence of the race runs is one that the job also allows, so a race run adds depth and loses no property. Reach runs (``formal/race/trig_script.sby``, one task for each outcome) add ``MZ_FV_RACE_SCRIPT``, which offers the ARM as soon as the binding is in and the second command as soon as the ARM has completed, and assert that the outcome never happens, so a failing run gives the trace of the outcome. The race runs are in ``formal/race/`` and are not part of ``make formal``, because they take too long for CI:

.. table:: Trigger race runs

   ===================  ================  ========================================================================
   Run                  Engine            Result
   ===================  ================  ========================================================================
   ``trig_cover``       ``smtbmc yices``  Before reports were allowed: ``c_watch_hit`` in step 19,
                                          ``c_watch_two_hits`` in step 21 and ``c_disarm_after_hit`` in step 35.
                                          ``c_disarm_lost``, ``c_disarm_won_after_hit`` and
                                          ``c_modify_after_hit`` were not reached in steps 35 and 36, and the run
                                          was stopped in step 37 after 62 minutes. Not run again.
   Reach, no script     ``abc bmc3``      ``trig_script`` without ``MZ_FV_RACE_SCRIPT``: no LOST, no WON after a hit and no MODIFY after a
                                          hit within 27, 29 and 27 steps, when the runs were stopped after 30 to
                                          43 minutes of solver time.
   ``trig_script``      ``abc bmc3``      With the script: none of the three outcomes within 28 steps. The runs
                                          were stopped in step 29 after 22 to 26 minutes of solver time.
   ``trig_race``        ``abc bmc3``      Every property of the job on the race inputs, with reports: passed all
                                          36 cycles after 28 minutes of solver time, with the
                                          immediate retirement of exhausted triggers.
   ===================  ================  ========================================================================

Reach runs that skip the first 29 steps (``abc bmc3 -S 30`` on the same tasks) were also started, so that the solver looks for the outcome only from step 30 on. In each of the three, step 30 had no trace after 29 minutes of solver time, and the runs were then stopped. The outcomes need at least 35 cycles (below), so none of the reach runs went deep enough to find them. The reach runs for LOST, WON after a hit and MODIFY after a hit therefore still have no trace, and these outcomes are not shown to be reachable by a formal run.

In the earlier cover trace of ``c_disarm_after_hit`` the ARM (two fires) is taken in step 5 and completes in step 19, the DISARM is taken in step 20, both fires hit in steps 28 and 31 while the DISARM reads the rows and waits to enter the tick order, and the DISARM completes with OK and the outcome EXHAUSTED, because both fires were reserved before it entered. The unit takes one command at a time, so a DISARM or MODIFY that completes after a hit of its own trigger needs at least 35 cycles from reset, and a MODIFY is also held back while a hit of its trigger is still queued.

The properties on every input are therefore proved to 28 cycles and on the race inputs to 36, which reaches only the earliest races, those that complete within 36 cycles of reset. The races are checked by the same assertions in the trigger checker in simulation (``unit_trig``, ``top_disarm_race``, ``top_dr2_two_ticks``). ``trig_race`` keeps the depth of 36 that the races need, for a run on an idle machine.

These runs were made on the development machine at a load average of 60 to 117 on 8 cores, where a solver process got between a tenth and a half of a core, so the solver times above are far shorter than the wall-clock times.

The properties are stated at the ports, so the forwarding of updates into the compare stage left them unchanged. The last run, on the RTL as committed, passed after 1,748 s in ``make formal`` on a loaded machine (see `Jobs`_), and the job's time limit is 3,600 s.

To keep the run short, ticks and ARMs use two instruments (0 and 1) and prices from -4 to 3, fires are 0 to 3 per ARM, and trigger IDs and templates are within the build. At the formal size every instrument falls into the same bucket of each bank, so these are enough to fill the ways and to make every price condition true or false. They do not reach the CAM. Each trigger ID has at most one entry, and the four bank places can hold an entry for each of the 4 IDs, so an ARM always finds a free way and no entry is ever placed in the CAM or drained from it. This follows from the sizes and was not shown by a cover run.

Left out: sequences longer than 28 cycles (30 on the race inputs), and with them every DISARM and MODIFY that completes after a hit of the same trigger (the cover run reaches EXHAUSTED, but no run proves the properties that deep, and LOST, WON after a hit and MODIFY after a hit are not reached), moves from the CAM into bucket ways after a DISARM, and the rate limiter past its first timer tick.

Sequence and record numbers
===========================

The harness ``mz_sess_fv`` drives the session table with free commands (SESS_INSTALL, SESS_HANDBACK, HOST_SEND and RAW_SEND), hits, acknowledgments, timer requests and resend offers, and puts a model of the frame builder on ``mz_job_if`` and ``mz_frame_done_if``. The model holds two frames, ends them in job order at any time, and passes the checksum beat of a fire only when the fire does not speculate or its verdict was OK. A fire commits only after it passed, a resend may end aborted, and every other frame commits. The second variant of a job is used when its lead frame aborted, and the model takes such a job only once the lead is decided, as the frame builder does.

``sess_seq`` checks:

* ``a_seq_whole_frames`` and ``a_rec_whole_frames``: the committed snd_nxt and record number of a session change only in the cycle after a committed data frame of that session or its install.
* ``a_seq_contiguous``: a committed fire or host segment starts exactly at the committed snd_nxt of its session, so the committed sequence space has neither gaps nor overlaps.

``sess_rec`` checks ``a_rec_in_order``: a committed fire or host segment of a TLS session carries the record number that the session has committed next. The record number moves on by one with every fire and every last segment of a message, so two committed records of one session never share a number within one install. A frame that aborts ends at or before its checksum beat, before any ciphertext, so its record number may be used again. The record that the model gives the frame is the one the frame builder would choose: the second variant's when the lead aborted.

Acknowledgments are assumed to move snd_una forward and never past the committed snd_nxt, as the receive path does. The key schedule, the GHASH precompute status and the ring copy room reported by the frame builder are free. Cover runs reach the first committed fire, on a plain and on a TLS session, after 10 cycles, so 11 cycles cover an install, the first fires and their commits or aborts. The first host segment commits only after 17 cycles, so the 11-cycle runs check fires alone, and host segments are checked only by the same assertions in simulation.

Left out: the real frame builder (its timing is replaced by the model), sequences longer than 11 cycles, and handback with a message under way.

Ring room
=========

Three jobs cover the rule that no ring byte is overwritten before it is acknowledged.

``sess_ring`` uses the session harness and checks ``a_ring_room``: whenever payload is copied to the ring, ``seq + len - snd_una``, taken modulo 2^32, is at most the ring size of the session. For a fire the copy starts at its checksum beat, for a host segment when the frame builder takes its job, and the check uses snd_una of that cycle. snd_una only moves forward, so the bound holds for the whole copy.

``rtx_ring_addr`` proves on the ring writer of the ring manager (``mz_rtx_wr``) that the burst for byte ``seq`` of a segment starts at ``ring_base + (seq mod ring size)`` rounded down to a DDR line, that the bursts of a segment cover exactly its bytes, and that no burst runs past the ring end or a 4 KiB page. Ring sizes are 4 KiB to 1 GiB with the base aligned to the size, and segment heads are 1 to 1,518 bytes. The proof closes by k-induction with depth 4, using cursor invariants that are asserted and proved with it.

Together they give the property. The bytes in flight of a session lie in ``[snd_una, snd_una + ring size)``, and within one ring size ``seq mod ring size`` is one to one, so a new byte never lands on an unacknowledged one. The data path that packs beats into DDR lines (``mz_rtx_wpack``) is not part of the proofs.

``sess_ring`` takes the ring edges as free inputs no further than one ring size past snd_una, which is what the ring manager promises. ``rtx_ring_hold`` proves the stronger promise on the descriptor queues of the ring manager (``mz_rtx_desc``), which form the edges. Its harness ``mz_rtx_desc_fv`` builds the queues for one session, because the pick, pop and edge of a session depend on no other, and keeps a reference list of its segments, pushed back to back from the install's snd_nxt and dropped when an acknowledgment covers them. It takes resend reads as the resend reader does: only of a session whose head is settled, which then stays held until a free input ends the read. The properties are stated on the floor that each edge adds the ring size to, one cycle before the edge leaves:

* ``a_edge_floor``: no floor passes the first byte of the oldest segment of its session that is not wholly acknowledged, or snd_una when every segment is.
* ``a_edge_hold``: while a resend read of the session is outstanding, no floor passes the first byte of the segment being read, even when that segment has been acknowledged since.
* ``a_head_oldest``: a read takes the oldest segment that is not wholly acknowledged.

Segments are 1 to 15 bytes and acknowledgments advance by at most 30 bytes a cycle, sequence numbers start within 1 KiB of zero or of the wrap, and a session is installed before it is used. Sessions then reach the interesting cases within a few cycles, and none of these limits changes the order of any event. Cover runs reach a read of a partly acknowledged segment after 7 cycles, and an edge formed during a read, one after the read's segment has been acknowledged, after 9. The bounded run of 10 cycles therefore covers one read with its partial acknowledgment and the first edges during it, but not a second read of the same session.

Left out: the resend reader itself (its read hold is modelled), a second session competing for the pick, and sequences longer than 10 cycles. With two sessions a trial run needed about 9 minutes for the same depth, so the job keeps one.

Left out: everything past the 10 cycles of the session job, which cover the first fires of a session but no host segment, and the pairing of the line data with its address.

MAC tvalid
==========

The harness ``mz_txb_fv`` drives the frame builder with free jobs of every kind and places models of its sources around it. The harness tracks the frame on ``m_axis_tx`` and checks:

* ``a_tvalid_in_frame``: after a beat without ``tlast`` is accepted, tvalid is high until ``tlast`` is accepted.
* ``a_tvalid_held``: a beat that was offered and not taken is offered again.

The sources keep their specified contracts:

* Template store: the info pulse comes exactly 6 cycles after each request, payloads follow in request order, the payload of a request is valid from the cycle after its info pulse and its beats come back to back. At most two requests are outstanding, and a flush drops the oldest payload.
* Host buffer: read data follows every granted request by exactly 2 cycles, and grants are free.
* Resend data may stop at any beat, because the frame builder then aborts the frame.
* Ring writer: a beat FIFO of 512 beats and a 16-entry segment head FIFO that drain at any pace. Room is reported one cycle late, with the fire reserve and margin of the ring manager.
* Session stops: the stop of a session may rise at any time, and it falls only after every job of the session that the frame builder took has ended on ``mz_frame_done_if``, because the handback waits for those results. Raw frames belong to no session and are not counted.

Job lengths are those the session table issues: fires of 1 to 256 bytes, host segments and resends of 1 to 1,460 bytes, raw frames of 14 to 1,518 bytes and control segments without payload.

Every job comes with age 0 and ``FIRE_WAIT_LIMIT`` is held at 65,535, so no fire becomes late within the bound and the drop of a late fire is not covered by these jobs. It is covered in simulation only.

``txb_tvalid`` is bounded at 20 cycles. It was bounded at 22 until the harness held each session's stop to its contract (below). The counters of that contract make every step slower, and a run alone on a loaded machine reached step 20 after 1,013 s of engine time and had not finished step 22 when it was stopped, so the job was cut to 20 cycles. The ring writer leaves reset at any fill level, as earlier traffic may have left it, so that a short run also meets a nearly full ring and the room check of the frame builder. A third property, ``a_ring_never_refused``, shows that the room check keeps every payload copy acceptable to the ring writer. Runs with the condition asserted false show that the first whole fire leaves after 12 cycles and the first whole host segment after 20, so 22 cycles cover one or two frames of each kind with their staging, but not a frame longer than about 12 beats.

``txb_tvalid`` failed in step 17 on a harness that let ``job.stop`` change in any cycle: a host segment of a stopped session was staged and being flushed when the stop cleared, so it was dropped and started in the same cycle. The session unit holds a stop until every job of the session has ended, and the harness now assumes that contract. In ``mz_txb_ctl`` nothing else keeps a host segment whose drop is under way from starting, because ``startable`` does not look at ``flushing``.

``txb_tvalid_ctrl`` proves the same properties without a bound for jobs that are control segments or resends (define ``MZ_FV_CTRL_RESEND``). It closes by k-induction with depth 3, with invariants in the harness that are proved with it: the two job slots form a ring behind ``head``, the header pipeline of the head slot is at least as far on as the beat counter needs (IPv4 checksum by beat 3, TCP checksum by beat 6), the bytes left follow the beat count, the staging buffer stays idle so that no slot is staged, skipped or being flushed, and a beat held in the output register or its skid entry belongs to a frame still being generated. A resend whose data runs dry ends in an aborted last beat, so it never stalls the port. A bounded run of the same harness shows a whole resend leaving after 12 cycles, so the assumptions leave the frame builder room to work.

For fires, host segments and raw frames no unbounded proof exists yet. In a trial run ``abc pdr`` proved ``a_tvalid_held`` at once but did not decide ``a_tvalid_in_frame`` within 10 minutes. k-induction would also need invariants that tie each fire slot to its entry in the template queue and its info pulse, the staging buffer to the beat formatter, and the bytes in the ring copy queue to the room reported by the ring writer.

Left out: TLS frames (every job is on a plain session, and the keystream, tag and host-send GHASH sources stay idle), fires waiting in the session unit (``follow`` stays 0, so an early abort is held back only by a fire of its session in the other slot or on the job port), and the contents of the frame.

Frame builder job queue
=======================

The sequencer of the frame builder (``mz_txb_ctl``) keeps up to two jobs in two slots. ``head`` names the slot whose frame starts next, and ``tail`` the slot that takes the next job. A slot holds a job from the cycle after the job is taken until its frame has been generated to the last beat or the job has been dropped. A fire's slot stays reserved after that until the template information of the fire has returned, but it no longer holds a job in this sense.

These events change ``head``, ``tail`` or the slot state (``occ`` and ``gen_done``):

.. table:: Queue events

   ==============  ===========================================================================================
   Event           Effect
   ==============  ===========================================================================================
   Accept          A job is taken into the tail slot. The tail moves on, unless the accept is a swap by offer.
   Slot free       A slot whose job has ended, and for a fire whose template information is in, is freed. It can
                   take the next job in the same cycle.
   Frame end       The last beat of the head frame is generated, whole or aborted. The head moves on.
   Drop            The head job leaves without a beat: a job of a stopped session, or a skipped or flushed host
                   segment. The head moves on.
   Swap by offer   A fire of another session is taken while the head holds a host segment or raw frame that has
                   not started. The head moves to the fire's slot and the tail stays.
   Swap behind     A fire that waits in the other slot passes such a head. The head and the tail move.
   Flush           The drop of a staged host segment starts (``flush_start``) and runs until the drop.
                   While it runs, the head is not passed.
   ==============  ===========================================================================================

The pairs of events that can meet in one cycle are an accept with a slot that frees (either slot), with a frame end, with a drop, and with a swap by offer, a swap with a slot that frees, a drop or a frame end with the other slot freeing, and a flush with an accept. A swap by offer or a swap behind can meet a drop, and the pointer update must then move the head only once and the tail as for an accept without a swap. A swap never meets a frame end, because the head does not start while a fire is offered or waits behind it, and a swap behind never meets an accept, because both slots then hold a job and the tail slot cannot take one.

``txb_queue`` checks the queue with the frame builder harness and the define ``MZ_FV_QUEUE``. The harness keeps its own list of the jobs that were taken and have neither started (first beat generated) nor been dropped, in the order in which they were taken, and checks:

* ``a_queue_empty``: with no slot holding a job, ``head`` equals ``tail``.
* ``a_queue_single``: a single slot that holds a job is the head, and ``tail`` names the other slot.
* ``a_queue_done_occupied``: a slot whose frame has ended is still reserved until it frees.
* ``a_queue_known`` and ``a_queue_room``: every frame that starts and every job dropped is on the list, and the list never holds more than two jobs.
* ``a_queue_session_order``: a job starts only when every job of its session that was taken before it has started or been dropped. Raw frames belong to no session and keep their order among themselves.
* ``a_queue_front``: while no frame is being generated, the head slot holds the oldest job on the list, or a fire that may pass it (the oldest is a host segment of another session or a raw frame).
* ``a_queue_fire_progress``: a fire that has no job ahead of it on the list that it may not pass never waits 4 cycles in which ``CTRL.enable`` is 1 and no frame is being generated. The frame builder takes a fire in cycle 8 after its tick and the first beat is due by the tick-to-wire limit of 12 cycles, which leaves it 4 cycles. The check counts only the cycles after the take and before the start of the frame's generation, so it is looser than that limit. It applies in runs whose sources answer at once: the MAC takes every beat, template requests and host buffer reads are granted, resend data is ready, the ring writer starts empty and drains in every cycle, and no job speculates or carries a second variant. A fire behind a job of a stopped session waits for that job's drop, and those cycles are not counted.

The first three properties and ``a_queue_front`` together mean that no slot that holds a job waits behind a head that holds none. A job at the head waits only for its own sources (staging, template data, resend data, ring room or a verdict), whose delays are bounded by the contracts of the neighbouring units and are not checked here except for fires.

The harness keeps the assumptions listed under `MAC tvalid`_ and adds these:

* The session table gives a job ID again only after the frame result of the job that had it, because the ID is the index of its frame in the session table.
* Jobs name sessions of the build only.
* ``FIRE_WAIT_LIMIT`` and the wait that a fire brings with it are free values from 0 to 15, so that fires become late and are dropped within the bound. No fire waits for a DESC verdict (``desc_wait`` is 0), because the verdicts of the harness are free and a fire that waits for one would break the progress property.
* ``CTRL.enable`` is free in every cycle, because it is a register bit that you can write at any time.
* Headers carry no VLAN tag and no timestamp option, and the PTP time is constant, because the queue sees only the length of a frame and this keeps the checksum logic small.

The job runs 14 cycles with ``abc bmc3`` and passes in 141 s at a load average of about 45 on 8 cores, so it is part of ``make formal``. Each further cycle about doubles the engine time. A cover run to 14 cycles (``formal/race/txb_queue_cover.sby``, 34 minutes at a load average of about 35), made before the late drop and the DESC wait were added and with the wait limit held at its maximum, reaches a job taken while the tail slot frees, while the other slot frees, while the head frame ends and while the head is dropped, a swap by offer, a swap beside a slot that frees, a drop and a frame end while the other slot frees, both slots holding a job and a later job of another session starting ahead of an older one, all by step 5. Two frames end by step 7 and a whole fire by step 11. A swap behind, a flush that meets an accept or ends in a drop, and a fire that waits for one counted cycle in a run whose sources answer at once are not reached within 14 cycles. The flush needs a host segment to be staged first, which takes longer than the bound. By reading of ``mz_txb_ctl``, a fire waits behind a head of another session that it may pass only if that head was not idle when the fire was taken, that is, while it was being flushed, and a flush ends only in the drop. The swap behind may therefore never happen with the session stops held to their contract.

A drop of the head in the cycle in which a fire is accepted and would swap ahead of it is the meeting that this job was written for. The head then moves once, for the drop, and the fire that was accepted becomes the next head.

Left out: TLS frames (every session is plain, as in `MAC tvalid`_), the flush of a staged host segment and the swap behind, which are not reached within the bound, a fire that waits while another is on the wire in the runs whose sources answer at once, and a bound on the wait of host segments, raw frames, control segments and resends, for which the specification gives no figure at the frame builder.

Unbounded proofs
================

Two jobs close by k-induction (``rtx_ring_addr`` and ``txb_tvalid_ctrl``). The bounded jobs were tried as follows, on the development machine at a load average of 50 to 80 on 8 cores. The ``abc pdr`` runs of ``trig_fires``, ``sess_rec`` and ``txb_nonce`` were limited to 10 or 15 minutes, of which elaboration took 4 to 6 minutes.

.. table:: k-induction on the bounded jobs

   ==================  ================================  ===============================================================
   Job                 Tried                             Outcome
   ==================  ================================  ===============================================================
   ``rtx_ring_hold``   ``smtbmc yices``, k = 4           The induction step fails on ``a_head_oldest``. Closing it needs
                                                         invariants that tie every queue entry and the head register to
                                                         the reference list of the harness, which are not written.
   ``aes_ks_nonce``    ``abc pdr``, 10 minutes           Not decided. An induction proof needs invariants that tie the
                                                         pending, hold and record tables of the buffer to the slot
                                                         status seen by the session table and to the rebuilds in flight.
   ``sess_seq``,       ``smtbmc yices``, k = 4           The induction step fails on ``a_seq_contiguous``,
   ``sess_rec``,       (7, 7 and 5 minutes)              ``a_rec_in_order`` and ``a_ring_room``. Closing it needs
   ``sess_ring``                                         invariants that tie the issued and committed copies of every
                                                         session to the job queue, the frame model of the harness and
                                                         the started message, which are not written.
   ``trig_fires``      ``smtbmc yices``, k = 4           The induction step fails on ``a_fires_bound``. Closing it needs
                       (5 minutes)                       invariants that tie the fire counts of the entries, the
                                                         registered reservations and the hit queue to the granted and
                                                         fired counts of the harness, which are not written.
   ``txb_tvalid``      ``smtbmc yices``, k = 4           The induction step fails on ``a_tvalid_in_frame``. The
                       (1 minute)                        invariants of ``txb_tvalid_ctrl`` do not cover fires, host
                                                         segments and raw frames, as described under `MAC tvalid`_.
   ``trig_fires``      ``abc pdr``, 3 minutes in the     Not decided, at frame 20 when the limit was reached.
                       engine
   ``sess_rec``        ``abc pdr``, 5 minutes in the     Not decided, at frame 8 when the limit was reached.
                       engine
   ``txb_nonce``       ``abc pdr``, 6.5 minutes in the   Not decided, on the harness with free keystream grants. An
                       engine                            induction proof needs invariants that tie the frame list of the
                                                         harness to the job slots and the head, the keystream queue of
                                                         ``mz_txb_tls`` to the head frame and its read epoch, and the
                                                         hold of the watched slot to the frames taken, which are not
                                                         written.
   ``rtx_ring_hold``   ``abc pdr``, 24 minutes of wall   Not decided, at frame 7 when it was stopped (7 minutes of
                       time                              solver time).
   ``trig_fires``      ``abc pdr`` on the race inputs    Not decided, at frame 18 when it was stopped after 46
                       (``MZ_FV_RACE``)                  minutes of wall time.
   ==================  ================================  ===============================================================

The last two rows were run later, at a load average of 60 to 117 on 8 cores. No strengthening invariants are written for any bounded job, so each stays bounded at the depth given under `Jobs`_, and the section of each job says what that depth reaches.

Record nonce
============

A TLS record is encrypted with the keystream of its session key and its record number, so the nonce property has three parts, each checked where its state lives:

* The record number. ``sess_rec`` shows that the committed frames of a session take record numbers in order, one each, so two committed frames of one install never share a number. A fire that aborts ends at or before its checksum beat, before its first byte of ciphertext, so its number may be used again. The checker of the frame builder asserts this in simulation (``a_fire_abort_before_cipher``), and ``txb_nonce`` proves it for its 17 cycles (``a_abort_no_cipher``).
* The keystream slot. ``aes_ks_nonce`` proves on the keystream buffer (``mz_aes_ksbuf``) that every block a fire reads was written for the fire's session, the session's current generation and the fire's record, and that no block the fire can read is written again until its last read has returned.
* The read and the encryption. ``txb_nonce`` proves on the frame builder that every byte of ciphertext on the MAC port is encrypted with the keystream block made for the frame's session and record, in the variant that the frame took, and that an aborted fire puts no byte of ciphertext on the port. The checker of the frame builder asserts the same in simulation (``a_ks_own_record``, ``a_cipher_own_block`` and ``a_fire_abort_before_cipher``), and that no block of the slot is written while the fire is the head frame (``a_ks_not_rewritten``).

Together, a record number that reaches the wire was taken by exactly one committed frame of its session (``sess_rec``), its keystream sits in its own slot under the current generation until the frame has read it (``aes_ks_nonce``), and the frame encrypts with exactly that keystream (``txb_nonce``). A fire that aborts leaves no ciphertext, so its number may be used again by the second variant of the next fire. The harness of ``txb_nonce`` models that choice, but its depth does not reach a second variant.

The property is not proved end to end. The unit that joins the session table, the keystream buffer, the cipher jobs of host records and the frame builder is the top level, and the largest part proven is the three unit proofs above, each bounded and each joined to the others only through assumed contracts. What they leave open, and what only simulation checks with the concurrent assertions of the checkers (``a_rec_in_order`` and ``a_seq_contiguous`` in the session table's checker, ``a_ks_own_record``, ``a_ks_not_rewritten``, ``a_cipher_own_block`` and ``a_fire_abort_before_cipher`` in the frame builder's), is:

* host records, whose record numbers ``sess_rec`` checks only for the fires its 11 cycles reach (the first host segment commits after 17 cycles), and whose keystream jobs no proof covers,
* the second variant of a fire after an aborted lead, which ``txb_nonce`` models but does not reach in 17 cycles,
* second fires and fires after a reinstall, which none of the bounded runs reaches,
* the start rule of a fire and the slot status that the session table keeps, which ``aes_ks_nonce`` and ``txb_nonce`` assume.

A proof of the start rule on the session table would need a model of the GHASH unit's slot bits and of the keystream buffer's built reports in the session harness, whose inputs for them are free today. It was not written.

Keystream buffer
----------------

The harness ``mz_aes_ksbuf_fv`` contains the real buffer and models of its neighbours:

* The session table installs only a session that is handed back, with a new generation and record numbers that start near zero or near the wrap, hands sessions back, and gives record numbers in order, at most one a cycle. A host message takes its record when it starts, which it does only when no fire of its session is before its checksum beat. A fire gives its record at its checksum beat, with the hold.
* The template store reports a successful TMPL_LOAD with its session and body length. A load names an installed session and a body of 1 to 256 bytes, and never comes in the cycle of an install or handback of its session, because commands run one at a time. Loads are otherwise free in time, also while a fire of the session is under way.
* The frame builder reads one fire at a time. A fire starts on its session's next record only when the session table has seen that slot built with that record and not cleared since. It reads blocks of the slot up to the last block of the rebuild that built it, then passes its checksum beat or aborts, and reports its last read (``read_done``) only after every read has returned.
* The cipher pipeline takes at most two rebuilds, stamps each with the generation of its session at the take, and writes its blocks in order with rising block numbers from the first to the last block handed over with the take (``rb_first`` and ``rb_last``). It may leave out blocks other than the watched one, which only makes a rebuild faster than the real pipeline.

One block (session, slot and block number) is watched, chosen freely by the solver and then held. The properties are:

* ``a_ks_record``: when a fire reads the watched block, the last write into it was for the fire's record, under the current generation of the session.
* ``a_ks_held``: the watched block is not written while a fire that can read it is under way, that is a fire on its slot that started when the slot was built up to the watched block or further.

A rebuild covers J0 and the blocks of the session's longest loaded template. A load that lengthens that template extends each slot of the session that is not waiting for a rebuild: the blocks past the slot's old last block are written for the record already in the slot, without a clear. A fire reads only blocks of a template that its slot covered when it started, so ``a_ks_held`` excludes the blocks past that point, which an extension may write under the fire. The cover point ``c_extend_under_fire`` shows such a write in step 10.

The job is bounded at 12 cycles and runs on ``smtbmc bitwuzla``, and passes in 14 s of solver time (run alone). An earlier form of the buffer marked both slots of the session pending again when a load lengthened its template, and failed ``a_ks_held`` in step 11: the rebuild of a slot that a fire was reading before its checksum beat was taken at once, because the hold is set only with the give, and it wrote the slot again under the fire. The extension replaced that rebuild. Deeper runs of that form were tried on a machine shared with other jobs: ``abc bmc3`` took 4.5 minutes for its 12th step and had not finished the 13th after 5 more, and ``smtbmc bitwuzla`` had not finished the 13th step after 8 minutes. A cover run (``MZ_FV_COVER``, ``smtbmc bitwuzla``) reaches a read of the watched block after its fire has passed the checksum beat, with the rebuild of the record two ahead pending and held, in step 10, a read of a block that a rebuild has written a second time in step 11, and a write of an extension into the slot of a fire that is under way in step 10. The 12 cycles therefore cover one install, its first rebuilds and extensions, and one fire that meets them, but not a second fire of the same session. A run of the same job to 16 cycles passed the assertions up to step 13 and stopped at its 30-minute limit in step 14. ``abc pdr`` had not decided the properties after 10 minutes, and no strengthening invariants for k-induction are written, so the job stays bounded.

Left out: the template store (its loads are free within the rules above), the real session table, whose start rule and view of the slot status are assumed here and not proved, the generation check of the install, the cipher pipeline and the keystream values, the precompute reader, the keystream jobs of host messages, and a reinstall of a session while the frame builder still reads its last frame, which is assumed not to happen. The three parts are joined through their contracts, not in one model. The start rule of a fire and the slot status that ``aes_ks_nonce`` and ``txb_nonce`` take from the session table are assumed in both and not proved on the session table. The smallest unit that contains the session table, the frame builder and the keystream buffer is the top level, which is far too large for the solver at the formal size (the session table harness alone is bounded at 11 cycles).

Frame builder and keystream
---------------------------

``txb_nonce`` uses the frame builder harness with the define ``MZ_FV_NONCE``. Every job is a fire, on a plain or a TLS session, with a free record number (the frame builder uses only its slot parity), a free second variant that follows an earlier fire of its own session, and free prepare IDs. The models around the frame builder keep their contracts:

* Preparations are taken at any time, never for an ID whose tag is still due, and the tag of each comes exactly ``FixLatency`` (10) cycles later.
* The keystream buffer grants every read at once, as ``mz_aes_ksbuf`` does, and returns data exactly ``KsReadLatency`` (2) cycles after the grant. The interface comment of ``mz_ks_rd_if`` does not promise the grant. In a run with grants left free, ``a_tvalid_in_frame`` failed in step 16, and with every read granted at once the same depth passes. No trace could be made of the failure (see `Formal proofs`_), but the grant is the only difference between the two runs, so a fire whose keystream reads wait most likely runs dry inside its frame. The frame builder relies on a grant that only the code of the buffer gives.
* One block (session, record and block number) is watched, chosen freely by the solver and then held. While the watched record sits in its slot, a read of the watched block returns a fixed pattern whose 16 bytes differ, and every other read returns the complement of that pattern, so that a byte from any other slot, block or lane cannot match.
* The slot of the watched record is rebuilt at any time, except while a fire of the session that may read the slot is taken and has not ended. A fire is taken only on records that its slots hold, as the session table promises.
* The template store returns a plaintext of zero bytes, so each byte of ciphertext is the keystream byte, or the keystream byte XOR 0x17 at the content type.

The harness keeps its own list of the frames taken, in order, and follows the frame on the port byte by byte. The record of a frame is its second variant's when the frame that it follows ended aborted (seen on ``mz_frame_done_if``), and its first variant's otherwise. The properties are:

* ``a_cipher_own_block``: every byte on the port that lies in the watched block of a frame of the watched session and record equals the pattern byte of its position in the block. The header is 54 bytes and the record header 5, so ciphertext byte ``k`` is frame byte ``59 + k`` and lies in block ``k / 16 + 1``.
* ``a_abort_no_cipher``: a fire that ends aborted has put no byte of ciphertext on the port, its last beat included.

Job IDs are taken in order from 0 and not reused within a run, kills and session stops are left out so that every job taken leaves as one frame, and the headers carry no VLAN tag and no timestamp option, with a constant PTP time, so that the header checksums that share the port lanes with the record stay small. The job runs 17 cycles. A reach run (``MZ_FV_REACH_CIPHER``) shows that the first byte of the watched block goes out in step 15, in the first TLS fire after reset. A second reach run (``MZ_FV_REACH_ABORT``) shows a TLS fire ending aborted in step 8. The 17 cycles therefore cover the first beats of ciphertext of one fire and fires that abort at their checksum beat, but not a second fire on the port, and with it no second variant. The choice of variant is checked in simulation, where the first planted fault below was killed. A reach run of the second variant (``MZ_FV_REACH_ALT``) was not made.

Left out: host records (their keystream jobs and the host-send GHASH stay idle), control segments, resends, host segments and raw frames between fires, kills, VLAN tags and timestamp options, the generation, which the frame builder never sees and ``aes_ks_nonce`` checks, and the tag bytes.

Planted faults
--------------

Two faults were applied to copies of the RTL, never to the product, and run in simulation with the test that the table names. The second was also run against ``txb_nonce``.

.. table:: Planted faults in the frame builder

   ===============  ========================================  ===============================================  ==============================================
   Fault            Change                                    Simulation (``top_tls_second_fire_abort``)       ``txb_nonce``
   ===============  ========================================  ===============================================  ==============================================
   Variant ignored  The slot of a fire is always its first    Killed by ``a_ks_own_record`` and                Not run, because no second variant is reached
                    variant's (``mz_txb_ctl``)                ``a_cipher_own_block``                           within 17 cycles
   Halves swapped   An even beat takes the upper half of the  Killed by ``a_cipher_own_block`` and by the      Killed: ``a_cipher_own_block`` fails in step
                    keystream block (``mz_txb_tls``)          scoreboard. ``a_ks_own_record`` does not see it  15, at the first byte of the watched block
   ===============  ========================================  ===============================================  ==============================================

``unit_txb_tls`` passes with the second fault, because the keystream read port of its testbench stays idle.

Running the proofs
==================

``make formal`` runs the jobs side by side, ``FORMAL_JOBS`` at a time (``NPROC`` unless you set it), the longest time limit first. To run one job, change to ``formal/`` and run SymbiYosys on its file, for example ``sby -f --prefix ../build/formal/sess_seq sess_seq.sby``. The cover points of the harnesses are compiled with ``MZ_FV_COVER``. Add it to the ``read_slang`` line of a copy of the job, set ``mode cover`` and the engine ``smtbmc yices`` (``smtbmc bitwuzla`` for ``aes_ks_nonce``), and the run shows how deep each one is reached.

The trigger race runs are in ``formal/race/`` and run the same way from that folder, for example ``sby -f --prefix ../../build/formal/trig_cover trig_cover.sby``. ``MZ_FV_RACE`` narrows the inputs as described under `Trigger fires and DISARM`_.

The cover points of the job queue run from the same folder with ``sby -f --prefix ../../build/formal/txb_queue_cover txb_queue_cover.sby``. The run ends with ``DONE (FAIL)`` while a cover point is unreached, and its log lists each point with its step.

Reach runs show the depth of one event with ``abc bmc3``, which is faster than a cover run at these depths. Each reach define adds an assertion that the event never happens, so a bounded run that fails gives the first cycle of the event. ``MZ_FV_REACH_DISARM`` and ``MZ_FV_REACH_MODIFY`` of the trigger harness assert that no DISARM or MODIFY of the watched trigger completes after one of its hits. ``MZ_FV_REACH_CIPHER``, ``MZ_FV_REACH_ALT`` and ``MZ_FV_REACH_ABORT`` of the frame builder harness, with ``MZ_FV_NONCE``, assert that no byte of the watched block goes out, that none goes out in a second variant, and that no TLS fire ends aborted.
