# Questions on the interface specification

The reference model and the top-level tests are written from the interface guide alone. Where the guide leaves a point open, the model takes the reading given here, and the tests avoid depending on it where they can. Each entry names the section of the guide.

## SESS_INSTALL


## TMPL_LOAD

4. SUM8 range. The range `[arg, offset)` always ends at its own offset, so the rule "does not end at or before its own offset" can never fail. The model rejects only an empty range (`arg >= offset`). Is another limit meant, such as a range that covers another SUM8 field?

## Triggers

5. Background drain. When a bucket way frees, which CAM entry moves first, and into which bank and way? The model moves the lowest CAM entry that has a free way in either of its buckets, into the bucket with fewer used ways (bank 0 on a tie), lowest free way first, at once. Because the drain runs in free update slots, the model compares the place in the ARM completion only while the CAM is empty.
6. Rate refill phase. "Gains one fire every `rate_period` timer ticks" does not say where the period starts. The model starts it at the install. The rate test keeps its hits far from any refill edge.
7. Fire queue without a started message. Can more than four hits of one tick on one session be refused with QUEUE_FULL when nothing blocks the session, or does the queue always drain fast enough? The model refuses only when a test tells it that a started message holds the queue.
8. DISARM of a re-armed ID. An ID whose last fire is reserved may be armed again before that fire is reported. Which incarnation does a DISARM then report, and which count goes into detail bits [15:8]?
9. DISARM detail while fires are outstanding. The completion may run before or after the outstanding fires are reported, so the model does not predict the outcome or count then, and the tests check the rule instead (WON means no fire follows).

## The fire path

10. Window check behind a started message. The model takes `snd_nxt` as including every byte of a started message, because its sequence numbers are assigned at its start.
11. FIRED time. The model compares `time_first_beat` with the value of `ptp_time` sampled at the clock edge that accepted the first beat. A design that registers `ptp_time` first would report the previous cycle's value. Please state which edge is meant.
12. TSval. The guide does not say in which cycle the timestamp clock is read for a frame. The model accepts any value between the cycle its job could start and the frame's first beat.

## Receive path

13. ACK field of an RST. The model hands the session back without applying the acknowledgment number of the RST segment. The tests send RST only when everything is acknowledged or the value does not matter.
14. Immediate duplicate ACK. "Sent at once" gives no cycle bound. The test `rx_delivery` allows 200 cycles from the last beat of the out-of-order segment and prints the figure.
15. Event room for received data. The size of the fire reserve of the event FIFO is not stated, so a test cannot tell which payload is the first one dropped. The test `rx_delivery` stops the event reader, sends 1,400-byte segments one at a time and learns from `RX_NO_ROOM` which one was dropped.
16. `RX_FRAMES`. Does "frames received" include frames dropped for a checksum error or `tuser`? The design counts them. The test accepts either count.

## Handback

17. Completion of a cut message. For RST, RETRIES, KEEPALIVE, DDR_ERROR and DRAIN_LIMIT, the started message is cut. The model expects its HOST_SEND to complete with HANDED_BACK. What does the detail field carry then, the bytes sent or 0?
18. `snd_nxt` in HANDBACK after a cut message. The model reports the sequence number after the last byte that left, that is the message start plus `partial_bytes`.

## Limits

19. Fire larger than `mss`. A TLS fire of a 256-byte body carries 278 bytes of TCP payload. What happens when the session's `mss` is smaller than a fire's payload? The tests keep `mss` at 300 bytes or more on sessions that fire.

## Timers

22. RTO_INIT bounds. Is `RTO_INIT` itself bounded by `RTO_MIN` and `RTO_MAX`? The tests keep it between them.
23. Persist start. Does the first persist interval start when the window closes with nothing in flight, or when data is waiting for the window? The test `zero_window` checks only that the first probe comes within `PERSIST` of the send and that later intervals double up to `RTO_MAX`.

## Host sends and raw frames

