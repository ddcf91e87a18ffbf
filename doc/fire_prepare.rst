====================
Fire prepare buffers
====================

A fire's field values, TLS tag correction and TCP payload sum are prepared from its hit, before the frame builder takes its job. The work is held in a small set of prepare buffers, each named by a fire ID, in ``mz_tmpl`` (field values and payload facts) and in ``mz_ghash`` (tag and sum). The job that later reaches ``mz_txb`` names its ID, and the frame takes what the ID holds. This moves the template request of a TLS fire from cycle 8 after the tick to cycle 5, so that beat 0 is valid in cycle 12 and the tag and sum still reach the frame builder two cycles before beat 6. This guide is for you if you change the fire path of ``mz_sess``, ``mz_tmpl``, ``mz_ghash`` or ``mz_txb``. The precompute slots that a preparation reads are described in the guide to the GHASH precompute engine.

Prepare buffers
===============

There are ``PrepIds`` = 4 IDs, shared by all sessions. ``mz_sess`` owns the free list. Every fire, plain or TLS, is prepared under an ID, so that the patch engine has one requester and the frames of plain and TLS sessions never pass each other in it.

.. table:: What an ID holds

   ============  ======================================  ==============================================
   Unit          Buffer                                  Written
   ============  ======================================  ==============================================
   ``mz_sess``   Stamp: session, template, record,       At the give, from the issued copy and the slot
                 counter offsets, slot load count and    state of that cycle
                 session generation, variant bit
   ``mz_tmpl``   Field values with SUM8, body length,    Three to six cycles after the request
                 plaintext payload sum, counter mask,
                 time of day
   ``mz_ghash``  Tag and TCP payload sum of the TLS      ``FixLatency`` cycles after the patched blocks
                 record, stale bit                       were taken
   ============  ======================================  ==============================================

Four IDs cover the first frame of a tick, both variants of its follower on the same session and the first frame of one other session. An ID is held from its give until its tag and sum have reached the frame builder, or until its results have drained after a drop (``PrepLife`` cycles from its last request). A fire that finds no free ID is prepared later, as described under `Fires without an ID`_.

When an ID is given
===================

``mz_sess`` gives an ID only to a fire that will be its session's next frame and whose precompute slot is current, so that the preparation reads exactly the state the frame will use. A fire gets one ID when all of these hold in the cycle after its hit enters the fire pool:

* it is the oldest fire of its session and the session has no job in the scheduler or the builder,
* the session has no frame ahead that is still before its checksum beat, no message started and no message start confirmed,
* on a TLS session, the slot of its template for the issued record is valid (the same ``ready`` term that lets the fire leave the pool),
* an ID is free.

A fire whose session has exactly one frame ahead before its checksum beat, and that frame is a fire, gets two IDs, one for each outcome of that frame. The commit variant uses the issued copy (the record, IP ID and counters after the frame ahead). The abort variant uses the copy that the frame ahead used. Both slots must be valid. The two requests go to ``mz_tmpl`` two cycles apart, the commit variant first.

A later fire of that session waits with no ID until the frame ahead passes its checksum beat. Then the follower drops the ID of the variant that was not picked, and the later fire is the one behind one undecided frame and takes its two IDs.

Fires without an ID
===================

A fire that waits for its slot's build, behind a started message, behind a resend, for the port, or for a free ID holds no ID. It is prepared when the scheduler chooses it as the next job. The builder then gives it an ID in its stage B and sends the request in the same cycle that the job enters the job queue. The frame builder starts beat 0 no earlier than ``BeatLead`` cycles after that request (below), so such a fire can lose up to 4 cycles against a fire prepared at its hit. Its time of day is for a first beat a few cycles ahead, not for a tick that may be long past.

The stages
==========

A preparation passes these stages. Cycle P is the cycle in which ``mz_tmpl`` takes the request.

.. table:: Stages of a preparation

   ======  =============  ======================================================================
   Cycle   Unit           Work
   ======  =============  ======================================================================
   P - 1   ``mz_sess``    ID given, stamp written, request registered
   P       ``mz_tmpl``    Descriptor, counters and the patched-block store read. Time of day
                          sampled for a first beat ``BeatLead`` cycles on
   P + 1   ``mz_tmpl``    Counters brought forward, field values formed. The correction is
                          opened on ``mz_ghash`` with ID, template and record
   P + 2   ``mz_tmpl``    Field bytes found under the patched blocks. Slot and powers read
   P + 3   ``mz_tmpl``    Fields and SUM8 placed. Field values written to the ID's buffer
   P + 4   ``mz_ghash``   Patched ciphertext formed, first two products issued
   P + 5   ``mz_ghash``   Last two products issued, patched ciphertext added to the slot sum
   P + 6   ``mz_tmpl``    Length, plaintext sum, counter mask and time of day in the ID's buffer
   P + 10  ``mz_ghash``   Tag formed from the products and the tag base
   P + 11  ``mz_txb``     Tag and TCP payload sum written to the ID's buffer in the frame builder
   ======  =============  ======================================================================

A TLS request holds the next request off for one cycle, because its four products take both multiplier lanes on two cycles. Fire corrections keep their first place on the multipliers.

The frame builder computes the TCP checksum one cycle after it has the sum, and the checksum beat is beat 6. The tag and sum are due at P + 11, so beat 0 may be valid at P + 7 at the earliest (``BeatLead`` = 7). With P = 5 for the head fire of an idle session, beat 0 is valid in cycle 12 and no cycle is spare. The correction stages of ``mz_ghash_fix`` are to be cut by one where synthesis allows (the tag XOR and the sum fold in the cycle the last product returns), which makes ``BeatLead`` 6 and gives one cycle of margin. Until synthesis shows that, the plan counts on none.

The job and the stamp check
===========================

The scheduler and the builder make the job as before, and the job carries the ID (and the second ID with its variant). ``mz_txb`` takes the job at cycle 8, picks the variant by the frame ahead as before, and compares the ID's stamp with the job's own values: record, counter offsets, slot load count and session generation. The job's values come from the issued copy of that cycle, so any frame, message or load that came between the give and the job shows as a mismatch.

On a match the stream slot of the frame is filled from the ID's field values, the template rows are read as before, and beat 0 may leave at the later of the usual start and P + ``BeatLead``. On a mismatch the frame builder asks ``mz_tmpl`` to prepare the same ID again from the job's values (a restart). The results of the first request are overwritten, and beat 0 waits ``BeatLead`` cycles from the restart. A restart never sends a frame with the old fields, tag or sum. The checker asserts that a frame never starts on an ID whose last request is younger than ``BeatLead`` cycles.

The cancel path
===============

An ID leaves use in one of three ways:

* Its frame takes the tag and sum (TLS) or the payload facts (plain). The frame builder reports the ID as used.
* The variant was not picked. ``mz_sess`` drops it when the frame ahead passes its checksum beat or aborts.
* The fire is refused before its frame starts (session, kill, rate, window, congestion, ring, descriptor or stale). ``mz_sess`` drops its IDs with the refusal.

A dropped ID is not given again until ``PrepLife`` cycles after its last request, so that no result of an old preparation lands in a buffer that a new fire owns. Results are written by ID and are never queued, so nothing has to be flushed in ``mz_tmpl`` or ``mz_ghash``. A reset clears the free list and every buffer's valid bit.

Cycle tables
============

Every table counts from cycle 0, the cycle in which the tick's last beat is accepted, on a TLS session with ``spec = header``, timestamps on and no 802.1Q. The frames are the shortest TLS frames of 10 beats (a body of at most 4 bytes) where noted, which is the hardest case for the second fire.

First fire
----------

.. table:: First fire on an idle port

   =====  ===================================================================================
   Cycle  Step
   =====  ===================================================================================
   4      The oldest hit enters the fire pool. The session is idle and the slot of (A, r) is
          valid, so ID 0 is given and its stamp written.
   5      ``mz_tmpl`` takes the request (P = 5) and reads descriptor, counters and patched
          blocks.
   6      Field values formed, correction opened.
   8      The job reaches ``mz_txb``. The stamp matches.
   9      Patched blocks reach ``mz_ghash``. First two products issued.
   10     Last two products issued.
   12     Beat 0 valid (P + ``BeatLead``).
   16     Tag and TCP payload sum of ID 0 reach the frame builder.
   18     Beat 6 with the TCP checksum, when the MAC takes every beat at once.
   =====  ===================================================================================

Second fire
-----------

Two triggers of one session on templates A and B hit one tick, and both templates have valid slots on records r and r + 1. The first frame F1 uses A on r, and the second frame F2 uses B.

.. table:: Second fire, the first frame commits

   ============  ===============================================================================
   Cycle         Step
   ============  ===============================================================================
   4             F1 enters the pool and gets ID 0.
   5             F1 prepared (P = 5). F2 enters the pool behind F1, which is before its checksum
                 beat, and gets IDs 1 (commit variant, record r + 1) and 2 (abort variant, r).
   7             ID 1 prepared.
   9             ID 2 prepared.
   12            F1 beat 0.
   16, 18, 20    Tags and sums of IDs 0, 1 and 2 reach the frame builder. ID 0 is released.
   18            F1 passes its checksum beat and commits its record. ID 1 is picked and ID 2 is
                 dropped.
   21            F1 last beat (10 beats).
   22 to 24      F2 beat 0 on ID 1, record r + 1. Its tag was in at 18.
   ============  ===============================================================================

The scheduler offers F2's job while F1 is on the wire, and the frame builder holds it until F1's checksum beat. The job then takes ID 1, whose preparation is older than ``BeatLead``, so F2 starts on the cycle after F1's last beat.

Second fire after an aborted first
----------------------------------

.. table:: Second fire, the first frame aborts

   ============  ===============================================================================
   Cycle         Step
   ============  ===============================================================================
   4 to 9        As above: ID 0 for F1, IDs 1 and 2 for F2.
   12            F1 beat 0. The peer window does not hold F1.
   13 to 16      The verdict fails. F1 is doomed, so F2's job is taken at once with the abort
                 variant, ID 2, and ID 1 is dropped.
   at most 18    F1 ends at or before its checksum beat with ``tlast`` and the abort flag. No
                 record, sequence, IP ID or counter is consumed.
   20            Tag and sum of ID 2 in.
   19 to 21      F2 beat 0 on ID 2, record r and sequence s, within 3 cycles of F1's last beat.
   ============  ===============================================================================

If F1 ends before cycle 20, F2's beat 0 waits for P + ``BeatLead`` of ID 2, which is cycle 16, so the bound of 3 cycles holds whenever F1 has at least 4 beats.

Third fire of one tick
----------------------

A third hit F3 of the same tick on the same session enters the pool at cycle 6 and gets no ID, because F2 is already covered by variants against F1. At F1's checksum beat (cycle 18) ID 2 or ID 1 is dropped, F2 becomes the one undecided frame of the session, and F3 gets two IDs as soon as two are free. ID 0 was released at 16 and the dropped one frees at ``PrepLife`` after its request, so F3's requests go at 19 and 21. F2 runs from 22 to 31, so F3 starts at 32 at the earliest, and its tags (in at 30 and 32) are due by cycle 36. Records stay contiguous because each variant's stamp names its record and the frame builder checks it against the issued copy.

Limits
======

.. table:: Parameters

   ==============  =====  ===================================================================
   Name            Value  Meaning
   ==============  =====  ===================================================================
   ``PrepIds``     4      Prepare buffers (fire IDs)
   ``BeatLead``    7      Cycles from the request to the earliest beat 0 of its frame
   ``PrepLife``    12     Cycles from a request until no result of it can still be written
   ==============  =====  ===================================================================

Fires behind a started message hold no ID, so a session stalled on a zero window never holds IDs that other sessions need. A fire that waits longer than ``FIRE_WAIT_LIMIT`` is refused and releases its IDs.
