# Top-level test failures

Each case gives the stimulus, the outcome the interface guide requires, what the design did, and the unit it most likely comes from. A case is removed when its test passes.

## Third fire of a tick after an aborted second

Test `ht1_third_after_abort` (seed 124).

* Stimulus: three hits of one tick on one idle TLS session, where the second frame fails its peer-window check with spec=header and is aborted.
* Expected: the third frame starts within 3 cycles of the aborted second frame's last beat (the guide, The fire path).
* Seen: 12 cycles.
* Unit: session table. The third fire's variant for a committed second frame needs record r + 2, whose slot is rebuilt only after the first frame's checksum beat, so the fire is taken only once the second frame has aborted.

## Fires of a short TLS template at the line time

Test `tls_short_stream` (seed 95).

* Stimulus: ticks 21 cycles apart, the line time of the frame, each hitting a trigger of a 16-byte TLS template on one session.
* Expected: one fire every 21 cycles and no refusal.
* Seen: one fire every 36 cycles, and 5 of 23 are refused with QUEUE_FULL.
* Unit: not isolated. The cipher unit rebuilds 18 keystream blocks for every record whatever the length of the armed templates, and the share of that rebuild against the fire preparation was not measured.

## Specification questions

The reference model needs these points, which the interface guide leaves open. Each gives the reading the model takes.

* Dispatch of a HOST_SEND. The guide orders fires against a message by the time the message starts, which follows its dispatch, and no port shows the dispatch. The model keeps a written message queued and lets the wire decide: a frame of the session that carries the message's first bytes at snd_nxt starts it, and any other frame, REFUSED or FIRED event settles the oldest fire that hit after the write. A message that the wire shows started must meet the start rule with the model's state at that point.
* Initial ssthresh. The guide gives the initial cwnd (ten segments) but no initial ssthresh. The model takes it as unbounded, as RFC 5681 allows, so slow start runs until the first loss.
* Byte counting. The model grows cwnd in slow start by min(acknowledged bytes, mss) per ACK, and in congestion avoidance by mss once for every cwnd bytes acknowledged (RFC 5681, without the larger limit of RFC 3465).
* Timeout and recovery. After a timeout the guide sets cwnd to one segment and resends behind later ACKs up to the recovery point. The model grows cwnd by slow start after a timeout and applies the partial-ACK deflation only to fast recovery.
* Flight size. The model takes the flight of the ssthresh rule as snd_nxt - snd_una, where snd_nxt includes every byte of a started message, as in the window check of a fire.
* Duplicate ACK. "Does not change the window" is read as the same unscaled window field as the segment before.
* Descriptors in use. The guide keeps three of a session's 32 descriptors for frames issued and not yet committed, and lets a fire pass while at most 29 are in use. The model counts only committed, unacknowledged segments as in use, so a frame issued ahead of the fire and not yet committed is one of the three kept.
* Descriptor release. The guide gives when a tick sees the first descriptor an ACK frees (8 cycles after the ACK's last beat) and each further one (5 cycles apart). The model allows DESC only where a state within those bounds fails the check, and FIRED where one passes it.
