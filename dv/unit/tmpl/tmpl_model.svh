// Template unit reference model

typedef struct {
  int offset;
  int width;
  int kind;
  int arg;
} tb_patch_t;

typedef struct {
  bit [31:0] instr;
  bit side;
  bit [63:0] price;
  bit [63:0] qty;
  bit [31:0] feed_seq;
  bit [31:0] feed_time;
} tb_tick_t;

typedef struct {
  int tmpl;
  int sid;
  byte unsigned payload[$];
  bit [15:0] sum;
  bit [1:0] ctr_mask;
  bit [47:0] tod;
} tb_fire_t;

class tmpl_model;
  localparam int Kinds = 5;

  int sessions;
  int templates;
  int hbuf_bytes;

  bit installed[int];
  bit loaded[int];
  int tmpl_len[int];
  int tmpl_sid[int];
  byte unsigned body[int][$];
  tb_patch_t patches[int][$];
  bit [63:0] counter[int][2];

  function new(int sessions, int templates, int hbuf_bytes);
    this.sessions   = sessions;
    this.templates  = templates;
    this.hbuf_bytes = hbuf_bytes;
  endfunction

  function void install(int sid, bit active);
    installed[sid] = active;
    if (active) begin
      counter[sid][0] = 0;
      counter[sid][1] = 0;
    end
  endfunction

  // Field checks of the patch kinds table
  function bit field_bad(tb_patch_t p, int len);
    case (p.kind)
      0: if (p.width < 1 || p.width > 8 || p.arg >= 2) return 1;
      1: if (p.width < 1 || p.width > 20 || p.arg >= 2) return 1;
      2: if (p.width != 6) return 1;
      3: if (p.width != 3 || p.arg >= p.offset) return 1;
      4: if (p.width < 1 || p.width > 8 || p.arg > 5) return 1;
      default: return 1;
    endcase
    return p.offset + p.width > len;
  endfunction

  // A SUM8 range that holds another SUM8, or two SUM8 ranges that start
  // inside one field, are refused
  function bit sum8_bad(tb_patch_t list[$]);
    int cuts[int];
    foreach (list[i]) begin
      if (list[i].kind != 3) continue;
      foreach (list[j]) begin
        int first;
        int stop;
        if (i == j) continue;
        first = list[j].offset;
        stop  = list[j].offset + list[j].width;
        if (first < list[i].offset && stop > list[i].arg) begin
          if (list[j].kind == 3) return 1;
          if (first < list[i].arg) begin
            if (cuts.exists(j)) return 1;
            cuts[j] = 1;
          end
        end
      end
    end
    return 0;
  endfunction

  function int expect_status(int tmpl, int sid, int len, int hbuf_offset, int npatch, int nwords,
                             tb_patch_t list[$], bit busy);
    tb_patch_t used[$];
    bit blocks[int];
    int bytes;
    bit bad;
    for (int j = 0; j < npatch && j < 8; j++) used.push_back(list[j]);
    bad = (tmpl >= templates) || (sid >= sessions) || (hbuf_offset % 16 != 0) ||
        (hbuf_offset + len > hbuf_bytes);
    foreach (used[j]) if (field_bad(used[j], len)) bad = 1;
    foreach (used[j]) begin
      foreach (used[k]) begin
        if (k <= j) continue;
        if (used[j].offset < used[k].offset + used[k].width &&
            used[k].offset < used[j].offset + used[j].width)
          bad = 1;
      end
    end
    if (sum8_bad(used)) bad = 1;
    if (bad) return 'h03;
    if (len == 0 || len > 256 || nwords != 1 + (npatch + 3) / 4) return 'h02;
    bytes = 0;
    foreach (used[j]) begin
      bytes += used[j].width;
      for (int b = used[j].offset; b < used[j].offset + used[j].width; b++) blocks[b/16] = 1;
    end
    if (npatch > 8 || bytes > 32 || blocks.num() > 4) return 'h0b;
    if (!installed.exists(sid) || !installed[sid]) return 'h04;
    if (busy) return 'h0a;
    return 'h00;
  endfunction

  function void load(int tmpl, int sid, byte unsigned bytes[$], tb_patch_t list[$]);
    loaded[tmpl] = 1;
    tmpl_len[tmpl] = bytes.size();
    tmpl_sid[tmpl] = sid;
    body[tmpl] = bytes;
    patches[tmpl] = list;
  endfunction

  function bit [1:0] ctr_mask(int tmpl);
    bit [1:0] mask = 0;
    tb_patch_t list[$] = patches[tmpl];
    foreach (list[j]) begin
      if (list[j].kind <= 1) mask[list[j].arg] = 1;
    end
    return mask;
  endfunction

  // Time of day from PTP seconds and nanoseconds
  static function bit [47:0] tod_bcd(bit [47:0] seconds, bit [31:0] nanos, int offset);
    longint total;
    int sod;
    int micros;
    string text;
    bit [47:0] result;
    total = longint'(seconds) + offset;
    sod = int'(((total % 86400) + 86400) % 86400);
    micros = nanos / 1000;
    text = $sformatf("%02d%02d%02d%06d", sod / 3600, (sod / 60) % 60, sod % 60, micros);
    for (int k = 0; k < 12; k++) result[47-4*k-:4] = 4'(text[k] - "0");
    return result;
  endfunction

  static function bit [63:0] tick_value(tb_tick_t tick, int field);
    case (field)
      0: return 64'(tick.instr);
      1: return 64'(tick.side);
      2: return tick.price;
      3: return tick.qty;
      4: return 64'(tick.feed_seq);
      default: return 64'(tick.feed_time);
    endcase
  endfunction

  static function bit [15:0] ones_sum(byte unsigned bytes[$]);
    longint unsigned total = 0;
    foreach (bytes[k]) total += (k % 2 == 0) ? longint'(bytes[k]) << 8 : longint'(bytes[k]);
    if (total == 0) return 0;
    return 16'(((total - 1) % 65535) + 1);
  endfunction

  // Patched payload of one fire
  function tb_fire_t fire(int tmpl, int sid, tb_tick_t tick, int ahead[2], bit [47:0] tod);
    tb_fire_t result;
    byte unsigned bytes[$];
    tb_patch_t sums[$];
    tb_patch_t list[$] = patches[tmpl];
    bytes = body[tmpl];
    foreach (list[j]) begin
      tb_patch_t p = list[j];
      bit [159:0] value;
      value = 0;
      case (p.kind)
        0: value = 160'(counter[sid][p.arg] + 64'(ahead[p.arg]));
        1: begin
          string digits = $sformatf("%020d", counter[sid][p.arg] + 64'(ahead[p.arg]));
          for (int k = 0; k < 20; k++) value[8*k+:8] = digits[19-k];
        end
        2: value = 160'(tod);
        3: sums.push_back(p);
        default: value = 160'(tick_value(tick, p.arg));
      endcase
      if (p.kind != 3) begin
        for (int k = 0; k < p.width; k++) bytes[p.offset+k] = value[8*(p.width-1-k)+:8];
      end
    end
    sums.sort() with (item.offset);
    foreach (sums[i]) begin
      int total = 0;
      string digits;
      for (int k = sums[i].arg; k < sums[i].offset; k++) total += bytes[k];
      digits = $sformatf("%03d", total % 256);
      for (int k = 0; k < 3; k++) bytes[sums[i].offset+k] = digits[k];
    end
    result.tmpl = tmpl;
    result.sid = sid;
    result.payload = bytes;
    result.sum = ones_sum(bytes);
    result.ctr_mask = ctr_mask(tmpl);
    result.tod = tod;
    return result;
  endfunction
endclass
