===================================
GHASH precompute engine of mz_ghash
===================================

The precompute engine keeps, for every armed template of a TLS session, a slot for each of the session's two current records. A slot holds the tag base, the TCP sum of the unpatched ciphertext with the TLS header, the record number and the keystream under the patched blocks, so that a fire only has to add its patched blocks (see the interface guide, section The fire path). This guide describes how the engine fills those slots. It is written for you if you change the engine, its tests or the units that feed it.

GHASH is linear, so the tag of template t under record r splits into three parts:

.. table:: Parts of a tag

   ==================  ==========================================================  ===============================
   Part                Value                                                       Computed
   ==================  ==========================================================  ===============================
   Template part T0    GHASH of the AAD, the body with patched blocks as zeros,    Once per template and key
                       the content type byte and the length block
   Record part         ``(Y[n-1] xor KS'[n]) * H^2``, with Y the Horner chain      Once per template and record
                       over the keystream and n the number of body blocks
   Mask                E_K(J0), keystream block 0 of the record                    Read from the keystream
   ==================  ==========================================================  ===============================

The chain ``Y[0] = 0``, ``Y[j] = (Y[j-1] xor KS[j]) * H`` is run once per record, and its values Y[1] to Y[16] serve every template length. ``KS'[n]`` is the last keystream block cut after the content type byte. The tag base written to a slot is the XOR of the three parts.

Stages
======

A build passes these stages. Several builds are in different stages at once.

.. table:: Stages of a build

   =====  =====================  ========================================================================
   Stage  Module                 Work
   =====  =====================  ========================================================================
   1      ``mz_ghash_pre``       A record build is queued on a keystream clear or when a template of the
                                 session gets its template part or is armed again, and a free build
                                 context is given to it.
   2      ``mz_ghash_chain``     The context takes the 18 keystream blocks of its record, either as the
                                 cipher writes them or by reading the keystream buffer in turns with
                                 the other reading contexts.
   3      ``mz_ghash_chain``     The context runs the record's Horner chain through the multipliers,
                                 one step as soon as the block and the previous product are there.
   4      ``mz_ghash_scan``      The session's armed templates with a valid template part are listed,
                                 one group of 32 templates a cycle.
   5      ``mz_ghash_pass``      Each listed template is read in 64-byte rows, one row a cycle, XORed
                                 with the keystream and summed.
   6      ``mz_ghash_pass``      Each template is finished by one multiply once the chain holds Y[n-1],
                                 and its slot is written three cycles later.
   =====  =====================  ========================================================================

Template parts (``mz_ghash_part``) and the session key powers (``mz_ghash_pow``) run beside these stages and are described below.

Queues and contexts
===================

The engine has no job state machine. Work waits in these places, each served every cycle.

.. table:: Queues

   ==========================  ====================================  ============================================
   Queue                       Entry                                 Served
   ==========================  ====================================  ============================================
   Build requests              One bit per session and slot          Lowest requesting slot first, when a context
                               (``build_req``, 128 bits)             is free and no clear takes it
   Scan queue                  Context started, 4 deep               One context scanned at a time
   Template list               (context, template, load count,       The pass takes one row a cycle from its head
                               descriptor), 8 deep
   Finish queue                (context, template, load count,       One finish a cycle when the head's chain
                               sum), 32 deep, and a head register    value is there
   Template-part requests      Armed templates without a part        The part engine scans 32 templates a cycle
                                                                     and skips to the next group that has one
   Key store                   Newest hash key H of each session     One session at a time, in turns, when the
                               (``u_keys``, 64 entries)              power engine is idle
   ==========================  ====================================  ============================================

A build context (``BuildContexts`` = 4) holds one (session, slot) record: its 18 keystream blocks, its chain values Y[0] to Y[16] with their valid bits, the record number, H and H^2 of the session, and a kill bit. The template list is the queue of (template, record) builds. A session that has records in two contexts at once has both built together.

A context is freed once its scan has ended and every template it listed has reached its slot write, even when its chain has not run all 16 steps. A build of short templates therefore holds its context only for the steps it needs. The context stays busy while a keystream read or a chain step of it is requested or in flight, because the block or product would otherwise land in the next record given to that context.

The multiplier schedule
=======================

The two multipliers take a request in any cycle and return the product exactly 4 cycles after the grant (``MulLatency``). The lanes are given in this order every cycle:

.. table:: Lane priority

   ========  ==============================  ========================================================
   Priority  Requester                       Requests per cycle
   ========  ==============================  ========================================================
   1         Fire corrections                Two, on two cycles for every correction
   2         Host-send chains                One
   3         Powers, then chain steps        One, the chains in round-robin order of the contexts
   4         Finishes, then template parts   One
   ========  ==============================  ========================================================

Priorities 3 and 4 take turns when only one lane is left. Fire corrections are never refused a lane.

A chain step of a context is requested when the context holds KS[j] and Y[j-1] and has no product in flight. When the product returns it is written to Y[j], and in the same cycle it is XORed with KS[j+1] and offered as the next step, so a chain that wins its lane at once advances one step every 4 cycles. The context knows the return from a count of its grants rather than from the lane's valid and tag, and the checker asserts that the two agree (``a_chain_return``). A chain that loses the lane is offered again from the stored Y[j]. One chain fills one lane slot in four, and the chains of up to four contexts (both records of two sessions, or one record of four sessions) are interleaved on the chain request. The finishes and template parts fill the other lane. Both lanes are busy every cycle only while four chains and enough finishes or template parts wait. With one record to build, the chain is bound by the multiplier latency and not by the lanes.

A fire correction takes both lanes on two cycles and so delays a waiting chain step by at most two cycles. Corrections come from the four prepare IDs of the session table (doc/fire_prepare.rst), one for every fire that will be its session's next frame and one for each variant of a follower, plus requests that are replaced or dropped. A tick that hits several idle sessions starts one every other cycle. The loss below was worked out for two corrections a frame and has not been measured again with the prepare IDs. With the shortest TLS frames (12 beats and the gap) on the wire throughout, a 16-step chain loses at most about 22 cycles.

Keystream capture
=================

The keystream buffer in ``mz_aes`` announces each slot it starts to rewrite (``clear``, with the record number) and each block it writes (``fill``, with session, slot, block index, record number and data). Both are registered on entry to the engine. A context that was given its slot at the clear takes the blocks of that record as they are written (capture mode), so its chain starts with the first block out of the cipher. It ignores blocks of any other record, because a slot can be taken again while blocks of its previous rebuild are still in the cipher.

A context given to a record that is already in the buffer reads the 18 blocks through the read port (read mode), one block a cycle when no fire is reading, with data 2 cycles later. A fire read always wins the port. Reading contexts take the port in turns. A chain uses one block every 4 cycles, so the two records of a newly armed template are read and chained side by side rather than one after the other. Read mode starts only when the newest rebuild of that slot has been written, which the engine tracks by the low record bits of the last clear (``ks_want``). A clear takes a free context ahead of every waiting build request.

Keystream spans
---------------

The keystream buffer writes each record only up to its session's span, the last block that the session's longest loaded template needs (J0, the body and the content type byte). The engine keeps the same span per session from the TMPL_LOAD events (``span`` in ``mz_ghash_pre``), and takes a slot for reads only when its newest rebuild covers it. The built report comes with the fill of the last block written, so that block is kept with the slot (``ks_cover``). Read mode waits for ``ks_ready`` and a cover that reaches the span. A capture needs no check, because it waits for each block that a listed template needs, and blocks of an extension carry the record of the slot.

A load that lengthens the span makes the buffer extend both current records of the session without a clear: it writes the blocks past the old span for the record that each slot holds. Slot bits of templates already built stay set, because their blocks are unchanged, so their fires are not held. The engine voids every context of the session at the load, because a context in read mode may have read blocks past the old span, and asks for builds of both records again. These builds read the buffer once the extensions are written, and list only the templates whose slots are not built.

Template parts and powers
=========================

T0 of a template is the XOR of n + 2 independent products: the AAD block times H^(n+2), body block j (patched blocks as zeros, content type appended) times H^(n+2-j), and the length block times H. ``mz_ghash_pow`` makes H^2 to H^19 of every new key, one step after the other on the chain request ahead of the contexts, and keeps them in ``u_pow``. An install voids the session's powers at once, so that no part or context uses the old key while the new one is made.

Each new key is written to the key store, one entry per session, and the session is marked as waiting. The power engine takes the waiting sessions in turns, starting after the last one it served, and reads the session's key from the store. The command decoder waits only for each install's key before it takes the next command, so during a burst of installs keys arrive faster than their powers are made (over 100 cycles per key). A store of one entry per session cannot overflow. A newer key of a session that still waits replaces the older one, whose powers would be void anyway. An install drops the waiting key of its session and voids the powers that are being made for it. The checker asserts that every key arrives after an install of its session and before the next key of that session (``a_key_room``), which is what makes one entry per session enough.

The part engine looks at one group of 32 templates a cycle. A flag per group, registered from the template state, marks the groups that hold an armed template without a part, and the scan goes from one marked group straight to the next. The template state and sessions of a group are registered first and the sessions' powers looked up in the next cycle, so the needs at the pick can be two cycles old, and the descriptor stage checks the session's powers again. The part engine reads the template's rows, then issues one product a cycle and XORs the products as they return. The rows of the next template are read while the products of the current one are issued. The power of the next step is read while a step is offered, so the read address comes from registers only, and a step that is refused a lane costs one extra cycle. T0 is written to ``u_part``, and the descriptor and the powers of the patched blocks to ``u_tpow``, unless the template was loaded again or its session installed while the part was made. A template part is requested for every armed template without one whose session has its powers. When it is written, both records of the session are requested for build.

Ciphertext TCP sums and finishes
================================

The pass takes the head of the template list and reads the template in 64-byte rows, one row a cycle whenever the template store grants the row port (a fire's payload reads win it). A row waits for the keystream of its four blocks, the last row for every block up to the content type. The pass XORs the row with the keystream, leaves the patched blocks out, and adds the 64 bytes as TCP payload at odd offsets. A body of whole rows (64, 128, 192 or 256 bytes) has its content type byte summed with its last row, so a 256-byte template takes four row cycles. A template's sum, which starts from the TLS header words, is ready 4 cycles after its last row.

The oldest template waiting for its finish is held in a head register in front of the finish queue. When the head and the queue are empty, a template whose chain value is there is finished in the cycle its sum is ready, without passing the queue. A queued template keeps the last two addends of its sum, which are added as it leaves the head. The finish's operands are registered before the lane request, and a second operand register behind them takes the next finish while the first waits for its lane, so a finish is taken without looking at the grant of the same cycle.

The finish multiplies ``Y[n-1] xor KS'[n]`` by H^2. Four cycles later the result is registered while the template's load count and armed state are looked up, then checked against those and the context's kill bit while its index is predecoded, and in the third cycle the slot is written with the tag base (product, T0 and E_K(J0)), the sum folded to 16 bits plus the TLS header, the record number and the keystream under the patched blocks. Only the templates listed by the scan reach the finish queue, and the scan lists only templates whose part is valid, so a finish never waits for a part.

The slot table
==============

Slots are kept in ``u_slots``, a RAM of 2 x 512 entries addressed by template and record bit, ``{tmpl, rec[0]}``. A fire therefore finds its slot by its template number and record number alone, with no compare against other templates. The fire-time correction reads the entry and compares the stored record number with the fire's own.

``u_slots`` (96 macros in 12 columns) and the fire-time powers ``u_tpow`` (36 macros in 9 columns) register their ports once per macro column (parameter ``InputRegs`` of ``mz_ram_1r1w``). These column registers are the third stage of a slot write and the read stage of the fire-time correction, so the engine and the correction drive the RAMs a cycle early and the latencies are unchanged. No register drives the address pins of more than one column.

.. table:: Slot table state

   ================  ============================  ================================================================
   Register          Size                          Meaning
   ================  ============================  ================================================================
   ``slot_built``    2 x 512 bits, flops           The slot holds the record that the keystream buffer holds in that
                                                   slot
   ``paired``        512 bits, flops               Both slots of the template have been built since it was armed or
                                                   loaded
   ``slot_valid``    2 x 512 bits, logic           ``slot_built`` of the slot, and the other slot built or the
                                                   template paired. Given to the session table as ``ready_all``.
   ``clear_mask``    512 bits, flops               Templates of the session of the last clear or install, registered
                                                   one cycle before it is applied
   ``load_count``    4 bits per template, flops    Bumped at TMPL_LOAD. A slot or part is written only if its entry
                                                   carries the current count.
   ``part_valid``    1 bit per template, flops     T0 of the template is in ``u_part``
   ================  ============================  ================================================================

A slot write sets one ``slot_built`` bit from a predecoded index (group and member one-hot). A TMPL_LOAD or a disarm clears both bits of that template and its ``paired`` bit. Because the armed state of a write is looked up a cycle before its check, a disarm in the cycle of the check also blocks the set in the next cycle. A keystream clear clears one bit of every template of the session, and an install both bits. Those two compare the session of every template with one session number, which is done into ``clear_mask`` in one cycle and applied in the next. A clear always wins over a set in the same cycle.

The ``paired`` rule turns a newly armed template fireable on both records in the same cycle. Once paired, a slot that is being rebuilt leaves the other slot fireable. The session table checks both slots itself for a fire that is prepared on both records, and it takes a slot whose record it has given to a frame as not built until the keystream buffer reports the record two ahead in it (``ks_built`` of the readiness interface), because the slot bits describe the given record until its rewrite starts. The report is matched on record bits 1 to 4. A host message gives its record without waiting for the slot's rebuild, so the report of an older rebuild of the slot can come after a later give, and it must not end the mark.

Bounds
======

A newly armed template on an idle TLS session, whose two records are in the keystream buffer and whose session powers are made, is fireable on both records at most 160 cycles after the ARM's completion event, when no other build or template part is waiting. Its template part (at most 19 products, about 40 cycles with the row reads) comes first, and the two record builds follow it side by side (18 reads each in turns and 16 chain steps, about 80 cycles). The testbench measures 127 cycles from the arm to both slots valid (``make test``, unit_ghash_load, figure arm_to_fireable_cycles). In top_tls_arm_to_fireable a hit 130 cycles after the ARM's completion reaches the wire as soon as any TLS fire does, and a hit 20 cycles after it waits and starts 128 cycles after the completion.

A hit before then waits in its session's fire queue until its slot is valid, as any TLS fire whose slot is being built does, and is refused with STALE if it waits longer than ``FIRE_WAIT_LIMIT``. No frame is started on a slot that is not valid.

A second fire of one tick starts within 3 cycles of the first frame's last beat when both records of its template were fireable at the tick. A rebuild released shortly before the tick (a record of the session consumed less than about 130 cycles earlier) can leave the second record's slot not yet valid, and the second fire then waits for it.

Cycle tables
============

Every table counts from cycle 0 as stated, at the full size, with the AES pipeline of 28 stages.

Second fire on one TLS session
------------------------------

Two triggers of one TLS session on templates A and B hit one tick. Both templates have been armed long enough for their slots of records r and r + 1 to be valid. Cycle 0 is the tick's last beat.

.. table:: Second fire

   ==================  =======================================================================================
   Cycle               Step
   ==================  =======================================================================================
   4 and 6             The hits read ``ready_all`` bits of their slots as they enter the session table.
                       All valid.
   5 to 11             A's correction on slot (A, r) from cycle 5, B's variant on (B, r) for an abort
                       of A from cycle 7, and its variant on (B, r + 1) once B's job is allocated,
                       about cycle 11 (doc/fire_prepare.rst).
   12                  First frame starts.
   first beat 6        A passes its checksum beat. Record r is given, and its rebuild is queued but held.
   last beat L         First frame ends. Its last payload byte was read a few cycles earlier, which releases
                       the rebuild of r + 2 in slot r[0]. The slot bits of that slot are cleared 5 cycles after
                       the release.
   L + 1 to L + 3      Second frame starts on the variant that the first frame's checksum beat picked. Its tag
                       and sum were ready long before, so it never waits for the precompute.
   ==================  =======================================================================================

If the first frame aborts, its checksum beat picks B's variant on record r, no record is given, and B leaves on r within 3 cycles of the aborted frame's last beat. A job on record r + 2 is prepared only after the frame on r + 1 has passed its checksum beat, which is at least 8 cycles after the release, so it never reads the slot bits of r + 2 before they are cleared.

Re-arm of 16 armed 256-byte templates
-------------------------------------

One TLS session has 16 armed 256-byte templates (n = 17) with valid slots and parts. Cycle 0 is the release of the rebuild of record r + 2 (a fire's last payload byte read, or a host message's start), which is at or before the consumption of record r. The template store grants the row port in 89% of the cycles.

.. table:: Re-arm after a record is consumed

   ============  ============================================================================================
   Cycle         Step
   ============  ============================================================================================
   3             ``clear`` of (session, slot r[0]) with record r + 2.
   4             The clear is registered, a free context is given to it in capture mode, and the scan starts.
   5             The clear mask of the session's templates is registered. The slot bits are cleared at 6.
   6 to 40       The scanner lists the 16 templates. The 8-deep list is full from 14 until the pass takes its
                 head.
   34 to 51      Keystream blocks 0 to 17 written by the cipher, captured a cycle later.
   37 to 101     Chain steps 1 to 16, 4 cycles each.
   39 to 115     64 rows of the 16 templates. The first template's rows follow the keystream, the others go
                 one a cycle with the row port's refusals.
   105 to 125    16 finishes, paced by the rows and the last sums.
   127 to 131    The last slots written and set. All 16 templates fireable on record r + 2.
   ============  ============================================================================================

The testbench measures 131 cycles for this case (``make test``, unit_ghash_load, figure rearm_16_templates_cycles), within the 160 of the requirements. The row port is the critical path. Each fire correction during the chain can delay it by up to two cycles, as described above.

64 TLS sessions under back-to-back fires
----------------------------------------

Each of 64 TLS sessions has 8 armed 256-byte templates (512 in all). Fires of 256-byte templates leave back to back, one every 45 cycles (43 beats and the gap), each on a different session, so one record is consumed and one rebuild released every 45 cycles.

.. table:: Load against capacity, per 45 cycles

   =======================  ================  =================  =================================
   Resource                 Capacity          Used               Note
   =======================  ================  =================  =================================
   Build contexts           4                 about 2.6          Each held about 115 cycles
   Chain request            45 steps          16                 One step a cycle at most
   Both multiplier lanes    90 products       16 + 8 + 4         Chain, finishes, one fire correction
   Template row port        45 rows           32 + 5             Rebuild and the fire's payload
   Cipher pipeline          45 blocks         18                 The rebuild
   =======================  ================  =================  =================================

Every resource stays below capacity, so rebuilds do not queue. The testbench measures the slowest of 192 rebuilds at 121 cycles from its release (``make test``, unit_ghash_load, figure load_64_sessions_slowest_rebuild_cycles).

With 16-byte templates a TLS frame takes about 15 cycles. The testbench's keystream model writes all 18 blocks of every rebuild, one a cycle, whatever the template length, so there records are consumed faster than the model rebuilds them. The engine itself keeps up: with a record consumed every 20 cycles the slowest rebuild of 8 armed 16-byte templates takes 60 cycles. At one every 15 cycles the cipher's backlog grows, and unit_ghash_load reports the slowest rebuild as a plain line, without a limit.

Fires of one short template at the line time
--------------------------------------------

One TLS session has one armed 16-byte template, and ticks one line time apart (21 cycles at 25 Gb/s) each fire it once. Every fire takes the next record, so the fire on record r + 2 waits for the rebuild that the fire on r released. The rebuild covers J0 and blocks 1 and 2. Cycle 0 is beat 0 of the frame on r. The figures were read from a run of top_tls_short_stream (seed 95) with the simulator's trace of these events.

.. table:: Two fires of a 16-byte template

   =======  ===================================================================================
   Cycle    Step
   =======  ===================================================================================
   0        Beat 0 of the frame on r
   8        The frame passes its checksum beat
   9        Record r is given, and the rebuild of r + 2 is held for the frame's reads
   13       The frame builder reports the frame's last payload read, which releases the hold
   15       The rebuild is taken, and its clear starts a capture context a cycle later
   47 - 49  Blocks 0 to 2 are written (28 pipeline stages and the scheduler's 4 cycles)
   49       The buffer reports the record built, and the chain takes its first step
   63       The slot of the template on r + 2 is written, after the row, the finish and its
            multiply
   69       The session table prepares the fire on r + 2
   75       Beat 0 of the frame on r + 2
   =======  ===================================================================================

Two fires therefore take 75 cycles. They leave in pairs, 19 and then 53 to 59 cycles apart, about 36 cycles a fire against the line time of 21 (``make test``, top_tls_short_stream, a known issue). The keystream alone takes 34 cycles from the take, and with the 9 cycles from beat 0 to the give it leaves 43 for two fires even if the hold, the precompute and the preparation took no time. With two records kept per session the line time cannot be met. Each further record kept ahead adds one fire to the loop: with three, about 24 cycles a fire would still be needed (the 71 cycles above without the hold, over three fires), and with four, about 18. That needs the slot number to be the record modulo 4 in the session table, the keystream buffer and the slot table of this engine (4 x 512 slots), and fires prepared on the slot of their record rather than its parity. Within the two records, the hold could be released at the give when the session's span is at most 4 blocks, because the frame builder reads blocks 1 to 4 of a fire as soon as it becomes the head frame, and the precompute of a template of one row could start its row read before the keystream arrives. Each saves a few cycles of the 75, and neither is made.

Special cases
=============

An install of a session kills every context of that session, voids its powers, clears both slot bits of its templates through the clear mask and clears their template parts. The parts of the armed templates are then made again once the new powers are ready, and each part written requests builds of both records.

A clear of a slot that a context is still building kills that context. Its listed templates pass through the pass and the finish queue without a multiply and are dropped at the slot write. The new clear gets a context of its own.

A TMPL_LOAD bumps the template's load count and clears its slot bits, ``paired`` bit and part. Its patched-block list is compacted over two stages and written to both descriptor RAMs three cycles after the load event. The template cannot be armed that early, so no scan or part reads the old descriptor. A part, a listed template or a finish of the old body then carries the old count and does not write. The 4-bit count cannot come round to the same value while an entry waits. TMPL_LOAD of an armed template is refused by the command decoder, so a template is never loaded while its builds matter.

A disarm that leaves a template unarmed clears its slot bits, so a later ARM builds it again on both records.

Modules
=======

.. table:: Files of the engine

   =====================  ==================================================================
   Module                 Contents
   =====================  ==================================================================
   ``mz_ghash_pre``       Events, session and template state, build requests and contexts
                          given, slot and part write stages, slot table, descriptor RAM
   ``mz_ghash_pow``       Key store, powers H^2 to H^19 of every new key, ``u_pow``
   ``mz_ghash_chain``     The build contexts: keystream capture and reads, H and H^2, chain
                          values, the chain request and its round-robin pick
   ``mz_ghash_scan``      Group scanner that lists the templates of a context, one a cycle
   ``mz_ghash_part``      Template parts, rows double-buffered, one product a cycle
   ``mz_ghash_pass``      Rows, ciphertext sums, finish queue and finishes
   =====================  ==================================================================
