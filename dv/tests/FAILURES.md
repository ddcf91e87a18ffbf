# Top-level test failures

Each case gives the stimulus, the outcome the interface guide requires, what the design did, and the unit it most likely comes from. A case is removed when its test passes.

## RAW_SEND longer than 1,518 bytes is sent

Test `host_send` (seed 41), phase "raw frames".

* Stimulus: RAW_SEND of a 1,519-byte frame placed in the host transmit buffer.
* Expected: the guide (HOST_SEND and RAW_SEND) limits a raw frame to 14 to 1,518 bytes, so the command completes with BAD_LENGTH (0x02) and nothing is sent.
* Seen: DONE with status OK (0x00), and the 1,519-byte frame leaves on `m_axis_tx`. RAW_SEND of 13 bytes is rejected correctly.
* Unit: the session table, which executes RAW_SEND (length check of the command).

## ARM completion carries the arming stamp in the wrong bits

Test `ring_wrap_race` (seed 56), while arming one trigger for each of five sessions. The same mismatch appears in `fire_basic` and the other tests that arm triggers.

* Stimulus: ARM of triggers 57 to 61 on an otherwise empty table, stamps 1 to 5.
* Expected: the guide (ARM and MODIFY) puts the place in detail bits [15:0] and the arming stamp in bits [47:24], for example detail 0x0000000001000584 for stamp 1.
* Seen: detail 0x0000000000010584, so the stamp sits in bits [39:16].
* Unit: the trigger table, which executes ARM and forms its DONE detail.

The transport checks of `ring_wrap_race` itself pass: every resend across the ring wrap is byte-identical, each session is resent exactly once, the fires commit, and tshark flags only the induced retransmissions. The test fails only on these completions.

## TCP timestamp clock at TS_SHIFT 40

Test `fast_retransmit` (seed 43), messages 2 and 3.

* Stimulus: TS_SHIFT written with 45, which the guide (Registers) says acts as 40, then host sends on a session with timestamps.
* Expected: TSval is (PTP nanoseconds >> 40) + `ts_offset`, which stays at 0x0017979c for the whole run.
* Seen: TSval 0x001799b1 on the first frame after the change, then 6 more on every frame about 400 cycles later (0x001799b7, 0x001799bd, ...), so every data frame of the two messages differs in TSval and the TCP checksum.
* The same happens when 40 is written directly. Runs with TS_SHIFT 12, 20, 32, 33, 36, 38 and 39 match the model, so only the largest unit is wrong.
* Unit: the TCP timestamp clock in the session table.

## New frame reuses ring space under an outstanding resend read

Test `pm1_resend_acked` (seed 72), phase "segment acknowledged while its resend read is out, read latency 1500". This is the second case of the protocol models' counterexample "Resend reads ring space that a newer frame took".

* Stimulus: plain session 39 with a 4 KiB ring, `TIMER_TICK` 100 cycles, `RTO_INIT` 20 ticks. A 200-byte fire at 0x412b1388 is left unacknowledged; the retransmission timeout reads it back from DDR, and that read is answered after 1,500 cycles. One cycle after the read is issued, the peer acknowledges the segment and four 1,200-byte HOST_SENDs are queued at once.
* Expected: the guide (Retransmission) says a resend sends the segment byte for byte as first sent. The ring lines of the read stay allocated until its data returns, so the fourth message, which ends 4,800 bytes past the segment, waits for the read, and no DDR write lands on the read's lines before its last beat. A resend, if sent, carries the original bytes.
* Seen: all four messages complete before the read returns; the write to 0x0002800260 (the segment's ring lines) is issued in cycle 18087 while the read is still outstanding. The resend of 0x412b1388 then leaves with the new message's bytes and a bad TCP checksum.
* The same test with a read latency of 160 cycles, and the first case (ACK before the read is issued, write response held), pass.
* Unit: the session table's ring check and the DDR ring manager (ring space measured from snd_una instead of the older of snd_una and the first byte of an outstanding resend read).

## HANDBACK reports partial_bytes 0 for a cut message

Test `sr5_handback_drain` (seed 78), phases "FIN while the window holds a started message", "SESS_HANDBACK while the window holds a started message" and "keepalive failure while the window holds a started message".

* Stimulus: plain session with `mss` 500 and peer window 500. A 1,400-byte HOST_SEND starts, its first 500-byte segment is acknowledged with a zero window, and then (a) the peer sends FIN, (b) SESS_HANDBACK is issued, each with `HANDBACK_DRAIN_LIMIT` 40 timer ticks, or (c) keepalive probes go unanswered (`KEEPALIVE_IDLE` 30, `KEEPALIVE_INTVL` 20, `KEEPALIVE_PROBES` 2, drain limit 100,000).
* Expected: the guide (Handback) says the session stops as for RST and HANDBACK reports in `partial_bytes` the bytes of the started message already sent, so 500, with reason DRAIN_LIMIT in (a) and (b) and KEEPALIVE in (c).
* Seen: the reasons, the timing (the drain limit to the cycle, keepalive within its interval) and `snd_nxt` (message start + 500) are right, but `partial_bytes` is 0 in all three.
* Unit: the session table, which forms the HANDBACK event.

## A slow session's queued fires make another session's fires stale

Test `sr3_slow_session` (seed 77), phase "24 ticks of 8 hits each behind a 60,000-byte message, wait limit 300".

* Stimulus: session 40 sends a 60,000-byte HOST_SEND (not blocked by any window). `FIRE_WAIT_LIMIT` is 300. Every 100 cycles a tick hits eight fires=1 triggers of session 40, and 10 cycles later a tick hits one trigger of session 41, which has nothing else queued.
* Expected: session 40's hits are queued (at most 4 per tick) and go STALE, or are refused with QUEUE_FULL. Session 41's fires are ready at the next frame boundary, so each starts within 3 cycles of the frame on the wire (the guide, The fire path) and all 24 are FIRED.
* Seen: session 40 behaves as expected (32 STALE, 160 QUEUE_FULL, ticks accepted within 3 cycles), but only 14 of session 41's 24 fires are FIRED. The other 10 are REFUSED with STALE, the first 561 cycles after session 41's first tick, and a fired frame of session 41 started 545 cycles after its tick, far beyond one host segment on the wire.
* Unit: the session table's fire scheduling (fires of one session wait behind those of another).

## TLS HOST_SEND completes with NOT_READY

Tests `pm4_rebuild_queue` (seed 75), `pm1_resend_acked_tls` (seed 82), `pm3_message_behind_abort_tls` (seed 84): every HOST_SEND on a TLS session installed with its keys completes with NOT_READY and sends nothing, so the TLS forms of these counterexamples cannot run. The guide (HOST_SEND and RAW_SEND) sends a TLS message as one record. Unit: the session table and the TLS path of the frame builder, which are still being built.
