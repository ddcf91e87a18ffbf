-- Session protocol of the engine

const
  TRIGGERS: 2;
  FIRE_COUNT: 1;
  TICKS: 1;
  MESSAGE_UNITS: 2;
  SEQ_LIMIT: 4;
  RECORD_LIMIT: 3;
  RING_UNITS: 2;
  WINDOW_MAX: 2;
  RETRY_LIMIT: 1;
  FIRE_QUEUE: 2;
  COMMAND_QUEUE: 2;
  WIRE_SLOTS: 2;
  REPLY_SLOTS: 1;
  CONTENT_LIMIT: 3;
  WINDOW_CHANGES: 2;
  PARTIAL_ACKS: 1;
  LOSSES: 0;
  DUPACK_THRESHOLD: 1;

type
  trigger_t: 0..TRIGGERS-1;
  count_t: 0..FIRE_COUNT;
  seq_t: 0..SEQ_LIMIT;
  record_t: 0..RECORD_LIMIT;
  content_t: 0..CONTENT_LIMIT;
  units_t: 0..MESSAGE_UNITS;
  unit_index_t: 0..MESSAGE_UNITS-1;
  window_t: 0..WINDOW_MAX;
  ring_index_t: 0..RING_UNITS-1;

  reason_t: enum { R_RST, R_FIN, R_RETRIES, R_KEEPALIVE, R_HOST, R_DDR, R_DRAIN_LIMIT };
  refusal_t: enum { F_PEER_WINDOW, F_RING, F_STALE, F_QUEUE_FULL, F_SESSION };

  command_kind_t: enum { C_INSTALL, C_ARM, C_DISARM, C_HOST_SEND, C_HANDBACK };
  command_t: record
    kind: command_kind_t;
    trigger: trigger_t;
    seq: seq_t;
    rec: record_t;
  end;

  event_kind_t: enum {
    V_INSTALL_DONE, V_INSTALL_ERROR, V_ARM_DONE, V_ARM_ERROR,
    V_DISARM_WON, V_DISARM_LOST, V_SEND_DONE, V_SEND_ERROR,
    V_FIRED, V_REFUSED, V_HANDBACK, V_HANDBACK_DONE, V_HANDBACK_ERROR
  };
  event_t: record
    kind: event_kind_t;
    trigger: trigger_t;
    refusal: refusal_t;
    reason: reason_t;
    una: seq_t;
    nxt: seq_t;
    rec: record_t;
    sent: units_t;
    remaining: count_t;
  end;

  -- bytes of one payload unit and their place in a TLS record
  payload_t: record
    content: content_t;
    rec: record_t;
    part: unit_index_t;
    last: boolean;
  end;

  -- frames on the wire toward the peer
  segment_kind_t: enum { S_DATA, S_PROBE };
  segment_t: record
    kind: segment_kind_t;
    seq: seq_t;
    units: units_t;
    data: array [unit_index_t] of payload_t;
  end;

  -- frames from the peer
  reply_kind_t: enum { P_ACK, P_RST, P_FIN };
  reply_t: record
    kind: reply_kind_t;
    ack: seq_t;
    window: window_t;
  end;

  engine_state_t: enum { E_FREE, E_ACTIVE, E_DRAIN, E_STOP };
  read_split_t: enum { SPLIT_NONE, SPLIT_SHORT_FIRST };
  resend_state_t: enum { RS_IDLE, RS_WAIT_WRITE, RS_READ };
  next_reading_t: enum { NEXT_AFTER_LAST_RESEND, NEXT_AT_UNA };

  session_t: record
    state: engine_state_t;
    reason: reason_t;
    una: seq_t;
    nxt: seq_t;
    rec: record_t;
    window: window_t;
    segment_start: array [seq_t] of boolean;
    dupacks: 0..DUPACK_THRESHOLD;
    recovery: boolean;
    after_timeout: boolean;
    recover: seq_t;
    resend_next: seq_t;
    resends_due: 0..SEQ_LIMIT;
    retries: 0..RETRY_LIMIT;
    queued: 0..1;
    started: boolean;
    msg_sent: units_t;
    msg_rec: record_t;
    probe: boolean;
    fires: array [0..FIRE_QUEUE-1] of trigger_t;
    fire_count: 0..FIRE_QUEUE;
    written: seq_t;
    writes: array [ring_index_t] of seq_t;
    write_count: 0..RING_UNITS;
    resend: resend_state_t;
    resend_seq: seq_t;
    resend_units: units_t;
    request: boolean;
  end;

  ring_slot_t: record
    seq: seq_t;
    data: payload_t;
    good: boolean;
  end;

  entry_t: record
    armed: boolean;
    count: count_t;
  end;

  host_state_t: enum { H_OWN, H_INSTALLING, H_ENGINE, H_HANDBACK_ASKED };
  host_trigger_state_t: enum { T_IDLE, T_ARMING, T_ARMED, T_DISARMING, T_DONE };
  host_trigger_t: record
    state: host_trigger_state_t;
    seen: count_t;
    remaining: count_t;
  end;

  host_t: record
    state: host_state_t;
    installed: boolean;
    sends: 0..1;
    send_open: 0..1;
    send_ok: boolean;
    fired: 0..TRIGGERS;
    handback_open: boolean;
    triggers: array [trigger_t] of host_trigger_t;
  end;

  peer_t: record
    rcv_nxt: seq_t;
    rec_next: record_t;
    in_record: boolean;
    open_rec: record_t;
    open_part: unit_index_t;
    window: window_t;
    closed: boolean;
    fin_sent: boolean;
  end;

var
  commands: array [0..COMMAND_QUEUE-1] of command_t;
  command_count: 0..COMMAND_QUEUE;
  to_peer: array [0..WIRE_SLOTS-1] of segment_t;
  to_peer_count: 0..WIRE_SLOTS;
  to_engine: array [0..REPLY_SLOTS-1] of reply_t;
  to_engine_count: 0..REPLY_SLOTS;

  session: session_t;
  ring: array [ring_index_t] of ring_slot_t;
  table: array [trigger_t] of entry_t;
  ticks_left: 0..TICKS;
  cause: reason_t;
  window_changes_left: 0..WINDOW_CHANGES;
  partial_acks_left: 0..PARTIAL_ACKS;
  losses_left: 0..LOSSES;

  host: host_t;
  peer: peer_t;

  -- history of the wire, for the data invariants
  history: array [seq_t] of payload_t;
  rec_content: array [record_t] of content_t;
  next_content: content_t;

-- Channel helpers

procedure push_command(c: command_t);
begin
  assert command_count < COMMAND_QUEUE "command queue overflow";
  commands[command_count] := c;
  command_count := command_count + 1;
end;

procedure pop_command();
begin
  for i: 0..COMMAND_QUEUE-2 do
    if i + 1 < command_count then
      commands[i] := commands[i + 1];
    endif;
  endfor;
  command_count := command_count - 1;
  undefine commands[command_count];
end;

-- Host event handling

-- The host takes the session over from the HANDBACK event and the ring
-- alone: it resends every unacknowledged unit from the ring, finishes an
-- open record from its own copy and starts its next record at the reported
-- numbers.
procedure check_handover(v: event_t);
var slot: ring_index_t;
    cut: -1..RECORD_LIMIT;
begin
  for q: seq_t do
    if q < v.nxt then
      if isundefined(history[q].content) then
        error "handback reports data that was never sent";
      endif;
    elsif !isundefined(history[q].content) then
      error "handback reports fewer bytes than were sent";
    endif;
    if q >= v.una & q < v.nxt then
      slot := q % RING_UNITS;
      if isundefined(ring[slot].seq) then
        error "ring lost unacknowledged data";
      elsif ring[slot].seq != q then
        error "ring lost unacknowledged data";
      elsif isundefined(ring[slot].good) then
        error "handback before a ring write response";
      elsif ring[slot].good then
        if ring[slot].data != history[q] then
          error "ring holds other bytes than were sent";
        endif;
      elsif v.reason != R_DDR then
        error "ring write failed without a DDR error handback";
      endif;
    endif;
  endfor;
  for r: record_t do
    if r < v.rec & isundefined(rec_content[r]) then
      error "handback counts a record that no frame used";
    endif;
    if r >= v.rec & !isundefined(rec_content[r]) then
      error "handback reports a record number already used";
    endif;
  endfor;
  -- Records go to fires and messages in order, so the host finds a cut
  -- message's record by counting its FIRED events and completed messages.
  cut := v.rec - host.fired;
  if host.send_ok then
    cut := cut - 1;
  endif;
  if cut > 1 then
    error "handback reports records the host cannot account for";
  endif;
  if cut = 1 then
    if v.sent = MESSAGE_UNITS then
      error "handback reports a whole message as cut";
    elsif v.sent > 0 then
      if history[v.nxt - 1].rec != v.rec - 1 | history[v.nxt - 1].part != v.sent - 1 then
        error "handback reports the open record wrongly";
      endif;
    else
      for q: seq_t do
        if q < v.nxt then
          if history[q].rec = v.rec - 1 then
            error "handback hides bytes of the cut record";
          endif;
        endif;
      endfor;
    endif;
  else
    if v.sent != 0 then
      error "handback reports bytes of a message that was not cut";
    endif;
    if v.nxt > 0 then
      if !history[v.nxt - 1].last then
        error "handback leaves a record open without saying so";
      endif;
    endif;
  endif;
end;

procedure host_fire_seen(t: trigger_t);
begin
  if host.triggers[t].state = T_IDLE | host.triggers[t].state = T_ARMING then
    error "fire event for a trigger that is not armed";
  endif;
  if host.triggers[t].seen = FIRE_COUNT then
    error "trigger fired more than its count";
  endif;
  host.triggers[t].seen := host.triggers[t].seen + 1;
  if !isundefined(host.triggers[t].remaining) then
    if host.triggers[t].seen + host.triggers[t].remaining > FIRE_COUNT then
      error "trigger fired after its disarm won";
    endif;
  endif;
end;

procedure host_event(v: event_t);
begin
  switch v.kind
  case V_INSTALL_DONE:
    if host.state != H_INSTALLING then error "unexpected install completion" endif;
    host.state := H_ENGINE;
    host.sends := 0;
  case V_INSTALL_ERROR:
    error "install refused";
  case V_ARM_DONE:
    if host.triggers[v.trigger].state != T_ARMING then error "unexpected arm completion" endif;
    host.triggers[v.trigger].state := T_ARMED;
  case V_ARM_ERROR:
    if host.triggers[v.trigger].state != T_ARMING then error "unexpected arm completion" endif;
    host.triggers[v.trigger].state := T_DONE;
    host.triggers[v.trigger].remaining := FIRE_COUNT;
  case V_DISARM_WON, V_DISARM_LOST:
    if host.triggers[v.trigger].state != T_DISARMING then error "unexpected disarm completion" endif;
    host.triggers[v.trigger].state := T_DONE;
    host.triggers[v.trigger].remaining := v.remaining;
    if host.triggers[v.trigger].seen + v.remaining > FIRE_COUNT then
      error "disarm reports more fires left than were never used";
    endif;
    if (v.kind = V_DISARM_WON) != (v.remaining > 0) then
      error "disarm outcome disagrees with the fires left";
    endif;
  case V_SEND_DONE, V_SEND_ERROR:
    if host.send_open = 0 then error "unexpected send completion" endif;
    host.send_open := 0;
    host.send_ok := v.kind = V_SEND_DONE;
  case V_FIRED:
    if host.state != H_ENGINE & host.state != H_HANDBACK_ASKED then
      error "frame fired on a session the engine does not own";
    endif;
    host_fire_seen(v.trigger);
    host.fired := host.fired + 1;
  case V_REFUSED:
    host_fire_seen(v.trigger);
  case V_HANDBACK:
    if host.state != H_ENGINE & host.state != H_HANDBACK_ASKED then
      error "unexpected handback";
    endif;
    host.state := H_OWN;
    check_handover(v);
  case V_HANDBACK_DONE, V_HANDBACK_ERROR:
    -- the request completes after the HANDBACK event, or with an error when
    -- the session was already handed back
    if !host.handback_open | host.state != H_OWN then
      error "unexpected handback completion";
    endif;
    host.handback_open := false;
  else
    error "unknown event";
  endswitch;
end;

-- The host reads every event as it is written, so the event stream adds no
-- interleavings of its own.
procedure push_event(v: event_t);
begin
  host_event(v);
end;

-- Order of two frames on the wire, data before probes, then by sequence
-- number and length
function segment_before(a: segment_t; b: segment_t): boolean;
begin
  if a.kind != b.kind then
    return a.kind = S_DATA;
  elsif a.kind = S_PROBE then
    return false;
  elsif a.seq != b.seq then
    return a.seq < b.seq;
  else
    return a.units < b.units;
  endif;
end;

-- The peer takes the frames in any order, so the wire is kept sorted and
-- two states that differ only in the order of its frames are one.
procedure push_segment(s: segment_t);
var i: 0..WIRE_SLOTS;
    placed: boolean;
begin
  assert to_peer_count < WIRE_SLOTS "wire to peer overflow";
  i := to_peer_count;
  placed := false;
  while !placed do
    if i = 0 then
      placed := true;
    elsif segment_before(s, to_peer[i - 1]) then
      to_peer[i] := to_peer[i - 1];
      i := i - 1;
    else
      placed := true;
    endif;
  end;
  to_peer[i] := s;
  to_peer_count := to_peer_count + 1;
end;

procedure take_segment(n: 0..WIRE_SLOTS-1);
begin
  for i: 0..WIRE_SLOTS-2 do
    if i >= n & i + 1 < to_peer_count then
      to_peer[i] := to_peer[i + 1];
    endif;
  endfor;
  to_peer_count := to_peer_count - 1;
  undefine to_peer[to_peer_count];
end;

procedure send_reply(k: reply_kind_t; a: seq_t; w: window_t);
var r: reply_t;
begin
  undefine r;
  r.kind := k;
  if k = P_ACK then
    r.ack := a;
    r.window := w;
  endif;
  assert to_engine_count < REPLY_SLOTS "wire to engine overflow";
  to_engine[to_engine_count] := r;
  to_engine_count := to_engine_count + 1;
end;

procedure take_reply();
begin
  to_engine_count := 0;
  undefine to_engine[0];
end;

-- Event builders

procedure event_plain(k: event_kind_t);
var v: event_t;
begin
  undefine v;
  v.kind := k;
  push_event(v);
end;

procedure event_trigger(k: event_kind_t; t: trigger_t);
var v: event_t;
begin
  undefine v;
  v.kind := k;
  v.trigger := t;
  push_event(v);
end;

procedure event_disarm(t: trigger_t; left: count_t);
var v: event_t;
begin
  undefine v;
  if left > 0 then
    v.kind := V_DISARM_WON;
  else
    v.kind := V_DISARM_LOST;
  endif;
  v.trigger := t;
  v.remaining := left;
  push_event(v);
end;

procedure event_refused(t: trigger_t; f: refusal_t);
var v: event_t;
begin
  undefine v;
  v.kind := V_REFUSED;
  v.trigger := t;
  v.refusal := f;
  push_event(v);
end;

-- Wire history checks

procedure record_data(s: seq_t; p: payload_t);
begin
  if isundefined(history[s].content) then
    history[s] := p;
  elsif history[s] != p then
    error "two different payloads at one sequence number";
  endif;
  if isundefined(rec_content[p.rec]) then
    rec_content[p.rec] := p.content;
  elsif rec_content[p.rec] != p.content then
    error "record nonce covers two different ciphertexts";
  endif;
end;

procedure make_payload(var p: payload_t; c: content_t; r: record_t; part: unit_index_t; last: boolean);
begin
  p.content := c;
  p.rec := r;
  p.part := part;
  p.last := last;
end;

function fresh_content(): content_t;
var c: content_t;
begin
  c := next_content;
  next_content := next_content + 1;
  return c;
end;

-- Engine helpers

function engine_owns(): boolean;
begin
  return session.state != E_FREE;
end;

function fits_window(units: seq_t): boolean;
begin
  return session.nxt + units <= session.una + session.window;
end;

-- First unit of the segment that holds a unit already sent
function segment_first(q: seq_t): seq_t;
var s: seq_t;
begin
  assert q < session.nxt "segment of a unit not sent";
  s := 0;
  for i: seq_t do
    if i <= q then
      if session.segment_start[i] then
        s := i;
      endif;
    endif;
  endfor;
  return s;
end;

-- End of the segment that starts at a unit already sent
function segment_end(s: seq_t): seq_t;
var e: seq_t;
begin
  e := session.nxt;
  for i: seq_t do
    if i > s & i < e then
      if session.segment_start[i] then
        e := i;
      endif;
    endif;
  endfor;
  return e;
end;

-- A partly acknowledged segment keeps its whole ring space, and so does a
-- segment under an outstanding resend read.
function ring_tail(): seq_t;
var t: seq_t;
begin
  t := session.una;
  if session.una < session.nxt then
    t := segment_first(session.una);
  endif;
  if session.resend = RS_READ & session.resend_seq < t then
    t := session.resend_seq;
  endif;
  return t;
end;

function fits_ring(units: seq_t): boolean;
begin
  return session.nxt + units <= ring_tail() + RING_UNITS;
end;

-- The ring writer holds at most a ring of data without its write response.
function writer_room(units: seq_t): boolean;
begin
  return session.nxt + units <= session.written + RING_UNITS;
end;

-- Units in flight that belong to a host message, or to a fire
function message_in_flight(): boolean;
begin
  return exists q: seq_t do
    q >= session.una & q < session.nxt & (history[q].part = 1 | !history[q].last)
  end;
end;

function fire_in_flight(): boolean;
begin
  return exists q: seq_t do
    q >= session.una & q < session.nxt & history[q].part = 0 & history[q].last
  end;
end;

function message_left(): units_t;
begin
  return MESSAGE_UNITS - session.msg_sent;
end;

function message_blocked(): boolean;
begin
  return session.started & !fits_window(message_left());
end;

procedure refuse_head_fire(f: refusal_t);
begin
  event_refused(session.fires[0], f);
  for i: 0..FIRE_QUEUE-2 do
    if i + 1 < session.fire_count then
      session.fires[i] := session.fires[i + 1];
    endif;
  endfor;
  session.fire_count := session.fire_count - 1;
  undefine session.fires[session.fire_count];
end;

-- Hand one payload unit to the ring writer.
procedure write_unit(p: payload_t; first: boolean);
var slot: ring_index_t;
    old: seq_t;
begin
  slot := session.nxt % RING_UNITS;
  if !isundefined(ring[slot].seq) then
    old := ring[slot].seq;
    if segment_end(segment_first(old)) > session.una then
      error "ring byte overwritten before its segment is acknowledged";
    endif;
    if session.resend = RS_READ & old >= session.resend_seq &
       old < session.resend_seq + session.resend_units then
      error "ring byte overwritten under a resend read";
    endif;
  endif;
  ring[slot].seq := session.nxt;
  ring[slot].data := p;
  undefine ring[slot].good;
  record_data(session.nxt, p);
  session.segment_start[session.nxt] := first;
  session.nxt := session.nxt + 1;
end;

-- Send one segment of new data. The ring and window checks are made by the
-- caller.
procedure send_segment(s: segment_t);
begin
  assert session.state = E_ACTIVE | session.state = E_DRAIN "frame on a session the engine does not own";
  assert fits_ring(s.units) & writer_room(s.units) "frame started without ring space";
  assert s.seq = session.nxt "segment is not the next data";
  session.writes[session.write_count] := session.nxt;
  session.write_count := session.write_count + 1;
  for i: unit_index_t do
    if i < s.units then
      write_unit(s.data[i], i = 0);
    endif;
  endfor;
  push_segment(s);
end;

procedure stop_session(why: reason_t);
begin
  session.state := E_STOP;
  session.reason := why;
  session.dupacks := 0;
end;

procedure end_recovery();
begin
  session.recovery := false;
  undefine session.after_timeout;
  undefine session.recover;
  undefine session.resend_next;
  undefine session.resends_due;
end;

-- Resend the segment that starts at s, once its writes are through
procedure request_resend(s: seq_t);
begin
  session.resend := RS_WAIT_WRITE;
  session.resend_seq := s;
  session.resend_units := segment_end(s) - s;
  session.resend_next := s + session.resend_units;
end;

procedure start_recovery(timeout: boolean);
begin
  session.recovery := true;
  session.after_timeout := timeout;
  session.recover := session.nxt;
  session.resends_due := 0;
  request_resend(segment_first(session.una));
end;

procedure resend_done();
begin
  session.resend := RS_IDLE;
  undefine session.resend_seq;
  undefine session.resend_units;
end;

-- Startup

-- Each run allows one cause of handback, which the first event of its kind
-- chooses. Until then the cause stays undefined, so that the runs share
-- every state before it. The drain limit is not a cause of its own. While a
-- handback drains a message, the timers keep running, so an RST, the retry
-- limit or a keepalive failure can stop the drain in any run.
function cause_open(c: reason_t): boolean;
begin
  return isundefined(cause) | cause = c;
end;

procedure take_cause(c: reason_t);
begin
  if isundefined(cause) then
    cause := c;
  endif;
end;

-- Runs with a lost frame keep to the host's own request, which drains a
-- started message and lets the retry limit, an RST or a keepalive failure
-- end the drain, so that they stay short.
assume "causes of runs with losses" LOSSES = 0 | cause_open(R_HOST);

startstate "reset"
begin
  undefine cause;
  undefine commands;
  command_count := 0;
  undefine to_peer;
  to_peer_count := 0;
  undefine to_engine;
  to_engine_count := 0;

  undefine session;
  session.state := E_FREE;
  undefine ring;
  for t: trigger_t do
    table[t].armed := false;
    undefine table[t].count;
  endfor;
  ticks_left := TICKS;
  window_changes_left := WINDOW_CHANGES;
  partial_acks_left := PARTIAL_ACKS;
  losses_left := LOSSES;

  undefine host;
  host.state := H_OWN;
  host.installed := false;
  host.sends := 0;
  host.send_open := 0;
  host.send_ok := false;
  host.fired := 0;
  host.handback_open := false;
  for t: trigger_t do
    host.triggers[t].state := T_IDLE;
    host.triggers[t].seen := 0;
    undefine host.triggers[t].remaining;
  endfor;

  peer.rcv_nxt := 0;
  peer.rec_next := 0;
  peer.in_record := false;
  undefine peer.open_rec;
  undefine peer.open_part;
  peer.window := WINDOW_MAX;
  peer.closed := false;
  peer.fin_sent := false;

  undefine history;
  undefine rec_content;
  next_content := 0;
end;

-------------------------------------------------------------------------------
-- Host
-------------------------------------------------------------------------------

rule "host installs the session"
  host.state = H_OWN & !host.installed & command_count < COMMAND_QUEUE &
  !host.handback_open
==>
var c: command_t;
begin
  undefine c;
  c.kind := C_INSTALL;
  c.seq := 0;
  c.rec := 0;
  push_command(c);
  host.state := H_INSTALLING;
  host.installed := true;
end;

-- The host arms every trigger in one burst of commands and later disarms
-- the first one, which races the tick.
rule "host arms the triggers"
  host.state = H_ENGINE & host.triggers[0].state = T_IDLE & command_count = 0
==>
var c: command_t;
begin
  for t: trigger_t do
    undefine c;
    c.kind := C_ARM;
    c.trigger := t;
    push_command(c);
    host.triggers[t].state := T_ARMING;
  endfor;
end;

rule "host disarms a trigger"
  host.triggers[0].state = T_ARMED & command_count < COMMAND_QUEUE
==>
var c: command_t;
begin
  undefine c;
  c.kind := C_DISARM;
  c.trigger := 0;
  push_command(c);
  host.triggers[0].state := T_DISARMING;
end;

rule "host sends a message"
  host.state = H_ENGINE & host.sends = 0 & command_count < COMMAND_QUEUE
==>
var c: command_t;
begin
  undefine c;
  c.kind := C_HOST_SEND;
  push_command(c);
  host.sends := 1;
  host.send_open := 1;
end;

rule "host asks for the session back"
  cause_open(R_HOST) & host.state = H_ENGINE & command_count < COMMAND_QUEUE
==>
var c: command_t;
begin
  take_cause(R_HOST);
  undefine c;
  c.kind := C_HANDBACK;
  push_command(c);
  host.state := H_HANDBACK_ASKED;
  host.handback_open := true;
end;

-------------------------------------------------------------------------------
-- Engine: command decoder
-------------------------------------------------------------------------------

rule "engine takes a command"
  command_count > 0
==>
var c: command_t;
begin
  c := commands[0];
  pop_command();
  switch c.kind
  case C_INSTALL:
    if session.state != E_FREE then
      event_plain(V_INSTALL_ERROR);
    else
      undefine session;
      session.state := E_ACTIVE;
      session.una := c.seq;
      session.nxt := c.seq;
      session.rec := c.rec;
      session.window := peer.window;
      session.dupacks := 0;
      session.recovery := false;
      session.retries := 0;
      session.queued := 0;
      session.started := false;
      session.probe := false;
      session.fire_count := 0;
      session.written := c.seq;
      session.write_count := 0;
      session.resend := RS_IDLE;
      session.request := false;
      undefine ring;
      event_plain(V_INSTALL_DONE);
    endif;
  case C_ARM:
    if session.state != E_ACTIVE | table[c.trigger].armed then
      event_trigger(V_ARM_ERROR, c.trigger);
    else
      table[c.trigger].armed := true;
      table[c.trigger].count := FIRE_COUNT;
      event_trigger(V_ARM_DONE, c.trigger);
    endif;
  case C_DISARM:
    if !table[c.trigger].armed then
      event_disarm(c.trigger, 0);
    else
      event_disarm(c.trigger, table[c.trigger].count);
      table[c.trigger].armed := false;
      undefine table[c.trigger].count;
    endif;
  case C_HOST_SEND:
    if session.state != E_ACTIVE then
      event_plain(V_SEND_ERROR);
    else
      session.queued := 1;
    endif;
  case C_HANDBACK:
    if session.state = E_FREE then
      event_plain(V_HANDBACK_ERROR);
    else
      session.request := true;
      if session.state = E_ACTIVE then
        if session.started then
          session.state := E_DRAIN;
          session.reason := R_HOST;
        else
          stop_session(R_HOST);
        endif;
      endif;
    endif;
  else
    error "unknown command";
  endswitch;
end;

-------------------------------------------------------------------------------
-- Engine: trigger table
-------------------------------------------------------------------------------

-- One tick hits every armed trigger and reserves a fire for each at once,
-- in arming order. A tick that hits only some of them needs no rule of its
-- own. The triggers are armed one command at a time and only the first is
-- disarmed, so a tick that lands between the two arms, or after the disarm,
-- leaves the same states.
rule "tick hits triggers"
  ticks_left > 0
==>
begin
  ticks_left := ticks_left - 1;
  for t: trigger_t do
    if table[t].armed then
      if table[t].count > 0 then
        if !engine_owns() then
          -- an entry of a handed-back session is refused and freed
          event_refused(t, F_SESSION);
          table[t].armed := false;
          undefine table[t].count;
        else
          table[t].count := table[t].count - 1;
          if session.state != E_ACTIVE then
            event_refused(t, F_SESSION);
          elsif session.fire_count = FIRE_QUEUE then
            event_refused(t, F_QUEUE_FULL);
          else
            session.fires[session.fire_count] := t;
            session.fire_count := session.fire_count + 1;
          endif;
        endif;
      endif;
    endif;
  endfor;
end;

-------------------------------------------------------------------------------
-- Engine: frame scheduler
-------------------------------------------------------------------------------

-- Fire at the head of the fire queue
rule "fire refused behind a message blocked by the peer window"
  session.state = E_ACTIVE & session.fire_count > 0 & message_blocked()
==>
begin
  refuse_head_fire(F_PEER_WINDOW);
end;

-- Only a fire that cannot go now can reach the wait limit.
rule "queued fire exceeds the wait limit"
  session.state = E_ACTIVE & session.fire_count > 0 &
  (session.started | !writer_room(1) | to_peer_count = WIRE_SLOTS)
==>
begin
  refuse_head_fire(F_STALE);
end;

rule "queued fire dropped by the handback"
  (session.state = E_DRAIN | session.state = E_STOP) & session.fire_count > 0
==>
begin
  refuse_head_fire(F_SESSION);
end;

rule "fire frame"
  session.state = E_ACTIVE & session.fire_count > 0 & !session.started & writer_room(1) &
  to_peer_count < WIRE_SLOTS
==>
var t: trigger_t;
    v: event_t;
    s: segment_t;
begin
  t := session.fires[0];
  -- The checks settle at the checksum beat, before any ciphertext leaves.
  if !fits_window(1) then
    refuse_head_fire(F_PEER_WINDOW);
  elsif !fits_ring(1) then
    cover session.nxt + 1 <= session.una + RING_UNITS "ring space held by a partly acknowledged segment";
    refuse_head_fire(F_RING);
  else
    cover RING_UNITS < 3 | message_in_flight() "fire sent with message data in flight";
    undefine v;
    v.kind := V_FIRED;
    v.trigger := t;
    v.nxt := session.nxt;
    v.rec := session.rec;
    push_event(v);
    undefine s;
    s.kind := S_DATA;
    s.seq := session.nxt;
    s.units := 1;
    make_payload(s.data[0], fresh_content(), session.rec, 0, true);
    send_segment(s);
    session.rec := session.rec + 1;
    for i: 0..FIRE_QUEUE-2 do
      if i + 1 < session.fire_count then
        session.fires[i] := session.fires[i + 1];
      endif;
    endfor;
    session.fire_count := session.fire_count - 1;
    undefine session.fires[session.fire_count];
  endif;
end;

-- Host message: one record of two units in one segment, which a persist
-- send into a small window splits
procedure send_message_part(units: units_t);
var s: segment_t;
begin
  undefine s;
  s.kind := S_DATA;
  s.seq := session.nxt;
  s.units := units;
  for i: unit_index_t do
    if i < units then
      make_payload(s.data[i], rec_content[session.msg_rec], session.msg_rec, session.msg_sent + i,
                   session.msg_sent + i = MESSAGE_UNITS - 1);
    endif;
  endfor;
  send_segment(s);
  session.msg_sent := session.msg_sent + units;
  session.probe := false;
  if session.msg_sent = MESSAGE_UNITS then
    session.started := false;
    undefine session.msg_sent;
    undefine session.msg_rec;
    event_plain(V_SEND_DONE);
    if session.state = E_DRAIN then
      cover LOSSES > 0 | session.reason = R_FIN "FIN drain finishes the started record";
      stop_session(session.reason);
    endif;
  endif;
end;

-- The message takes its record number when it starts. Its segment goes
-- when it fits the peer window, which may have shrunk since the start.
rule "host message starts"
  session.state = E_ACTIVE & session.queued = 1 & !session.started &
  session.fire_count = 0 & fits_window(MESSAGE_UNITS) & fits_ring(MESSAGE_UNITS)
==>
begin
  session.queued := 0;
  session.started := true;
  session.msg_sent := 0;
  session.msg_rec := session.rec;
  session.rec := session.rec + 1;
  if !isundefined(rec_content[session.msg_rec]) then
    error "record nonce covers two different ciphertexts";
  endif;
  rec_content[session.msg_rec] := fresh_content();
end;

rule "host message segment"
  (session.state = E_ACTIVE | session.state = E_DRAIN) & session.started &
  fits_window(message_left()) & fits_ring(message_left()) & writer_room(message_left()) &
  to_peer_count < WIRE_SLOTS
==>
begin
  cover RING_UNITS < 3 | fire_in_flight() "message sent with a fire in flight";
  send_message_part(message_left());
end;

-- With nothing in flight and a window smaller than the next segment, the
-- persist interval ends with the part that fits, or with a probe when the
-- window is closed.
rule "persist send"
  (session.state = E_ACTIVE | session.state = E_DRAIN) & message_blocked() &
  session.una = session.nxt & session.window > 0 & fits_ring(1) & writer_room(1) &
  to_peer_count < WIRE_SLOTS
==>
begin
  cover session.msg_sent = 0 "persist send into a small window";
  send_message_part(session.window);
end;

rule "persist probe"
  (session.state = E_ACTIVE | session.state = E_DRAIN) &
  message_blocked() & session.una = session.nxt & session.window = 0 &
  !session.probe & to_peer_count < WIRE_SLOTS
==>
var s: segment_t;
begin
  undefine s;
  s.kind := S_PROBE;
  push_segment(s);
  session.probe := true;
end;

rule "queued message completes with an error"
  (session.state = E_DRAIN | session.state = E_STOP) & session.queued = 1
==>
begin
  session.queued := 0;
  event_plain(V_SEND_ERROR);
end;

-------------------------------------------------------------------------------
-- Engine: ring writer and DDR
-------------------------------------------------------------------------------

ruleset ok: boolean do
  rule "ring write response"
    session.state != E_FREE & session.write_count > 0 & (ok | isundefined(cause))
  ==>
  var s: seq_t;
      e: seq_t;
      slot: ring_index_t;
  begin
    s := session.writes[0];
    e := segment_end(s);
    for i: 0..RING_UNITS-2 do
      if i + 1 < session.write_count then
        session.writes[i] := session.writes[i + 1];
      endif;
    endfor;
    session.write_count := session.write_count - 1;
    undefine session.writes[session.write_count];
    for q: seq_t do
      if q >= s & q < e then
        slot := q % RING_UNITS;
        if ring[slot].seq = q then
          ring[slot].good := ok;
        endif;
      endif;
    endfor;
    if ok then
      session.written := e;
    else
      take_cause(R_DDR);
      if session.state != E_STOP then
        stop_session(R_DDR);
      endif;
    endif;
  end;
endruleset;

-------------------------------------------------------------------------------
-- Engine: retransmission
-------------------------------------------------------------------------------

rule "fast retransmit"
  (session.state = E_ACTIVE | session.state = E_DRAIN) &
  session.dupacks = DUPACK_THRESHOLD & !session.recovery & session.resend = RS_IDLE &
  session.una < session.nxt
==>
begin
  start_recovery(false);
  session.dupacks := 0;
end;

rule "retransmit timeout"
  (session.state = E_ACTIVE | session.state = E_DRAIN) &
  session.resend = RS_IDLE & session.una < session.nxt &
  (session.retries < RETRY_LIMIT | cause_open(R_RETRIES) | session.state = E_DRAIN)
==>
begin
  if session.retries = RETRY_LIMIT then
    take_cause(R_RETRIES);
    cover session.state = E_DRAIN "retry limit ends a drain";
    stop_session(R_RETRIES);
  else
    session.retries := session.retries + 1;
    start_recovery(true);
  endif;
end;

-- Each ACK below the recovery point owes the resend of the next segment not
-- wholly acknowledged. The specification leaves open whether that segment
-- is counted from the last resend or from snd_una, so both are checked.
ruleset reading: next_reading_t do
  rule "resend of the next segment"
    (session.state = E_ACTIVE | session.state = E_DRAIN) & session.recovery &
    session.resends_due > 0 & session.resend = RS_IDLE &
    (reading = NEXT_AT_UNA | segment_first(session.una) < session.resend_next)
  ==>
  var s: seq_t;
  begin
    session.resends_due := session.resends_due - 1;
    s := segment_first(session.una);
    cover s < session.resend_next "ACK inside the segment resent last";
    if reading = NEXT_AFTER_LAST_RESEND & session.resend_next > s then
      s := session.resend_next;
    endif;
    if s < session.recover then
      cover session.after_timeout "go-back-N resend after a timeout";
      cover !session.after_timeout "resend after a partial ACK in fast recovery";
      request_resend(s);
    endif;
  end;
endruleset;

-- A resend never reads past the written-through sequence number.
rule "resend read issued"
  session.state != E_FREE & session.resend = RS_WAIT_WRITE &
  session.resend_seq + session.resend_units <= session.written
==>
begin
  session.resend := RS_READ;
end;

-- A read crossing a 4 KiB boundary or the ring end comes back in two
-- bursts. The frame starts on the first burst when that burst is long
-- enough to cover the spread of DDR latency, otherwise on the last burst,
-- so it never runs dry. A single burst stands also for a long first burst.
ruleset split: read_split_t do
  rule "resend data returns"
    (session.state = E_ACTIVE | session.state = E_DRAIN) & session.resend = RS_READ &
    to_peer_count < WIRE_SLOTS
  ==>
  var s: segment_t;
      slot: ring_index_t;
      start_burst: 1..2;
  begin
    if split = SPLIT_SHORT_FIRST then
      start_burst := 2;
    else
      start_burst := 1;
    endif;
    if split = SPLIT_SHORT_FIRST & start_burst = 1 then
      error "resend frame ran dry";
    endif;

    undefine s;
    s.kind := S_DATA;
    s.seq := session.resend_seq;
    s.units := session.resend_units;
    for i: unit_index_t do
      if i < s.units then
        slot := (s.seq + i) % RING_UNITS;
        if ring[slot].seq != s.seq + i then
          error "resend read a ring slot that was overwritten";
        endif;
        if isundefined(ring[slot].good) then
          error "resend read before its write response";
        elsif !ring[slot].good then
          error "resend read a ring slot whose write failed";
        endif;
        s.data[i] := ring[slot].data;
        record_data(s.seq + i, s.data[i]);
      endif;
    endfor;
    cover s.seq < session.una "whole resend of a partly acknowledged segment";
    push_segment(s);
    resend_done();
  end;
endruleset;

-- A read in flight when the session stops is dropped at its response.
rule "resend dropped by the handback"
  session.state = E_STOP & session.resend != RS_IDLE
==>
begin
  resend_done();
end;

-------------------------------------------------------------------------------
-- Engine: receive path and timers
-------------------------------------------------------------------------------

rule "engine receives from the peer"
  to_engine_count > 0
==>
var r: reply_t;
begin
    r := to_engine[0];
    take_reply();
    if session.state = E_FREE then
      -- the four-tuple no longer matches, so the frame goes to the host
    else
      switch r.kind
      case P_ACK:
        if r.ack > session.nxt then
          error "peer acknowledged data never sent";
        endif;
        if r.ack > session.una then
          session.una := r.ack;
          session.dupacks := 0;
          session.retries := 0;
          if session.recovery then
            if session.una >= session.recover then
              end_recovery();
            else
              session.resends_due := session.resends_due + 1;
            endif;
          endif;
          -- A resend not yet read whose segment is wholly acknowledged is
          -- dropped.
          if session.resend = RS_WAIT_WRITE &
             session.resend_seq + session.resend_units <= session.una then
            resend_done();
          endif;
        elsif r.ack = session.una & session.una < session.nxt & r.window = session.window &
              session.dupacks < DUPACK_THRESHOLD then
          session.dupacks := session.dupacks + 1;
        endif;
        session.window := r.window;
        session.probe := false;
      case P_RST:
        cover session.state = E_DRAIN "RST ends a drain";
        if session.state != E_STOP then
          stop_session(R_RST);
        endif;
      case P_FIN:
        if session.state = E_ACTIVE then
          if session.started then
            session.state := E_DRAIN;
            session.reason := R_FIN;
          else
            stop_session(R_FIN);
          endif;
        endif;
      else
        error "unexpected frame from the peer";
      endswitch;
    endif;
end;

rule "keepalive fails"
  ((cause_open(R_KEEPALIVE) & session.state = E_ACTIVE) | session.state = E_DRAIN) &
  session.una = session.nxt & (session.state = E_DRAIN | !session.started)
==>
begin
  take_cause(R_KEEPALIVE);
  cover session.state = E_DRAIN "keepalive failure ends a drain";
  stop_session(R_KEEPALIVE);
end;

-- Past the handback drain limit the session stops as on RST.
rule "handback drain limit"
  session.state = E_DRAIN
==>
begin
  stop_session(R_DRAIN_LIMIT);
end;

-- HANDBACK waits for every ring write response and DDR read.
rule "handback completes"
  session.state = E_STOP & session.fire_count = 0 & session.queued = 0 &
  session.write_count = 0 & session.resend = RS_IDLE
==>
var v: event_t;
begin
  undefine v;
  v.kind := V_HANDBACK;
  v.reason := session.reason;
  v.una := session.una;
  v.nxt := session.nxt;
  v.rec := session.rec;
  if session.started then
    v.sent := session.msg_sent;
  else
    v.sent := 0;
  endif;
  cover session.started & session.msg_sent = 0 "handback of a started message with no byte sent";
  cover session.started & session.msg_sent > 0 & session.reason = R_RST "RST in mid-record";
  push_event(v);
  if session.started then
    event_plain(V_SEND_ERROR);
  endif;
  if session.request then
    event_plain(V_HANDBACK_DONE);
  endif;
  undefine session;
  session.state := E_FREE;

  -- Drop what only the handback check reads
  undefine ring;
  undefine history;
  undefine rec_content;
  undefine next_content;
end;

-------------------------------------------------------------------------------
-- Exchange peer and the wire
-------------------------------------------------------------------------------

-- ACKs are cumulative, so one that finds the wire busy is left out.
procedure ack_if_room(a: seq_t);
begin
  if to_engine_count < REPLY_SLOTS then
    send_reply(P_ACK, a, peer.window);
  endif;
end;

procedure peer_takes_unit(p: payload_t);
begin
  -- records arrive whole and in order
  if peer.in_record then
    if p.rec != peer.open_rec | p.part != peer.open_part then
      error "peer holds part of a record";
    endif;
  else
    if p.rec != peer.rec_next then
      error "records out of order at the peer";
    endif;
    if p.part != 0 then
      error "record starts in its middle";
    endif;
  endif;
  if p.last then
    peer.in_record := false;
    undefine peer.open_rec;
    undefine peer.open_part;
    peer.rec_next := p.rec + 1;
  else
    peer.in_record := true;
    peer.open_rec := p.rec;
    peer.open_part := p.part + 1;
  endif;
  peer.rcv_nxt := peer.rcv_nxt + 1;
end;

ruleset n: 0..WIRE_SLOTS-1 do
  -- Frames may be taken in any order. The peer drops a segment that arrives
  -- ahead of a gap, which stands for a lost frame. The peer may acknowledge
  -- a two-unit segment in part, once per run.
  ruleset partial: boolean do
    rule "peer receives a frame"
      n < to_peer_count &
      (!partial | (partial_acks_left > 0 & to_peer[n].kind = S_DATA &
                   to_peer[n].units = MESSAGE_UNITS & to_peer[n].seq = peer.rcv_nxt))
    ==>
    var s: segment_t;
        taken: units_t;
    begin
      s := to_peer[n];
      take_segment(n);
      if peer.closed then
        -- after its RST the peer answers nothing
      else
        switch s.kind
        case S_PROBE:
          ack_if_room(peer.rcv_nxt);
        case S_DATA:
          taken := 0;
          for i: unit_index_t do
            if i < s.units then
              if s.seq + i = peer.rcv_nxt then
                peer_takes_unit(s.data[i]);
                taken := taken + 1;
              endif;
            endif;
          endfor;
          if partial & taken = MESSAGE_UNITS then
            partial_acks_left := partial_acks_left - 1;
            ack_if_room(peer.rcv_nxt - 1);
          else
            ack_if_room(peer.rcv_nxt);
          endif;
        else
          error "unexpected frame at the peer";
        endswitch;
      endif;
    end;
  endruleset;
endruleset;

-- One frame of a run may be lost, on either wire, while the engine owns the
-- session. A lost data frame frees its wire slot at once and is recovered by
-- a resend. A lost ACK is covered by a later one, or by a resend that the
-- peer acknowledges again.
ruleset n: 0..WIRE_SLOTS-1 do
  rule "frame to the peer lost"
    n < to_peer_count & losses_left > 0 & session.state != E_FREE
  ==>
  begin
    losses_left := losses_left - 1;
    take_segment(n);
  end;
endruleset;

rule "ACK to the engine lost"
  to_engine_count > 0 & losses_left > 0 & to_engine[0].kind = P_ACK & session.state != E_FREE
==>
begin
  losses_left := losses_left - 1;
  take_reply();
end;

-- The peer changes its window, resets and closes only while the engine owns
-- the session. Such a frame before the install or after the handback goes
-- to the host.

-- The peer closes its window, shrinks it or opens it in full. It closes or
-- shrinks it only while the engine holds data that the window can block.
ruleset w: window_t do
  rule "peer changes its window"
    !peer.closed & window_changes_left > 0 & w != peer.window & to_engine_count < REPLY_SLOTS &
    session.state != E_FREE &
    (w = WINDOW_MAX | session.started | session.fire_count > 0 | session.queued = 1)
  ==>
  begin
    window_changes_left := window_changes_left - 1;
    peer.window := w;
    send_reply(P_ACK, peer.rcv_nxt, peer.window);
  end;
endruleset;

-- The peer resets in a run whose cause is RST, and in any run while the
-- engine drains a message.
rule "peer resets"
  (cause_open(R_RST) | session.state = E_DRAIN) & session.state != E_FREE & !peer.closed &
  to_engine_count < REPLY_SLOTS
==>
begin
  take_cause(R_RST);
  peer.closed := true;
  send_reply(P_RST, 0, 0);
end;

rule "peer closes its side"
  cause_open(R_FIN) & session.state != E_FREE & !peer.closed & !peer.fin_sent &
  to_engine_count < REPLY_SLOTS
==>
begin
  take_cause(R_FIN);
  peer.fin_sent := true;
  send_reply(P_FIN, 0, 0);
end;

-------------------------------------------------------------------------------
-- Properties
-------------------------------------------------------------------------------

invariant "session owned by the host or the engine, never both"
  !(host.state = H_OWN & engine_owns());

invariant "committed numbers are ordered"
  session.state = E_FREE |
  (session.una <= session.nxt & session.written <= session.nxt & session.una <= session.written + RING_UNITS);

invariant "fires of a trigger never exceed its count"
  forall t: trigger_t do
    host.triggers[t].seen <= FIRE_COUNT
  end;

liveness "handback always completes"
  session.state = E_ACTIVE | session.state = E_FREE;

liveness "every queued fire is answered"
  session.state = E_FREE | session.fire_count = 0;

-- The run ends with every queue and wire empty and the host owning the
-- session, or with the engine holding an idle session.
function run_ended(): boolean;
begin
  return command_count = 0 & to_peer_count = 0 & to_engine_count = 0 &
         ticks_left = 0 &
         (session.state = E_FREE | session.state = E_ACTIVE);
end;

rule "run ends"
  run_ended()
==>
begin
  cover LOSSES = 0 | losses_left = 0 "run with a lost frame";
end;
