// TLS host records: cipher and GHASH models and the vector reader

class txb_tls_rec;
  int unsigned sid;
  int unsigned key_bits;
  bit [63:0] number;
  int unsigned msg_len;
  int unsigned offset;
  bit [31:0] seq;
  txb_bytes_t message;
  txb_bytes_t stream;
  txb_bytes_t record;
  int cuts[$];
  int next_segment;
  logic [127:0] hs_blocks[$];
  int hs_total;

  // GHASH input of the record: AAD, zero-padded ciphertext, length block
  function void ghash_blocks(ref logic [127:0] blocks[$]);
    int unsigned ct_len = msg_len + 1;
    logic [127:0] block;
    logic [63:0] ct_bits = 64'(ct_len) * 8;
    blocks.delete();
    block = '0;
    for (int q = 0; q < 5; q++) block[8*q+:8] = record[q];
    blocks.push_back(block);
    for (int k = 0; k < ct_len; k += 16) begin
      block = '0;
      for (int q = 0; q < 16 && k + q < ct_len; q++) block[8*q+:8] = record[5+k+q];
      blocks.push_back(block);
    end
    block = '0;
    block[63:56] = 8'd40;
    for (int q = 0; q < 8; q++) block[64+8*q+:8] = ct_bits[63-8*q-:8];
    blocks.push_back(block);
  endfunction

  function logic [127:0] block_at(const ref txb_bytes_t data, input int unsigned start);
    logic [127:0] block = '0;
    for (int q = 0; q < 16; q++) block[8*q+:8] = data[start+q];
    return block;
  endfunction
endclass

txb_tls_rec tls_recs[$];
txb_tls_rec tls_open_q[int unsigned][$];
int tls_ks_latency = 30;
int tls_tag_latency = 18;
int tls_ks_ready_pct = 80;
int tls_hs_ready_pct = 85;
int tls_ks_jobs = 0;
int tls_hs_blocks = 0;
int tls_tags = 0;

// ---------------------------------------------------------------------------
// Cipher unit model: jobs in order, blocks a fixed latency after the job
// ---------------------------------------------------------------------------

logic [127:0] ks_data_q[$];
bit ks_last_q[$];
longint ks_due_q[$];

initial begin
  ks_job.ready = 1'b0;
  ks_job.data_valid = 1'b0;
  ks_job.data = '0;
  ks_job.data_last = 1'b0;
end

always @(posedge clk) begin
  if (!rst && ks_job.valid && ks_job.ready) begin
    automatic int unsigned sid = ks_job.sid;
    tls_ks_jobs++;
    automatic txb_tls_rec r = null;
    if (tls_open_q.exists(sid)) begin
      foreach (tls_open_q[sid][i]) begin
        if (tls_open_q[sid][i].number == ks_job.rec) r = tls_open_q[sid][i];
      end
    end
    if (r == null) begin
      fail($sformatf(
           "keystream job for record %0h of session %0d, which is not open", ks_job.rec, sid));
    end else begin
      if (ks_job.ctr == 0 || ks_job.blocks == 0 ||
          (int'(ks_job.ctr) + int'(ks_job.blocks) - 1) * 16 > r.stream.size()) begin
        fail($sformatf(
             "keystream job ctr %0d blocks %0d outside record of %0d bytes",
             ks_job.ctr,
             ks_job.blocks,
             r.msg_len
             ));
      end else begin
        for (int b = 0; b < int'(ks_job.blocks); b++) begin
          ks_data_q.push_back(r.block_at(r.stream, (int'(ks_job.ctr) - 1 + b) * 16));
          ks_last_q.push_back(b == int'(ks_job.blocks) - 1);
          ks_due_q.push_back(cyc + tls_ks_latency + b);
        end
      end
    end
  end
  if (!rst && ks_job.data_valid && ks_job.data_ready) begin
    void'(ks_data_q.pop_front());
    void'(ks_last_q.pop_front());
    void'(ks_due_q.pop_front());
  end
  if (rst) begin
    ks_data_q.delete();
    ks_last_q.delete();
    ks_due_q.delete();
  end
end

always @(negedge clk) begin
  ks_job.ready = ($urandom_range(99) < tls_ks_ready_pct);
  ks_job.data_valid = (ks_data_q.size() > 0) && (ks_due_q[0] <= cyc);
  ks_job.data = (ks_data_q.size() > 0) ? ks_data_q[0] : '0;
  ks_job.data_last = (ks_last_q.size() > 0) ? ks_last_q[0] : 1'b0;
end

// ---------------------------------------------------------------------------
// GHASH model: checks every block against the record, tag after a delay
// ---------------------------------------------------------------------------

logic [127:0] tag_data_q[$];
int unsigned tag_sid_q[$];
longint tag_due_q[$];

initial begin
  hs_tag.ready = 1'b0;
  hs_tag.tag_valid = 1'b0;
  hs_tag.tag_sid = '0;
  hs_tag.tag = '0;
end

always @(posedge clk) begin
  if (!rst && hs_tag.valid && hs_tag.ready) begin
    automatic int unsigned sid = hs_tag.sid;
    tls_hs_blocks++;
    if (!tls_open_q.exists(sid) || tls_open_q[sid].size() == 0) begin
      fail($sformatf("GHASH block on session %0d with none expected", sid));
    end else begin
      automatic txb_tls_rec r = tls_open_q[sid][0];
      automatic bit want_first = (r.hs_blocks.size() == r.hs_total);
      automatic logic [127:0] want = r.hs_blocks.pop_front();
      automatic bit want_last = (r.hs_blocks.size() == 0);
      if (hs_tag.data !== want) begin
        fail($sformatf("GHASH block on session %0d is %h, expected %h", sid, hs_tag.data, want));
      end
      if (hs_tag.first !== want_first) begin
        fail($sformatf(
             "GHASH block on session %0d first=%0b, expected %0b", sid, hs_tag.first, want_first));
      end
      if (hs_tag.last !== want_last) begin
        fail($sformatf(
             "GHASH block on session %0d last=%0b, expected %0b", sid, hs_tag.last, want_last));
      end
      if (hs_tag.last && hs_tag.mask !== r.block_at(r.stream, 0)) begin
        fail($sformatf("GHASH mask on session %0d is %h", sid, hs_tag.mask));
      end
      if (hs_tag.last) begin
        tag_data_q.push_back(r.block_at(r.record, r.record.size() - 16));
        tag_sid_q.push_back(sid);
        tag_due_q.push_back(cyc + tls_tag_latency);
      end
      if (want_last) void'(tls_open_q[sid].pop_front());
    end
  end
  if (!rst && hs_tag.tag_valid) begin
    void'(tag_data_q.pop_front());
    void'(tag_sid_q.pop_front());
    void'(tag_due_q.pop_front());
    tls_tags++;
  end
end

always @(negedge clk) begin
  hs_tag.ready = ($urandom_range(99) < tls_hs_ready_pct);
  hs_tag.tag_valid = (tag_data_q.size() > 0) && (tag_due_q[0] <= cyc);
  hs_tag.tag_sid = (tag_sid_q.size() > 0) ? sid_t'(tag_sid_q[0]) : '0;
  hs_tag.tag = (tag_data_q.size() > 0) ? tag_data_q[0] : '0;
end

// ---------------------------------------------------------------------------
// Vector file
// ---------------------------------------------------------------------------

function automatic void hex_bytes(input string text, ref txb_bytes_t data);
  data.delete();
  for (int i = 0; i + 1 < text.len(); i += 2) begin
    data.push_back(8'(text.substr(i, i + 1).atohex()));
  end
endfunction

// Segment of a record as a host-segment job
function automatic txb_job tls_job(txb_tls_rec r, int segment);
  txb_job j = new_job(JOB_HOST_SEG, 0, $urandom_range(99) < 30, $urandom_range(99) < 50);
  int unsigned start = 0;
  for (int s = 0; s < segment; s++) start += r.cuts[s];
  j.sid = r.sid;
  j.mode = (r.key_bits == 256) ? MODE_AES256 : MODE_AES128;
  j.rec_seq = r.number;
  j.rec_off = start;
  j.rec_len = r.msg_len;
  j.hbuf_offset = r.offset;
  j.seq = r.seq + start;
  j.payload.delete();
  for (int b = 0; b < r.cuts[segment]; b++) j.payload.push_back(r.record[start+b]);
  return j;
endfunction

// Open a record for its session at its first segment
function automatic void tls_open(txb_tls_rec r);
  foreach (r.message[i]) hbuf_mem[(r.offset+i)%HbufBytes] = r.message[i];
  r.ghash_blocks(r.hs_blocks);
  r.hs_total = r.hs_blocks.size();
  tls_open_q[r.sid].push_back(r);
endfunction

// Wire time of a 1,024-byte message as one record with its headers at 25 Gb/s
localparam int unsigned RecordWireCycles = 206;

longint rate_idle = 0;
longint rate_frames = 0;
bit rate_measure = 1'b0;
bit rate_started = 1'b0;

task automatic run_tls_vectors(string path);
  int fd;
  string word;
  string text;
  string phase_name;
  txb_tls_rec r;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  while ($fscanf(
      fd, "%s", word
  ) == 1) begin
    if (word == "#") begin
      void'($fgets(text, fd));
    end else if (word == "phase") begin
      void'($fscanf(fd, "%s", phase_name));
      wait_drained();
      $display("[%0d] txb: TLS phase %s", cyc, phase_name);
      if (phase_name == "interleave") begin
        ready_pct = 70;
        tls_ks_latency = 34;
        tls_ks_ready_pct = 50;
        tls_hs_ready_pct = 60;
      end else if (phase_name == "rate") begin
        ready_pct = 100;
        pace_on = 1;
        hbuf_gnt_pct = 100;
        tls_ks_latency = 32;
        tls_ks_ready_pct = 100;
        tls_hs_ready_pct = 100;
        rate_measure = 1'b1;
      end else begin
        ready_pct = 90;
      end
    end else if (word == "R") begin
      string rec_hex;
      string seq_hex;
      r = new();
      void'($fscanf(
          fd, "%d %d %s %d %d %s", r.sid, r.key_bits, rec_hex, r.msg_len, r.offset, seq_hex
      ));
      r.number = {32'(rec_hex.substr(0, 7).atohex()), 32'(rec_hex.substr(8, 15).atohex())};
      r.seq = seq_hex.atohex();
      r.next_segment = 0;
      tls_recs.push_back(r);
    end else if (word == "P") begin
      void'($fscanf(fd, "%s", text));
      hex_bytes(text, r.message);
    end else if (word == "K") begin
      void'($fscanf(fd, "%s", text));
      hex_bytes(text, r.stream);
    end else if (word == "E") begin
      void'($fscanf(fd, "%s", text));
      hex_bytes(text, r.record);
    end else if (word == "C") begin
      int count;
      void'($fscanf(fd, "%d", count));
      for (int i = 0; i < count; i++) begin
        int cut;
        void'($fscanf(fd, "%d", cut));
        r.cuts.push_back(cut);
      end
    end else if (word == "O") begin
      int index;
      int segment;
      txb_tls_rec o;
      void'($fscanf(fd, "%d %d", index, segment));
      o = tls_recs[index];
      if (segment != o.next_segment) fail("vector file issues segments out of order");
      if (segment == 0) tls_open(o);
      o.next_segment++;
      drive(tls_job(o, segment));
      if (phase_name != "rate" && $urandom_range(99) < 20) idle($urandom_range(6));
    end else if (word == "end") begin
      break;
    end else begin
      fail($sformatf("unknown vector line %s", word));
      break;
    end
  end
  $fclose(fd);
  wait_drained();
  rate_measure = 1'b0;
  pace_on = 0;
  hbuf_gnt_pct = 80;
  $display("[%0d] txb: %0d TLS records, %0d keystream jobs, %0d GHASH blocks, %0d tags", cyc,
           tls_recs.size(), tls_ks_jobs, tls_hs_blocks, tls_tags);
  foreach (tls_open_q[sid]) begin
    if (tls_open_q[sid].size() != 0) fail($sformatf("session %0d GHASH blocks missing", sid));
  end

  // Stop at once while the first segment of a record is sealed: the segment is
  // dropped once sealed, and the record sent again from its start leaves whole
  begin
    txb_tls_rec cut = null;
    int drops_before = drops_seen;
    int guard = 0;
    longint stop_at;
    int stop_limit;
    foreach (tls_recs[i]) begin
      if (cut == null && tls_recs[i].cuts.size() >= 2) cut = tls_recs[i];
    end
    if (cut == null) begin
      fail("no record of two or more segments to stop");
    end else begin
      $display("[%0d] txb: TLS session %0d stopped while its first segment is sealed", cyc,
               cut.sid);
      ready_pct = 100;
      tls_open(cut);
      drive(tls_job(cut, 0));
      idle(1);
      stop_session(cut.sid, 1'b1);
      stop_at = cyc;
      while (drops_seen == drops_before && guard < 3000) begin
        @(posedge clk);
        guard++;
      end
      // Sealing runs at 16 bytes in two cycles, and 16 cycles cover the seal's
      // start, its last words and the drop from the staged queue
      stop_limit = (cut.cuts[0] + 7) / 8 + 16;
      $display("FIGURE txb_tls_stop_to_drop_cycles %0d cycles limit %0d", cyc - stop_at,
               stop_limit);
      if (cyc - stop_at > stop_limit) fail("the sealed segment was dropped late after the stop");
      wait_drained();
      if (drops_seen != drops_before + 1)
        fail("the sealed segment of the stopped session was sent");
      tls_open_q[cut.sid].delete();
      stop_session(cut.sid, 1'b0);
      tls_open(cut);
      for (int segment = 0; segment < cut.cuts.size(); segment++) drive(tls_job(cut, segment));
      wait_drained();
      if (tls_open_q[cut.sid].size() != 0) fail("the record sent after the stop did not finish");
    end
  end

  // Stop at once while a segment waits behind another one in the staging
  // buffer: the waiting segment is dropped unsealed, without a keystream job
  // or a GHASH block
  begin
    txb_tls_rec cut = null;
    txb_job ahead;
    int drops_before = drops_seen;
    int jobs_before;
    int blocks_before;
    longint stop_at;
    int guard = 0;
    foreach (tls_recs[i]) begin
      if (cut == null && tls_recs[i].cuts.size() >= 2) cut = tls_recs[i];
    end
    if (cut == null) begin
      fail("no record of two or more segments to skip");
    end else begin
      // The segment ahead may overwrite the record's plaintext, which is never read
      tls_open(cut);
      ahead = new_job(JOB_HOST_SEG, 1400, 1'b0, 1'b0);
      ahead.sid = (cut.sid == 0) ? 1 : 0;
      ready_pct = 0;
      drive(ahead);
      drive(tls_job(cut, 0));
      jobs_before   = tls_ks_jobs;
      blocks_before = tls_hs_blocks;
      stop_session(cut.sid, 1'b1);
      stop_at = cyc;
      idle(10);
      ready_pct = 100;
      while (drops_seen == drops_before && guard < 3000) begin
        @(posedge clk);
        guard++;
      end
      $display(
          "[%0d] txb: waiting TLS segment dropped %0d cycles after the stop, %0d after the frame ahead",
          cyc, cyc - stop_at, cyc - ahead.last_beat_cycle);
      wait_drained();
      if (drops_seen != drops_before + 1)
        fail("the waiting segment of the stopped session was sent");
      if (tls_ks_jobs != jobs_before) fail("the waiting segment of the stopped session was sealed");
      if (tls_hs_blocks != blocks_before)
        fail("the waiting segment of the stopped session was hashed");
      tls_open_q[cut.sid].delete();
      stop_session(cut.sid, 1'b0);
    end
  end
  $display("FIGURE txb_tls_rate_idle_cycles %0d cycles limit 0", rate_idle);
  $display("FIGURE txb_tls_stage_1024_cycles %0d cycles limit %0d", stage_worst, RecordWireCycles);
  if (rate_idle != 0) fail("idle port cycles between 1,024-byte TLS records");
  if (rate_frames < 60) fail("too few frames measured at line rate");
endtask

// Idle cycles of a paced port while a TLS job waits, after the first frame
always @(posedge clk) begin
  if (!rst && rate_measure && mac_tx.tvalid) rate_started <= 1'b1;
  if (!rst && rate_measure && rate_started) begin
    if (mac_tx.tready && !mac_tx.tvalid && wire_job == null && (exp_q.size() > 0 || job.valid)) begin
      rate_idle++;
    end
    if (mac_tx.tvalid && mac_tx.tready && mac_tx.tlast) rate_frames++;
  end
end

// Staging time of each TLS segment, from the start of its sealing to its payload sum
longint stage_start_q[$];
longint stage_worst = 0;

always @(posedge clk) begin
  if (!rst && dut.u_stage.seal_start) begin
    stage_start_q.push_back(cyc);
  end
  if (!rst && dut.u_stage.done_valid && dut.u_stage.cur_tls && stage_start_q.size() > 0) begin
    automatic longint took = cyc - stage_start_q.pop_front();
    if (rate_measure && took > stage_worst) stage_worst = took;
  end
end

// Count line credit in eighths of a byte: 25 Gb/s against 64 bits at 575 MHz,
// and 20 bytes of preamble and gap after each frame
always @(posedge clk) begin
  if (pace_on) begin
    pace_credit += 25;
    if (mac_tx.tvalid && mac_tx.tready) pace_credit -= 37;
    if (mac_tx.tvalid && mac_tx.tready && mac_tx.tlast) pace_credit -= 92;
    if (!mac_tx.tvalid && pace_credit > 37) pace_credit = 37;
  end
end
