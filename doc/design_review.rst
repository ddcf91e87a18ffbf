=============
Design review
=============

The microarchitecture was reviewed before design work by reviewers who saw only the requirements and the plan. They worked concrete cases through it (operations meeting on the same state, full queues, errors and resets in mid-operation) and recomputed its budgets. A second reading of the plan against the requirements added the cases SR-1 to SR-6. Every case below was accepted, and the plan was changed as the fix column says. The last column names the test or run that shows the fix, or says plainly that none exists yet.

.. table:: Review findings

   =====  ===================================================================================================  ========  ===================================================================================================  ==============================================
   ID     Failing case                                                                                         Severity  Fix                                                                                                  Test or run
   =====  ===================================================================================================  ========  ===================================================================================================  ==============================================
   DR-1   Two hits of one tick on one session: the second frame, built from committed state, repeats the       High      Issued and committed copies of snd_nxt, record, IP ID and counters. A follower is prepared in both   No test yet
          first frame's sequence number and order ID, or leaves a hole if the first aborts.                              variants and the leader's checksum beat picks one. Aborts rewind the issued copy.
   DR-2   Two ticks two cycles apart on two fires=1 triggers: the second tick fires a trigger that the first   High      Every hit of a tick reserves its fire at the select stage; registered reservations mask the next     No test yet
          tick's queued hits fire again, and a DISARM between them reports a false outcome.                              tick.
   DR-3   DISARM, TMPL_LOAD and re-ARM of a template: a precompute slot matched on record number alone sends   High      Slots tagged with record, session generation and template load count; TMPL_LOAD invalidates; the     No test yet
          the old tag. A template armed on an idle TLS session is never built.                                           first armed trigger builds both current records.
   DR-4   A second fire during a started 1,024-byte host message waits about 70 cycles for the record          Medium    The rebuild starts when a record is given to a frame that can no longer abort.                       No test yet
          rebuild.
   DR-5   A host message larger than cwnd or the peer window on an idle session never starts.                  High      A message also starts when nothing is unacknowledged and its first segment fits the peer window;      No test yet
                                                                                                                         segments then go as the window allows; persist probes when nothing is in flight.
   DR-6   A trigger armed under generation g fires on a new connection after 2^w reinstalls wrap the           High      Installs complete with BUSY while a live trigger holds the generation the install would reuse.       No test yet
          generation back to g.
   DR-7   A reserved fire waits behind a started message while DISARM (lost) and TMPL_LOAD rewrite its         High      Each template counts armed triggers plus unreported reserved fires; TMPL_LOAD is refused while that   No test yet
          template.                                                                                                      count is not zero.
   DR-8   A peer FIN cuts a three-segment TLS record after its first segment; the peer holds a partial         High      On FIN and host request the started message is finished first; on RST, retries and DDR error the     No test yet
          record.                                                                                                        HANDBACK reports the bytes sent and counts the record consumed.
   DR-9   A 1,448-byte resend read in two bursts starts on the first, runs dry and aborts; the retry misses    High      A segment read in several bursts starts at the first beat of its last burst (refined by SR-6).       No test yet
          220 cycles.
   DR-10  Churn at 75% fill fills the 32-entry CAM at about 59% fill, so ARM reports TABLE_FULL below the      High      One-step displacement into the other bucket, and a background CAM drain.                             No test yet
          fill the tick-to-wire target assumes.
   DR-11  A six-level minimum tree over 40 stamps needs about 3 ns a stage; reservation forwarding into the    Medium    Two stages of all-pairs comparisons in groups of at most seven; reservations registered and applied  No run yet
          compare stage is a same-cycle path.                                                                            at the first select stage of the next tick.
   DR-12  Received payload fills the event FIFO, or DDR write stalls fill the ring write FIFO, and a fire      Medium    A fire reserve in the event FIFO and one maximum fire payload reserved in the ring write FIFO.       No test yet
          then has no bound.
   SR-1   The two variants of a second fire share one GHASH correction although their patched counters         High      Each variant has its own patched fields, GHASH correction and TCP sum.                               No test yet
          differ; when the first frame aborts the second leaves with a wrong tag.
   SR-2   A trigger moved by the CAM drain just after a tick hit it keeps its old count and fires again.       High      Reservations are tracked by trigger ID and applied to moves and MODIFY as well as to ticks.          No test yet
   SR-3   A fire behind a host message blocked by the window leaves on a price 40 ms old, and queued hits       High      Refuse such a fire at once (PEER_WINDOW); the wait limit applies to every queued fire (STALE); a     No test yet
          fill the hit queue and hold ticks for every session.                                                           full session fire queue refuses hits (QUEUE_FULL).
   SR-4   The early rebuild of record r+2 overwrites record r's keystream while a 256-byte fire still reads    High      The rebuild may start early, but its writes to record r's keystream and slots wait until the frame   No test yet
          it, so the end of the frame is encrypted with the wrong keystream.                                             has read its last payload byte.
   SR-5   Keepalive fails while a started message waits for window from a dead peer; the handback waits for    High      Keepalive failure stops the session at once; FIN and host request finish a started message only      No test yet
          the message forever.                                                                                           within HANDBACK_DRAIN_LIMIT, then stop with reason DRAIN_LIMIT.
   SR-6   A 1,460-byte resend crossing a 4 KiB boundary near its end waits for its last burst and takes 271    Medium    Start at the first burst when it has at least 21 beats, otherwise at the last burst.                 No test yet
          cycles against the 220-cycle limit.
   =====  ===================================================================================================  ========  ===================================================================================================  ==============================================
