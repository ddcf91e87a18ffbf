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
