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
* Expected: a fire whose tick's last beat is accepted at least 12 cycles before the cycle after the last beat of the frame ahead starts in that cycle, and no other idle cycle is caused by the engine while host records wait (the guide, The fire path).
* Seen: 170 idle cycles in the measured window, all before fire frames. Every one of the 86 fires in that window came in time.
* Unit: the frame builder has two job slots. While a host frame is on the wire the other slot holds the next staged host segment, so the fire waits in the session unit, is taken into the slot that the ending frame frees, and starts once its template and tag are ready.
