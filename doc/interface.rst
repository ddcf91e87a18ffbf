===========================
Mainz-TOE interface guide
===========================

Mainz-TOE is a TCP order-entry engine for one 25 Gb/s Ethernet port. Your host software opens each TCP (and, where used, TLS 1.3) connection itself, then installs the session into the engine. From then on the engine owns the session's send path. It matches a normalized tick stream against armed triggers, and for every hit it puts a pre-built order segment on the wire a few cycles after the tick. It also sends your own messages, acknowledges and delivers received data, retransmits from a ring in DDR, and hands the session back to you when the connection ends or fails.

This guide describes everything that is visible at the ports and registers. It is written so that you can drive the block, and so that a verification engineer can predict every frame and event from it without reading the RTL.

.. contents::
   :local:
   :depth: 2

Sizes
=====

Every size is a parameter of the top level ``mz_top``. Three builds are defined. Field encodings use the full-size widths in every build, and an identifier beyond the build's range is rejected as a bad field.

.. table:: Build sizes

   ===============================  ===================  ================  =============
   Parameter                        Full                 Layout            Formal
   ===============================  ===================  ================  =============
   Sessions                         64                   8                 4
   Trigger IDs                      4,096 (2 x 512 x 4)  512 (2 x 64 x 4)  4 (2 x 1 x 2)
   Overflow CAM entries             32                   32                4
   Templates                        512                  64                4
   Host transmit buffer             64 KiB               16 KiB            1 KiB
   Segment descriptors per session  32                   32                4
   ===============================  ===================  ================  =============

The build is chosen with the define ``MZ_CFG_LAYOUT`` or ``MZ_CFG_FORMAL``; without either you get the full size.

Clock, reset and initialization
===============================

The whole engine runs on one clock, ``clk``, at 575 MHz (1.739 ns). All ports are synchronous to it. There is one clock domain and one reset.

``rst`` is synchronous and active high. The engine registers it once before it reaches the units, so the engine is in reset one cycle later than ``rst``: at every clock edge that follows an edge at which ``rst`` is sampled high. While the engine is in reset it accepts no transfer on any port and every valid output stays low. A transfer that completes at the first edge at which ``rst`` is sampled high is still taken, and is then lost with the rest of the engine's state. The register port accepts transfers from the second edge after the first edge at which ``rst`` is sampled low, so that you can read ``STATUS``. Every other port waits until initialization ends: every ``s_axi_*ready``, ``s_axis_tick_tready`` and ``m_axi_ddr_*ready`` output stays low, every other valid output stays low, and frames arriving on ``s_axis_rx`` are dropped.

Reset clears all control state. Tables held in RAM are cleared by an initialization sweep of their valid bits, which takes one cycle per trigger ID plus a few, at most 4,200 cycles at full size. ``STATUS.ready`` reads 0 until the sweep ends. The first transfer on any other port may be offered in the cycle in which ``STATUS.ready`` first reads 1, and it is accepted normally. Commands wait in the queue until ``CTRL.enable`` is set.

A reset in mid-traffic cuts any frame on ``m_axis_tx`` without ``tlast``. The MAC must treat that frame as aborted. Every session, trigger, template, command and event in the engine is lost, and outstanding DDR transactions are abandoned. The DDR controller and the host's AXI masters must be reset with the engine. The registers return to their reset values.

Ports
=====

.. table:: Top-level ports

   =================  =========  =======  =================================================================
   Port               Direction  Width    Use
   =================  =========  =======  =================================================================
   ``clk``            in         1        575 MHz clock
   ``rst``            in         1        Synchronous reset, active high
   ``ptp_time``       in         80       PTP time, [79:32] seconds, [31:0] nanoseconds
   ``irq``            out        1        Interrupt, level, active high
   ``s_axil_*``       slave      32-bit   AXI4-Lite registers, 12-bit address
   ``s_axi_*``        slave      128-bit  AXI4 command window, 20-bit address, 4-bit ID
   ``m_axis_evt_*``   master     128-bit  Event stream with ``tkeep`` and ``tlast``
   ``s_axis_tick_*``  slave      128-bit  Ticks, two beats each
   ``m_axis_tx_*``    master     64-bit   MAC transmit, ``tkeep``, ``tlast``, ``tuser`` abort
   ``s_axis_rx_*``    slave      64-bit   MAC receive, ``tkeep``, ``tlast``, ``tuser`` error, no ``tready``
   ``m_axi_ddr_*``    master     128-bit  DDR, 40-bit address, 4-bit ID
   =================  =========  =======  =================================================================

The AXI4 and AXI4-Lite ports carry every signal of their protocol (``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``, and the same for reads). Every handshake follows the AXI rules: a source holds valid and its payload stable until ready.

On every stream, byte 0 of a frame, event or tick is in ``tdata[7:0]`` of its first beat, and ``tkeep`` bit *i* qualifies byte *i*. Network fields are big-endian on the wire, so the destination MAC address starts in ``tdata[7:0]`` of beat 0 of a frame.

MAC transmit
------------

The engine sends complete Ethernet frames without preamble, FCS or padding; the MAC adds them. ``tkeep`` is all ones on every beat but the last. ``tvalid`` never drops between the first beat and ``tlast`` of a frame. The engine never starts a frame that it cannot feed to the end. A frame whose last beat carries ``tuser`` = 1 is aborted: the MAC must discard it or send it with a bad FCS. An aborted fire frame always ends at or before its checksum beat (beat 6), so no TLS ciphertext of a frame that does not commit ever leaves the engine. A resend whose DDR data runs dry can end with the abort flag on a later beat, as described under `Retransmission`_.

MAC receive
-----------

``s_axis_rx`` has no ``tready``. The engine accepts one beat in every cycle. ``tuser`` on the last beat marks a frame with an error, which is dropped. Frames arrive without preamble and FCS.

Ticks
=====

A tick is two 128-bit beats, with ``tlast`` on the second. The lookup starts on beat 0, so put everything the match needs there. A beat 0 that carries ``tlast`` is discarded, and the next beat is taken as a new beat 0. The beat after a beat 0 is taken as beat 1 whether or not it carries ``tlast``.

.. table:: Tick beat 0

   ======  ========  =============================
   Bits    Field     Meaning
   ======  ========  =============================
   31:0    instr     Instrument
   39:32   reserved  Write 0
   40      side      0 bid, 1 ask
   63:41   reserved  Write 0
   127:64  price     Signed price in units of 1e-8
   ======  ========  =============================

.. table:: Tick beat 1

   ======  =========  ====================
   Bits    Field      Meaning
   ======  =========  ====================
   63:0    qty        Signed quantity
   95:64   feed_seq   Feed sequence number
   127:96  feed_time  Feed time field
   ======  =========  ====================

The engine may hold ``s_axis_tick_tready`` low. It takes at most one tick every two cycles, and it holds ticks while its hit queue cannot take a full tick's hits. The hit queue keeps the hits of 4 ticks: 160 hits at full and layout size, where a tick hits at most 40 triggers, and 32 at formal size, where it hits at most 8.

Time
====

``ptp_time`` is the box's PTP time. It must advance by 1 or 2 ns a cycle, following the true time or the clock period rounded to whole nanoseconds, and it may jump when the PTP servo steps it. Three things are taken from it.

* The FIRED event reports the value that ``ptp_time`` had at the clock edge before the edge that accepts the frame's first beat on ``m_axis_tx``. The top level registers ``ptp_time`` once, and the event takes that register at the accepting edge.
* A BCD time field of a template is the time of day at the cycle in which the engine patched that frame. The time of day is ``(seconds + TOD_OFFSET) mod 86400`` split into hours, minutes and seconds, followed by the nanoseconds truncated to microseconds. The patch cycle lies after the tick's last beat and no later than the frame's first beat, so the field lies between the time of day of those two cycles. The engine follows the PTP time one microsecond at a time and never delays a fire for it, also not in the cycle in which it steps to the next microsecond. Only after a jump or a step back of ``ptp_time``, or a write of ``TOD_OFFSET``, does it convert the time anew, and fires patched in the next 80 cycles may wait for that.
* The TCP timestamp clock is the PTP time in nanoseconds (seconds times 10^9 plus nanoseconds) shifted right by ``TS_SHIFT``, modulo 2^32, taken six cycles late, so you can compute it from the PTP time yourself. A session's TSval is that clock plus its ``ts_offset``, read in some cycle from the one in which the frame's job was taken (for a fire, the cycle of the tick's last beat) up to the one of its first beat, so it lies between the values for the PTP time six cycles before each of those two cycles. The clock follows steps of up to 4,095 ns per cycle at once. After a larger step of the PTP time, or a change of ``TS_SHIFT``, it holds its value for up to 45 cycles and then moves to the new time.

The timers count timer ticks of ``TIMER_TICK`` cycles (1 µs with the reset value 575).

Registers
=========

The AXI4-Lite port has 32-bit registers at these byte addresses. Unlisted addresses read as 0 and ignore writes, both with an OKAY response. Every register resets to the value given.

.. table:: Register map

   =======  ====================  ======  ==========  =========================================================================================
   Address  Name                  Access  Reset       Meaning
   =======  ====================  ======  ==========  =========================================================================================
   0x000    ID                    RO      0x4d5a0100  Block identifier and version
   0x004    CONFIG                RO      build       [7:0] sessions, [15:8] templates / 8, [31:16] trigger IDs / 8, rounded down (0 at formal size)
   0x008    CTRL                  RW      0           [0] enable, [1] kill all
   0x00c    STATUS                RO      \-          [0] ready, [1] command queue empty
   0x010    KILL_LO               RW      0           Kill mask, sessions 31..0
   0x014    KILL_HI               RW      0           Kill mask, sessions 63..32
   0x018    TOD_OFFSET            RW      0           Signed seconds added to PTP seconds for the time of day
   0x020    TIMER_TICK            RW      575         Cycles per timer tick
   0x024    RTO_INIT              RW      1,000,000   Initial retransmission timeout, timer ticks
   0x028    RTO_MIN               RW      200,000     Lower bound of the timeout, timer ticks
   0x02c    RTO_MAX               RW      60,000,000  Upper bound of the timeout, timer ticks
   0x030    RETRY_LIMIT           RW      8           Timeouts in a row before handback
   0x034    DELACK                RW      40,000      Delayed-ACK time, timer ticks
   0x038    KEEPALIVE_IDLE        RW      0           Idle time before the first keepalive, timer ticks; 0 disables keepalive
   0x03c    KEEPALIVE_INTVL       RW      1,000,000   Time between keepalive probes, timer ticks
   0x040    KEEPALIVE_PROBES      RW      5           Unanswered probes before handback
   0x044    PERSIST               RW      200,000     First persist interval, timer ticks
   0x048    FIRE_WAIT_LIMIT       RW      2,000       Longest wait of a fire for its frame to start, cycles
   0x04c    HANDBACK_DRAIN_LIMIT  RW      100,000     Longest time to finish a started message at handback and have it acknowledged, timer ticks
   0x050    TS_SHIFT              RW      20          TCP timestamp unit as 2^TS_SHIFT nanoseconds, 12 to 40; values outside act as the nearest
   0x060    IRQ_STATUS            RW1C    0           [0] event, [1] command error, [2] DDR error, [3] payload or raw frame dropped for lack of room
   0x064    IRQ_ENABLE            RW      0           Same bits as IRQ_STATUS
   0x068    CMDQ_SPACE            RO      \-          Free 128-bit words in the command queue
   0x06c    STAMP_NEXT            RO      0           Next arming stamp
   0x100    STAT_*                RO      0           Statistics, one 32-bit wrapping counter per word
   =======  ====================  ======  ==========  =========================================================================================

``CTRL.enable`` must be 1 for the engine to take ticks, start frames or dispatch commands. While it is 0, ticks are held, no new frame starts (a frame in flight finishes) and commands wait in the queue. A write of 0 takes effect in the second cycle after its write response. A tick whose beat 0 is offered in that cycle or later is held, and a frame whose first beat would be offered then or later does not start. A command whose last word is accepted 7 or more cycles before the write response is still carried out, and later ones wait. A write of 1 takes effect in the same way, so held ticks are taken and held frames start from the second cycle after its write response. ``CTRL.kill_all`` and the kill mask stop fires, as described under `Refusals`_. ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. ``IRQ_STATUS[0]`` is set while the event stream has an event waiting.

.. table:: Statistics counters

   =======  ===========  =====================================================================================
   Address  Name         Counts
   =======  ===========  =====================================================================================
   0x100    TX_FRAMES    Frames that left whole
   0x104    TX_ABORTS    Frames ended with the abort flag
   0x108    FIRES        FIRED events
   0x10c    REFUSALS     REFUSED events
   0x110    HOST_SEGS    Host-send segments that left whole on their first transmission
   0x114    RESENDS      Resent segments that left whole
   0x118    RX_FRAMES    Frames received, those dropped for an error included
   0x11c    RX_BAD_CSUM  Frames dropped for an IPv4 or TCP checksum error or ``tuser``
   0x120    RX_NO_ROOM   Session payloads and raw frames dropped for lack of event FIFO or receive buffer room
   0x124    RX_OOO       Out-of-order segments dropped
   0x128    RX_RAW       Non-session frames passed to the host
   0x12c    DDR_ERRORS   Write bursts answered with an error, and resends whose read got an error in any beat
   0x130    CMD_ERRORS   Commands completed with a status other than OK
   0x134    TICKS        Ticks accepted
   0x138    TICK_HOLDS   Cycles in which a tick beat is valid and not taken
   0x13c    EVENTS       Events delivered
   =======  ===========  =====================================================================================

Command window
==============

The AXI4 slave port is the command window. It accepts INCR and FIXED bursts of 16-byte beats.

.. table:: Command window map

   ===============  ========================  ====================================================================  ===========================================================================
   Address          Region                    Access                                                                Behaviour
   ===============  ========================  ====================================================================  ===========================================================================
   0x00000-0x0ffff  Command queue             W                                                                     Every beat written anywhere in the range is appended to the queue, in order
   0x10000-0x1ffff  Host transmit buffer R/W  Payload for HOST_SEND, RAW_SEND and TMPL_LOAD, byte strobes honoured
   ===============  ========================  ====================================================================  ===========================================================================

A read of the command queue region, or an access beyond the host buffer of the build, completes with SLVERR and changes nothing. A write to a full command queue is held (``wready`` low), never dropped. The command queue holds 64 words. The decoder takes the oldest command out of it whole, also while ``CTRL.enable`` is 0, and two more words wait ahead of the queue. After 64 words are written to an empty queue, ``CMDQ_SPACE`` therefore reads *w* + 2, where *w* is the length in words of the oldest command, and two more write beats are taken before ``wready`` falls. Up to *w* + 4 words beyond the 64 are taken in all, 5 when the oldest command is one word and 12 when it is SESS_INSTALL. Write beats to the command queue with all strobes set; the strobes are not looked at there.

Commands
--------

A command is one to eight 128-bit words. Word 0 starts with a common head.

.. table:: Command head (word 0)

   ======  ======  =======================================
   Bits    Field   Meaning
   ======  ======  =======================================
   7:0     opcode  Command opcode
   15:8    words   Words in the command, this one included
   31:16   tag     Your cookie, returned in the completion
   127:32  body    Command fields
   ======  ======  =======================================

.. table:: Opcodes

   ======  =============  =====  ===============
   Opcode  Command        Words  Executed by
   ======  =============  =====  ===============
   0x00    NOP            1      Command decoder
   0x01    SESS_INSTALL   8      Session table
   0x02    SESS_HANDBACK  1      Session table
   0x03    TMPL_LOAD      1-3    Template store
   0x04    ARM            2      Trigger table
   0x05    DISARM         1      Trigger table
   0x06    MODIFY         2      Trigger table
   0x07    HOST_SEND      1      Session table
   0x08    RAW_SEND       1      Session table
   0x09    CTR_SET        1      Template store
   ======  =============  =====  ===============

Commands take effect in queue order. Commands for one unit may run back to back, but a command is only dispatched to a unit after every earlier command to another unit has completed, so every command sees the effect of all earlier ones. Because HOST_SEND and RAW_SEND complete only when their last byte has left, a later command to the trigger table or the template store waits for the whole message or frame. Every command produces exactly one DONE event. An unknown opcode completes with BAD_OPCODE and a wrong ``words`` with BAD_LENGTH; in both cases the decoder consumes ``words`` words (at least one) and continues. A command whose status is not OK changes nothing. Reserved fields must be written as zero and are not checked.

.. table:: Completion statuses

   =====  ===========  =========================================================================================
   Value  Status       Meaning
   =====  ===========  =========================================================================================
   0x00   OK           Done
   0x01   BAD_OPCODE   Unknown opcode
   0x02   BAD_LENGTH   Word count or length out of range
   0x03   BAD_FIELD    A field out of range or inconsistent
   0x04   NO_SESSION   The session is not installed
   0x05   NO_TEMPLATE  The template is not loaded
   0x06   NO_TRIGGER   The trigger is not armed
   0x07   BUSY         The install would reuse a generation still held by live triggers, or a send queue is full
   0x08   TABLE_FULL   No trigger place is free
   0x09   TRG_EXISTS   The trigger ID is already armed
   0x0a   TMPL_IN_USE  Armed triggers or unreported fires use the template
   0x0b   PATCH_LIMIT  More patch fields, patched bytes or patched blocks than allowed
   0x0c   SESS_ACTIVE  The session is installed and has not been handed back
   0x0d   HANDED_BACK  The session was handed back before the send could complete
   0x0e   NOT_READY    The engine is not enabled or the session's keys are not ready
   =====  ===========  =========================================================================================

SESS_INSTALL
~~~~~~~~~~~~

SESS_INSTALL hands a connection over to the engine after your handshakes. It takes eight words.

.. table:: SESS_INSTALL words

   ====  =======  ============  ==================================================================
   Word  Bits     Field         Meaning
   ====  =======  ============  ==================================================================
   0     37:32    sid           Session
   0     41:40    mode          0 plain TCP, 1 TLS 1.3 AES-128-GCM, 2 TLS 1.3 AES-256-GCM
   0     44       vlan_en       Insert an 802.1Q tag
   0     45       ts_en         Send the RFC 7323 timestamp option
   0     63:48    vlan_tci      802.1Q tag control field
   0     79:64    mss           Largest TCP payload per segment, 1 to 1,460
   0     83:80    peer_wscale   Shift applied to the peer's window field, 0 to 14
   0     87:84    own_wscale    Scale of the window field you advertise; bounds the receive window
   0     95:88    cwnd_floor    Congestion window floor in MSS units
   0     111:96   rate_burst    Fires allowed in a burst; 0 means no rate limit
   0     127:112  rate_period   Timer ticks per fire returned to the burst
   1     47:0     dst_mac       Peer (next hop) MAC address
   1     95:48    src_mac       Own MAC address
   1     127:96   ts_recent     Last TSval received from the peer
   2     31:0     src_ip        Own IPv4 address
   2     63:32    dst_ip        Peer IPv4 address
   2     79:64    src_port      Own TCP port
   2     95:80    dst_port      Peer TCP port
   2     127:96   snd_nxt       Next sequence number to send
   3     31:0     rcv_nxt       Next sequence number expected from the peer
   3     47:32    peer_wnd      Peer's last window field, unscaled
   3     63:48    rcv_wnd       Window field sent in every segment
   3     127:64   rec_seq       Next TLS record sequence number
   4     127:0    key[127:0]    AES key, low half (TLS only)
   5     127:0    key[255:128]  AES key, high half (AES-256 only)
   6     95:0     iv            TLS write IV (TLS only)
   6     127:96   ts_offset     Added to the timestamp clock to form TSval
   7     39:0     ring_base     Retransmit ring base address, aligned to the ring size
   7     47:40    ring_log2     Ring size as a power of two, 12 to 30
   7     55:48    ip_ttl        IPv4 TTL
   7     63:56    ip_tos        IPv4 TOS byte
   7     79:64    ip_id         First IPv4 identification to use
   ====  =======  ============  ==================================================================

Multi-byte fields are numbers, not byte strings: ``dst_mac`` 0x0a0b0c0d0e0f goes on the wire as 0a:0b:0c:0d:0e:0f, and ``src_ip`` 0x0a010007 is 10.1.0.7. The key and IV follow the same rule: the most significant byte of ``key[127:0]`` is the first byte of an AES-128 key, an AES-256 key is ``key[255:0]`` with its first 16 bytes in word 5, and the most significant byte of ``iv`` is the first IV byte.

An install is rejected with BAD_FIELD for a session beyond the build, a mode of 3, an ``mss`` of 0 or above 1,460, a ``peer_wscale`` above 14, a ``ring_log2`` outside 12 to 30 or a ``ring_base`` not aligned to the ring size. It is rejected with SESS_ACTIVE if the session is installed and not handed back, and with BUSY if the new generation would be one still held by live triggers of the session (see `Generations`_).

On success the session's generation advances by one, starting from 0 after reset so that the first install reports 1, every per-session table is written, and for TLS the round keys and the GHASH key are computed before the command completes. The DONE detail carries the new generation in bits [3:0]. From then on the session's snd_una equals snd_nxt, its congestion window is ten segments of ``mss`` bytes, and nothing is in flight.

SESS_HANDBACK
~~~~~~~~~~~~~

SESS_HANDBACK (``sid`` in bits [37:32] of word 0) asks the engine to return a session to you. It completes after the HANDBACK event, described under `Handback`_, has been queued. NO_SESSION is returned for a session that is not installed or already handed back.

TMPL_LOAD
~~~~~~~~~

TMPL_LOAD copies a template body from the host transmit buffer into the template store and sets its patch list. The body is the application payload (for TLS, the plaintext of the record).

.. table:: TMPL_LOAD word 0

   ======  ===========  ====================================================================
   Bits    Field        Meaning
   ======  ===========  ====================================================================
   40:32   tmpl         Template
   53:48   sid          Session the template sends on
   72:64   len          Body length in bytes, 1 to 256
   83:80   npatch       Patch fields, 0 to 8
   103:88  hbuf_offset  Byte offset of the body in the host transmit buffer, 16-byte aligned
   ======  ===========  ====================================================================

Words 1 and 2 each hold four patch descriptors, descriptor *i* in bits [32*(i mod 4)+31 : 32*(i mod 4)] of word 1 + i/4. ``words`` must be 1 + ceil(npatch/4).

.. table:: Patch descriptor

   =====  ======  ========================================================
   Bits   Field   Meaning
   =====  ======  ========================================================
   7:0    offset  First byte of the field in the body
   12:8   width   Field width in bytes
   16:13  kind    Patch kind, below
   31:24  arg     Counter index, summed range start or tick field, by kind
   =====  ======  ========================================================

.. table:: Patch kinds

   ====  =========  =======  ================================================================================================================================================
   Kind  Name       Width    Written value
   ====  =========  =======  ================================================================================================================================================
   0     BIN_CTR    1 to 8   Counter ``arg`` as an unsigned binary number, its low ``width`` bytes, big-endian
   1     ASCII_CTR  1 to 20  Counter ``arg`` in ASCII decimal, zero-padded, its low ``width`` digits
   2     BCD_TIME   6        Time of day as packed BCD: HH MM SS then six microsecond digits
   3     SUM8       3        Sum of body bytes [arg, offset) modulo 256, as three ASCII decimal digits
   4     TICK_BIN   1 to 8   Tick field ``arg`` (0 instr, 1 side, 2 price, 3 qty, 4 feed_seq, 5 feed_time), its low ``width`` bytes, big-endian. price and qty are signed, instr, feed_seq and feed_time are zero-extended, side is 0 or 1
   ====  =========  =======  ================================================================================================================================================

SUM8 is computed after every other field has been written, over the body bytes as they are sent, so a FIX checksum ``10=`` field with ``arg`` = 0 covers the whole message before it. The tick fields are those of the tick that fired the trigger.

TMPL_LOAD is rejected, changing nothing, with:

* BAD_FIELD for a template or session beyond the build, a ``hbuf_offset`` not 16-byte aligned or a body that runs past the buffer, a field that runs past ``len``, two fields that overlap, a width that does not fit its kind, a counter index of 2 or more, a tick field above 5, an unknown kind, or a SUM8 whose range ``[arg, offset)`` is empty (``arg`` not below ``offset``);
* BAD_LENGTH for ``len`` of 0 or above 256, or ``words`` that does not match ``npatch``;
* PATCH_LIMIT for more than 32 patched bytes, or patched bytes in more than 4 distinct 16-byte blocks of the body (blocks start at body offsets 0, 16, 32 and so on);
* NO_SESSION if the session is not installed;
* TMPL_IN_USE while any armed trigger, or any reserved fire not yet reported as FIRED or REFUSED, uses the template.

A SUM8 range may start inside another field, but BAD_FIELD is also returned for a SUM8 range that holds another SUM8 field and for two SUM8 ranges that start inside one field. When several checks fail, the first status in the list above is returned. The DONE detail is 0.

Each successful load invalidates everything the engine derived from the template's earlier body.

ARM and MODIFY
~~~~~~~~~~~~~~

ARM places a trigger. MODIFY changes an armed trigger in one step.

.. table:: ARM and MODIFY words

   ====  ======  =====  =====================================
   Word  Bits    Field  Meaning
   ====  ======  =====  =====================================
   0     43:32   trg    Trigger ID
   0     56:48   tmpl   Template to send
   0     64      side   Tick side to match, 0 bid, 1 ask
   0     67:65   cond   Price condition, below
   0     68      spec   0 none, 1 header
   0     79:72   fires  Fires allowed, 1 to 255
   0     119:88  instr  Instrument to match
   1     63:0    price  Signed trigger price in units of 1e-8
   ====  ======  =====  =====================================

.. table:: Price conditions

   ====  ====  ===========================
   Code  Name  A tick matches when
   ====  ====  ===========================
   0     ANY   always
   1     LE    tick price <= trigger price
   2     LT    tick price <  trigger price
   3     GE    tick price >= trigger price
   4     GT    tick price >  trigger price
   5     EQ    tick price == trigger price
   ====  ====  ===========================

Prices compare as signed 64-bit numbers. A tick matches a trigger when the instrument and side are equal, the condition holds, and the trigger has a fire left that no earlier tick has reserved.

The trigger sends on the session of its template. ARM is rejected with BAD_FIELD for a trigger or template ID beyond the build, ``fires`` of 0 or a condition above 5; NO_TEMPLATE if the template has never been loaded; NO_SESSION if the template's session is not installed; TRG_EXISTS if the ID is armed; and TABLE_FULL if no place is free under the placement rule. On success the DONE detail carries the place in bits [15:0] (bit 15 set for the CAM, then the CAM index in [4:0]; otherwise bank in bit 14, bucket in [13:2] and way in [1:0]) and the arming stamp in bits [47:24].

On a TLS session a newly armed template is fireable on both current records of its session at most 160 cycles after the ARM's completion event, when the session is idle and its keys are installed. A hit before then waits in its session's fire queue like any fire, and is refused with STALE if it waits longer than ``FIRE_WAIT_LIMIT``. After a record is consumed, every armed template of the session is fireable on the record two ahead within 160 cycles of the frame that consumed it. A successful TMPL_LOAD of a TLS template that needs more keystream blocks (ceil((``len`` + 1) / 16)) than every template loaded on its session before extends the keystream of both current records of the session. Templates that are fireable at the load stay fireable. A template whose precompute is under way at the load waits for the extension and a new precompute, and the 160-cycle bounds above do not cover it. A second fire of one tick starts within 3 cycles of the first frame's last beat when both records were fireable at the tick. If a record of the session was consumed less than about 130 cycles before the tick, the second fire can wait for that rebuild.

MODIFY takes the same words for an armed ID and replaces its template, side, condition, spec, fires and price. It keeps the arming stamp, so the trigger keeps its place in arming order. If the instrument changes, the trigger is placed again as an ARM would place it, with its old place counted as free. MODIFY is rejected with NO_TRIGGER for an ID that is not armed, including one whose last fire a tick ahead of the MODIFY has reserved, and otherwise as ARM is. The new ``fires`` counts from the MODIFY on: fires reserved before it are not taken from it.

DISARM
~~~~~~

DISARM (``trg`` in bits [43:32] of word 0) removes an armed trigger. Its DONE detail bits [1:0] give the outcome against ticks in flight, and bits [15:8] the number of that trigger's fires reserved and not yet reported.

.. table:: DISARM outcomes

   =====  =========  ===============================================================================================================================
   Value  Outcome    Meaning
   =====  =========  ===============================================================================================================================
   0      WON        The trigger was removed and no fire of it is outstanding
   1      LOST       The trigger was removed, and fires that ticks ahead of the DISARM reserved are still outstanding; each ends in FIRED or REFUSED
   2      EXHAUSTED  The trigger had no fire left; its last reserved fire is still outstanding; nothing was removed
   =====  =========  ===============================================================================================================================

The outcome and the count are taken when the DISARM runs in the trigger pipeline, so they cover exactly the ticks that entered before it. An ID whose last fire is reserved may be armed again before that fire is reported. A DISARM then removes the armed trigger, and its outcome and count cover every reserved fire of the ID not yet reported, whichever ARM it came from. A count of *n* means that *n* FIRED or REFUSED events of the ID follow the DISARM in the pipeline. Because the order between event sources is free, some of them can reach you before the DISARM's DONE. After a WON, no FIRED or REFUSED event of the ID follows the DONE until the ID is armed again.

DISARM of an ID that is neither armed nor exhausted with a fire outstanding completes with NO_TRIGGER.

HOST_SEND and RAW_SEND
~~~~~~~~~~~~~~~~~~~~~~

.. table:: HOST_SEND and RAW_SEND word 0

   =====  ===========  ===================================================
   Bits   Field        Meaning
   =====  ===========  ===================================================
   53:48  sid          Session (HOST_SEND only)
   79:64  hbuf_offset  Byte offset of the data in the host transmit buffer
   95:80  len          Bytes, 1 to 65,535
   =====  ===========  ===================================================

HOST_SEND sends ``len`` bytes of your data on a session, as one message (for TLS, as one record). RAW_SEND puts the ``len`` bytes on the wire as one complete frame, unchanged; this is how you send handshakes, ARP and other traffic through the port. A raw frame must be 14 to 1,518 bytes long; a longer one completes with BAD_LENGTH.

Both are rejected with BAD_LENGTH for a length out of range or data that runs past the buffer, and HOST_SEND with HANDED_BACK for a session that has been or is being handed back, and with NO_SESSION for one not installed since reset. A TLS message must fit one record: at most 16,384 bytes.

The command completes when the last byte has left in a frame that committed. The DONE detail carries ``len``. The buffer range belongs to the engine until then, so do not write it before the completion.

CTR_SET
~~~~~~~

CTR_SET writes ``value`` (bits [127:64]) into counter ``ctr`` (bits [47:40], 0 or 1) of session ``sid`` (bits [37:32]). BAD_FIELD is returned for a session beyond the build or a counter of 2 or more. Every install sets both counters of the session to 0.

Events
======

The event stream carries one event per transfer, with ``tlast`` on its last beat. ``tkeep`` is all ones except on the last beat of an RX or RX_RAW event, where it marks the valid payload bytes. Every event starts with this head.

.. table:: Event head

   ====  =====  ==================================
   Bits  Field  Meaning
   ====  =====  ==================================
   7:0   etype  Event type
   15:8  beats  Beats in this event, head included
   ====  =====  ==================================

.. table:: Event types

   =====  ========  =====  ================================================
   Value  Event     Beats  Sent when
   =====  ========  =====  ================================================
   0x01   DONE      1      A command completes
   0x02   FIRED     2      A fired frame has left whole
   0x03   REFUSED   1      A reserved fire was refused or its frame aborted
   0x04   RX        1 + n  In-order payload arrived on a session
   0x05   RX_RAW    1 + n  A frame for no session arrived
   0x06   HANDBACK  2      The engine returned a session to you
   =====  ========  =====  ================================================

The event FIFO holds 512 beats, of which the fire reserve keeps two beats for each hit of a tick and each of the 8 queued fires: 96 at full and layout size (40 hits) and 32 at formal size (8 hits). Received payload and RX_RAW frames use only the other beats (416 at full and layout size), so with the event stream stopped four RX events of 1,400 bytes (89 beats each) fit and the fifth payload is dropped.

Events from one source keep their order. The DONE events of SESS_INSTALL, SESS_HANDBACK, HOST_SEND and RAW_SEND come in the order in which these commands finish, so a send that waits for the window completes after later commands of that group. Every other DONE follows command order. The FIRED events of the hits of one tick follow arming order, except that of a hit held behind a started message of its own session, which comes when its frame commits. A REFUSED event is sent when its refusal is decided, so its place among the events of the other hits, earlier hits of the same trigger included, is free. The RX events of one session follow sequence order. The order between sources is free. No event is ever dropped. The event FIFO keeps room for the events of every fire that can be in flight, which received data never takes.

.. table:: DONE

   ======  ======  ===========================================
   Bits    Field   Meaning
   ======  ======  ===========================================
   31:16   tag     The command's tag
   39:32   opcode  The command's opcode
   47:40   status  Completion status
   127:64  detail  Per command, as described with each command
   ======  ======  ===========================================

.. table:: FIRED

   ====  =======  ===============  =====================================================
   Beat  Bits     Field            Meaning
   ====  =======  ===============  =====================================================
   0     21:16    sid              Session
   0     35:24    trg              Trigger
   0     48:40    tmpl             Template sent
   0     127:64   rec              TLS record sequence number used; 0 on a plain session
   1     79:0     time_first_beat  PTP time of the first beat, as described under `Time`_
   1     111:80   seq              Sequence number of the first payload byte
   1     127:112  len              TCP payload bytes
   ====  =======  ===============  =====================================================

.. table:: REFUSED

   =====  ======  =====================
   Bits   Field   Meaning
   =====  ======  =====================
   21:16  sid     Session
   35:24  trg     Trigger
   39:36  reason  Refusal reason, below
   52:44  tmpl    Template
   =====  ======  =====================

.. table:: RX and RX_RAW head

   =====  =====  ======================================================
   Bits   Field  Meaning
   =====  =====  ======================================================
   21:16  sid    Session (RX only)
   31:24  flags  TCP flags of the segment (RX only)
   47:32  len    Payload bytes that follow (RX) or frame bytes (RX_RAW)
   79:48  seq    Sequence number of the first payload byte (RX only)
   =====  =====  ======================================================

The head is followed by ``ceil(len / 16)`` beats of data. ``beats`` stops at 255 for a longer event; take the length from ``len``.

.. table:: HANDBACK

   ====  =======  =============  ========================================================
   Beat  Bits     Field          Meaning
   ====  =======  =============  ========================================================
   0     21:16    sid            Session
   0     27:24    reason         Handback reason, below
   0     63:32    snd_nxt        Next sequence number the host sends
   0     95:64    snd_una        Oldest unacknowledged sequence number
   0     127:96   rcv_nxt        Next sequence number expected from the peer
   1     63:0     rec_seq        Next TLS record sequence number
   1     95:64    ts_recent      Last TSval received
   1     111:96   partial_bytes  Bytes already sent of a message that was cut off, else 0
   1     127:112  peer_wnd       Peer's last window field, unscaled
   ====  =======  =============  ========================================================

Triggers
========

Placement
---------

The trigger table has two banks of buckets with four ways each (two at formal size) and a 32-entry overflow CAM. An instrument's bucket in each bank comes from two fixed hashes, so you can predict where an ARM lands. With ``rotl(x, n)`` a 32-bit left rotation:

.. code-block:: text

   m0 = instr ^ rotl(instr, 7) ^ rotl(instr, 19)
   h0 = m0[15:0] ^ m0[31:16]

   m1 = instr ^ rotl(instr, 13) ^ rotl(instr, 25) ^ 0x2545f491
   h1 = bitreverse16(m1[15:0]) ^ m1[31:16]

   bucket in bank 0 = h0 mod buckets per bank
   bucket in bank 1 = h1 mod buckets per bank

An ARM takes a free way in the bucket with fewer used ways, bank 0 on a tie, the lowest free way first. When both buckets are full, it looks, in order of bank 0 ways 0 to 3 and then bank 1 ways 0 to 3, for a resident whose other bucket has a free way. It moves the first one it finds there (to the lowest free way) and takes its place. This is one move, never a chain. Otherwise the ARM takes the lowest free CAM entry, and if the CAM is full it fails with TABLE_FULL. A background drain moves CAM entries back into bucket ways when a way frees. It takes the lowest CAM entry that has a free way in either of its buckets and places it as an ARM would (the bucket with fewer used ways, bank 0 on a tie, the lowest free way), one entry at a time. The drain uses update slots that no command takes, so the order between a move and a table command that follows the freeing command at once is free. Each move writes both places at once, and ticks see the trigger either in its old place or in its new one, never in both or neither.

Up to 8 bucket triggers and all 32 CAM triggers can share one instrument, so one tick can hit at most 40 triggers.

Arming stamps
-------------

Every ARM takes the next 24-bit arming stamp; ``STAMP_NEXT`` shows it. Hits are ordered by serial-number comparison of their stamps (a is older than b when ``(b - a) mod 2^24`` lies in 1 to 2^23 - 1). The order is exact while the stamps of the hits of one tick span less than 2^23. A trigger armed more than 8,388,607 ARMs before the newest should be armed again if its order against new triggers matters.

Generations
-----------

Every install of a session advances its 4-bit generation. A trigger records the generation of its template's session at ARM. A hit of a trigger whose generation is not the session's current one, or whose session is handed back, is refused with reason SESSION and removes the trigger. An install is rejected with BUSY while the session still has a live trigger of the generation the install would reuse, so a trigger can never fire on a later connection. Disarm the old triggers, or let ticks remove them, before the sixteenth install after their ARM.

Ticks, table updates and reservations
-------------------------------------

ARM, DISARM and MODIFY enter the same pipeline as ticks. A tick takes at most every other cycle, and table updates take the cycles between. A tick sees exactly the table updates that entered before it. When a tick and an update are ready in the same cycle, the tick enters first. An update enters only in a cycle in which the tick ahead of it, if any, has delivered its beat 1.

While ticks arrive at most one every two cycles, table updates never hold a tick; the only tick holds are the hit-queue rule and reset/initialization.

All candidates of a tick (8 bucket ways and 32 CAM entries) are compared at once. Every hit reserves one fire of its trigger at once, and the reservation applies to every later tick and every later table update, including moves and MODIFY. A trigger therefore never fires more often than its ``fires`` count, whatever the spacing of ticks and commands. A trigger whose last fire is reserved leaves the table at once and its ID may be armed again; DISARM reports it as EXHAUSTED until that fire is reported.

The hits of one tick go to the session table in arming order, oldest first, and their frames start on ``m_axis_tx`` in that order, also when they are on different sessions. A hit held behind a started message of its own session, or refused before its frame starts, does not hold back the later hits of its tick. A hit that the SESSION, KILL or RATE check refuses when its tick is compared is not part of that order. It goes to the session table in a cycle that no hit in arming order takes, so refused hits never hold the hits of a later tick. A reserved fire always ends in exactly one FIRED or REFUSED event.

Refusals
--------

.. table:: Refusal reasons

   =====  ===========  =================================================================================
   Value  Reason       The fire was refused because
   =====  ===========  =================================================================================
   0      PEER_WINDOW  The segment does not fit the peer's window, or a started message is blocked by it
   1      CWND         The segment does not fit the congestion window
   2      RING         The session's ring has no room for the segment
   3      RATE         The session's rate limit has no fire left
   4      KILL         ``CTRL.kill_all`` or the session's kill bit was set
   5      SESSION      The trigger's session was handed back or reinstalled
   6      STALE        The fire waited longer than ``FIRE_WAIT_LIMIT`` for its frame to start
   7      QUEUE_FULL   The fire queue was full: 4 fires of the session, or 6 of all sessions
   8      DESC         The session has no free segment descriptor
   =====  ===========  =================================================================================

The checks are made in the order SESSION, KILL, RATE, QUEUE_FULL, then, when the fire reaches the head of its session, PEER_WINDOW, CWND, RING, DESC and, until the frame's checksum beat, KILL again. The first that fails gives the reason. SESSION, KILL and RATE are first checked with the state of the cycle in which the tick is compared, two cycles after its beat 0 is accepted, and a hit that passes them is checked again as it leaves the trigger unit in arming order. A tick's hits of one session therefore take the bucket's last fires in arming order, and a bucket that was empty at the compare refuses every hit of the tick on that session.

* Window: the end of the segment, ``snd_nxt + len``, must not pass ``snd_una + (peer_wnd << peer_wscale)``. Here ``snd_nxt`` includes every frame issued ahead of this one and every byte of a message that has started, and ``len`` is the TCP payload (body length, plus 22 on a TLS session).
* Congestion: ``snd_nxt + len - snd_una`` must not exceed the larger of cwnd and ``cwnd_floor * mss``.
* Ring: ``snd_nxt + len - ring_tail`` must not exceed the ring size. Each ACK that advances snd_una sets ``ring_tail`` to snd_una when nothing is left in flight, and otherwise to ``snd_una - 1,460`` (the largest segment payload) if that is past the present ``ring_tail``. The segment that holds snd_una therefore keeps its whole ring space until its last byte is acknowledged. ``ring_tail`` is snd_nxt after SESS_INSTALL and never moves back.
* Rate: each session has a bucket of ``rate_burst`` fires that gains one fire every ``rate_period`` timer ticks, up to ``rate_burst``. The bucket is full after SESS_INSTALL, and the period is counted from the install's completion event, to within one timer tick. A fire that finds it empty is refused; every hit that passes the session and kill checks takes one. A fire that the bucket gains between a tick's compare and its second check can go to a later hit of that tick after an earlier one was refused.
* Queue: the hits of a tick wait in the hit queue for the port and are never refused for that. A fire is held behind a started message of its session from its hit until the message's last segment has left the port. A fire is refused with QUEUE_FULL only when it must join its session's fire queue while fires held behind a started message fill that session's 4 places, or 6 of the 8 places of all sessions, so that two places always stay for sessions with no started message. QUEUE_FULL is decided as the hit reaches the session table, so the QUEUE_FULL refusals of one session follow the order of their hits.

A refused fire consumes its reservation and changes no sequence, record or counter state.

The fire path
=============

With ``spec = header`` a fire starts its frame as soon as the trigger hits, before the window, congestion, ring, descriptor and late kill checks are known. They settle before the TCP checksum beat (beat 6, which carries bytes 48 to 55 and so the checksum in bytes 50 and 51, or 54 and 55 with 802.1Q). If one fails, the frame ends at or before that beat with ``tlast`` and ``tuser`` = 1, and a REFUSED event follows. With ``spec = none`` the frame starts only after every check has passed, and only a kill can end it. A fire frame that has passed its checksum beat always completes. A fire frame starts only when its payload, and on a TLS session its tag, can reach the checksum beat with the MAC taking every beat.

Tick to wire is measured from the cycle in which the tick's last beat is accepted to the cycle in which the frame's first beat is valid on ``m_axis_tx``. It is at most 12 cycles with ``spec = header`` on an idle port, in any session mode, with the table 75% full.

A TLS fire does not wait for its tag. Its template request and tag correction start when its hit enters the session table, and the frame starts at a fixed distance from that request, chosen so that the tag and the TCP payload sum are in by the checksum beat when the MAC takes a beat every cycle. The table gives the cycles of a TLS fire on an idle port, counted from the tick's last beat. A plain fire on the same path has beat 0 valid in cycle 10.

.. table:: Cycles of a TLS fire

   =====  ========================================================================================
   Cycle  Step
   =====  ========================================================================================
   0      The tick's last beat is accepted
   4      The oldest hit reaches the session table, which writes its template request from the session's issued record and counters
   5      The template unit takes the request. The descriptor, the session's counters and the template's patched blocks are read
   6      The field values are formed, and the GHASH correction is opened with the template and record
   7      The field byte under every byte of the patched blocks is found, and the precompute slot's valid bit is looked up
   8      Every field, SUM8 included, is placed in the patched blocks, and the precompute slot and the hash key powers are read. The frame builder takes the job
   9      The patched blocks reach the GHASH unit, their ciphertext is formed and the first two products are issued
   10     The other two products are issued, and the patched ciphertext is added to the slot's sum
   12     Beat 0 is valid on ``m_axis_tx``
   15     The tag is formed from the four products and the slot's tag base
   16     The tag and the TCP payload sum reach the frame builder
   18     Beat 6, with the TCP checksum, is valid when the MAC has taken every beat at once
   =====  ========================================================================================

A fire that waits for the port, behind a started message or for its precompute slot is prepared in the same way when it is chosen as the next job, and its frame starts at least 7 cycles after that.

The PEER_WINDOW, CWND, RING and DESC checks of the oldest hit of a tick on an idle port are decided in cycle 10 after the tick's last beat, 2 cycles after the frame builder takes the fire. A fire frame that fails one of them ends on the first beat offered after the cycle that follows the decision. With the MAC taking every beat at once, that is beat 2 of a plain fire and beat 0 of a TLS fire. The kill switch is read again for every beat up to the checksum beat. A kill whose register write response is valid at least 3 cycles before beat *k* is offered ends the frame on beat *k* at the latest, for *k* up to the checksum beat. A later kill can let the frame commit. With ``spec = header`` a kill does not end the frame before the beat on which a failed PEER_WINDOW, CWND, RING or DESC check would end it. A frame that fails any check runs to its checksum beat instead while a fire of its session waits behind it. The frame builder forms every beat up to the checksum beat in the cycle before it is offered, so a beat that the MAC holds never lets the next beat pass these checks.

The port is never preempted. A fire that finds a frame on the wire starts within 3 cycles of that frame's last beat. The engine prepares the next frame while the one ahead is on the wire, so a fire whose tick's last beat was accepted at least the tick-to-wire limit of 12 cycles before the cycle that follows that frame's last beat starts in that cycle, and the port does not idle between the two frames. This holds for fires of different sessions. A later fire of the same session starts within 3 cycles of the last beat of the frame ahead. Only a fire whose tick arrives later can leave idle cycles before its frame. When two triggers on one session hit the same tick, the second frame starts within 3 cycles of the first frame's last beat. It is prepared both on the assumption that the first frame commits and on the assumption that it aborts, and the first frame's checksum beat picks the variant, so its sequence number, record number, IP ID and counters are always the ones left by the frames that committed. A third or later fire of one tick on one TLS session uses a record two or more ahead of the first, so it can wait for that record's rebuild, up to 160 cycles after the frame that consumed a record (`ARM and MODIFY`_). The 3-cycle bound of a fire that finds a frame on the wire does not cover it.

When a frame ends, the engine takes the next ready job in this priority: fire, resend, control segment (ACKs and probes), then host segments and raw frames in command order. This holds for a host segment or raw frame that is already prepared and waits for the port: a fire of another session goes ahead of it. A job of a session is prepared in two variants against at most one earlier frame of that session that has not passed its checksum beat; a further job of the session waits for that beat. A host message starts, and takes its sequence and record numbers, only when no fire of its session is before its checksum beat. A frame after a resend of its session waits for the resend to end, because a resend whose DDR data runs dry can abort at any beat.

Frames
======

Every frame is Ethernet II with an optional 802.1Q tag, IPv4 and TCP.

.. table:: Frame layout without 802.1Q

   =====  ===============================================================================
   Bytes  Content
   =====  ===============================================================================
   0-5    Destination MAC (``dst_mac``)
   6-11   Source MAC (``src_mac``)
   12-13  0x0800 (with 802.1Q: 0x8100, TCI, then 0x0800, and every later byte moves by 4)
   14     0x45
   15     ``ip_tos``
   16-17  IPv4 total length
   18-19  IPv4 identification
   20-21  0x4000 (don't fragment)
   22     ``ip_ttl``
   23     6
   24-25  IPv4 header checksum
   26-29  Source address
   30-33  Destination address
   34-35  Source port
   36-37  Destination port
   38-41  Sequence number
   42-45  Acknowledgment number (``rcv_nxt``)
   46     Data offset: 0x80 with timestamps, 0x50 without
   47     Flags
   48-49  Window (``rcv_wnd``)
   50-51  TCP checksum
   52-53  0
   54-65  With timestamps: 0x01, 0x01, 0x08, 0x0a, TSval, TSecr (``ts_recent``)
   66-    Payload (54- without timestamps)
   =====  ===============================================================================

Every session segment carries ACK. Fires and the last segment of a host message also carry PSH. The IPv4 identification starts at the install's ``ip_id`` and advances by one for every frame of the session that leaves whole, resends and pure ACKs included. An aborted frame consumes nothing.

A fire's payload on a plain session is the template body with its fields patched. On a TLS session it is one TLS 1.3 record: the header 0x17 0x03 0x03 and the 16-bit length (body + 17), the ciphertext of the body followed by the content type byte 0x17, and the 16-byte tag. The record uses AES-GCM with the session key, the nonce ``iv XOR rec_seq`` (the record sequence number left-padded to 96 bits), and the five header bytes as additional data. A host message on a TLS session is sent the same way as one record, split into segments of at most ``mss`` bytes.

A fire commits when its last beat leaves whole. Then, and only then, snd_nxt advances by the payload length, the record number by one on a TLS session, the IP ID by one, and each counter the template patches by one.

Host sends and raw frames
=========================

HOST_SEND waits in its session's queue. A message starts when all of it fits the peer window, the congestion window (with its floor) and the ring, or when nothing of the session is unacknowledged and its first segment fits the peer window. Once started, each segment of at most ``mss`` bytes goes when it fits the peer window, the ring and the segment descriptors. The peer window is checked when the segment is issued to the frame builder, which can be a few frames before it starts on the port. A window that shrinks after that does not hold the segment back. If the peer drops it, it is resent like any lost segment. A segment that does not fit a small peer window is cut after a persist interval, as described under `Timers and congestion control`_. The sequence and record numbers of a message are assigned when it starts.

On a TLS session the message is sent as one record of ``len + 22`` bytes: the five header bytes, the ciphertext of the message and its content type byte, and the 16-byte tag. The start rule and the cut into segments apply to these record bytes, so a segment can end inside the ciphertext or inside the tag, and the last segment can carry only part of the tag. The record takes the next record number when the message starts. snd_nxt advances by each segment as it commits, and the record number advances by one when the last segment of the record commits.

.. table:: TLS message of 1,178 bytes with ``mss`` 500, starting at sequence S on record r

   =======  ========  ==============  ==========================================
   Segment  Sequence  Payload bytes   Record bytes
   =======  ========  ==============  ==========================================
   1        S         500             Header and the first 495 ciphertext bytes
   2        S + 500   500             Ciphertext bytes 495 to 994
   3        S + 1000  200             The last 184 ciphertext bytes and the tag
   =======  ========  ==============  ==========================================

All three segments carry record r, and PSH is set on segment 3 only.

Fires and messages meet only at message boundaries. A fire goes ahead of every message that has not started, and waits behind a message that has started. A message cannot start before its HOST_SEND is dispatched, so a tick that arrives while the command still waits in the queue fires ahead of it. If the next segment of that message does not fit the peer window, the fire is refused at once with PEER_WINDOW and starts no frame. A message that waits for ring room or a segment descriptor keeps the fire waiting. A fire waits behind a started message until the message's last segment has left the port. It is taken and prepared while that segment is on the wire, and checked at the head of its session with every segment of the message counted as committed. A fire with ``spec = header`` starts within 3 cycles of the segment's last beat, as for a fire that finds a frame on the wire, and takes its DESC outcome after the segment has committed. A fire with ``spec = none`` cannot be aborted, so its frame starts only once its DESC outcome is sure. If its session has a free segment descriptor for it, with the segment on the wire counted as committed, by the cycle before that segment's last beat, its frame starts within 3 cycles of that beat. The first descriptor that an ACK frees counts for such a fire from the 12th cycle after the ACK frame's last beat, so it is in time when that beat comes 13 or more cycles before the segment's last beat. Each further descriptor that the ACK frees counts 5 cycles after the one before it, and one cycle later for each descriptor that a lower-numbered session frees in the meantime. Otherwise the frame starts within 6 cycles of that beat, or the fire is refused with DESC and starts no frame. The DESC outcome is the same for both values of ``spec``. A fire that waits longer than ``FIRE_WAIT_LIMIT`` cycles for any reason is refused with STALE. The wait counts from the cycle in which the fire joins its session's fire queue until its frame starts, so a fire that has been taken for the port and then waits behind other frames or while ``CTRL.enable`` is 0 is refused too, and its frame never starts.

The start of a message is decided in the cycle *d* in which the session table reads the message from its session's queue, and confirmed in cycle *d* + 4, the first cycle in which its first segment can be taken for the frame builder. A hit is seen by the start rule from the fourth cycle after its tick's last beat is accepted until its fire is taken for the frame builder, wherever it waits in between (in the trigger unit's hit queue or in the session's fire queue). From its confirmation on, a start is held in every cycle in which a hit of its session is seen, until the first cycle in which it is offered without a hold. From then on it counts as started for the fires of its session. A hit whose tick's last beat is accepted in or before the cycle of the decision therefore always fires ahead of the message. A later hit fires ahead of it only if it is seen while the start is still held, and otherwise waits behind the whole message. On an idle engine the decision comes 11 cycles after the last beat of the HOST_SEND command is accepted on the command window, so a tick whose last beat is accepted up to 11 cycles after that beat fires first.

Each session queues up to 4 messages that have not completed; a further HOST_SEND on it completes with BUSY. Up to 8 raw frames wait in the raw queue, behind those that the engine has already taken for the port, so with the port held 14 RAW_SENDs are taken and the fifteenth completes with BUSY. Raw frames and host segments that are ready at the same frame boundary go in command order, but a raw frame never waits behind a message that its session's window holds back. Raw frames use no session state and are never retransmitted.

Retransmission
==============

Every committed payload, ciphertext and tag included, is written to its session's ring in DDR at ``ring_base + (seq mod ring size)``. Writes are split at the ring end and at 4 KiB boundaries. A byte is never overwritten before its whole segment is acknowledged, because a segment is only sent when the ring has room for it behind ``ring_tail`` (the RING check). Host messages wait for the same room. The ring space that an ACK releases is seen by every tick whose last beat comes 8 or more cycles after the ACK frame's last beat, whatever number of segments the ACK frees. While any resend read of a session is outstanding, from the request until the last line of the read has arrived from DDR, the RING check keeps counting from the first byte of the segment being read, even if that segment is acknowledged in the meantime. A resend reads the segment back only after every write of it has been acknowledged by DDR. Reads are whole 16-byte lines, so the first and last line of a resend may also cover bytes of a neighbouring segment whose write is still in flight. Those bytes are never used.

The engine keeps a descriptor for every unacknowledged segment, 32 per session. Three of them are kept for frames issued and not yet committed, so a fire or host segment passes the descriptor check only while its session has at most 29 descriptors in use (the descriptors per session less three in a smaller build). A session that sends one frame at a time therefore has at most 30 segments unacknowledged. An ACK frees the descriptors of the segments it covers one every 5 cycles, and at most one descriptor is freed a cycle over all sessions. A resend sends the segment byte for byte as first sent, with ACK as its only flag and a fresh acknowledgment number, window, timestamps, IP identification and checksum. A segment that the peer has acknowledged in part is resent whole, from its first byte. A resend changes no sequence state.

A resend is triggered by the third duplicate ACK (fast retransmit of the segment at snd_una), by a partial ACK in recovery, or by the retransmission timeout. After a timeout the engine goes back N from snd_una. The timeout resends the segment that holds snd_una, and every later ACK that moves snd_una but stays below the recovery point (snd_nxt at the timeout) starts the resend of the next segment not wholly acknowledged, as cwnd allows. Each such resend follows its ACK's last beat by at most the 220 cycles of a fast retransmit. The first beat of a fast retransmit follows the third duplicate ACK's last beat by at most 220 cycles, with DDR read latency of 100 to 160 cycles. A segment read in more than one burst starts at its first burst when that burst has at least 21 beats, and otherwise at the first beat of its last burst. If DDR data then runs dry inside the frame, the frame is aborted and sent again from a full buffer. A resend whose segment is acknowledged before its read is issued is dropped. A resend of a session that stops before the resend is sent is dropped, and its read buffer is freed once its read has arrived from DDR, so it never delays a resend of another session.

Receive path
============

Every received frame is parsed at line rate and held until both checksums are known at its last beat. A frame with a bad IPv4 or TCP checksum, or with ``tuser`` set, is dropped and counted. A frame whose four-tuple (source and destination address and port, seen from the engine) matches no installed session goes to you whole as RX_RAW. A frame with IPv4 options or an 802.1Q tag is taken as a segment of the session that its four-tuple names, whatever the session's ``vlan_en``. A frame is kept only if it fits the 16 KiB receive FIFO, and its event must fit the event FIFO outside the fire reserve, head included. The longest RX_RAW frame, and the longest payload of one RX event, is therefore 6,640 bytes at full and layout size and 7,664 bytes at formal size. A longer one is dropped and counted in ``RX_NO_ROOM``.

A session segment is processed in this order:

* RST with a sequence number in the receive window, ``rcv_nxt`` up to but not including ``rcv_nxt + (rcv_wnd << own_wscale)``, hands the session back (reason RST). Nothing else of that segment is taken, so HANDBACK reports snd_una and the peer window as they were before it. Any other RST is ignored.
* The acknowledgment number: if it lies after snd_una and not after the committed snd_nxt, snd_una moves to it, descriptors of fully acknowledged segments are freed, and RTT and congestion state are updated. If it equals snd_una, carries no payload, does not change the window and data is outstanding, it counts as a duplicate ACK. The window field, scaled by ``peer_wscale``, becomes the peer window. TSval becomes ``ts_recent`` when the segment is in order.
* Payload at ``rcv_nxt`` is delivered as an RX event and ``rcv_nxt`` advances. Payload at any other sequence number is dropped and a duplicate ACK (a pure ACK for ``rcv_nxt``) is sent at once, as a control segment. A segment that starts before ``rcv_nxt`` and ends after it is dropped whole in the same way, and its TSval is taken. On an idle port its first beat follows the segment's last beat within 200 cycles. If the event FIFO has no room for the payload's whole event outside the fire reserve, the payload (and a FIN with it) is dropped unacknowledged and counted, and ``rcv_nxt`` does not move. The segment's acknowledgment number, window and timestamp are still taken.
* FIN in order hands the session back (reason FIN) after the FIN's sequence number; ``rcv_nxt`` in the HANDBACK event does not include the FIN.

A session is stopped from the moment it stops (at once for RST, RETRIES, KEEPALIVE, DDR_ERROR and DRAIN_LIMIT, at the end of its drain for HOST and FIN) until its HANDBACK event. The receive path learns of the stop within three cycles. From then on, payload and FIN of the session are dropped: no RX event is sent, no acknowledgment is queued, no counter moves and ``rcv_nxt`` stays. The peer sends that data again after you take the session back. Payload delivered before the receive path learned of the stop is counted, so ``rcv_nxt`` in the HANDBACK event always ends at the last RX event of the session.

An ACK for received data rides on the next segment the session sends, or goes as a pure ACK, as described under `Timers and congestion control`_.

Timers and congestion control
=============================

The engine keeps the RFC 6298 retransmission timer. One segment per round trip is timed, never a retransmitted one, and its round trip in timer ticks updates SRTT and RTTVAR in fixed point with gains 1/8 and 1/4. The timeout is SRTT + max(1, 4 * RTTVAR), bounded by ``RTO_MIN`` and ``RTO_MAX``, and ``RTO_INIT`` until the first sample. ``RTO_INIT`` is used as written, not bounded by ``RTO_MIN`` and ``RTO_MAX``. Each timeout resends the segment at snd_una and doubles the interval up to ``RTO_MAX``; an ACK of new data restarts it. The ``RETRY_LIMIT``-th timeout in a row hands the session back (reason RETRIES). Timeouts 1 to ``RETRY_LIMIT`` - 1 each resend the segment; the last one resends nothing.

Congestion control is NewReno (RFC 6582) with slow start and congestion avoidance by byte counting (RFC 5681). The congestion window starts at ten segments, and the window used for the congestion check never falls below ``cwnd_floor * mss``. The third duplicate ACK outside recovery sets ssthresh to max(flight / 2, 2 * mss), resends the segment at snd_una and sets cwnd to ssthresh + 3 * mss. Each further duplicate ACK in recovery adds mss. A partial ACK resends the next segment and takes the newly acknowledged bytes off cwnd, adding mss back when at least mss was acknowledged. An ACK at or beyond the recovery point sets cwnd to ssthresh and ends recovery. A timeout sets ssthresh the same way and cwnd to one segment.

The timers take the facts of every received segment and every committed frame at any rate the ports allow. Segments of one session that arrive before the timers have handled the earlier ones are handled together. The newest snd_una and window then count. In slow start the window grows by at most ``mss`` for each ACK that advanced snd_una, and a partial ACK resends only the segment at the newest snd_una. Duplicate ACKs that come before the first or after the last advance handled together count one by one, and duplicates between two such advances are not counted. In-order segments handled together are acknowledged by one pure ACK, and one left over starts the delayed-ACK timer. A round trip is timed from the cycle in which the timers handle the commit of the timed segment, at most a few tens of cycles after it left.

A pure ACK goes out after the second in-order segment, or ``DELACK`` timer ticks after the first, unless a frame of the session carries the acknowledgment first. A host segment that fits the peer window is sent whatever the window is against ``mss``, so a short last segment goes into a window between its length and ``mss`` at once. The persist timer runs only while the next host segment of the session does not fit the peer window and nothing of the session is in flight. It starts at the first timer tick at which both hold, and it stops when a segment with payload is sent or when the window reaches ``mss``. Its first interval is ``PERSIST`` timer ticks, and the interval doubles after every probe or persist send up to ``RTO_MAX``. When the window is zero, each interval ends with a probe while a segment waits, until the window opens. When the window is not zero but smaller than the next segment of a started message, the interval ends with a persist send of the part of that segment that fits the window, at least one byte and never past the window. The rest of the segment is then the next segment. The interval goes back to ``PERSIST`` when a segment fits the window again. A message that has not started waits for the start rule of `Host sends and raw frames`_ and sends no persist segment. When ``KEEPALIVE_IDLE`` is not zero and nothing has been received for that long, keepalive probes go every ``KEEPALIVE_INTVL``, and the ``KEEPALIVE_PROBES``-th unanswered probe hands the session back (reason KEEPALIVE). That is, ``KEEPALIVE_PROBES`` probes go on the wire, and the handback comes one ``KEEPALIVE_INTVL`` after the last of them. A probe of either kind is a pure ACK with the sequence number ``snd_una - 1``. Retransmission and the persist timer keep running while a handback drains a started message. Every interval is at most 2^31 - 1 timer ticks.

Handback
========

.. table:: Handback reasons

   =====  ===========  ==============================================================
   Value  Reason       Cause
   =====  ===========  ==============================================================
   0      HOST         SESS_HANDBACK
   1      RST          RST received
   2      FIN          FIN received
   3      RETRIES      ``RETRY_LIMIT`` timeouts in a row
   4      KEEPALIVE    ``KEEPALIVE_PROBES`` unanswered keepalives
   5      DDR_ERROR    A DDR error response for the session's ring
   6      DRAIN_LIMIT  A started message could not finish in ``HANDBACK_DRAIN_LIMIT``
   =====  ===========  ==============================================================

A handback stops new messages and fires on the session at once; hits that arrive later are refused with SESSION. A frame already on the wire finishes. Queued sends complete with HANDED_BACK. For HOST and FIN, a message that has already started is finished first, so the peer never holds part of a record. When the handback finds a started message or a frame of the session in flight (issued to the frame builder and not yet ended), the drain ends once the last byte of the message has left in a frame that committed and the peer has acknowledged every byte of the session (snd_una equals snd_nxt). A segment that the peer loses meanwhile is resent as any lost segment. Otherwise the drain ends at once, also with bytes unacknowledged, which the HANDBACK event then reports. The HOST_SEND completes with OK when its last byte has left, before the HANDBACK event. If the drain cannot end within ``HANDBACK_DRAIN_LIMIT`` timer ticks, the session stops as for RST and the event reason is DRAIN_LIMIT. The bytes from ``snd_una`` to ``snd_nxt`` of the HANDBACK event are then unacknowledged, and you can resend them from the ring, where each byte lies at ``ring_base + (seq mod ring size)``. While it drains, the session keeps every timer, and a RST, the retry limit or a keepalive failure stops it with that reason.

For RST, RETRIES, KEEPALIVE, DDR_ERROR and DRAIN_LIMIT the session stops at once. A session stops 22 cycles after the last beat of an in-window RST segment when the timer unit has nothing else waiting. Segments and frames of other sessions that wait ahead of it in the timer unit can add up to 36 cycles plus one per session (100 at full size), as long as the session table takes the timer unit's requests. Every frame of the session that has not started by then is dropped without a beat, whether it is a host segment, a fire, a control segment or a resend. A dropped fire is reported as REFUSED with reason SESSION. Acknowledgments and windows that arrive after the stop are not taken, so ``snd_una``, ``rcv_nxt``, ``ts_recent`` and ``peer_wnd`` in the HANDBACK event are those of the stop. The other fields are taken after the frame on the wire has ended:

* ``partial_bytes`` holds the bytes of the cut message that left in committed frames. On a TLS session these are record bytes as they went on the wire, header and tag bytes included. If the frame on the wire carried the last segment of the message, the message is complete, its HOST_SEND completes with OK and ``partial_bytes`` is 0.
* ``snd_nxt`` is the first sequence number of the cut message plus ``partial_bytes``.
* A cut record counts as consumed only if at least one byte of it was sent. ``rec_seq`` is then one past the cut record. When no byte was sent, the record is given back and ``rec_seq`` is the number of the cut record, which you use for your next record.

A message that is cut completes with HANDED_BACK, and its DONE detail carries the bytes already sent, the same number as ``partial_bytes`` (0 when none was sent). The HANDBACK event is sent only after every drop is done, every ring write of the session has its DDR response and no resend read of it is outstanding. An error response counts as the response of a ring write. From the stop on, the session starts no new resend read, and a resend read that still waits for the write response of its segment is dropped unread. A read already issued runs to its last beat before the HANDBACK event. A reinstall of the session can therefore never meet a frame of the old one. The ring contents stay in DDR for you.

A host segment that the frame builder has taken but not yet begun to stage is dropped without being read or sealed. A segment that it has begun to stage is finished, a TLS segment sealed at 16 bytes in two cycles, and then dropped from the staging buffer unread. When the stop finds ``m_axis_tx`` idle, ``m_axis_evt`` ready and no ring write or resend read of the session outstanding, a HANDBACK for RST therefore starts on ``m_axis_evt`` at most ceil(``mss`` / 8) + 64 cycles after the last beat of the RST segment on ``s_axis_rx``. The 64 cycles cover the path from the receive port to the frame builder, the start and end of the staging, and the path from the drop to the event stream. When a frame of the session is on ``m_axis_tx``, or ring writes or a resend read of it are outstanding, the same bound counts from the latest of the frame's last beat, the DDR write response of the session's last ring write and the last beat of that resend read.

A session that has been handed back can be installed again in any mode. Its sequence and record numbers, queues and segmentation then come from the new install alone, so a session that moves between plain TCP, AES-128 and AES-256 keeps nothing of the earlier mode.

Where requests meet
===================

.. table:: Outcomes of requests that meet

   ======================================================  =========================================================================================================================================================
   Requests                                                Outcome
   ======================================================  =========================================================================================================================================================
   Tick and ARM, DISARM or MODIFY ready in the same cycle  The tick enters first and does not see the update. DISARM reports the outcome.
   Two ticks on triggers with fires left                   Each fire is reserved by the first tick that hits it; no trigger fires more than its count.
   A tick and a drain move or an ARM displacement          The moved trigger is seen in exactly one place, with every earlier reservation applied.
   Fire and host send on one session                       Message-boundary ordering, under `Host sends and raw frames`_.
   ACK and a fire's window check                           The check uses the window state of four cycles earlier, so an ACK that reaches the session table in those cycles is not seen. The window an ACK gives is seen, with the ring space and the first segment descriptor it releases (`Retransmission`_), by every tick whose last beat comes 8 or more cycles after the ACK frame's last beat. Each further descriptor that a cumulative ACK frees is seen 5 cycles after the one before it, and one cycle later for each descriptor that a lower-numbered session frees in the meantime.
   Handback and a fire in flight                           A frame on the wire finishes; fires not yet started are refused with SESSION.
   TMPL_LOAD and an armed trigger or a reserved fire       TMPL_LOAD completes with TMPL_IN_USE.
   CTR_SET and a frame in flight that uses the counter     The counter takes the set value, then advances for each such frame that commits.
   Resend and a new segment on one session                 A resend whose segment is acknowledged before its read is issued is dropped. While a resend read is outstanding, ring room counts from the segment read. 
   Host buffer write and a send that reads the same bytes  Order free: the frame carries old or new bytes. Write only after the send's DONE.
   Second install while installed                          SESS_ACTIVE.
   Event FIFO full                                         The source waits; fire events use their reserve; received data is dropped unacknowledged.
   ======================================================  =========================================================================================================================================================

Limits
======

.. table:: Limits

   ===============================  ==========================
   Limit                            Value
   ===============================  ==========================
   Template body                    256 bytes
   Patch fields per template        8
   Patched bytes per template       32
   Distinct 16-byte blocks patched  4
   Fires per trigger                255
   Arming stamp                     24 bits
   Session generation               4 bits
   Segment descriptors per session  32
   Fires queued                     4 per session, 8 in all, 6 of them behind started messages
   Fire payload                     278 bytes, one segment whatever ``mss`` is
   Hits per tick                    40
   Command queue                    64 words
   Event FIFO                       512 beats
   HOST_SEND length                 65,535 bytes (TLS: 16,384)
   Ring size                        4 KiB to 1 GiB
   DDR transactions outstanding     16 reads and 16 writes
   ===============================  ==========================

Errors
======

A command that fails changes nothing and completes with its status. A DDR error response hands the affected session back with reason DDR_ERROR, counts in ``DDR_ERRORS`` and sets ``IRQ_STATUS[2]``. A received frame with an error is dropped and counted. The engine never drops an event.

