=============
Design review
=============

The microarchitecture was reviewed before design work by reviewers who saw only the requirements and the plan. They worked concrete cases through it (operations meeting on the same state, full queues, errors and resets in mid-operation) and recomputed its budgets. A second reading of the plan against the requirements added the cases SR-1 to SR-6. Every case below was accepted, and the plan was changed as the fix column says. The last column names the test or run that shows the fix, or says plainly that none exists yet.

.. table:: Review findings

   =====  ======================================================================  ========  ======================================================================  ===========
   ID     Failing case                                                            Severity  Fix                                                                     Test or run
   =====  ======================================================================  ========  ======================================================================  ===========
   DR-1   Two hits of one tick on one session: the second frame, built from       High      Issued and committed copies of snd_nxt, record, IP ID and counters. A   No test yet
          committed state, repeats the first frame's sequence number and order              follower is prepared in both variants and the leader's checksum beat
          ID, or leaves a hole if the first aborts.                                         picks one. Aborts rewind the issued copy.
   DR-2   Two ticks two cycles apart on two fires=1 triggers: the second tick     High      Every hit of a tick reserves its fire at the select stage; registered   No test yet
          fires a trigger that the first tick's queued hits fire again, and a               reservations mask the next tick.
          DISARM between them reports a false outcome.
   DR-3   DISARM, TMPL_LOAD and re-ARM of a template: a precompute slot matched   High      Slots tagged with record, session generation and template load count;   No test yet
          on record number alone sends the old tag. A template armed on an idle             TMPL_LOAD invalidates; the first armed trigger builds both current
          TLS session is never built.                                                       records.
   DR-4   A second fire during a started 1,024-byte host message waits about 70   Medium    The rebuild starts when a record is given to a frame that can no        No test yet
          cycles for the record rebuild.                                                    longer abort.
   DR-5   A host message larger than cwnd or the peer window on an idle session   High      A message also starts when nothing is unacknowledged and its first      No test yet
          never starts.                                                                     segment fits the peer window; segments then go as the window allows;
                                                                                            persist probes when nothing is in flight.
   DR-6   A trigger armed under generation g fires on a new connection after 2^w  High      Installs complete with BUSY while a live trigger holds the generation   No test yet
          reinstalls wrap the generation back to g.                                         the install would reuse.
   DR-7   A reserved fire waits behind a started message while DISARM (lost) and  High      Each template counts armed triggers plus unreported reserved fires;     No test yet
          TMPL_LOAD rewrite its template.                                                   TMPL_LOAD is refused while that count is not zero.
   DR-8   A peer FIN cuts a three-segment TLS record after its first segment;     High      On FIN and host request the started message is finished first; on RST,  No test yet
          the peer holds a partial record.                                                  retries and DDR error the HANDBACK reports the bytes sent and counts
                                                                                            the record consumed.
   DR-9   A 1,448-byte resend read in two bursts starts on the first, runs dry    High      A segment read in several bursts starts at the first beat of its last   No test yet
          and aborts; the retry misses 220 cycles.                                          burst (refined by SR-6).
   DR-10  Churn at 75% fill fills the 32-entry CAM at about 59% fill, so ARM      High      One-step displacement into the other bucket, and a background CAM       No test yet
          reports TABLE_FULL below the fill the tick-to-wire target assumes.                drain.
   DR-11  A six-level minimum tree over 40 stamps needs about 3 ns a stage;       Medium    Two stages of all-pairs comparisons in groups of at most seven;         No run yet
          reservation forwarding into the compare stage is a same-cycle path.               reservations registered and applied at the first select stage of the
                                                                                            next tick.
   DR-12  Received payload fills the event FIFO, or DDR write stalls fill the     Medium    A fire reserve in the event FIFO and one maximum fire payload reserved  No test yet
          ring write FIFO, and a fire then has no bound.                                    in the ring write FIFO.
   SR-1   The two variants of a second fire share one GHASH correction although   High      Each variant has its own patched fields, GHASH correction and TCP sum.  No test yet
          their patched counters differ; when the first frame aborts the second
          leaves with a wrong tag.
   SR-2   A trigger moved by the CAM drain just after a tick hit it keeps its     High      Reservations are tracked by trigger ID and applied to moves and MODIFY  No test yet
          old count and fires again.                                                        as well as to ticks.
   SR-3   A fire behind a host message blocked by the window leaves on a price    High      Refuse such a fire at once (PEER_WINDOW); the wait limit applies to     No test yet
          40 ms old, and queued hits fill the hit queue and hold ticks for every            every queued fire (STALE); a full session fire queue refuses hits
          session.                                                                          (QUEUE_FULL).
   SR-4   The early rebuild of record r+2 overwrites record r's keystream while   High      The rebuild may start early, but its writes to record r's keystream     No test yet
          a 256-byte fire still reads it, so the end of the frame is encrypted              and slots wait until the frame has read its last payload byte.
          with the wrong keystream.
   SR-5   Keepalive fails while a started message waits for window from a dead    High      Keepalive failure stops the session at once; FIN and host request       No test yet
          peer; the handback waits for the message forever.                                 finish a started message only within HANDBACK_DRAIN_LIMIT, then stop
                                                                                            with reason DRAIN_LIMIT.
   SR-6   A 1,460-byte resend crossing a 4 KiB boundary near its end waits for    Medium    Start at the first burst when it has at least 21 beats, otherwise at    No test yet
          its last burst and takes 271 cycles against the 220-cycle limit.                  the last burst.
   =====  ======================================================================  ========  ======================================================================  ===========
