# Top-level test failures

Each case gives the stimulus, the outcome the interface guide requires, what the design did, and the unit it most likely comes from. A case is removed when its test passes.

## TLS tick to wire

Tests `tls_tick_to_wire` (seed 27), `tls_tick_to_wire_variants` (seed 88) and `tls_arm_to_fireable` (seed 90).

* Stimulus: a tick that hits one trigger with spec=header on an idle TLS session, table 75% full, AES-128 and AES-256, with and without 802.1Q and timestamps.
* Expected: beat 0 of the frame within 12 cycles of the tick's last beat (the guide, The fire path).
* Seen: 15 cycles on every variant. A plain session's fire takes 10.
* Unit: the template request and GHASH correction start when the frame builder takes the job (session table, template unit and frame builder).

## Hits refused with QUEUE_FULL on idle sessions

Test `full_tick` (seed 97).

* Stimulus: one tick hits 40 triggers of two idle sessions.
* Expected: every hit waits in the hit queue for the port, and QUEUE_FULL is given only to a fire that must join a session's fire queue while fires held behind a started message fill it (the guide, Refusals).
* Seen: 8 hits are REFUSED with QUEUE_FULL.
* Unit: the session table's fire pool refuses a hit when it is full.

## Idle cycles before fires during TLS host sends

Test `tls_host_send_line_rate_fires` (seed 105).

* Stimulus: 1,024-byte HOST_SENDs on 64 TLS sessions at the 25 Gb/s MAC rate, with 118 fires on sessions that have no send open.
* Expected: no idle cycle caused by the engine while host records wait.
* Seen: 170 idle cycles, one or two just before each fire frame.
* Unit: the frame builder starts a fire one or two cycles after the frame ahead, while a staged host segment waits behind it.

## Resend loop after a timeout

Test `random_net` (seed 221).

* Stimulus: random traffic with network faults. Session 3 is plain TCP with a ``cwnd_floor`` of 2 and carries host sends only. The peer drops the last segment of a message (seq 0xe48a39db, 506 bytes), the next message's first segment (616 bytes) arrives, and the peer answers it with a duplicate ACK for 0xe48a39db. The segment is resent after the timeout and the peer acknowledges everything up to 0xe48a3e3d in cycle 30892.
* Expected: snd_una moves to 0xe48a3e3d, which is the recovery point, recovery ends and nothing of the segment is resent (the guide, Retransmission and Timers and congestion control).
* Seen: the segment at 0xe48a39db is resent about 10 cycles after every ACK of the peer, 351 times until the end of the run at cycle 84669, while later messages of the session go out and are acknowledged up to 0xe48a5770. The resends are byte for byte the first copy.
* Unit: acknowledgment handling in the session table or the retransmission unit after a timeout.

## Specification questions

The reference model needs these points, which the interface guide leaves open. Each gives the reading the model takes.

* Dispatch of a HOST_SEND. The guide orders fires against a message by the time the message starts, which follows its dispatch, and no port shows the dispatch. The model keeps a written message queued and lets the wire decide: a frame of the session that carries the message's first bytes at snd_nxt starts it, and any other frame, REFUSED or FIRED event settles the oldest fire that hit after the write. A message that the wire shows started must meet the start rule with the model's state at that point.
* Initial ssthresh. The guide gives the initial cwnd (ten segments) but no initial ssthresh. The model takes it as unbounded, as RFC 5681 allows, so slow start runs until the first loss.
* Byte counting. The model grows cwnd in slow start by min(acknowledged bytes, mss) per ACK, and in congestion avoidance by mss once for every cwnd bytes acknowledged (RFC 5681, without the larger limit of RFC 3465).
* Timeout and recovery. After a timeout the guide sets cwnd to one segment and resends behind later ACKs up to the recovery point. The model grows cwnd by slow start after a timeout and applies the partial-ACK deflation only to fast recovery.
* Flight size. The model takes the flight of the ssthresh rule as snd_nxt - snd_una, where snd_nxt includes every byte of a started message, as in the window check of a fire.
* Duplicate ACK. "Does not change the window" is read as the same unscaled window field as the segment before.
