======================================
TLS host segments in the frame builder
======================================

A host message on a TLS session goes on the wire as one TLS 1.3 record, cut into segments of at most ``mss`` bytes. The session table issues each segment as its own ``JOB_HOST_SEG`` job, in record order, with the message's host-buffer offset, the segment's offset in the record (``rec_off``) and the message length (``rec_len``). The frame builder seals every segment on its own, from the host buffer and fresh keystream, so it keeps no cipher state between segments. The only state kept per session is the record's tag, for a segment that carries tag bytes but no ciphertext. This guide is for you if you change the sealing unit, the staging buffer or the units that feed them.

Sealing a segment
=================

``mz_txb_seal`` turns the segment into the record bytes it covers, in 16-byte words that start at a ciphertext block boundary. ``mz_txb_stage`` realigns these words to the segment's first byte, sums them for the TCP checksum and writes them into its double buffer, as it does with the host-buffer words of a plain segment. The frame can start once the sum is known, so the checksum is in the header from the first beat.

Word k of a segment holds record bytes from ``16 * k - 11`` on, counted from the record's first header byte. Word 0 therefore carries the 5 header bytes in its top lanes, and word k + 1 holds ciphertext block k (counter k + 2). A segment takes these steps:

.. table:: Work of one segment

   ===============================  ============================================================================
   Step                             Done when
   ===============================  ============================================================================
   Header word and AAD block        The segment starts inside the header. The AAD block goes to GHASH only when
                                    ``rec_off`` is 0.
   Keystream job for E_K(J0)        The ciphertext ends in the segment (counter 1, one block).
   Keystream job for the blocks     The segment holds ciphertext. It starts at the block that holds the
                                    segment's first ciphertext byte, so a block cut by the segment start is read
                                    and encrypted again.
   Plaintext reads                  One host-buffer word a block, plus one when the message does not start on a
                                    word boundary. The byte after the message becomes the content type 0x17, and
                                    the bytes after it become zeros.
   GHASH of each ciphertext block   The block ends in the segment: once, zero-padded after the content type.
   Length block with E_K(J0)        The ciphertext ends in the segment. The unit then waits for the tag and
                                    keeps it for the session.
   Tag words                        The segment holds tag bytes. The tag comes from the GHASH unit, or from the
                                    session's kept tag when the ciphertext ended in an earlier segment.
   ===============================  ============================================================================

The last ciphertext block and the first tag bytes can share a word. That word is formed when the block is encrypted and held until the tag is known. The tag can be split over several segments, and the header too when ``mss`` is small. The first tag bytes then leave with the end of the ciphertext, and every later segment of the session reads its tag bytes from the kept tag.

Only one segment is sealed at a time, in staging order. A segment that finishes a record holds the sealing unit until its tag has arrived, even when it carries no tag byte, so that the kept tag is written before any later segment of the session reads it.

Dropped jobs
============

When a session stops at once (RST, the retry limit, a keepalive failure, a DDR error or the drain limit), the session table sets the session's bit of ``job.stop``. From the next cycle on, the frame builder starts no frame of that session. Its jobs that have not started are dropped at the head of the slot queue, in order and without a beat, and each one is reported on the frame result port as an aborted frame, so that the session table rewinds its issued numbers to the committed ones. A job that the session table hands over after the stop is taken and dropped the same way.

A host segment is dropped only once it has been staged, because the staging buffer releases segments in order. A sealing request in progress therefore finishes, and the staged words are then read out of the buffer at one beat a cycle, with no ring copy. Note that a TLS segment begun just before the stop still waits for its keystream and, at the end of a record, for its tag. The first segment of a 200-byte ``mss`` took about 60 cycles after the stop in ``top_stop_queued_segments``, more than the ceil(``mss`` / 8) cycles that the interface guide allows for it, so HANDBACK came up to 11 cycles after the guide's bound. A resend waits for its read to start, so that the ring manager sees the read end, and a speculative fire waits for its verdict, which could otherwise arrive after the drop and be taken for the next job with the same ID. Control segments and other fires are dropped at once. The session table sends HANDBACK only after the last drop has been reported, so a session that is installed again never meets staged ciphertext of the old one.

A fire whose wait passes ``FIRE_WAIT_LIMIT`` before its frame starts is dropped at the head of the slot queue in the same way, also on a live session and while ``CTRL.enable`` is 0. Each slot counts the wait on from the age that the job carries, and marks the fire late one cycle ahead, as the fire pool does, so the frame never starts once the fire is late. A speculative fire still waits for its verdict. The frame result marks the drop as stale (``frame_done.stale``), and the session table reports the hit REFUSED with reason STALE and gives back its numbers as for any dropped fire.

A drop changes the head slot in the same cycle in which a job can be taken into the other slot, which the drop before it may have just freed. The head then moves once for the drop and the tail once for the take. A fire of another session that is taken in that cycle becomes the next head by the drop alone, so it does not also swap ahead of the dropped job. The frame builder's checker asserts the queue of the two slots: with no live job the head and the tail name the same slot, a single live job is the head, and jobs leave in the order taken, except a fire that went ahead of a host segment or raw frame of another session that had not started.

Line rate
=========

The staging of the next segment must end within the wire time of the frame on the wire. A 1,024-byte message is a 1,046-byte record, which with its headers is about 206 cycles at 25 Gb/s. The sealing unit issues one block a cycle while the keystream and the plaintext keep up, and reads up to 4 blocks of plaintext ahead. In the unit test, whose cipher model answers after 32 cycles and whose GHASH model after 18, the staging takes 129 cycles. They are 3 cycles of setup, the cipher latency, 65 ciphertext blocks, the length block and the tag, then the tag words and the final sum. Keystream rebuilds share the cipher pipeline with these jobs and can add up to 18 cycles.

The GHASH unit keeps eight interleaved Horner chains per session, so it takes a block every cycle whatever the order of sessions. Finishing a record takes the 8 final products on its one multiplier lane and the cycle before the tag. Blocks of other records are taken again while the final products return, but a further last block waits for the tag.

Timing
======

The setup of a segment takes two registered steps before the blocks start. Plaintext from the host buffer is realigned as it arrives, and the host buffer data of a plain segment is registered before its realignment. In the last run of ``make synth TOP=mz_txb NPROC=2`` the unit meets the clock with 25.2 ps to spare, and its worst path is the ready of ``hs_tag`` into the sealing unit's output register (``doc/synthesis.rst``, Frame builder runs).

Tests
=====

.. table:: Tests of TLS host segments

   ==========================  ======================================================================================
   Test                        What it checks
   ==========================  ======================================================================================
   unit_txb_tls                Frames, payload sums and ring copies of 132 records sealed by AESGCM
                               (``dv/unit/txb/gen_tls_vectors.py``): single segments of every tail length, records
                               in two to four segments with blocks, the header and the tag cut by segment starts,
                               interleaved sessions, both key sizes, and 1,024-byte messages on 64 sessions on a
                               port paced at 25 Gb/s. The cipher and GHASH units are models that check every
                               keystream job and GHASH block against the record.
   unit_txb                    Among its steps, a session stopped with a staged plain segment, a control
                               segment, a fire and a 1,460-byte segment waiting: all four are dropped without
                               a beat while the frame on the wire finishes, and the session's next segment
                               leaves whole. ``unit_txb_tls`` stops a session while the first segment of a
                               record is sealed, then sends the whole record again.
   top_stop_queued_segments    A RST while the session's message waits in the session unit and the frame
                               builder, with the first segment on a held port, being staged or on its way:
                               the HANDBACK against the interface guide's bound, no frame offered after the
                               stop has reached the frame builder, and the bytes and numbers of the cut
                               message.
   unit_sess                   Stops at once with segments waiting in the output stages, before the first
                               segment of a record, on plain TCP and with the last segment on the wire:
                               completions, ``partial_bytes``, ``snd_nxt``, the record number and the time of
                               HANDBACK against the interface guide.
   unit_ghash_hs               Tags of ``mz_ghash_hs`` on the shared multiplier lanes against AESGCM, with fire
                               corrections taking lanes, and its block rate on eight sessions at once.
   unit_aes_host               The keystream jobs of segmented messages on eight sessions of both key sizes, with
                               record rebuilds alongside, against the AES of Python's cryptography package.
   ==========================  ======================================================================================

.. table:: Figures measured by ``make test``

   ===========================================  ============  ===========  ===================
   Figure                                       Limit         Measured     Test
   ===========================================  ============  ===========  ===================
   Idle port cycles between 1,024-byte records  0 cycles      0 cycles     unit_txb_tls
   Staging of a 1,024-byte message              206 cycles    129 cycles   unit_txb_tls
   Blocks refused outside a record's finish     0 cycles      0 cycles     unit_ghash_hs
   Finish of a record                           10 cycles     8 to 9       unit_ghash_hs
   ===========================================  ============  ===========  ===================
