// Scoreboard

class mz_scoreboard;
  mz_ref_model model;
  mz_tb_env env;
  int frames_matched;
  int frames_aborted_ok;
  int frames_unexpected;
  int acks_seen;
  int host_segments_checked;
  int events_matched;
  int events_unexpected;
  int mismatches;
  // Payloads sent whole, by session and sequence number, to check resends
  mz_bytes_t sent_payloads[int][logic [31:0]];
  int resends;
  // Sessions whose received data the test does not predict
  bit loose_rx[int];
  // Frames and events waiting for the model to predict them
  mz_frame pending_frames[$];
  mz_event pending_events[$];
  // Fire frames seen whole, by trigger, for the tests
  mz_frame fire_frames[$];
  int fire_triggers[$];
  bit verbose;

  function new(mz_ref_model model);
    this.model = model;
    env = model.env;
    verbose = 1'b0;
    reset();
  endfunction

  function void reset();
    frames_matched = 0;
    frames_aborted_ok = 0;
    frames_unexpected = 0;
    acks_seen = 0;
    host_segments_checked = 0;
    events_matched = 0;
    events_unexpected = 0;
    mismatches = 0;
    fire_frames.delete();
    fire_triggers.delete();
    pending_frames.delete();
    pending_events.delete();
    sent_payloads.delete();
    loose_rx.delete();
    resends = 0;
  endfunction

  function void actual_frame(mz_frame frame);
    model.frame_seen(frame);
    pending_frames.push_back(frame);
    flush();
  endfunction

  function void actual_event(mz_event item);
    pending_events.push_back(item);
    flush();
  endfunction

  // Match what the model predicts by now, oldest first
  function void flush();
    int index = 0;
    while (index < pending_frames.size()) begin
      if (match_frame(pending_frames[index])) pending_frames.delete(index);
      else index++;
    end
    index = 0;
    while (index < pending_events.size()) begin
      if (match_event(pending_events[index])) pending_events.delete(index);
      else index++;
    end
    while (model.start_violations.size() > 0) fail(model.start_violations.pop_front());
    while (model.outcome_faults.size() > 0) fail(model.outcome_faults.pop_front());
  endfunction

  function void fail(string text);
    mismatches++;
    $error("scoreboard: %s", text);
  endfunction

  // Session of a frame on the wire, or -1
  function int session_of(mz_segment segment);
    if (!segment.tuple_valid) return -1;
    foreach (model.sessions[i]) begin
      mz_model_session session = model.sessions[i];
      if ((session.installed || session.handed_back) && session.src_ip == segment.src_ip &&
          session.dst_ip == segment.dst_ip && session.src_port == segment.src_port &&
          session.dst_port == segment.dst_port)
        return i;
    end
    return -1;
  endfunction

  // Session of an aborted frame cut before its addresses, by its destination MAC, or -1
  function int session_by_mac(mz_frame frame);
    logic [47:0] mac;
    int found = -1;
    if (frame.size() < 6) return -1;
    mac = 48'(mz_get_be(frame.data, 0, 6));
    foreach (model.sessions[i]) begin
      if ((model.sessions[i].installed || model.sessions[i].handed_back) &&
          model.sessions[i].dst_mac == mac) begin
        if (found >= 0) return -1;
        found = i;
      end
    end
    return found;
  endfunction

  // The timestamp clock runs this many cycles behind ptp_time
  localparam int TsClockLag = 6;

  function logic [31:0] ts_clock(longint cycle, logic [31:0] offset);
    logic [79:0] ptp = env.ptp_at(cycle);
    longint unsigned nanoseconds = longint'(ptp[79:32]) * 64'd1000000000 + longint'(ptp[31:0]);
    return 32'(nanoseconds >> model.ts_shift) + offset;
  endfunction

  // A session value the frame may carry: one the model held while the frame could be built
  function logic [31:0] recent_value(logic [31:0] seen, mz_value_history history, longint first,
                                     longint last, logic [31:0] current);
    if (history != null && history.held(seen, first - 64, last)) return seen;
    return current;
  endfunction

  // Fill the fields that depend on when the frame was built
  function void settle_frame(mz_frame frame, mz_segment segment, mz_expect_frame expected);
    mz_model_session session = model.sessions[expected.sid];
    // Take the payload whose time of day the frame carries, from the patch window
    if (expected.timed) begin
      mz_bytes_t seen;
      mz_bytes_t candidate;
      int last_micro = -1;
      for (int i = expected.payload_offset; i < frame.size(); i++) seen.push_back(frame.data[i]);
      for (longint cycle = expected.earliest_cycle; cycle <= frame.first_beat_cycle; cycle++) begin
        logic [79:0] ptp = env.ptp_at(cycle);
        if (int'(ptp[31:0] / 1000) == last_micro) continue;
        last_micro = int'(ptp[31:0] / 1000);
        candidate  = model.fire_payload(expected.recipe, ptp);
        if (candidate == seen) break;
      end
      for (
          int i = 0; i < candidate.size() && expected.payload_offset + i < expected.data.size(); i++
      )
      expected.data[expected.payload_offset+i] = candidate[i];
    end

    // Identification, acknowledgment and timestamps
    mz_put_be(expected.data, expected.ip_offset + 4, 2, model.wire_ip_id[expected.sid]);
    mz_put_be(expected.data, expected.tcp_offset + 8, 4, recent_value(
              segment.ack,
              model.rcv_nxt_history[expected.sid],
              expected.earliest_cycle,
              frame.first_beat_cycle,
              session.rcv_nxt
              ));
    if (expected.ts_on) begin
      logic [31:0] low = ts_clock(expected.earliest_cycle - TsClockLag, expected.ts_offset);
      logic [31:0] high = ts_clock(frame.first_beat_cycle - TsClockLag, expected.ts_offset);
      logic [31:0] value = high;
      if (segment.valid && segment.ts_present && (segment.ts_val - low) <= (high - low))
        value = segment.ts_val;
      mz_put_be(expected.data, expected.tcp_offset + 24, 4, value);
      mz_put_be(expected.data, expected.tcp_offset + 28, 4, recent_value(
                segment.ts_ecr,
                model.ts_recent_history[expected.sid],
                expected.earliest_cycle,
                frame.first_beat_cycle,
                session.ts_recent
                ));
    end
    mz_put_be(expected.data, expected.ip_offset + 10, 2, 16'h0000);
    mz_put_be(expected.data, expected.ip_offset + 10, 2, mz_ip_checksum(
              expected.data, expected.ip_offset));
    mz_put_be(expected.data, expected.tcp_offset + 16, 2, mz_tcp_checksum(
              expected.data,
              expected.ip_offset,
              expected.tcp_offset,
              expected.data.size() - expected.tcp_offset
              ));
  endfunction

  // Compare a frame from the wire with the oldest expected frame of its session
  function bit match_frame(mz_frame frame);
    mz_segment segment = mz_parse_frame(frame.data);
    mz_expect_frame expected;
    int sid = session_of(segment);
    int index = -1;
    // A frame cut by reset carries nothing to compare
    if (frame.aborted && frame.abort_cause == "reset") return 1'b1;
    if (sid < 0 && frame.aborted && !segment.tuple_valid) sid = session_by_mac(frame);
    if (!frame.aborted && sid >= 0 && segment.payload.size() == 0) begin
      check_control(frame, segment, sid);
      return 1'b1;
    end
    foreach (model.frames[i]) begin
      if (index < 0 && ((sid >= 0) ? (model.frames[i].sid == sid) :
                        (model.frames[i].kind == mz_expect_frame::KIND_RAW)))
        index = i;
    end
    // A refusal that may have had no frame gives way to a whole frame of its session
    while (sid >= 0 && index >= 0 && model.frames[index].optional && !frame.aborted) begin
      model.frames.delete(index);
      index = -1;
      foreach (model.frames[i]) if (index < 0 && model.frames[i].sid == sid) index = i;
    end
    // An abort may come before the addresses and ports (any beat up to the checksum
    // beat), so take the oldest expected abort whose first bytes it carries
    if (sid < 0 && frame.aborted) index = short_abort_of(frame);
    // A frame that no prediction covers settles a fire against a queued message
    if (sid >= 0 && index < 0 && !(!frame.aborted && sent_payloads.exists(
            sid
        ) && sent_payloads[sid].exists(
            segment.seq
        ))) begin
      model.resolve_frame(sid, segment.payload, frame.aborted, segment.seq, frame.first_beat_cycle);
      foreach (model.frames[i]) if (index < 0 && model.frames[i].sid == sid) index = i;
    end
    if (sid >= 0 && !frame.aborted && is_resend(frame, segment, sid, index)) return 1'b1;
    if (index < 0) return 1'b0;
    expected = model.frames[index];
    model.frames.delete(index);
    if (expected.kind != mz_expect_frame::KIND_RAW) settle_frame(frame, segment, expected);

    if (expected.abort) begin
      if (!frame.aborted)
        fail($sformatf(
             "frame %0d for %s should abort by byte %0d but left whole",
             frame.index,
             expected.context_text,
             expected.abort_by_bytes
             ));
      else if (frame.size() > expected.abort_by_bytes)
        fail($sformatf(
             "frame %0d for %s aborted after %0d bytes, limit %0d",
             frame.index,
             expected.context_text,
             frame.size(),
             expected.abort_by_bytes
             ));
      else frames_aborted_ok++;
      // Checksums of a cut frame are not defined
      expected.skip_range(expected.ip_offset + 10, 2);
      expected.skip_range(expected.tcp_offset + 16, 2);
      compare_bytes(frame, expected, frame.size());
      return 1'b1;
    end
    if (frame.aborted) begin
      fail($sformatf(
           "frame %0d for %s aborted (%s) after %0d bytes",
           frame.index,
           expected.context_text,
           frame.abort_cause,
           frame.size()
           ));
      return 1'b1;
    end
    if (frame.size() != expected.data.size())
      fail($sformatf(
           "frame %0d for %s has %0d bytes, expected %0d",
           frame.index,
           expected.context_text,
           frame.size(),
           expected.data.size()
           ));
    compare_bytes(frame, expected, expected.data.size());
    if (expected.kind == mz_expect_frame::KIND_HOST) begin
      string fault = model.segment_fault(expected, segment.payload.size(), frame.first_beat_cycle);
      host_segments_checked++;
      if (fault != "")
        fail($sformatf("frame %0d for %s: %s", frame.index, expected.context_text, fault));
    end
    if (sid >= 0) begin
      model.wire_ip_id[sid]++;
      sent_payloads[sid][segment.seq] = segment.payload;
      if (model.started_after_cut(expected, frame.first_valid_cycle))
        fail($sformatf(
             "frame %0d for %s started %0d cycles after the RST that cut its message",
             frame.index,
             expected.context_text,
             frame.first_valid_cycle - model.cut_cycle[sid]
             ));
      else model.frame_left(expected, segment.payload.size());
    end
    if (expected.kind == mz_expect_frame::KIND_FIRE) begin
      fire_frames.push_back(frame);
      fire_triggers.push_back(expected.trg);
    end
    frames_matched++;
    if (verbose)
      $display(
          "[%0d] scoreboard: frame %0d matches %s", mz_now(), frame.index, expected.context_text
      );
    return 1'b1;
  endfunction

  // Oldest expected abort whose MAC addresses match a frame cut before its tuple, or -1
  function int short_abort_of(mz_frame frame);
    int count = (frame.size() < 12) ? frame.size() : 12;
    foreach (model.frames[i]) begin
      bit same = model.frames[i].abort && model.frames[i].data.size() >= count;
      for (int j = 0; same && j < count; j++) same = (model.frames[i].data[j] == frame.data[j]);
      if (same) return i;
    end
    return -1;
  endfunction

  localparam int ResendSlack = 1000;

  // A resend repeats a payload sent before, byte for byte, with fresh headers
  function bit is_resend(mz_frame frame, mz_segment segment, int sid, int index);
    if (!sent_payloads.exists(sid) || !sent_payloads[sid].exists(segment.seq)) return 1'b0;
    if (index >= 0 && model.frames[index].seq == segment.seq) return 1'b0;
    resends++;
    model.resend_seen(sid, segment.seq);
    // A resend whose read was issued before the ACK reached the engine may still go out.
    // The slack covers the ACK's path, the longest DDR read so far and a frame ahead.
    if (model.acked_at[sid].exists(
            segment.seq + 32'(segment.payload.size())
        ) && frame.first_valid_cycle - model.acked_at[sid][segment.seq+32'(segment.payload.size())]
            > ResendSlack + env.ddr.longest_read_latency)
      fail($sformatf(
           "resend of session %0d seq 0x%08x at cycle %0d, %0d cycles after the peer acknowledged all of it at cycle %0d",
           sid,
           segment.seq,
           frame.first_valid_cycle,
           frame.first_valid_cycle - model.acked_at[sid][segment.seq+32'(segment.payload.size())],
           model.acked_at[sid][segment.seq+32'(segment.payload.size())]
           ));
    if (sent_payloads[sid][segment.seq] != segment.payload)
      fail($sformatf(
           "resend of session %0d seq 0x%08x differs from the first copy", sid, segment.seq));
    if (!segment.ip_sum_ok || !segment.tcp_sum_ok)
      fail($sformatf("resend of session %0d seq 0x%08x has a bad checksum", sid, segment.seq));
    if (segment.ip_id != model.wire_ip_id[sid])
      fail($sformatf(
           "resend of session %0d has IP ID 0x%04x, expected 0x%04x",
           sid,
           segment.ip_id,
           model.wire_ip_id[sid]
           ));
    model.wire_ip_id[sid] = segment.ip_id + 16'd1;
    if (verbose)
      $display("[%0d] scoreboard: resend of session %0d seq 0x%08x", mz_now(), sid, segment.seq);
    return 1'b1;
  endfunction

  function void compare_bytes(mz_frame frame, mz_expect_frame expected, int count);
    int errors = 0;
    string text = "";
    for (int i = 0; i < count && i < frame.size() && i < expected.data.size(); i++) begin
      if (i < expected.skip.size() && expected.skip[i]) continue;
      if (frame.data[i] != expected.data[i]) begin
        if (errors < 8)
          text = {
            text,
            $sformatf(" byte %0d: 0x%02x expected 0x%02x;", i, frame.data[i], expected.data[i])
          };
        errors++;
      end
    end
    if (errors > 0)
      fail($sformatf(
           "frame %0d for %s differs in %0d bytes:%s\nseen:\n%s\nexpected:\n%s",
           frame.index,
           expected.context_text,
           errors,
           text,
           frame.hex(),
           mz_hex(
               expected.data
           )
           ));
  endfunction

  // Pure ACKs and probes: shape, sequence and identification only
  function void check_control(mz_frame frame, mz_segment segment, int sid);
    mz_model_session session = model.sessions[sid];
    acks_seen++;
    if (!segment.ip_sum_ok || !segment.tcp_sum_ok)
      fail($sformatf("control frame %0d has a bad checksum: %s", frame.index, segment.describe()));
    // A message not yet started holds no sequence numbers on the wire, so a pure ACK may
    // carry any sequence number from a probe's snd_una - 1 up to the model's snd_nxt
    if ($signed(
            segment.seq - (session.snd_una - 32'd1)
        ) < 0 || $signed(
            session.snd_nxt - segment.seq
        ) < 0)
      fail($sformatf(
           "control frame %0d of session %0d has seq 0x%08x, snd_una 0x%08x, snd_nxt 0x%08x",
           frame.index,
           sid,
           segment.seq,
           session.snd_una,
           session.snd_nxt
           ));
    if (!loose_rx.exists(sid) && $signed(session.rcv_nxt - segment.ack) < 0)
      fail($sformatf(
           "control frame %0d of session %0d acknowledges 0x%08x past rcv_nxt 0x%08x",
           frame.index,
           sid,
           segment.ack,
           session.rcv_nxt
           ));
    if (segment.ip_id != model.wire_ip_id[sid])
      fail($sformatf(
           "control frame %0d of session %0d has IP ID 0x%04x, expected 0x%04x",
           frame.index,
           sid,
           segment.ip_id,
           model.wire_ip_id[sid]
           ));
    if ((segment.flags & TcpFlagAck) == 0)
      fail($sformatf("control frame %0d of session %0d lacks ACK", frame.index, sid));
    model.wire_ip_id[sid] = segment.ip_id + 16'd1;
  endfunction

  function bit event_matches(mz_event item, mz_expect_event expected);
    int beats = expected.beats.size() + (expected.payload.size() + 15) / 16;
    if (item.beats.size() != beats) return 1'b0;
    foreach (expected.beats[i]) begin
      if (((item.beats[i] ^ expected.beats[i]) & expected.care[i]) != '0) return 1'b0;
    end
    // A refusal the wire decided may give any reason of its set
    if (expected.reason_set >= 0 && !expected.reason_set[int'(item.beats[0][39:36])+1]) return 1'b0;
    return 1'b1;
  endfunction

  function int event_key(mz_event item);
    case (item.etype)
      mz_pkg::EVT_DONE: return int'(item.beats[0][31:16]);
      mz_pkg::EVT_FIRED, mz_pkg::EVT_REFUSED: return int'(item.beats[0][35:24]);
      default: return int'(item.beats[0][21:16]);
    endcase
  endfunction

  // Match an event against the oldest expected event of its type and key
  function bit match_event(mz_event item);
    int key = event_key(item);
    int index = -1;
    if (item.etype == mz_pkg::EVT_RX && loose_rx.exists(key)) return 1'b1;
    if (item.etype == mz_pkg::EVT_HANDBACK) model.handback_seen(key);
    foreach (model.events[i]) begin
      if (index < 0 && model.events[i].etype == item.etype && model.events[i].key == key) index = i;
    end
    // An outcome or completion that no prediction covers settles a deferred fire or message
    if (index < 0) begin
      case (item.etype)
        mz_pkg::EVT_FIRED:
        model.resolve_outcome(key, 1'b1, -1, (item.beats.size() > 1) ? item.beats[1][111:80] : '0);
        mz_pkg::EVT_REFUSED: model.resolve_outcome(key, 1'b0, int'(item.beats[0][39:36]), '0);
        mz_pkg::EVT_DONE: model.resolve_done(16'(key));
        default: ;
      endcase
      foreach (model.events[i]) begin
        if (index < 0 && model.events[i].etype == item.etype && model.events[i].key == key)
          index = i;
      end
    end
    if (index < 0) return 1'b0;
    if (!event_matches(item, model.events[index])) begin
      mz_event shown = new();
      shown.etype = model.events[index].etype;
      shown.beats = model.events[index].beats;
      fail($sformatf(
           "event for %s differs\nseen:     %s\nexpected: %s",
           model.events[index].context_text,
           item.describe(),
           shown.describe()
           ));
    end else if ((item.etype == mz_pkg::EVT_RX || item.etype == mz_pkg::EVT_RX_RAW) &&
                 item.payload != model.events[index].payload) begin
      fail($sformatf(
           "RX payload differs for %s\nseen:\n%s\nexpected:\n%s",
           model.events[index].context_text,
           mz_hex(
               item.payload
           ),
           mz_hex(
               model.events[index].payload
           )
           ));
    end
    if (model.events[index].report_trg >= 0) model.fire_reported(model.events[index].report_trg);
    if (item.etype == mz_pkg::EVT_DONE) model.done_reported(item.beats[0][31:16]);
    model.events.delete(index);
    events_matched++;
    if (verbose) $display("[%0d] scoreboard: event %s matches", mz_now(), item.describe());
    return 1'b1;
  endfunction

  // FIRED time against the first beat of the frame it reports. The engine registers
  // ptp_time once, so the event carries the value of the edge before the accepting one.
  function void check_fire_times();
    foreach (env.host.event_log[i]) begin
      mz_event item = env.host.event_log[i];
      mz_pkg::evt_fired_b0_t head;
      mz_pkg::evt_fired_b1_t tail;
      bit found = 1'b0;
      if (item.etype != mz_pkg::EVT_FIRED || item.beats.size() < 2) continue;
      head = item.beats[0];
      tail = item.beats[1];
      foreach (fire_frames[j]) begin
        mz_segment segment = mz_parse_frame(fire_frames[j].data);
        if (!found && fire_triggers[j] == int'(head.trg) && segment.seq == tail.seq) begin
          found = 1'b1;
          // The time is the one sampled at the edge before the accepting edge
          if (tail.time_first_beat != env.ptp_at(fire_frames[j].first_beat_cycle - 1))
            fail($sformatf(
                 "FIRED time 0x%020x of trigger %0d, first beat at cycle %0d, expected 0x%020x",
                 tail.time_first_beat,
                 head.trg,
                 fire_frames[j].first_beat_cycle,
                 env.ptp_at(
                     fire_frames[j].first_beat_cycle - 1
                 )
                 ));
        end
      end
      if (!found)
        fail($sformatf("FIRED of trigger %0d seq 0x%08x has no whole frame", head.trg, tail.seq));
    end
  endfunction

  // Nothing may stay expected at the end
  function void final_check();
    flush();
    model.settle_all();
    flush();
    foreach (pending_frames[i]) begin
      frames_unexpected++;
      fail($sformatf(
           "unexpected %s frame %0d of %0d bytes at cycle %0d\n%s",
           pending_frames[i].aborted ? "aborted" : "whole",
           pending_frames[i].index,
           pending_frames[i].size(),
           pending_frames[i].first_beat_cycle,
           pending_frames[i].hex(
               0, 80
           )
           ));
    end
    foreach (pending_events[i]) begin
      events_unexpected++;
      fail($sformatf("unexpected event %s", pending_events[i].describe()));
    end
    check_fire_times();
    foreach (model.frames[i])
    if (!model.frames[i].optional)
      fail($sformatf(
           "expected frame never seen: %s (%0d bytes)",
           model.frames[i].context_text,
           model.frames[i].data.size()
           ));
    foreach (model.events[i]) begin
      if (model.events[i].etype == mz_pkg::EVT_RX && loose_rx.exists(model.events[i].key)) continue;
      fail($sformatf("expected event never seen: %s", model.events[i].context_text));
    end
    $display(
        "scoreboard: %0d frames matched, %0d aborted as expected, %0d control frames, %0d events matched, %0d mismatches",
        frames_matched, frames_aborted_ok, acks_seen, events_matched, mismatches);
    $display(
        "scoreboard: %0d fires ordered by the wire against a queued message, %0d went first, %0d after the message",
        model.deferred_fires, model.fires_before_message, model.messages_before_fire);
    $display(
        "scoreboard: %0d host segments checked against the window, ring and descriptors, %0d resends",
        host_segments_checked, resends);
    if (model.open_outcomes)
      $display(
          "scoreboard: %0d fires decided by the wire within the guide's bounds", model.open_fires
      );
  endfunction
endclass

function automatic string mz_hex(mz_bytes_t data);
  string text = "";
  foreach (data[i]) begin
    text = {text, $sformatf("%02x", data[i])};
    text = {text, (i % 16 == 15) ? "\n" : " "};
  end
  return text;
endfunction
