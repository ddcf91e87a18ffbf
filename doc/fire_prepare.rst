====================
Fire prepare buffers
====================

A fire's field values, TLS tag correction and TCP payload sum are prepared from its hit, before the frame builder takes its job. The work is held in a small set of prepare buffers, each named by a prepare ID. ``mz_tmpl`` keeps the field values and payload facts of each ID, ``mz_ghash`` returns the tag and sum of each ID, and ``mz_txb`` keeps them until the frame that uses the ID takes them. This moves the template request of a TLS fire from cycle 8 after the tick to cycle 5, so that beat 0 is valid in cycle 12 and the tag and sum still reach the frame builder two cycles before beat 6. This guide is for you if you change the fire path of ``mz_sess``, ``mz_tmpl``, ``mz_ghash`` or ``mz_txb``. The precompute slots that a preparation reads are described in the guide to the GHASH precompute engine.

Prepare buffers
===============

There are ``PrepIds`` = 4 IDs, shared by all sessions. ``mz_sess_prep`` owns them. Every fire, plain or TLS, is prepared under an ID, so the patch engine has one requester and the frames of plain and TLS sessions never pass each other in it.

.. table:: What an ID holds

   ============  ======================================  ==============================================
   Unit          Buffer                                  Written
   ============  ======================================  ==============================================
   ``mz_sess``   Request: session, template, tick,       When the ID is given, settled on every counter
                 record, counter offsets, TLS bit        commit of its session
   ``mz_tmpl``   Field values with SUM8, template,       Three and six cycles after the request is
                 length, plaintext sum, counter mask,    taken, if no later request of the ID was taken
                 time of day
   ``mz_txb``    Requests seen, age of the latest, tag,  One cycle after the request is taken, and
                 TCP payload sum, stale bit              ``FixLatency`` cycles after that
   ============  ======================================  ==============================================

``mz_ghash`` keeps nothing per ID. The correction carries the ID in its job ID field, and the tag returns with it.

Each ID counts its requests (a 2-bit round) in ``mz_sess``, in ``mz_tmpl`` and in ``mz_txb``. A result of a request that a later request of the same ID has replaced is not written, and a job names the round it waits for.

When an ID is given
===================

An ID is given at one of three points. At each, a fire without the IDs it needs stays in the fire pool, so a fire never waits for an ID inside the scheduler.

.. table:: Points where IDs are given

   ===========================  ====================================  ===============================================
   Point                        Fire                                  IDs
   ===========================  ====================================  ===============================================
   Hit enters the session       ``spec = header``, its session can    The highest free ID, with a request of the
   table (cycle 4)              take a fire (``fire_go``)             issued numbers of that cycle. The request is
                                                                      presented in the next cycle.
   Scheduler takes the fire     ``spec = header`` and its session's   The highest free ID, with a request of the
                                next frame on its own                 issued numbers of that cycle
   Job allocated (end of        Any other fire                        The lowest free IDs, one for each variant, two
   stage B or C)                                                      reserved when the scheduler took the fire
   ===========================  ====================================  ===============================================

The ID of the first point belongs to the hit only if the hit goes on at once in the next cycle. If its session is idle, it is the fire's only variant. If the session has exactly one frame ahead that is still before its checksum beat, the issued numbers of the hit's cycle are those of that frame, so the request is the variant for an abort of that frame, and one more ID is reserved for the other variant. If the hit waits in the pool instead (its slot is being built, its session is busy, or an older fire goes first), the ID is dropped.

A fire that waits for its slot's build, behind a started message, behind a resend, for the port or for an ID holds no ID. It is prepared when the scheduler takes it, not at a tick that may be long past. The scheduler takes a fire into the job queue as soon as it is the port's next job, which can be a whole frame before the port is free, so its time of day can be up to a frame time older than its first beat. That is within the specification's bound, but not the few cycles that the hit-time start aims at. A fire behind a started message that is blocked by the peer window is refused at once, and one that waits longer than ``FIRE_WAIT_LIMIT`` is refused from the pool. Neither holds an ID.

The stages
==========

A preparation passes these stages. Cycle P is the cycle in which ``mz_tmpl`` takes the request.

.. table:: Stages of a preparation

   ======  =============  ======================================================================
   Cycle   Unit           Work
   ======  =============  ======================================================================
   P - 1   ``mz_sess``    ID given, request written and registered
   P       ``mz_tmpl``    Descriptor, counters and the patched-block store read. Time of day of
                          three cycles before sampled
   P + 1   ``mz_tmpl``    Counters brought forward, field values formed. Correction opened on
                          ``mz_ghash``. Request reported to ``mz_txb`` (``prep_taken``)
   P + 2   ``mz_tmpl``    Field bytes found under the patched blocks. Slot and powers read
   P + 3   ``mz_tmpl``    Fields and SUM8 placed, field values written to the ID's buffer
   P + 4   ``mz_ghash``   Patched ciphertext formed, first two products issued
   P + 5   ``mz_ghash``   Last two products issued, patched ciphertext added to the slot sum
   P + 6   ``mz_tmpl``    Length, plaintext sum, counter mask and time of day in the buffer
   P + 11  ``mz_txb``     Tag and TCP payload sum written to the ID's buffer
   ======  =============  ======================================================================

A TLS request holds the next request off for one cycle, because its four products take both multiplier lanes on two cycles. Fire corrections keep their first place on the multipliers.

The frame builder forms the TCP checksum one cycle after it has the sum, and the checksum beat is beat 6. The tag and sum are in at P + 11, so beat 0 may be valid at P + 7 at the earliest (``BeatLead``). With P = 5 for the head fire of an idle session, beat 0 is valid in cycle 12 and no cycle is spare. The correction path of ``mz_ghash`` is unchanged. Cutting one of its cycles would give that margin, and is left open.

The job and the stamp check
===========================

When the scheduler allocates a fire's frame, ``mz_sess_prep`` compares the request of an ID given earlier with the variant of the job it covers: the record and the counter offsets, both settled by the counter commits of the session in the same way. The job's values are final at that point, because the frame builder only picks between the variants. On a mismatch the request is replaced, and sent again if it was already taken, so the job waits for the next round of that ID.

The stamp check does not look at the precompute slots. They are judged when the scheduler takes the fire, for the record of each variant that the job can carry, and a fire is taken only when those slots are built and not marked stale. A slot that passed cannot stop holding its record before the correction of the variant reads it. A slot is rebuilt only after its record has been given to a frame, and no frame but the fire's own gives the record of a variant that is used: the frame ahead of a follower gives its record only when it commits, which discards the follower's variant on that record. TMPL_LOAD is refused and a disarm leaves the slot bits set while a fire of the template is reserved, and a reinstall refuses the fire. A TLS fire frame therefore never starts with a tag that the GHASH unit marks stale, which the checker of the frame builder's prepare IDs asserts (``a_tag_fresh``).

The job carries the ID and round of each variant. ``mz_txb`` takes the job only when it has seen that round of the variant it picks, requests the payload from ``mz_tmpl`` by ID, and starts beat 0 no earlier than ``BeatLead`` cycles after the request. It copies the tag and sum into its frame slot when it takes the job, or as they arrive.

Release and the cancel path
===========================

Both IDs of a fire are released when the frame builder takes its job, whether its frame then commits, aborts or is dropped for a stopped session. By then the ID's results are in the frame slot, or on their way at a fixed distance. A refusal in stage C (``spec = none``) returns the two reserved IDs. A speculative ID that its hit did not take is dropped in the next cycle.

A released ID is given again only when no request of it waits, ``PrepLife`` cycles have passed since its last request was taken, and ``ReleaseGuard`` cycles have passed since its release. The first keeps the results of an old preparation out of a buffer that a new fire owns. The second lets the payload facts of the released job, which ``mz_tmpl`` hands out in request order behind those of the frame ahead, reach the frame builder first. The payload request copies the field values into the stream slot as soon as they are in, so the stream never reads an ID's buffer. Results are written by ID and round and never queued, so nothing has to be flushed in ``mz_tmpl``, ``mz_ghash`` or ``mz_txb``. Reset marks every ID free and clears every round, request and count.

A fire that fails its verdict before its checksum beat normally ends at once. While a fire of its session waits behind it in the frame builder or on the job port, it runs to its checksum beat instead, and then ends with the abort flag, so that the follower's variant for the abort is ready when the port frees. No byte of ciphertext leaves before beat 6, so this sends none.

Cycle tables
============

Every table counts from cycle 0, the cycle in which the tick's last beat is accepted, on a TLS session with ``spec = header``. Frames are the shortest TLS frames of 10 beats (a body of at most 4 bytes, no timestamps) where noted.

First fire
----------

.. table:: First fire on an idle port

   =====  ===================================================================================
   Cycle  Step
   =====  ===================================================================================
   4      The hit enters the session table. Its session can take a fire, so ID 3 is given
          and the request written from the issued numbers.
   5      The hit goes on at once and takes ID 3. ``mz_tmpl`` takes the request (P = 5).
   7      The job is allocated. Its record and counters match the request.
   8      The job reaches ``mz_txb``, which has seen round 1 of ID 3, and takes it.
   9      Patched blocks reach ``mz_ghash``. First two products issued.
   10     Last two products issued.
   12     Beat 0 valid (P + ``BeatLead``).
   16     Tag and TCP payload sum of ID 3 reach the frame builder.
   18     Beat 6 with the TCP checksum, when the MAC takes every beat at once.
   =====  ===================================================================================

Second fire
-----------

Two triggers of one session on templates A and B hit one tick, and both templates have valid slots on records r and r + 1. The first frame F1 uses A on r, and the second frame F2 uses B. The hits reach the session table two cycles apart.

.. table:: Second fire, the first frame commits

   ============  ===============================================================================
   Cycle         Step
   ============  ===============================================================================
   4, 5          F1 gets ID 3 and is prepared (P = 5).
   6             F2's hit enters the session table behind F1, which is before its checksum beat.
                 ID 2 is given with the issued numbers of this cycle, which are still F1's.
   7             F2 goes on at once, as a follower: ID 2 is its abort variant (record r), and
                 one ID is reserved. ``mz_tmpl`` takes ID 2 (P = 7).
   10            F2's job is allocated. The abort variant matches ID 2, and ID 0 is given for
                 the commit variant (record r + 1), prepared at 11.
   12            F1 beat 0. F2's job waits on the job port for F1's checksum beat.
   18            F1 passes its checksum beat and commits its record. F2 is taken on ID 0.
   21            F1 last beat (10 beats).
   22            F2 beat 0 on ID 0, record r + 1. Its tag comes in at 22, four cycles before
                 it is due for F2's beat 6 at 28.
   ============  ===============================================================================

Second fire after an aborted first
----------------------------------

.. table:: Second fire, the first frame aborts

   ============  ===============================================================================
   Cycle         Step
   ============  ===============================================================================
   4 to 11       As above: ID 3 for F1, ID 2 (abort variant, P = 7) and ID 0 for F2.
   10 to 12      F1's verdict fails (the peer window does not hold it). F1 is doomed, so the
                 frame builder takes F2's job at once on the abort variant, ID 2.
   12 to 18      F1 starts at 12. F2 waits behind it, so F1 runs to its checksum beat and ends
                 there with ``tlast`` and the abort flag. No number is consumed.
   14            F2 may start from here on (P + ``BeatLead``).
   19 to 21      F2 beat 0 on ID 2, record r and sequence s, within 3 cycles of F1's last beat.
   ============  ===============================================================================

If F1's verdict is known before its first beat and F2's job is neither in the frame builder nor on the job port, F1 ends at its first beat. F2 then starts at 14, two cycles after F1's only beat.

Third fire of one tick
----------------------

A third hit F3 of the same session enters the session table at cycle 8. Two frames of the session are undecided, so F3 waits in the pool with no ID, and its speculative ID is dropped at 9. At F1's checksum beat (cycle 18) F2 is decided, and the scheduler takes F3 as the follower of F2, reserving two IDs. F3's job is allocated about three cycles later, its abort variant is prepared first and its commit variant two cycles after that. F2 runs from 22 to at least 28, because an abort of F2 would be held to its checksum beat while F3 waits behind it, so F3's variant for either outcome has passed ``BeatLead`` when the port frees. Records stay contiguous, because each variant's request was checked against the job's record when the job was allocated.

Limits
======

.. table:: Parameters

   ================  =====  ===================================================================
   Name              Value  Meaning
   ================  =====  ===================================================================
   ``PrepIds``       4      Prepare buffers (``mz_pkg``)
   ``BeatLead``      7      Cycles from the request to the earliest beat 0 of its frame
                            (``FixLatency - 6`` after ``prep_taken`` in ``mz_txb_ctl``)
   ``PrepLife``      12     Cycles from a request until no result of it can still be written
                            (``mz_pkg``)
   ``ReleaseGuard``  6      Cycles from a release until the ID can be given again
                            (``mz_sess_prep``)
   ================  =====  ===================================================================

Four IDs cover the first frame of a tick, both variants of its follower and the first frame of one other session. A fire that finds too few IDs stays in the pool until the frame builder takes a job and releases its IDs, which happens at least once per frame on the port.
