-- Session commit pipeline, cycle by cycle

const
  TRIGGERS: 2;
  TICKS: 3;
  MESSAGE_PARTS: 2;
  ACKS: 3;
  WINDOW_CHANGES: 2;
  FIRE_QUEUE: 2;
  JOB_QUEUE: 2;
  WINDOW_MAX: 3;
  RING_UNITS: 3;
  SEQ_LIMIT: 7;
  RECORD_LIMIT: 8;
  COUNTER_LIMIT: 4;
  FIRE_LIMIT: 3;
  CHECKSUM_BEAT: 1;
  LAST_BEAT: 3;

type
  trigger_t: 0..TRIGGERS-1;
  count_t: 0..2;
  seq_t: 0..SEQ_LIMIT;
  record_t: 0..RECORD_LIMIT;
  counter_t: 0..COUNTER_LIMIT;
  fire_id_t: 0..FIRE_LIMIT-1;
  part_t: 0..MESSAGE_PARTS;
  beat_t: 0..LAST_BEAT;
  window_t: 0..WINDOW_MAX;

  -- numbers a frame consumes (the IP ID moves with the sequence unit here)
  numbers_t: record
    seq: seq_t;
    rec: record_t;
    counter: counter_t;
  end;

  -- one way of building a job: its numbers and the record and counter its
  -- tag correction and TCP sum were computed for
  variant_t: record
    n: numbers_t;
    correction_rec: record_t;
    correction_counter: counter_t;
  end;

  job_kind_t: enum { J_FIRE, J_SEGMENT };
  job_t: record
    kind: job_kind_t;
    id: fire_id_t;
    both: boolean;
    pred: fire_id_t;
    abort_case: variant_t;
    commit_case: variant_t;
    part: part_t;
  end;

  frame_t: record
    active: boolean;
    kind: job_kind_t;
    id: fire_id_t;
    beat: beat_t;
    v: variant_t;
    part: part_t;
  end;

  slot_t: record
    tag: record_t;
    building: boolean;
    computed: boolean;
    pending: boolean;
  end;

  ack_t: enum { A_NONE, A_ACK, A_CLOSE, A_OPEN };

var
  -- trigger table and select stage
  count: array [trigger_t] of count_t;
  reserved: array [trigger_t] of count_t;
  fired: array [trigger_t] of count_t;
  armed_count: array [trigger_t] of count_t;
  move_active: boolean;
  move_trigger: trigger_t;
  move_count: count_t;
  move_hits: count_t;
  moves_left: 0..1;
  ticks_left: 0..TICKS;
  tick_gap: boolean;

  -- fire queue of the session
  fires: array [0..FIRE_QUEUE-1] of fire_id_t;
  fire_count: 0..FIRE_QUEUE;
  next_fire: 0..FIRE_LIMIT;

  -- issued and committed copies
  issued: numbers_t;
  committed: numbers_t;
  unresolved: 0..2;
  last_unresolved: fire_id_t;

  -- host message
  message_queued: boolean;
  message_started: boolean;
  message_part: part_t;
  message_rec: record_t;
  messages_left: 0..1;

  -- peer state as seen by the session
  una: seq_t;
  window: window_t;
  acks_left: 0..ACKS;
  window_changes_left: 0..WINDOW_CHANGES;

  jobs: array [0..JOB_QUEUE-1] of job_t;
  job_count: 0..JOB_QUEUE;
  frame: frame_t;

  -- keystream and precompute slots of the next two records
  slots: array [0..1] of slot_t;

function slot_of(r: record_t): 0..1;
begin
  return r % 2;
end;


function slot_ready_in(var table: array [0..1] of slot_t; r: record_t): boolean;
begin
  return table[r % 2].tag = r & !table[r % 2].building;
end;

procedure make_variant(var v: variant_t; n: numbers_t);
begin
  v.n := n;
  v.correction_rec := n.rec;
  v.correction_counter := n.counter;
end;

procedure advance(var n: numbers_t; kind: job_kind_t);
begin
  n.seq := n.seq + 1;
  if kind = J_FIRE then
    n.rec := n.rec + 1;
    n.counter := n.counter + 1;
  endif;
end;

-- A rebuild asked for while the slot still holds the record two back waits
-- until that write is done.
procedure start_rebuild(r: record_t);
begin
  if slots[slot_of(r)].tag = r & !slots[slot_of(r)].building then
    slots[slot_of(r)].building := true;
    slots[slot_of(r)].computed := false;
  else
    assert slots[slot_of(r)].tag + 2 = r & slots[slot_of(r)].building & !slots[slot_of(r)].pending
      "rebuild of a record that is not next in its slot";
    slots[slot_of(r)].pending := true;
  endif;
end;

-- Commit order, with the record of a message taken by its first segment
function commits_in_order(f: frame_t): boolean;
begin
  if f.kind = J_SEGMENT & f.part > 0 then
    return f.v.n.seq = committed.seq & f.v.n.counter = committed.counter &
           f.v.n.rec + 1 = committed.rec;
  else
    return f.v.n = committed;
  endif;
end;

startstate "reset"
begin
  for t: trigger_t do
    count[t] := 2 - t;
    armed_count[t] := 2 - t;
    reserved[t] := 0;
    fired[t] := 0;
  endfor;
  move_active := false;
  undefine move_trigger;
  undefine move_count;
  undefine move_hits;
  moves_left := 1;
  ticks_left := TICKS;
  tick_gap := false;

  undefine fires;
  fire_count := 0;
  next_fire := 0;

  issued.seq := 0;
  issued.rec := 0;
  issued.counter := 0;
  committed := issued;
  unresolved := 0;
  undefine last_unresolved;

  message_queued := false;
  message_started := false;
  undefine message_part;
  undefine message_rec;
  messages_left := 1;

  una := 0;
  window := WINDOW_MAX;
  acks_left := ACKS;
  window_changes_left := WINDOW_CHANGES;

  undefine jobs;
  job_count := 0;
  undefine frame;
  frame.active := false;

  for i: 0..1 do
    slots[i].tag := i;
    slots[i].building := false;
    undefine slots[i].computed;
    slots[i].pending := false;
  endfor;
end;

-- One rule is one clock cycle. Its parameters are the inputs of the cycle:
-- a tick, an ACK or window update, the end of a keystream rebuild, a
-- background table move and the fire wait limit.
ruleset tick: boolean; ack: ack_t; build: boolean; table_move: boolean; expire: boolean do
rule "clock"
  (!tick | (ticks_left > 0 & !tick_gap)) &
  (ack = A_NONE | (ack = A_ACK & acks_left > 0 & una < committed.seq) |
   (ack = A_CLOSE & window_changes_left > 0 & window > 0) |
   (ack = A_OPEN & window_changes_left > 0 & window = 0)) &
  (!build | slots[0].building | slots[1].building) &
  (!table_move | (moves_left > 0 & !move_active)) &
  (!expire | fire_count > 0)
==>
var
  -- registered values that every stage reads this cycle
  una_now: seq_t;
  window_now: window_t;
  frame_now: frame_t;
  issued_now: numbers_t;
  unresolved_now: 0..2;
  slots_now: array [0..1] of slot_t;
  job_count_now: 0..JOB_QUEUE;
  outcome_valid: boolean;
  outcome_commit: boolean;
  outcome_id: fire_id_t;
  job: job_t;
  base: numbers_t;
  prepared: boolean;
  s: 0..1;
  hit: boolean;
  holder: boolean;
begin
  una_now := una;
  window_now := window;
  frame_now := frame;
  issued_now := issued;
  unresolved_now := unresolved;
  slots_now := slots;
  job_count_now := job_count;
  outcome_valid := false;
  undefine outcome_id;
  outcome_commit := false;

  ---------------------------------------------------------------------------
  -- Frame builder
  ---------------------------------------------------------------------------
  if frame_now.active then
    -- Settle the checks at the checksum beat
    if frame_now.beat = CHECKSUM_BEAT & frame_now.kind = J_FIRE then
      outcome_valid := true;
      outcome_id := frame_now.id;
      outcome_commit := frame_now.v.n.seq + 1 <= una_now + window_now &
                        frame_now.v.n.seq + 1 <= una_now + RING_UNITS;
      unresolved := unresolved - 1;
      if outcome_commit then
        -- The rebuild starts now, but its write waits for the frame's last
        -- payload byte.
        start_rebuild(frame_now.v.n.rec);
      else
        -- Abort rewinds the issued copy by what the frame consumed
        issued.seq := issued.seq - 1;
        issued.rec := issued.rec - 1;
        issued.counter := issued.counter - 1;
        frame.active := false;
        undefine frame.kind;
        undefine frame.id;
        undefine frame.beat;
        undefine frame.v;
        undefine frame.part;
      endif;
    endif;

    -- Read the keystream under the payload
    if frame_now.kind = J_FIRE & frame_now.beat > CHECKSUM_BEAT then
      s := slot_of(frame_now.v.n.rec);
      if slots[s].tag != frame_now.v.n.rec then
        error "payload read a keystream slot of another record";
      endif;
      if frame_now.v.correction_rec != frame_now.v.n.rec |
         frame_now.v.correction_counter != frame_now.v.n.counter then
        error "tag correction computed for other patched fields";
      endif;
    endif;

    -- Commit at the last beat
    if frame_now.beat = LAST_BEAT then
      if !commits_in_order(frame_now) then
        error "frame commits out of order";
      endif;
      advance(committed, frame_now.kind);
      if frame_now.kind = J_SEGMENT then
        -- the message record commits with its first segment
        if frame_now.part = 0 then
          committed.rec := committed.rec + 1;
        endif;
      endif;
      frame.active := false;
      undefine frame.kind;
      undefine frame.id;
      undefine frame.beat;
      undefine frame.v;
      undefine frame.part;
    elsif frame.active then
      frame.beat := frame_now.beat + 1;
    endif;
  elsif job_count > 0 then
    -- Start the head job on the cycle after the last frame ended
    job := jobs[0];
    for i: 0..JOB_QUEUE-2 do
      if i + 1 < job_count then
        jobs[i] := jobs[i + 1];
      endif;
    endfor;
    job_count := job_count - 1;
    undefine jobs[job_count];
    if job.both then
      error "job started before its predecessor chose a variant";
    endif;
    frame.active := true;
    frame.kind := job.kind;
    if job.kind = J_FIRE then
      frame.id := job.id;
    endif;
    frame.beat := 0;
    frame.v := job.commit_case;
    frame.part := job.part;
  endif;

  ---------------------------------------------------------------------------
  -- Keystream rebuild of the record two ahead
  ---------------------------------------------------------------------------
  for i: 0..1 do
    if slots[i].building then
      if build then
        slots[i].computed := true;
      endif;
      holder := frame_now.active & frame_now.kind = J_FIRE &
                frame_now.v.n.rec = slots[i].tag & frame_now.beat < LAST_BEAT;
      if slots[i].computed & !holder then
        slots[i].tag := slots[i].tag + 2;
        if slots[i].pending then
          slots[i].computed := false;
          slots[i].pending := false;
        else
          slots[i].building := false;
          undefine slots[i].computed;
        endif;
      endif;
    endif;
  endfor;

  ---------------------------------------------------------------------------
  -- Session scheduler: prepare one job into the queue
  ---------------------------------------------------------------------------
  prepared := false;
  if job_count_now < JOB_QUEUE then
    if message_started then
      -- A fire waits behind a started message, or is refused at once when
      -- the message is blocked by the peer window.
      if issued_now.seq + 1 <= una_now + window_now & issued_now.seq + 1 <= una_now + RING_UNITS then
        undefine job;
        job.kind := J_SEGMENT;
        job.both := false;
        job.part := message_part;
        make_variant(job.commit_case, issued_now);
        job.commit_case.n.rec := message_rec;
        job.commit_case.correction_rec := message_rec;
        prepared := true;
        issued.seq := issued.seq + 1;
        message_part := message_part + 1;
        if message_part = MESSAGE_PARTS then
          message_started := false;
          undefine message_part;
          undefine message_rec;
        endif;
      elsif fire_count > 0 then
        -- refused with reason peer_window
        for i: 0..FIRE_QUEUE-2 do
          if i + 1 < fire_count then
            fires[i] := fires[i + 1];
          endif;
        endfor;
        fire_count := fire_count - 1;
        undefine fires[fire_count];
      endif;
    elsif fire_count > 0 & unresolved_now < 2 then
      if unresolved_now = 0 then
        if slot_ready_in(slots_now, issued_now.rec) then
          undefine job;
          job.kind := J_FIRE;
          job.id := fires[0];
          job.both := false;
          job.part := 0;
          make_variant(job.commit_case, issued_now);
          prepared := true;
        endif;
      else
        -- Prepare a follower of an unresolved fire in both variants
        base := issued_now;
        base.seq := base.seq - 1;
        base.rec := base.rec - 1;
        base.counter := base.counter - 1;
        if slot_ready_in(slots_now, base.rec) & slot_ready_in(slots_now, issued_now.rec) then
          undefine job;
          job.kind := J_FIRE;
          job.id := fires[0];
          job.both := true;
          job.part := 0;
          job.pred := last_unresolved;
          make_variant(job.abort_case, base);
          make_variant(job.commit_case, issued_now);
          prepared := true;
        endif;
      endif;
      if prepared then
        issued.seq := issued.seq + 1;
        issued.rec := issued.rec + 1;
        issued.counter := issued.counter + 1;
        unresolved := unresolved + 1;
        last_unresolved := fires[0];
        for i: 0..FIRE_QUEUE-2 do
          if i + 1 < fire_count then
            fires[i] := fires[i + 1];
          endif;
        endfor;
        fire_count := fire_count - 1;
        undefine fires[fire_count];
      endif;
    elsif message_queued & fire_count = 0 & unresolved_now = 0 &
          ((issued_now.seq + MESSAGE_PARTS <= una_now + window_now &
            issued_now.seq + MESSAGE_PARTS <= una_now + RING_UNITS) |
           (una_now = issued_now.seq & issued_now.seq + 1 <= una_now + window_now)) then
      -- A message starts only when no fire of its session is before its
      -- checksum beat, so its record number is final.
      message_queued := false;
      message_started := true;
      message_part := 0;
      message_rec := issued_now.rec;
      issued.rec := issued.rec + 1;
      start_rebuild(message_rec);
    endif;
    if prepared then
      jobs[job_count] := job;
      job_count := job_count + 1;
    endif;
  endif;

  -- The checksum beat picks one variant of every job that follows the frame,
  -- including the job written into the queue in the same cycle.
  if outcome_valid then
    for i: 0..JOB_QUEUE-1 do
      if i < job_count then
        if jobs[i].both & jobs[i].pred = outcome_id then
          jobs[i].both := false;
          if !outcome_commit then
            jobs[i].commit_case := jobs[i].abort_case;
          endif;
          undefine jobs[i].abort_case;
          undefine jobs[i].pred;
        endif;
      endif;
    endfor;
  endif;

  -- The wait limit refuses a fire still queued
  if expire & fire_count > 0 then
    for i: 0..FIRE_QUEUE-2 do
      if i + 1 < fire_count then
        fires[i] := fires[i + 1];
      endif;
    endfor;
    fire_count := fire_count - 1;
    undefine fires[fire_count];
  endif;

  ---------------------------------------------------------------------------
  -- Trigger select stage
  ---------------------------------------------------------------------------
  -- Write last cycle's reservations to the entries
  for t: trigger_t do
    count[t] := count[t] - reserved[t];
    reserved[t] := 0;
  endfor;

  -- Finish a background move. Reservations are kept by trigger ID, so the
  -- count written at the new place has every reservation applied that was
  -- not yet in the count it read, including one made in the cycle of the
  -- read.
  if move_active then
    count[move_trigger] := move_count - move_hits;
    move_active := false;
    undefine move_trigger;
    undefine move_count;
    undefine move_hits;
  endif;

  -- Reserve every hit of a tick at once
  tick_gap := tick;
  if tick then
    ticks_left := ticks_left - 1;
    for t: trigger_t do
      hit := count[t] > 0;
      if hit then
        reserved[t] := 1;
        fired[t] := fired[t] + 1;
        if move_active & move_trigger = t then
          move_hits := move_hits + 1;
        endif;
        -- a hit that finds the fire queue full is refused with queue_full
        if fire_count < FIRE_QUEUE then
          fires[fire_count] := next_fire;
          fire_count := fire_count + 1;
          next_fire := next_fire + 1;
        endif;
      endif;
    endfor;
  endif;

  if table_move then
    move_active := true;
    move_trigger := 0;
    move_count := count[0];
    move_hits := reserved[0];
    moves_left := 0;
  endif;

  ---------------------------------------------------------------------------
  -- Receive path: visible from the next cycle
  ---------------------------------------------------------------------------
  switch ack
  case A_ACK:
    una := committed.seq;
    acks_left := acks_left - 1;
  case A_CLOSE:
    window := 0;
    window_changes_left := window_changes_left - 1;
  case A_OPEN:
    window := WINDOW_MAX;
    window_changes_left := window_changes_left - 1;
  else
  endswitch;
end;
endruleset;

rule "host queues a message"
  messages_left > 0
==>
begin
  messages_left := 0;
  message_queued := true;
end;

invariant "issued copy never behind the committed copy"
  issued.seq >= committed.seq & issued.rec >= committed.rec & issued.counter >= committed.counter;

invariant "issued equals committed when the pipeline is empty"
  (frame.active | job_count > 0 | message_started) |
  (issued.seq = committed.seq & issued.counter = committed.counter &
   (issued.rec = committed.rec));

invariant "fires of a trigger never exceed its count"
  forall t: trigger_t do fired[t] <= armed_count[t] end;

invariant "fire counts conserved"
  move_active |
  forall t: trigger_t do count[t] - reserved[t] + fired[t] = armed_count[t] end;

invariant "acknowledged data was committed"
  una <= committed.seq;

liveness "every fire is sent or refused"
  fire_count = 0 & job_count = 0 & !frame.active;
