===================================
GHASH precompute engine of mz_ghash
===================================

The precompute engine keeps, for every armed template of a TLS session, a slot for each of the session's two current records. A slot holds the tag base, the TCP sum of the unpatched ciphertext with the TLS header, and the keystream under the patched blocks, so that a fire only has to add its patched blocks (see the interface guide, section The fire path). This guide describes how the engine fills those slots. It is written for you if you change the engine, its tests or the units that feed it.

GHASH is linear, so the tag of template t under record r splits into three parts:

.. table:: Parts of a tag

   ==================  ==========================================================  ===============================
   Part                Value                                                       Computed
   ==================  ==========================================================  ===============================
   Template part T0    GHASH of the AAD, the body with patched blocks as zeros,   Once per template and key
                       the content type byte and the length block
   Record part         ``(Y[n-1] xor KS'[n]) * H^2``, with Y the Horner chain      Once per template and record
                       over the keystream and n the number of body blocks
   Mask                E_K(J0), keystream block 0 of the record                    Read from the keystream
   ==================  ==========================================================  ===============================

The chain ``Y[0] = 0``, ``Y[j] = (Y[j-1] xor KS[j]) * H`` is run once per record, and its values Y[1] to Y[16] serve every template length. ``KS'[n]`` is the last keystream block cut after the content type byte. The tag base written to a slot is the XOR of the three parts.

Stages
======

A build passes these stages. Several builds are in different stages at once, and no stage waits for a build ahead of it to finish.

.. table:: Stages of a build

   =====  =====================  ========================================================================
   Stage  Module                 Work
   =====  =====================  ========================================================================
   1      ``mz_ghash_pre``       A record build is queued on a keystream clear, an install or a newly
                                 armed template, and a free build context is given to it.
   2      ``mz_ghash_ctx``       The context takes the 18 keystream blocks of its record, either as the
                                 cipher writes them or by reading the keystream buffer.
   3      ``mz_ghash_ctx``       The context runs the record's Horner chain through the multipliers,
                                 one step as soon as the block and the previous product are there.
   4      ``mz_ghash_scan``      The session's armed templates that lack a valid slot for the record are
                                 listed, one group of 32 templates a cycle.
   5      ``mz_ghash_pass``      Each listed template is read in 64-byte rows, one row a cycle, XORed
                                 with the keystream and summed.
   6      ``mz_ghash_pass``      Each template is finished by one multiply once the chain holds Y[n-1]
                                 and its template part is valid, and its slot is written.
   =====  =====================  ========================================================================

Template parts (``mz_ghash_part``) run beside these stages and are described below.

Queues and contexts
===================

The engine has no job state machine. Work waits in three places, each served every cycle.

.. table:: Queues

   ==========================  ===================================  =============================================
   Queue                       Entry                                Served
   ==========================  ===================================  =============================================
   Build requests              One bit per session and slot         Lowest requesting slot first, one a cycle,
                               (``build_req``, 128 bits)            whenever a context is free
   Template list               (context, template, load count)      The pass takes one row a cycle from its head
                               from the scanner, 8 deep
   Finish queue                (context, template, sum)             One finish a cycle when the head's chain value
                                                                    and template part are valid
   Template-part requests      One bit per template (``part_req``)  The part engine scans 32 templates a cycle
   ==========================  ===================================  =============================================

A build context (``BuildContexts`` = 4) holds one (session, slot) record: its 18 keystream blocks, its chain values Y[0] to Y[16] with their valid bits, the record number, H and H^2 of the session, and a kill bit. The template list of a context is the queue of (template, record) builds of that session. A session that has records in two contexts at once has two such lists in flight, so both of its records are built together.

A context is freed when its chain is complete, its scan has ended and the last of its finishes has written its slot. A build request that finds no free context keeps its bit and is taken later in read mode.

The multiplier schedule
=======================

The two multipliers take a request in any cycle and return the product exactly 4 cycles after the grant (``MulLatency``). The lanes are given in this order every cycle:

.. table:: Lane priority

   ========  ==============================  ========================================================
   Priority  Requester                       Requests per cycle
   ========  ==============================  ========================================================
   1         Fire corrections                Two, in two cycles out of every two a fire is taken
   2         Host-send chains                One
   3         Chain steps of the contexts     One, from the context next in round-robin order
   4         Finishes and template parts     One, finishes before template parts
   ========  ==============================  ========================================================

Priorities 3 and 4 take turns when only one lane is left. Fire corrections are never refused a lane.

A chain step of a context is requested when the context holds KS[j] and Y[j-1] and has no product in flight. When the product returns it is written to Y[j], and in the same cycle it is XORed with KS[j+1] and offered as the next step, so a chain that wins its lane at once advances one step every 4 cycles. A chain that loses the lane is offered again from the stored Y[j] in every later cycle. One chain can therefore fill one lane slot in four, and the engine interleaves the chains of up to four contexts (both records of two sessions, or one record of four sessions) on the chain request. The finishes and template parts fill the other lane. Both lanes are busy every cycle only while four chains and enough finishes or template parts are waiting. With a single record to build the chain is bound by the multiplier latency and not by the lanes, which is why the figures below count 4 cycles a step.

Keystream capture
=================

The keystream buffer in ``mz_aes`` announces each block that it writes on the precompute read port (``fill``, with session, slot, block index and data). A context that was given its slot when the slot's ``clear`` pulsed takes the blocks as they are written (capture mode), so its chain starts with the first block out of the cipher. A context that starts after its record is already built reads the 18 blocks through the read port (read mode), one block a cycle when no fire is reading, with data 2 cycles later. A fire read always wins the port.

Template parts
==============

T0 of a template is the XOR of n + 2 independent products: the AAD block times H^(n+2), body block j (patched blocks as zeros, content type appended) times H^(n+2-j), and the length block times H. The session's powers H^1 to H^19 are kept in a RAM (``u_pow``), which is why the power table has 19 entries. The part engine reads the template's rows, then issues one product a cycle and XORs the products as they return. The rows of the next template are read while the products of the current one are issued, so template parts follow each other with no gap. On the last product T0 is written to ``u_part``, and the template's descriptor and the powers of its patched blocks to ``u_tpow`` for the fire-time correction. A template part is requested when a template becomes armed and its part is not valid, and again for every armed template of a session after that session's powers are remade at install.

Ciphertext TCP sums and finishes
================================

The pass takes the head of the template list when its context holds all keystream blocks up to the template's content type. It reads the template in 64-byte rows, one row a cycle whenever the template store grants the row port (a fire's payload reads win it), XORs the row with the keystream, leaves the patched blocks out, and adds the 64 bytes as TCP payload at odd offsets. A template's sum reaches the finish queue 4 cycles after its last row. The finish multiplies ``Y[n-1] xor KS'[n]`` by H^2, and 4 cycles later the slot is written with the tag base (product, T0 and E_K(J0)), the sum folded to 16 bits plus the TLS header, the record number and the keystream under the patched blocks.

The slot table
==============

Slots are kept in ``u_slots``, a RAM of 2 x 512 entries addressed by template and record bit, ``{tmpl, rec[0]}``. A fire therefore finds its slot by its template number and record number alone, with no compare against other templates. The fire-time correction reads the entry and compares the stored record number with the fire's own, so that a slot that is being rebuilt is never used as current.

.. table:: Slot table state

   ================  ============================  ================================================================
   Register          Size                          Meaning
   ================  ============================  ================================================================
   ``slot_valid``    2 x 512 bits, flops           The slot holds the record that the keystream buffer holds in that
                                                   slot. Given to the session table as ``ready_all``.
   ``clear_mask``    512 bits, flops               Templates of the session of the last clear or install, registered
                                                   one cycle before it is applied
   ``load_count``    2 bits per template, flops    Bumped at TMPL_LOAD. A finish writes only if its entry carries
                                                   the current count.
   ``part_valid``    1 bit per template, flops     T0 of the template is in ``u_part``
   ================  ============================  ================================================================

A finish sets one ``slot_valid`` bit from a registered template index. A TMPL_LOAD or a disarm clears the two bits of that template. A keystream clear clears one bit of every template of the session, and an install both bits. Those two compare the session of every template with one session number, which is done into ``clear_mask`` in one cycle and applied in the next, so no cycle both compares and updates. The compare is the only all-template logic of the engine, and it has a full cycle to itself.

Bounds
======

A newly armed template on an idle TLS session, whose two records are already in the keystream buffer and whose session powers are made, is fireable on both records at most 130 cycles after the ARM's completion event, when no other build or template part is waiting. The ARM's template part (at most 19 products, about 30 cycles) runs beside the two record builds (18 reads and 16 chain steps, about 85 cycles), and the finish follows the later of the two.

A hit before then waits in its session's fire queue until its slot is valid, as any TLS fire whose slot is being built does, and is refused with STALE if it waits longer than ``FIRE_WAIT_LIMIT``. No frame is started on a slot that is not valid.

Cycle tables
============

Every table counts from cycle 0 as stated, at the full size, with the AES pipeline of 28 stages and no other traffic unless the case says so.

Second fire on one TLS session
------------------------------

Two triggers of one TLS session on templates A and B hit one tick. Both templates have been armed long enough for their slots of records r and r + 1 to be valid. Cycle 0 is the tick's last beat.

.. table:: Second fire

   ==================  =======================================================================================
   Cycle               Step
   ==================  =======================================================================================
   4                   Both hits read ``ready_all`` bits of their slots: A on r, B on r and r + 1. All valid.
   5 to 12             A's correction on slot (A, r), then B's two variants on (B, r) and (B, r + 1), one
                       every other cycle. Each tag is ready 8 cycles after its request.
   at most 11          First frame starts.
   first beat 6        A passes its checksum beat. Record r is given, and its rebuild is queued but held.
   last beat L         First frame ends. Its last payload byte was read a few cycles earlier, which releases
                       the rebuild of r + 2 in slot r[0]. The clear of that slot reaches the slot table 2 cycles
                       after the release and the slot bits 1 cycle later.
   L + 1 to L + 3      Second frame starts on the variant that the first frame's checksum beat picked. Its tag
                       and sum were ready at about cycle 20, so it never waits for the precompute.
   ==================  =======================================================================================

If the first frame aborts, its checksum beat picks B's variant on record r, and no record is given. Nothing is rebuilt, and B leaves on r within 3 cycles of the aborted frame's last beat. The precompute is on this path only through the ``ready_all`` bits read at cycle 4, which is why both templates' slots must be valid before the tick. With templates armed only a short time before the tick, the Bounds section applies.

Re-arm of 16 armed 256-byte templates
-------------------------------------

One TLS session has 16 armed 256-byte templates (n = 17) with valid slots and valid template parts. Cycle 0 is the release of the rebuild of record r + 2 (a fire's last payload byte read, or a host message's start), which is at or before the consumption of record r.

.. table:: Re-arm after a record is consumed

   ============  ============================================================================================
   Cycle         Step
   ============  ============================================================================================
   1             The keystream buffer registers the pending slot.
   2             The cipher scheduler takes the rebuild.
   3             ``clear`` of (session, slot r[0]). A free context is given to it in capture mode.
   4             The clear mask of the session's templates is registered. The scanner starts.
   5             The 16 templates lose their slot bit for slot r[0].
   5 to 37       The scanner lists the 16 templates (16 groups and 16 picks).
   34 to 51      Keystream blocks 0 to 17 written by the cipher and captured (about 31 cycles of pipeline
                 and scheduling after the take).
   36            Chain step 1 granted (KS[1] captured at 35).
   36 to 100     Chain steps 1 to 16, 4 cycles each. Y[16] is written at 100.
   52 to 116     64 rows of the 16 templates, one a cycle. Sums reach the finish queue from 60 to 120.
   101 to 116    16 finishes, one a cycle (the first needs Y[16]).
   105 to 120    16 slots written.
   106 to 121    The 16 ``slot_valid`` bits set. All 16 templates fireable on record r + 2 at 121.
   ============  ============================================================================================

The result, 121 cycles, is within the 160 of the requirements with 39 cycles to spare. A fire on the wire during this time takes about 5 row cycles of the template store, and each fire correction delays a chain step by at most one cycle, which adds at most 21 cycles for a fire taken every other cycle of the chain.

64 TLS sessions under back-to-back fires
----------------------------------------

Each of 64 TLS sessions has 8 armed 256-byte templates (512 in all). Fires of 256-byte templates leave back to back, one every 45 cycles (43 beats and the gap), each on a different session, so one record is consumed and one rebuild released every 45 cycles. Cycle 0 is one release, and the next comes at 45.

.. table:: One rebuild under load

   ============  ============================================================================================
   Cycle         Step
   ============  ============================================================================================
   0 to 3        Release, take and clear. A context is given at 3.
   5 to 29       Scan of the session's 8 templates (16 groups and 8 picks).
   34 to 51      Keystream captured.
   36 to 100     16 chain steps. Two other contexts are in their own chains, so the chain request serves
                 three contexts and each still steps every 4 cycles.
   52 to 88      32 rows, plus 5 rows of the fire on the wire.
   101 to 108    8 finishes. Slots written by 113, fireable at 114.
   ============  ============================================================================================

.. table:: Load against capacity, per 45 cycles

   =======================  ================  =================  =================================
   Resource                 Capacity          Used               Note
   =======================  ================  =================  =================================
   Build contexts           4                 about 2.5          Each held 114 cycles
   Chain request            45 steps          16                 One step a cycle at most
   Both multiplier lanes    90 products       16 + 8 + 4         Chain, finishes, one fire correction
   Template row port        45 rows           32 + 5             Rebuild and the fire's payload
   Cipher pipeline          45 blocks         18 + 18            Rebuild and the fire's keystream read
   =======================  ================  =================  =================================

Every resource stays below capacity, so rebuilds do not queue, and the slowest rebuild is the one above, 114 cycles from its release. The unit testbench measures this case and reports the slowest rebuild.

Special cases
=============

An install of a session kills every context of that session, clears both slot bits of its templates through the clear mask and clears their template parts. The engine then remakes H^2 to H^19 (18 chain steps on the chain request, ahead of every context) and requests the parts of the session's armed templates. The two records built at install are captured by contexts as usual, and their chains wait for the powers.

A clear of a slot that a context is still building kills that context. Its remaining finishes are dropped at the slot write, and the new clear gets a context of its own.

A TMPL_LOAD bumps the template's load count and clears its slot bits and part. An entry of the old template still in the pass or the finish queue then carries the old count and does not write.

A disarm that leaves a template unarmed clears its slot bits, so a later ARM builds it again on both records.

Modules
=======

.. table:: Files of the engine

   =====================  ==================================================================
   Module                 Contents
   =====================  ==================================================================
   ``mz_ghash_pre``       Events, session state, powers, build requests and contexts given,
                          slot table, RAMs of powers, descriptors and template parts
   ``mz_ghash_ctx``       One build context: keystream capture and reads, chain values
   ``mz_ghash_chain``     The contexts, the chain request and its round-robin pick
   ``mz_ghash_scan``      Group scanner that lists matching templates, one a cycle
   ``mz_ghash_part``      Template parts, rows double-buffered, one product a cycle
   ``mz_ghash_pass``      Rows, ciphertext sums, finish queue, finishes and slot writes
   =====================  ==================================================================
