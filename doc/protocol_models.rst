Protocol models
===============

The ordering and replay rules of the engine are checked with two Murphi
models before the commit logic of ``mz_sess``, ``mz_rtx`` and ``mz_tmr`` is
written. ``model/mz_proto.m`` describes the session protocol at the level of
messages between the host, the engine and the exchange peer.
``model/mz_commit.m`` describes the commit pipeline of ``mz_sess`` cycle by
cycle, together with the select stage of ``mz_trig`` that feeds it. Both are
explicit-state models for rumur, kept at the smallest size at which the
requests they are about can collide.

Running the models
------------------

You run the models with ``make model``, which calls ``model/run.sh``. The
script makes four configurations of the message model from its file by
editing the text. The run as written is checked in three parts, one for
each group of handback causes, as described under `Parts of the run as
written`_: ``mz_proto_host``, ``mz_proto_close`` and ``mz_proto_stop``.
The fourth configuration, ``mz_proto_loss``, has lost frames and is
described under `Runs with a lost frame`_. The script needs the Debian
package ``rumur`` and a C compiler. For each run it generates the verifier,
compiles it with ``cc -O2 -mcx16 -pthread``, runs it and prints every 200th
progress line, the hit count of every cover point and one result line with
the states, the wall time and the CPU time of the verifier. The last line
counts the models that passed and failed, and the script exits non-zero
when a model fails, when rumur or the compiler is missing, or when a model
runs past its time limit.

.. code-block:: console

   $ apt-get install -y rumur
   $ model/run.sh
   ...
   mz_proto_host: cover "persist send into a small window" hit 1498 times
   ...
   mz_proto_host: PASS, 1451828 states explored, 142 s, CPU 41 s
   ...
   mz_commit: PASS, 104526 states explored, 54 s, CPU 13 s
   model: 5 passed, 0 failed

Everything the script writes goes to ``build/model/`` (the configurations'
model files, generated C, verifiers and the full log of each run). Two
environment variables change its defaults:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``MODEL_THREADS``
     - 2
     - Threads of each verifier
   * - ``MODEL_TIME_LIMIT``
     - 300
     - Seconds a verifier may run before the model counts as failed

When a model fails, the log holds the error and the trace that leads to it,
one rule (message or cycle) per step, with the state variables that changed.

Results
-------

The figures below were measured with ``make model`` at the script's
defaults (two threads) on an eight-core machine shared with other jobs, on
six of its cores, at a load average of 30 to 55. At such a load a verifier
thread gets a fifth of a core or less, so the wall time follows the load.
The CPU time (user and system, over both threads) is the steadier figure.
Both times run from the start of the verifier, so they leave out
generating and compiling it, and include the proof of the liveness
properties. The state counts do not depend on the machine.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - CPU time
     - Wall time
     - Result
   * - ``mz_proto_host``
     - 1,451,828
     - 6,790,979
     - 41 s
     - 142 s
     - No error, no deadlock, liveness proved, every cover point hit
   * - ``mz_proto_close``
     - 1,728,884
     - 7,630,415
     - 48 s
     - 253 s
     - No error, no deadlock, liveness proved, every cover point hit
   * - ``mz_proto_stop``
     - 959,291
     - 4,476,797
     - 27 s
     - 169 s
     - No error, no deadlock, liveness proved, every cover point hit
   * - ``mz_proto_loss``
     - 1,891,830
     - 9,631,883
     - 49 s
     - 177 s
     - No error, no deadlock, liveness proved, every cover point hit
   * - ``mz_commit``
     - 104,526
     - 855,259
     - 13 s
     - 54 s
     - No error, liveness proved

The run as written was also checked in one piece, with the script's
verifier options, at a load average of about 60. It explored 3,301,845
states with no error in 608 s, of which 101 s were CPU time, so in one
piece it does not fit the time limit at such a load. Before the parts, a
``make model`` run with the run as written in one piece failed at a load
of about 55, because ``mz_proto`` ran past the limit after 32 s of CPU
time.

The shipped models include the fixes listed under `Counterexamples and test
cases`_.

Message model
-------------

The message model has three processes and five channels.

.. list-table::
   :header-rows: 1

   * - Process or channel
     - Contents
   * - Host
     - Installs the session, arms both triggers, disarms the first, sends
       one message, may ask for the session back, and reads every event
   * - Engine
     - Command decoder, trigger entries, fire queue, frame scheduler, ring
       writer, retransmission with go-back-N, persist timer, receive path
       and handback
   * - Peer
     - Receives segments in any order, drops a segment that arrives ahead of
       a gap, acknowledges cumulatively and once per run in part, and while
       the engine owns the session closes, shrinks and opens its window and
       may send RST or FIN
   * - Command queue
     - Host to engine, two entries, in order
   * - Event stream
     - Engine to host, in order, read as it is written
   * - Wire to the peer
     - Two frames, delivered in any order
   * - Wire to the engine
     - One frame (ACKs are cumulative, so a later ACK covers a lost one)
   * - DDR
     - Ring of two payload units, one write per segment, write responses in
       order, one error response when the run's handback cause is a DDR
       error

Sequence numbers count payload units. A fire is one segment of one unit and
one TLS record. The host message is one record of two units, sent as one
segment because the segment size is two units. A persist send into a
window of one unit splits it into two segments of one unit each. The peer
window takes the values 0, 1 and 2 units.

Each run has one main cause of handback: RST, FIN, exhausted retries,
keepalive failure, host request or DDR error. The first event of one of
these kinds chooses it, and the other kinds cannot happen for the rest of
the run. While a handback drains a started message, the timers keep
running, so in every run an RST, the retry limit or a keepalive failure can
end the drain. The handback drain limit, the retransmit timer, keepalive
failure and the fire wait limit are events that can happen at any time
their condition holds.

A timeout or the first duplicate ACK resends the segment that holds
``snd_una`` and sets the recovery point to ``snd_nxt``. Every later ACK that
moves ``snd_una`` below the recovery point owes the resend of the next
segment not wholly acknowledged, and the resends owed go one at a time, at
any later step (the model has no cwnd). The specification does not say
whether "next" is counted from the segment resent last or from
``snd_una``. The two readings differ when an ACK ends inside the segment
resent last, so the model lets either reading choose the segment, and both
must pass.

A message that its receiver does not expect in its state is an error. The
host checks every completion against its open commands, every fire event
against the triggers it armed, and the HANDBACK event against its view of
who owns the session. The peer checks every unit it takes, so data must
arrive with no gap in records and a record is never left half sent before
the next one starts.

.. list-table:: Properties of the message model
   :header-rows: 1

   * - Property
     - Where it is checked
   * - The session is owned by the host or the engine, never both
     - Invariant over both views of ownership
   * - No frame on a handed-back session
     - Every frame the engine sends, and every FIRED event the host reads
   * - No record nonce covers two different ciphertexts
     - Every payload unit on the wire, against the history of the wire
   * - Every sequence number carries the same bytes each time it is sent
     - Every payload unit on the wire, resends included
   * - No ring byte is overwritten before its whole segment is acknowledged,
       or while a resend reads it
     - Every ring write
   * - No resend reads before its write response, or reads a slot that was
       written again
     - Every resend
   * - A resend frame never runs dry
     - Every resend, with the start rule of split reads
   * - Records reach the peer whole and in order, across fires and host
       messages
     - Every unit the peer takes in order
   * - Fires of a trigger never exceed its count, and a DISARM reports the
       true outcome
     - Every FIRED, REFUSED and DISARM completion at the host
   * - HANDBACK reports exactly the state the host needs
     - At the HANDBACK event, against the ring and the wire history
   * - No deadlock
     - Every reachable state has a next step or is a finished run
   * - Handback always completes, and every queued fire is answered
     - Liveness properties

The host is not simulated after a handback. Instead, the HANDBACK event is
checked against what the host would need to take over: every
unacknowledged unit must be in the ring with the bytes that were sent (or
the run ended on a DDR error), the reported ``snd_nxt`` and record number
must be the next unused ones, and a message that was cut must be reported
with exactly the units already sent. ``partial_bytes`` is 0 both when no
message was cut and when a message was cut before its first byte, so the
host finds a cut message from the record number. The records below it
belong to its FIRED events and its completed messages, and one record more
belongs to the cut message.

The model also has cover points, and a cover point that no state reaches
fails the run. Each stands for a rule of the specification that the model
must exercise.

.. list-table:: Cover points of the message model
   :header-rows: 1

   * - Cover point
     - Rule it exercises
   * - Persist send into a small window
     - A started message whose next segment does not fit a window that is
       not zero sends the part that fits
   * - Whole resend of a partly acknowledged segment
     - A partly acknowledged segment is resent from its first byte
   * - Ring space held by a partly acknowledged segment
     - The RING check counts from the start of the oldest segment not wholly
       acknowledged
   * - Go-back-N resend after a timeout
     - After a timeout, an ACK below the recovery point resends the next
       segment
   * - Resend after a partial ACK in fast recovery
     - The same after a fast retransmit
   * - ACK inside the segment resent last
     - The two readings of "next segment" choose different segments
   * - RST ends a drain, retry limit ends a drain, keepalive failure ends a
       drain
     - The timers and the receive path keep running during a drain
   * - FIN drain finishes the started record
     - FIN finishes a started message before the handback
   * - RST in mid-record
     - The record of a cut message counts as consumed
   * - Handback of a started message with no byte sent
     - The same, for a message cut before its first byte

Keeping the state space small
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The message model stores once the states that differ only in what no rule
reads. None of the following measures removes a behaviour of the model.

* The wire to the peer is kept sorted, data before probes and then by
  sequence number and length. The peer takes its frames in any order, so
  two states with the same frames in another order are one.
* The cause of handback stays undefined until its first event. Runs of
  different causes share every state before it, where a cause chosen at
  reset kept six copies of them.
* The ring, the wire history and the record contents are undefined after
  the HANDBACK event, because only the handback check reads them.
* The peer changes its window, resets and closes only while the engine owns
  the session. Such a frame before the install or after the handback goes
  to the host and changes nothing in the engine.
* A tick hits every armed trigger. A tick that hits only some of them
  leaves the same states as one that lands between the two arms or after
  the disarm, because the host arms the triggers one command at a time and
  disarms only the first.

Together these measures took the run as written from 6,501,232 to
3,301,845 states and the second configuration from 1,949,155 to 1,891,830
states. The second configuration gains little, because its runs already
kept to one cause and one trigger.

What the message model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* One install per run, so the session generation, stale entries of an
  earlier generation and the busy status of SESS_INSTALL are not checked.
* One tick, two triggers with a count of one each, and one host message of
  two units. Repeated fires of one trigger are checked in the commit model.
* In the run as written no frame is lost on the wire. The peer drops a
  segment that arrives ahead of a gap, and the retransmit timer can expire
  whenever data is in flight, which covers the resends a loss causes. Lost
  frames are in the second configuration, below.
* In the run as written the ring holds two units, so a fire and the message
  are never in flight together, and a segment is resent only while at most
  one other segment is in flight. The second configuration has a ring of
  three units.
* The peer changes its window at most twice, closes or shrinks it only
  while the engine holds data that it can block, and acknowledges part of
  a segment at most once.
* Fast retransmit on the first duplicate ACK instead of the third. cwnd,
  NewReno window arithmetic, RTT estimation, backoff and timestamps are not
  modeled, and one timeout per run resends (a second one ends the run on
  the retry limit).
* Keepalive probes are not sent. A keepalive failure can happen whenever
  nothing is in flight.
* The event stream has no back-pressure, so the event reserve of the
  specification is not checked here.
* Split resend reads are checked only for the frame's start rule. The
  timing argument behind it (a first burst of at least 21 beats covers the
  60-cycle spread of DDR latency) is not in the model.
* Keystream and precompute slots, job queues and the trigger table
  pipeline are in the commit model instead.
* RAW_SEND, received payload, non-session frames, MODIFY and the kill
  switch.

Parts of the run as written
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In one piece the run as written takes longer than the time limit on a
loaded machine, so the script checks it in three parts. Each part adds an
assumption that allows only some causes of handback. The cause stays
undefined until its first event, so every part explores the states before
that event, and together the parts reach every state of the whole run.

.. list-table::
   :header-rows: 1

   * - Part
     - Causes of handback
     - Cover points left out
   * - ``mz_proto_host``
     - Host request
     - FIN drain finishes the started record
   * - ``mz_proto_close``
     - FIN and RST
     - None
   * - ``mz_proto_stop``
     - DDR error, exhausted retries and keepalive failure
     - The three causes that end a drain, FIN drain finishes the started
       record, and RST in mid-record

Every cover point that a part leaves out is reached in another part. The
three causes that end a drain still do so in every part that has a drain.

Runs with a lost frame
~~~~~~~~~~~~~~~~~~~~~~

The second configuration sets ``LOSSES`` to 1, ``RING_UNITS`` and
``WINDOW_MAX`` to 3, and ``TRIGGERS`` to 1. In each run one frame may be
lost at any step while the engine owns the session, either a frame on its
way to the peer (data or probe), which frees its wire slot at once, or an
ACK on its way to the engine. With a ring and a peer window of three units,
the fire and the two-unit message can be in flight together, so resends,
ring writes and partial acknowledgments meet segments of both kinds. Two
cover points show it: a fire sent while message data is unacknowledged,
and a message segment sent while the fire is unacknowledged. A third, a
run that ends after a lost frame, shows that losses are recovered. In the
run as written these three hold trivially. The second configuration
reported no error, so it adds no test case.

To stay within the time limit, the second configuration leaves out:

* the second trigger, so the DISARM races the only fire, and a fire queue of
  two entries is never full;
* every handback cause but the host's request. The request drains a
  started message, and the retry limit, an RST or a keepalive failure can
  still end the drain, but a FIN, a DDR error and a handback on exhausted
  retries, on an RST or on a keepalive failure outside a drain are checked
  only in the run as written;
* a second lost frame, and the loss of an RST or FIN.

The second configuration was also run once with every handback cause, by
taking out the assumption "causes of runs with losses", with the script's
verifier options. It explored 3,877,151 states and reported no error, no
deadlock and no unproved liveness property, so losses add no test case for
any cause either. It took 1,107 s at a load average of about 60 (110 s of
CPU time), so it is not part of ``model/run.sh``.

Commit model
------------

The commit model has one rule, the clock. Each firing is one cycle, and its
parameters are the inputs of that cycle: a tick, an ACK or window update,
the end of a keystream rebuild, a background table move and the fire wait
limit. Every stage reads the registers as they were at the start of the
cycle and writes its results for the next one, so a stall or bypass exists
only where it is written out.

The model holds these tables and registers:

.. list-table::
   :header-rows: 1

   * - State
     - Contents
   * - Trigger entries
     - Remaining fire count (2 and 1), registered reservations, one
       background move in flight
   * - Fire queue
     - Two entries
   * - Issued and committed copies
     - Sequence unit (the IP ID moves with it), record number, application
       counter
   * - Job queue
     - Two entries, each in one or two variants, each variant with the
       record and counter its tag correction and TCP sum were computed for
   * - Frame builder
     - One frame of four beats, checksum at beat 1, keystream read at beats
       2 and 3, commit at beat 3
   * - Keystream and precompute slots
     - Two slots (record mod 2), each with a rebuild in progress, its
       computed flag and a queued rebuild request
   * - Host message
     - Queued, started, next segment, record
   * - Peer state
     - ``snd_una`` and the peer window (up to three units), ring of three
       units

Its checks are:

* A frame commits only with the committed copy's numbers, so sequence
  units, records and counters advance only on whole frames and in order.
* The issued copy is never behind the committed copy, and equals it when
  no frame, job or started message is left.
* A job never starts while it still has two variants.
* A frame's payload reads the keystream slot of its own record, and its tag
  correction was computed for its own record and counter.
* A rebuild is only asked for the record that is next in its slot.
* The fire counts of the trigger entries plus the reservations and the
  fires taken always add up to the armed count, and no trigger fires more
  than its count.
* An ACK never acknowledges data that has not committed.
* From every state, a state with no queued fire, no job and no frame can be
  reached.

What the commit model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* One session, so other sessions never compete for the port or the job
  queue.
* Resends, control segments and raw frames. They are not in the issued or
  committed copies (see the rules below), so they would only delay frames.
* Three ticks, which with counts of 2 and 1 give at most three fires, one
  host message of two segments, three ACKs and two window changes.
* Frames of four beats. Real frames are longer, which only widens the
  windows the model already covers.
* The rebuild takes any number of cycles, and the wait limit can refuse a
  queued fire in any cycle, so neither has its specified value.
* Only the first trigger entry moves, once per run.

Rules taken to write the models
-------------------------------

The following rules are not stated, or not stated exactly, in the design
description. Both models depend on them, and the specification must state
them.

Host commands and handback
~~~~~~~~~~~~~~~~~~~~~~~~~~

#. Every command completes with exactly one completion event. SESS_HANDBACK
   completes after the HANDBACK event of its session, or with NO_SESSION
   when the session was already handed back, in which case the HANDBACK
   event came earlier.
#. A SESS_HANDBACK or FIN that arrives while the session is already
   handing back changes nothing, and the HANDBACK event keeps the first
   reason. A SESS_HANDBACK that arrives then still completes after the
   HANDBACK event.
#. When the handback drain limit expires, the HANDBACK event has the reason
   DRAIN_LIMIT and reports the bytes of the started message already sent,
   as for an RST.
#. HANDBACK reports ``snd_una``, ``snd_nxt``, the next unused record number
   and, for a started message, the bytes already sent. The record of a
   started message counts as consumed.
#. The HANDBACK event is written only after every ring write of the session
   has its response and no resend read of the session is outstanding. A
   resend read that is outstanding when the session stops is discarded when
   its data returns. A frame already on the wire when the session stops is
   finished.
#. A hit on a session that is handing back, and every fire still queued
   when a session stops, is refused with reason session. A hit on a trigger
   of a session that has been handed back frees the entry.
#. Messages still queued when a session stops complete with an error
   status.
#. While a handback drains a started message, an RST, the retry limit or a
   keepalive failure ends the drain at once with its own reason.
#. ``partial_bytes`` is 0 both when no message was cut and when a message
   was cut before its first byte, whose record still counts as consumed.
   You tell the two apart by counting records. The records below the
   reported record number belong to the session's FIRED events and
   completed messages, and a record left over belongs to the cut message,
   which you must then send whole under that number. The specification
   does not say this (see `A message cut before its first byte`_).

Retransmission and the ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~

#. A resend request whose segment is wholly acknowledged before its read is
   issued is dropped. A partly acknowledged segment is resent whole.
#. While a resend read is outstanding, the ring space it reads stays
   allocated. The ring space check of a new frame measures from the older
   of the first byte of the oldest segment not wholly acknowledged and the
   first byte of that read.
#. A resend read waits until the written-through sequence number covers the
   whole segment.
#. Fast retransmit happens only outside recovery. A timeout or fast
   retransmit sets the recovery point to ``snd_nxt``, and recovery ends
   when an ACK reaches it.
#. Each ACK that moves ``snd_una`` below the recovery point owes one resend.
   Owed resends go one at a time, each after the resend in progress has
   been sent. The specification does not say whether the next segment not
   wholly acknowledged is counted from the segment resent last or from
   ``snd_una``. They differ when an ACK ends inside the segment resent last,
   where the second reading resends that segment again. The message model
   checks both, and both pass.
#. A persist send is a segment with its own descriptor, and the rest of the
   split segment is the next segment, so a resend sends each part as it
   was first sent.
#. Resends and control segments are left out of the issued and committed
   copies in the models. The specification lets them advance the IP ID like
   every other frame, so the session table holds any later job of the
   session until a resend ends, because a resend whose DDR data runs dry is
   aborted at any beat. The models do not check that hold.

Commit pipeline
~~~~~~~~~~~~~~~

#. The issued copy advances when a job is written into the job queue. A job
   prepared behind a fire that has not reached its checksum beat carries
   two variants, and the issued copy then holds the numbers of the variant
   in which that fire commits.
#. A job is prepared in two variants against at most one fire that has not
   reached its checksum beat. Another job of the same session waits until
   that fire's checksum beat.
#. The outcome of a checksum beat picks the variant of every queued job that
   follows the frame, including a job written into the queue in the same
   cycle.
#. An abort at the checksum beat rewinds the issued copy by exactly what the
   aborted frame consumed, in the same cycle.
#. A host message starts (and takes its record number) only when no fire of
   its session is before its checksum beat.
#. The window and ring checks at the checksum beat read ``snd_una`` and the
   peer window as registered before that cycle. An ACK that arrives in the
   same cycle is seen by the next check. The check can therefore refuse a
   frame that a check one cycle later would have passed, never the reverse.
#. The record of a host message counts as committed when its first segment
   commits.
#. A rebuild asked for while its slot still holds the record two back, with
   that slot's own rebuild not yet written, is queued and starts when the
   earlier write is done.
#. A table move applies every reservation not yet written to the entry,
   including a reservation registered in the cycle of the move's read.

The decisions already taken
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The six decisions settled after the second review of the design are built
into the models as follows.

.. list-table::
   :header-rows: 1

   * - Decision
     - Model and check
   * - Each variant of a second fire has its own patched fields, tag
       correction and TCP sum
     - Commit model. Every variant records the record and counter it was
       computed for, and the payload beats check them.
   * - Reservations are tracked by trigger ID and applied by every move
     - Commit model. The fire counts are conserved through a move, and no
       trigger fires more than its count.
   * - Fires behind a message blocked by the peer window are refused at
       once, every queued fire has a wait limit, and a full fire queue
       refuses the hit
     - Both models. The refusal reasons peer_window, stale and queue_full,
       and the liveness property that every queued fire is answered.
   * - The rebuild of record r+2 starts early but writes only after the fired
       frame's last payload byte
     - Commit model. Payload beats check the tag of the slot they read.
   * - Keepalive failure stops at once, FIN and host request finish a started
       message within the drain limit
     - Message model. The peer's record check and the HANDBACK check.
   * - A split resend starts on its first burst only when that burst has at
       least 21 beats, otherwise on its last burst
     - Message model. The resend never runs dry.

To confirm that the models notice each decision, each was also run with the
decision taken out. Without decision 1 the commit model reports a tag
correction computed for other patched fields, without decision 2 it reports
a fire count that is not conserved, and without decision 4 it reports a
payload read from the slot of another record. Two variants of the message
model were run the same way. With the RING check counting from ``snd_una``
instead of the first byte of a partly acknowledged segment, and the ring
overwrite check taken out, it reports a resend that reads a ring slot
written again (268,781 states). With the record number of a message taken
when HOST_SEND is dispatched instead of when the message starts, it reports
records out of order at the peer (2,412 states). These variants are not part
of ``model/run.sh``. After the state space was cut as described under
`Keeping the state space small`_, the second variant was run again on the
whole run as written. It still fails, after 300 states, now on a HANDBACK
that counts a record no frame used.

Counterexamples and test cases
------------------------------

The models found five faults in the design description with its six
decisions applied. The models as shipped contain the fix of each, listed
among the rules above, and pass. Each case below is written as a top-level
test.

Resend reads ring space that a newer frame took
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Found by the message model. A fire at sequence s commits and its ring write
completes. The retransmit timer expires and a resend of s is requested. The
peer's ACK for s then arrives, which frees the ring space of s, and a host
message starts whose segment is written over the same ring offset. The
resend read is issued afterwards and sends the new bytes under sequence s.
The same happens when the ACK arrives while the resend read is outstanding
and a new frame's ring write reaches DDR before the read.

Fix: a resend request whose segment is acknowledged before its read is
issued is dropped, and ring space under an outstanding resend read stays
allocated.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected outcome
   * - Ring at its smallest size on a TLS session. Fire one segment, let the
       retransmit timer expire for it, and hold the DDR write response so
       that the resend read cannot start. Acknowledge the segment, then
       release the write response and send host messages that fill the
       ring past the segment's offset.
     - The resend does not go out. No frame on the wire carries the
       segment's sequence numbers with other bytes, and the captured
       records decrypt.
   * - The same, but acknowledge the segment while its resend read is
       outstanding (DDR read latency 160 cycles) and issue host sends at
       once.
     - The host sends wait for the ring space until the read returns. The
       resend, if sent, is byte-identical to the original.

Abort at the checksum beat while a follower is written into the job queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Found by the commit model. A fire is on the wire before its checksum beat,
and a second fire of the same session is prepared in both variants in the
cycle in which the first reaches its checksum beat and aborts. The checksum
beat picks the variant only of jobs already in the queue, so the new job
keeps both variants and no rule chooses between them when it starts.

Fix: the outcome of the checksum beat also applies to the job written in the
same cycle.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected outcome
   * - Two triggers on one TLS session, hit by two ticks with a gap swept
       over every cycle around the first frame's checksum beat. The peer
       window is too small for the first frame.
     - At every gap the first frame is aborted and REFUSED with reason
       peer_window, and the second leaves whole on record r at sequence s
       (the first frame's numbers) with a correct tag and checksum.
   * - The same sweep with a window that fits both frames.
     - Both leave, with sequence, record, IP ID and order ID advancing by
       one each.

Host message starts behind a fire that later aborts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Found by the commit model at a peer window and ring of three units. A fire
on record r at sequence s is before its checksum beat and the fire queue is
empty, so a queued host message starts and takes record r+1 and sequence
s+1. The peer window then closes and the fire aborts. The message's first
segment commits at s+1, which leaves a hole at s and a record never sent.

Fix: a host message starts only when no fire of its session is before its
checksum beat.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected outcome
   * - TLS session with an armed spec=header trigger and a queued HOST_SEND
       whose record fits the window only together with the fire. Tick, then
       close the peer window with an ACK timed to reach the fire before its
       checksum beat.
     - The fire is REFUSED with reason peer_window. The message goes out on
       record r at sequence s, with no hole, and decrypts.

Rebuild asked for while its slot still holds the record two back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Found by the commit model. Two fires on records r and r+1 pass their
checksum beats, so both slots start their rebuilds (for r+2 and r+3). The
rebuilds are slow, and before the first is written a host message starts
and takes record r+2. The message can no longer abort, so the rebuild for
r+4 is asked for while the slot still holds r.

Fix: such a rebuild request is queued and starts when the earlier write is
done.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected outcome
   * - Two hits on one TLS session in one tick that both leave, with a
       HOST_SEND queued behind them, and 16 armed templates so that the
       rebuild is slow.
     - All three records decrypt. The next fire on the session waits for
       its slot or is REFUSED with reason stale, and never carries a stale
       tag.

Move reads an entry in the cycle a tick reserves it
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Found by the commit model with a first reading of the second decision that
applied only reservations registered after the move's read. A tick reserves
a fire of a trigger with a count of two in the same cycle in which a CAM
drain move reads that entry. The move writes the count it read, without
that reservation, so the trigger could fire three times.

Fix: a table move applies every reservation not yet written to the entry,
including one registered in the cycle of its read.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected outcome
   * - A fires=2 trigger placed in the overflow CAM. Free a bucket way so
       that the drain moves it, and sweep a matching tick over the cycles
       around the move. Send two more matching ticks.
     - The trigger fires exactly twice. The third tick gets no FIRED or
       REFUSED event for it, and a DISARM afterwards reports lost.

A message cut before its first byte
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Found by the message model with a host that reads ``partial_bytes`` alone.
A HOST_SEND starts on an idle session and takes record r, and the session
stops before the message's first segment leaves (for example an RST that
arrives while another session's frame holds the port). HANDBACK reports record r+1
and ``partial_bytes`` 0, which is also what it reports when no message was
cut. A host that takes over at record r+1 leaves the peer waiting for
record r. The engine does what the specification says, so this case is not
a failing test. The specification must say how you find the cut record. The
shipped model counts records as described under `Host commands and
handback`_.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected outcome
   * - Two TLS sessions. A 1,460-byte HOST_SEND on the first, then a
       HOST_SEND on the second that starts while the first one's segment is
       on the wire, and an RST for the second session that arrives before
       that segment ends.
     - HANDBACK of the second session with reason RST, ``partial_bytes`` 0
       and ``rec_seq`` one above the record of its last FIRED event or
       completed message. Its HOST_SEND completes with HANDED_BACK and 0
       bytes, and no byte of the cut record is on the wire.
