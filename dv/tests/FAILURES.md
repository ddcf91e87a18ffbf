# Top-level test failures

Each case gives the stimulus, the outcome the interface guide requires, what the design did, and the unit it most likely comes from. A case is removed when its test passes.

## A slow session's queued fires make another session's fires stale

Test `sr3_slow_session` (seed 77), phase "24 ticks of 8 hits each behind a 60,000-byte message, wait limit 300".

* Stimulus: session 40 sends a 60,000-byte HOST_SEND (not blocked by any window). `FIRE_WAIT_LIMIT` is 300. Every 100 cycles a tick hits eight fires=1 triggers of session 40, and 10 cycles later a tick hits one trigger of session 41, which has nothing else queued.
* Expected: session 40's hits are queued (at most 4 per tick) and go STALE, or are refused with QUEUE_FULL. Session 41's fires are ready at the next frame boundary, so each starts within 3 cycles of the frame on the wire (the guide, The fire path) and all 24 are FIRED.
* Seen: session 40 behaves as expected (32 STALE, 160 QUEUE_FULL, ticks accepted within 3 cycles), but only 14 of session 41's 24 fires are FIRED. The other 10 are REFUSED with STALE, the first 561 cycles after session 41's first tick, and a fired frame of session 41 started 545 cycles after its tick, far beyond one host segment on the wire.
* Unit: the session table's fire scheduling (fires of one session wait behind those of another).

## TLS HOST_SEND completes with NOT_READY

Tests `pm4_rebuild_queue` (seed 75), `pm1_resend_acked_tls` (seed 82), `pm3_message_behind_abort_tls` (seed 84), `hs_window_shrink_aes128` (seed 101), `hs_window_shrink_aes256` (seed 102), `hs_between_arm_fire` (seed 103), `tls_host_send_line_rate` (seed 104) and `tls_host_send_line_rate_fires` (seed 105): every HOST_SEND on a TLS session installed with its keys completes with NOT_READY and sends nothing, so the TLS forms of these counterexamples cannot run. The guide (HOST_SEND and RAW_SEND) sends a TLS message as one record. Unit: the session table and the TLS path of the frame builder, which are still being built.
