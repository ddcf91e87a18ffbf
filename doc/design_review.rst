=============
Design review
=============

The microarchitecture was reviewed before design work by reviewers who saw only the requirements and the plan. They worked concrete cases through it (operations meeting on the same state, full queues, errors and resets in mid-operation) and recomputed its budgets. A second reading of the plan against the requirements added the cases SR-1 to SR-6. Every case below was accepted, and the plan was changed as the fix column says. The last column names the tests or runs that cover the case, as run by ``make test`` or ``make synth``, and says plainly where one fails or none exists yet. Failing tests are also in the known-issues list of the README.

.. table:: Review findings

   =====  ============================================================  ========  ============================================================  ========================================================
   ID     Failing case                                                  Severity  Fix                                                           Test or run
   =====  ============================================================  ========  ============================================================  ========================================================
   DR-1   Two hits of one tick on one session: the second frame, built  High      Issued and committed copies of snd_nxt, record, IP ID and     top_dr1_second_fire (plain and TLS),
          from committed state, repeats the first frame's sequence                counters. A follower is prepared in both variants and the     top_pm2_abort_follower and _tls,
          number and order ID, or leaves a hole if the first aborts.              leader's checksum beat picks one. Aborts rewind the issued    top_pm3_message_behind_abort, unit_sess,
                                                                                  copy.                                                         top_tls_second_fire_abort (second frame 3 cycles after
                                                                                                                                                the aborted one)
   DR-2   Two ticks two cycles apart on two fires=1 triggers: the       High      Every hit of a tick reserves its fire at the select stage;    top_dr2_two_ticks, top_sr2_move_sweep, unit_trig
          second tick fires a trigger that the first tick's queued                registered reservations mask the next tick.
          hits fire again, and a DISARM between them reports a false
          outcome.
   DR-3   DISARM, TMPL_LOAD and re-ARM of a template: a precompute      High      Slots tagged with record, session generation and template     top_tls_tick_to_wire fires on an idle TLS session with
          slot matched on record number alone sends the old tag. A                load count; TMPL_LOAD invalidates; the first armed trigger    no host send (records checked with Python's
          template armed on an idle TLS session is never built.                   builds both current records.                                  cryptography); unit_ghash reloads and re-arms a
                                                                                                                                                template. No top-level reload test yet.
                                                                                                                                                top_tls_arm_to_fireable finds the template fireable
                                                                                                                                                before the bound and fails only on the TLS tick to wire
   DR-4   A second fire during a started 1,024-byte host message waits  Medium    The rebuild starts when a record is given to a frame that     top_dec4_tls_fires, top_pm4_rebuild_queue
          about 70 cycles for the record rebuild.                                 can no longer abort.
   DR-5   A host message larger than cwnd or the peer window on an      High      A message also starts when nothing is unacknowledged and its  top_zero_window
          idle session never starts.                                              first segment fits the peer window; segments then go as the
                                                                                  window allows; persist probes when nothing is in flight.
   DR-6   A trigger armed under generation g fires on a new connection  High      Installs complete with BUSY while a live trigger holds the    top_dr6_generation, unit_trig
          after 2^w reinstalls wrap the generation back to g.                     generation the install would reuse.
   DR-7   A reserved fire waits behind a started message while DISARM   High      Each template counts armed triggers plus unreported reserved  top_dr7_tmpl_in_use
          (lost) and TMPL_LOAD rewrite its template.                              fires; TMPL_LOAD is refused while that count is not zero.
   DR-8   A peer FIN cuts a three-segment TLS record after its first    High      On FIN and host request the started message is finished       top_rst_fin (plain TCP), top_sr5_handback_drain;
          segment; the peer holds a partial record.                               first; on RST, retries and DDR error the HANDBACK reports     top_dec5_handback
                                                                                  the bytes sent and counts the record consumed (HS-4).
   DR-9   A 1,448-byte resend read in two bursts starts on the first,   High      A segment read in several bursts starts at the first beat of  top_dr9_multiburst (193 cycles), top_sr6_resend_1460
          runs dry and aborts; the retry misses 220 cycles.                       its last burst (refined by SR-6).                             (197 cycles)
   DR-10  Churn at 75% fill fills the 32-entry CAM at about 59% fill,   High      One-step displacement into the other bucket, and a            top_dr10_churn, unit_trig (no TABLE_FULL in 4,000
          so ARM reports TABLE_FULL below the fill the tick-to-wire               background CAM drain.                                         operations at 75% fill)
          target assumes.
   DR-11  A six-level minimum tree over 40 stamps needs about 3 ns a    Medium    Two stages of all-pairs comparisons in groups of at most      make synth: mz_trig has no failing endpoint in the
          stage; reservation forwarding into the compare stage is a               seven; reservations registered and applied at the first       fourth run (doc/synthesis.rst)
          same-cycle path.                                                        select stage of the next tick.
   DR-12  Received payload fills the event FIFO, or DDR write stalls    Medium    A fire reserve in the event FIFO and one maximum fire         top_dr12_reserves
          fill the ring write FIFO, and a fire then has no bound.                 payload reserved in the ring write FIFO.
   SR-1   The two variants of a second fire share one GHASH correction  High      Each variant has its own patched fields, GHASH correction     top_pm2_abort_follower_tls, top_dr1_second_fire
          although their patched counters differ; when the first frame            and TCP sum.
          aborts the second leaves with a wrong tag.
   SR-2   A trigger moved by the CAM drain just after a tick hit it     High      Reservations are tracked by trigger ID and applied to moves   top_sr2_move_sweep, top_dec2_moves
          keeps its old count and fires again.                                    and MODIFY as well as to ticks.
   SR-3   A fire behind a host message blocked by the window leaves on  High      Refuse such a fire at once (PEER_WINDOW); the wait limit      top_dec3_fire_wait, top_sr3_slow_session
          a price 40 ms old, and queued hits fill the hit queue and               applies to every queued fire (STALE); a full session fire
          hold ticks for every session.                                           queue refuses hits (QUEUE_FULL).
   SR-4   The early rebuild of record r+2 overwrites record r's         High      The rebuild may start early, but its writes to record r's     top_pm4_rebuild_queue, top_dec4_tls_fires
          keystream while a 256-byte fire still reads it, so the end              keystream and slots wait until the frame has read its last
          of the frame is encrypted with the wrong keystream.                     payload byte.
   SR-5   Keepalive fails while a started message waits for window      High      Keepalive failure stops the session at once; FIN and host     top_keepalive, top_sr5_handback_drain
          from a dead peer; the handback waits for the message                    request finish a started message only within
          forever.                                                                HANDBACK_DRAIN_LIMIT, then stop with reason DRAIN_LIMIT.
   SR-6   A 1,460-byte resend crossing a 4 KiB boundary near its end    Medium    Start at the first burst when it has at least 21 beats,       top_sr6_resend_1460 (197 cycles), top_dr9_multiburst
          waits for its last burst and takes 271 cycles against the               otherwise at the last burst.
          220-cycle limit.
   =====  ============================================================  ========  ============================================================  ========================================================

GHASH precompute engine
=======================

The rebuilt precompute engine of ``mz_ghash`` (doc/ghash_precompute.rst) was reviewed before its RTL by a reviewer who saw only the requirements and the plan, and who worked the targets' cases through it cycle by cycle. Each case below was checked against the plan. The fix column says what changed, or why nothing did.

.. table:: Review findings, GHASH precompute engine

   =====  ============================================================  ========  ============================================================  ========================================================
   ID     Failing case                                                  Severity  Fix                                                           Test or run
   =====  ============================================================  ========  ============================================================  ========================================================
   GP-1   An ARM during a capture build starts a read-mode context      High      Read mode starts only when the newest rebuild of the slot is  unit_ghash_load (ARM on a built session, rebuilds under
          that reads the old record's keystream from the slot being               written, tracked by the low record bits of the last clear.    fires); no directed test of an ARM during a capture
          rebuilt, and writes it as the new record.                               A clear takes a free context ahead of waiting requests.       build
   GP-2   A slot taken again while its previous rebuild is still in     High      Clears and fills carry the record number, and a context       unit_ghash (clear followed by a rebuild of the same slot);
          the cipher: the new capture context takes the old record's              takes only blocks of its own record.                          no test with two rebuilds of one slot in the cipher,
          blocks.                                                                                                                               which needs TLS host sends
   GP-3   TMPL_LOAD of an armed template is never rebuilt, and its      High      None needed: the specification refuses TMPL_LOAD while the    top_dr7_tmpl_in_use
          finish blocks the finish queue.                                         template is armed or has reserved fires. The blocking
                                                                                  finish is removed by GP-5.
   GP-4   A template part in flight is not fenced against TMPL_LOAD,    High      Parts carry the load count and are voided by an install of    unit_ghash (reload and re-arm of a template)
          DISARM and ARM, or an install, and writes an old T0.                    their session up to their write. An install voids the
                                                                                  session's powers at once.
   GP-5   One finish queue: a session waiting for its template parts    Medium    The scanner lists only templates with a valid part, so a      unit_ghash_load (16 templates, 64 sessions)
          holds up every other session's finishes.                                finish waits only for its own chain. A written part
                                                                                  requests builds of both records.
   GP-6   Fire corrections starve the chains beyond the planned         Medium    None in the lane order: corrections keep priority. The        unit_ghash_load (one fire a rebuild); no test with
          allowance.                                                              bound was recomputed from the jobs the session table          frames of the shortest TLS templates throughout
                                                                                  prepares (at most two corrections a frame, about 22 cycles
                                                                                  over a chain).
   GP-7   More than 4 patched blocks exceed the lanes and the slot      Medium    None needed: the specification limits a template to 4         unit_tmpl (TMPL_LOAD limits)
          widths.                                                                 distinct patched blocks and refuses TMPL_LOAD beyond.
   GP-8   Back-to-back fires of 16-byte templates free contexts too     Medium    A context is freed once its listed templates are written,     unit_ghash_load reports the 16-byte case; the cipher
          slowly and overload the chain request.                                  so a short build holds it only for its own steps. The         limit is listed in the README's known issues
                                                                                  cipher still rebuilds 18 blocks a record and cannot keep up
                                                                                  with a record every 15 cycles.
   GP-9   A second fire whose record was released less than about 130   Medium    Stated as a limit of the specification (a rebuild released    top_dr1_second_fire, top_dec4_tls_fires (records built
          cycles before the tick waits for its rebuild.                           shortly before the tick can delay the second fire). Not       before the tick); the limit is listed in the README's
                                                                                  fixed.                                                        known issues
   GP-10  The re-arm table finishes templates before their sums         Low       Table corrected from the measured run.                        unit_ghash_load (131 cycles)
          exist.
   GP-11  The 2-bit load count wraps, and a set and a clear of one      Low       Load count widened to 4 bits. A clear wins over a set in the  unit_ghash (reload and re-arm)
          slot bit in one cycle have no stated order.                             same cycle, and a write is checked against a load in its own
                                                                                  cycle.
   GP-12  ``ready_all`` is stale for up to 5 cycles after a release.    Low       None needed: a job on record r + 2 is prepared only after     top_pm2_abort_follower_tls, top_dr1_second_fire
                                                                                  the frame on r + 1 passes its checksum beat, at least 8
                                                                                  cycles after the release. The record compare at the
                                                                                  correction stays as a second guard.
   =====  ============================================================  ========  ============================================================  ========================================================

TLS host sends
==============

The plan for TLS host sends between ``mz_sess`` and ``mz_txb`` (doc/host_send_tls.rst) was reviewed before its integration by a reviewer who saw only the requirements, the architecture and that plan. The reviewer worked its cases segment by segment and recomputed the line-rate budget. Each case below was accepted, and the fix column says what the design does.

.. table:: Review findings, TLS host sends

   =====  ============================================================  ========  ============================================================  ========================================================
   ID     Failing case                                                  Severity  Fix                                                           Test or run
   =====  ============================================================  ========  ============================================================  ========================================================
   HS-1   1,024-byte records on 64 sessions: only one record stages     High      The host-record GHASH splits every record over 8 Horner       unit_txb_tls (staging 129 of 206 cycles, no idle
          at a time, so chains interleaved across sessions leave the              chains (block k on chain k mod 8, steps of H^8), so the       cycle), unit_ghash_hs, top_tls_host_send_line_rate
          3-stage multiplier idle two cycles in three. Staging takes              blocks of one record enter at one per cycle, and the finish   (0 idle cycles)
          about 232 to 245 cycles against 209 of wire time.                       starts right after the last block.
   HS-2   A message starts at the checksum beat of fire F1 while a      Medium    The trigger unit gives the session table the sessions with a  top_hs2_start_order (tick and TLS message start swept
          later hit of the same tick, F10, still waits in the trigger             hit from its select stage to its output register, and the     over 13 cycles around the boundary), assertions
          unit's hit queue. F10 then waits behind the whole record.               fire queue adds its own. A message start is confirmed four    a_start_confirmed and a_hit_session_named
                                                                                  cycles after it is decided and held while its session has a
                                                                                  hit on its way, so every hit of a tick taken by the decision
                                                                                  goes first. Fixed.
   HS-3   RST while segments of a record are issued but not started:    Medium    The session table marks the session stopped. The frame        unit_sess, unit_txb (drops while the frame on the wire
          they leave after the stop, and HANDBACK reports too few                 builder starts no frame of a stopped session and reports its  finishes), top_dec5_handback, assertion
          bytes. A reinstall could meet the old staged ciphertext.                unstarted jobs as aborted, so the issued numbers rewind.      a_no_start_when_stopped
                                                                                  HANDBACK waits for the drops and reports the bytes of frames
                                                                                  that ended.
   HS-4   A DDR error stops a session after its message took record r   Medium    A cut record counts as consumed only if a byte of it was      unit_sess (DDR error and RST before the first segment);
          but before any byte left. HANDBACK reports r + 1, and the               sent. Otherwise HANDBACK reports r and the send completes     no top-level test
          host's next record fails authentication at the peer.                    HANDED_BACK with 0 bytes.
   HS-5   With a small ``mss`` or a persist cut, header bytes fall in   Medium    The sealing unit places header, ciphertext and tag bytes by   unit_txb_tls (the header over two and five segments,
          later segments and the tag spans three or more segments.                their position in the record in any segment. The length       blocks across segment starts, the tag over two, three
                                                                                  block goes in with the segment that holds the last            and four segments)
                                                                                  ciphertext byte, and every tag is kept per session.
   =====  ============================================================  ========  ============================================================  ========================================================

Fire prepare buffers
====================

The change that starts a fire's patch and tag correction at its hit (doc/fire_prepare.rst) was reviewed in two steps. The cases HT-1 to HT-5 were found in a review of the architecture's hit-time start by a reviewer who saw only the requirements and the plan. The plan of the prepare buffers was then reviewed before its RTL by a reviewer who had no part in it, working the first fire, the second fire and the second fire after an aborted first cycle by cycle (HP-1 to HP-6), and read the revised plan once more (HP-7 and HP-8). Each case was accepted, and the fix column says what the design does.

.. table:: Review findings, fire prepare buffers

   =====  ============================================================  ========  ============================================================  ========================================================
   ID     Failing case                                                  Severity  Fix                                                           Test or run
   =====  ============================================================  ========  ============================================================  ========================================================
   HT-1   A hit during the first build of a template reads a stale      High      IDs are given only to a fire that goes on at once as its      top_ht1_first_build (hits 5 to 80 cycles after the ARM),
          slot, and three hits of one tick on one session get two IDs             session's next frame, whose slot the fire pool found valid.   top_ht1_three_hits (first aborted and all committing,
          for three records.                                                      A follower of one undecided frame gets one ID a variant, and  records contiguous, every record decrypts)
                                                                                  a later fire waits with no ID. Each request is checked
                                                                                  against its job's record and counters at allocation and sent
                                                                                  again on a mismatch.
   HT-2   A session with a started message and a zero window collects   High      Fires behind a started message stay in the pool with no ID,   top_ht2_stalled_session (neighbour fires in 12 cycles)
          fires that hold IDs, and holds every other session's ticks.             and those behind a blocked message are refused at once. A
                                                                                  fire is offered to the scheduler only when its IDs are free.
   HT-3   A template patching all four rows needs four template reads   Medium    The patched blocks of every template sit in a store of their  top_ht3_four_rows (12 cycles)
          at fire time.                                                           own in mz_tmpl_fix, read whole in one cycle.
   HT-4   A message start confirmed while the tick's hit of its         Medium    The trigger unit names the sessions with a hit on its way,    top_hs2_start_order (tick swept across the message
          session is in the compare stage puts the fire behind the                and a message start is confirmed four cycles after it is      start over 13 cycles), cover point c_msg_start_held
          whole record.                                                           decided and held while its session has a hit on its way       of mz_sess_chk
                                                                                  (HS-2). Fixed.
   HT-5   send_time patched at the hit is old when the fire waits       Medium    A fire that waits holds no ID and is prepared when the        top_ht5_send_time fails and is a known issue: send_time
          behind a frame or a message.                                            scheduler takes it. The scheduler takes it into the job       lies within the specification's bound, but a fire taken
                                                                                  queue as soon as the port's next frame is known, which can    into the job queue behind a host record keeps the time
                                                                                  be a whole frame before its first beat.                       of its take, up to a frame time before its first beat.
   HP-1   The plan gave two rules for releasing an ID. Under one, an    High      One rule: both IDs of a fire are released when the frame      top_ht1_three_hits, top_dec4_tls_fires,
          ID is given again while the frame that uses it still waits              builder takes its job, which copies or awaits the ID's        top_tls_tick_to_wire; assertion a_prep_owned of
          for the port, and the frame sends another fire's tag.                   results, and an ID is given again only PrepLife cycles after  mz_sess_prep_chk
                                                                                  its last request.
   HP-2   A frame that aborts before it takes its tag never releases    High      Release is at the job's take, whatever the frame then does.   top_tls_second_fire_abort, top_ht1_three_hits
          its ID, and a fire without an ID blocks the scheduler.                  A fire is offered only when its IDs are free, so no job
                                                                                  waits for one.
   HP-3   An ID given in the cycle after the hit enters the pool makes  Medium    The request is written as the hit enters the session table    top_tls_tick_to_wire and top_tls_tick_to_wire_variants
          the request one cycle late, and beat 0 misses cycle 12.                 and presented in the next cycle (P = 5).                      (12 cycles); assertion a_prep_spec_next of
                                                                                                                                                mz_sess_prep_chk
   HP-4   The variant for an abort of the frame ahead is prepared       Medium    A follower's hit is prepared as it enters on the issued       top_tls_second_fire_abort (2 cycles after the aborted
          last, so the second frame starts late after an aborted                  numbers, which are those of the abort variant. At allocation  frame)
          first.                                                                  the abort variant is requested first.
   HP-5   A third fire of one tick starts late behind an aborted        Medium    A frame that fails its verdict runs to its checksum beat      top_ht1_third_after_abort fails (12 cycles against 3)
          second frame, because the abort ends the second frame early.            while a fire of its session waits behind it. The third fire   and is a known issue
                                                                                  still needs record r + 2 for the commit outcome, whose slot
                                                                                  is rebuilt only after the first frame's checksum beat, so it
                                                                                  waits for the second frame's outcome.
   HP-7   The hold of a doomed frame was stated twice, differently. A   Medium    One rule, in the frame builder: a doomed fire runs to its     top_ht1_third_after_abort fails (12 cycles against 3)
          third fire of one tick, still in the scheduler when the                 checksum beat while a fire of its session is in the frame     and is a known issue
          second frame's verdict fails before its first beat, starts 7            builder or on the job port. A rule keyed to the whole
          cycles after that frame's only beat.                                    session was not built, because the third fire cannot be
                                                                                  taken before the second frame's outcome anyway: its commit
                                                                                  variant needs record r + 2, whose slot is rebuilt only after
                                                                                  the first frame's checksum beat.
   HP-8   If the payload stream read an ID's field values while it      Low       The payload request copies the ID's field values into the     unit_tmpl, unit_tmpl_rinit; assertion a_prep_entry_busy
          streams, an ID given again after its release would change a             stream slot as soon as they are in, one or two cycles after   of mz_tmpl_chk
          frame's fields in flight.                                               the take. A released ID also waits 6 cycles, so that the
                                                                                  payload facts of its last request reach the frame before a
                                                                                  new request can replace them.
   HP-6   A reset that clears a free list leaves no free ID.            Low       Reset marks every ID free and clears every round, request     unit_sess_rinit; no top-level fire right after a reset
                                                                                  and drain count.
   =====  ============================================================  ========  ============================================================  ========================================================


Session unit register boundaries
================================

The register-boundary plan of the session unit (doc/sess_pipeline.rst) was reviewed before its RTL by one reviewer who had no part in it and saw only the requirements, the architecture, the interface guide, the earlier findings above and the plan. The reviewer worked these cases through the plan cycle by cycle from the tick's last beat, with the plan's own cycle tables:

* One hit on an idle plain session and on an idle TLS session
* Two hits of one tick on one TLS session, with the first committing and with the first aborting at its checksum beat
* Three hits of one tick on one TLS session, with the second aborted and with the second committing
* A message start decided in the same cycle as a tick's hit of its session, and a start confirmed in a cycle in which its first segment is not taken, against a hit of a later tick
* A hit refused by the rate limit, the kill switch and the peer window, followed 4 cycles later by a tick on another session
* A tick with more hits than the fire pool holds
* A fire behind a 1,024-byte host record
* A reset, a handback and a stopped session in mid-operation against the new registers (stale eligibility, the one-hot correction, an ID released in the cycle another is asked for, credits at a reset)

The refused hits, the full pool, the credits at a reset and the ID released in the cycle of another give showed no fault. The one engine reset sets the trigger unit's credit count to 4 and empties the hit buffer in the same cycle. A refused hit sent in cycle 3 leaves the buffer in 4 and its credit is back in 6, so a tick 4 cycles later finds three credits or more. A give reads the free count registered before a release, so a released ID can only be given late, never twice. The plan was then changed for each finding as its fix column says, and the last column says what of it is built and what the named tests show.

On the first fire the plan adds one register, the job register of stage B, and wins its cycle back by taking the hit from the trigger unit's output register in cycle 3. The prepare request is given in 3 and taken in 5, as before, so beat 0 stays at cycle 10 on a plain session and 12 on a TLS session, with no cycle to spare. The credits, the registered vectors, the registered counts and the later release cost no cycle on an idle port. The plan gives no figure for the hit take, whose 512-to-1 select of slot bits it names as the first path to read in the unit run. A TLS hit that misses the take reaches beat 0 in cycle 15 (see SP-3), so that path carries the whole budget.

.. table:: Review findings, session unit register boundaries

   =====  ============================================================  ========  ============================================================  ========================================================
   ID     Failing case                                                  Severity  Fix                                                           Test or run
   =====  ============================================================  ========  ============================================================  ========================================================
   SP-1   Two hits of one tick on idle plain session X leave the        High      The hit take and an entry's ready bits also require that no   Built in mz_sess_fire: an entry is ready only as the
          trigger unit in cycles 3 and 4. Stage A's buffer is full in             older hit of the session waits in the hit buffer or the       oldest of its session, and the hit is taken at once only
          3, so H1 goes to the hit buffer (4) and the pool (5), and               pool. The buffer and the pool register a per-session vector   with no entry of its session in the pool.
          its ready bits are set only in 6. In 4 stage A has room, no             of waiting hits that leaves out a hit taken last cycle (so    top_sp1_same_session_order, top_second_fire,
          pool entry is ready and X is not masked, so the hit take                the second fire of the plan's table is not delayed), and an   top_dr1_second_fire and top_fire_order pass.
          puts H2 into stage A as X's only frame. H2 leaves first on              entry is ready only as the oldest entry of its session.
          sequence s and H1 follows, against arming order. The same
          happens when H1 waits in the pool for its template's slot
          and H2's slot is current, and the pool's per-entry ready
          bits let a younger entry of a session go before an older
          one.
   SP-2   A message of session X is decided in cycle d and confirmed    High      Mask the two cycles for every change of a fact that the       Built for the fire vector in mz_sess_sched and
          in d + 4, where it takes its sequence and record numbers. In            vectors read, not only for the scheduler's own take. The      mz_sess_ctl, with the bound check a_fire_go_current in
          d + 4 the scheduler picks a resend of another session, so               confirmation of a start, the apply of a handback or stop, an  mz_sess_chk. top_sp2_stale_vector fails (known issue):
          the message's first segment is not taken and X is not                   install and an abort's rewind each register the one-hot       with another session's resend taken at the confirmation,
          masked. The fire vector read in d + 5 was formed in d + 4               session with the change, and the scheduler masks the          a tick 12 or 13 cycles after the HOST_SEND fires ahead
          with msg_started still clear. The hit of a tick whose last              register input and the read vector with it as it does with    of the message. top_hs2_start_order and
          beat came in d + 2 arrives in d + 5 and is hit-taken,                   its take.                                                     top_dec5_handback pass.
          although it must wait behind the whole message. It is
          allocated after the message's record, takes record r + 1 and
          leaves ahead of the first segment, so records no longer
          commit in order. A handback applied in h + 1 leaves the
          session's fire bit set in h + 1 and h + 2 in the same way.
   SP-3   Session Y has a started host message that waits for ring      High      The take waits only for an offered entry, whose ready bit     In the RTL an entry's ready bit already holds its
          space between segments, so the port is idle, and a fire of Y            and session fire bit are both set. Select the eight entries'  session's fire bit. top_sp3_tick_beside_held_fire
          waits behind it in the pool with fire_ready_single set                  fire bits from the registered vector beside the slot lookup,  measures 12 cycles on TLS and 10 on plain (limit 12) and
          because its slot is current. A tick hits idle TLS session X.            so the test adds no depth to the take's longest path.         fails on a refusal reason (known issue: PEER_WINDOW
          The hit take requires that no pool entry is ready, and Y's                                                                            where the model gives RING).
          entry is ready though not offered. X's hit therefore goes to
          the hit buffer (4), the pool (5) and the pick (6), the take-
          time give writes its request in 7 (P = 8), and the frame
          builder takes the job in 11. Beat 0 comes in cycle 15 (13 on
          a plain session) against 12.
   SP-4   Three hits of one tick on TLS session A as in the plan's      Medium    A request behind an alt_only job does not wait for that job.  port_free_in is a register of the frame builder, not
          third-fire table, with F2 committing. F3's alt_only job is              It is presented on port_free_in, which counts the lead sent   yet read. top_sp4_alt_only_neighbour passes with a
          taken in 21 and withdrawn in 30, the cycle after the                    whole and the alt_only job withdrawn. If the lead aborts and  port gap of 1 cycle (limit 3).
          registered pass of F2's checksum beat (28). A tick whose                the alt_only job is taken, every request behind it is sent
          last beat comes in 20 hits idle TLS session B, whose job is             again under the next round of its ID, as after a MAC hold.
          taken behind F3's. B's request waits until the frame builder
          has taken every job ahead of its own, so it is presented
          only after the withdrawal, P is 31 or later and beat 0 comes
          in 38 or later. F2's last beat is in 31, and B's tick came
          12 cycles before 32, so B must start in 32. The port idles
          for 6 cycles.
   SP-5   A fire waits behind a 1,024-byte host record as in the        Medium    No request rule meets 12 cycles here, because the request     Open. The specification's bound and the limit of
          plan's table, with the testbench MAC paced at 25 Gb/s, which            must lead beat 0 by 7 cycles and the MAC's holds in those     top_ht5_send_time are unchanged, and that test fails
          holds tready in about one cycle of three. port_free_in                  cycles are not known when it is sent. State the bound with    (known issue).
          counts beats, so the last 7 beats before the port frees take            the holds in the interface guide as the plan proposes,
          about 10 cycles, and the time field is 13 to 14 cycles old              derive the test's limit from it beside the check (12 plus
          at beat 0 against the 12 cycles that top_ht5_send_time                  the holds that the testbench counts in the last 7 beats),
          checks. The plan leaves that test's outcome open. Each hold             and give the figure measured with the paced MAC. Recompute
          while the count is 9 or 8 also sends the request again,                 the correction load with the re-requests.
          about once a request, so a follower's pair can bring four
          tag corrections a frame against the two that the GHASH
          engine's load bound (GP-6) assumes.
   SP-6   In the third-fire table F3's abort variant ID is given at     Low       Correct the table to 30 and 31 and say that the busy case     Plan table corrected to 30 or 31. top_sp6_third_busy
          the take in 21. As in the first-fire table, where the ID                has no margin. Any further cycle on this path (a later pool   passes (1 cycle, limit 3). top_ht1_third_after_abort
          given in 3 is taken by the template unit in 5, its request              bit or take) misses the figure.                               fails (known issue, 13 cycles against 3).
          is registered in 22 and taken at P = 23, or 24 with the
          request port busy, not at 22 or 23. F3's beat 0 then comes
          in 30 or 31, two or three cycles after F2's last beat (28).
          The busy case meets the 3-cycle figure with no cycle to
          spare, and the tag (P + 11) arrives exactly at beat 4.
   =====  ============================================================  ========  ============================================================  ========================================================
