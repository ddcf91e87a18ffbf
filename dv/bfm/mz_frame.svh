// Frame and byte helpers

typedef byte unsigned mz_bytes_t[$];

class mz_frame;
  mz_bytes_t data;
  bit        aborted;
  bit        error;
  // The engine must drop this frame, so neither the model nor the capture sees it
  bit        dropped;
  string     abort_cause;
  longint    first_valid_cycle;
  longint    first_beat_cycle;
  longint    last_beat_cycle;
  int        index;

  function new();
    aborted = 1'b0;
    error = 1'b0;
    dropped = 1'b0;
    abort_cause = "";
    first_valid_cycle = -1;
    first_beat_cycle = -1;
    last_beat_cycle = -1;
    index = -1;
  endfunction

  function int size();
    return data.size();
  endfunction

  function string hex(int first = 0, int count = -1);
    string text = "";
    int last = (count < 0) ? data.size() : first + count;
    if (last > data.size()) last = data.size();
    for (int i = first; i < last; i++) begin
      text = {text, $sformatf("%02x", data[i])};
      if (i % 16 == 15) text = {text, "\n"};
      else text = {text, " "};
    end
    return text;
  endfunction
endclass

// Read big-endian fields
function automatic longint unsigned mz_get_be(const ref mz_bytes_t data, input int offset,
                                              input int count);
  longint unsigned value = 0;
  for (int i = 0; i < count; i++) begin
    value = (value << 8) | ((offset + i < data.size()) ? data[offset+i] : 8'h00);
  end
  return value;
endfunction

// Write big-endian fields
function automatic void mz_put_be(ref mz_bytes_t data, input int offset, input int count,
                                  input longint unsigned value);
  for (int i = 0; i < count; i++) begin
    data[offset+count-1-i] = value[7:0];
    value = value >> 8;
  end
endfunction

// Sum 16-bit words in one's complement
function automatic longint unsigned mz_sum16(const ref mz_bytes_t data, input int offset,
                                             input int count, input longint unsigned sum);
  for (int i = 0; i < count; i += 2) begin
    longint unsigned word = {data[offset+i], (i + 1 < count) ? data[offset+i+1] : 8'h00};
    sum += word;
  end
  return sum;
endfunction

function automatic logic [15:0] mz_fold16(input longint unsigned sum);
  while (sum >> 16 != 0) sum = (sum & 64'hffff) + (sum >> 16);
  return sum[15:0];
endfunction

// Current cycle from simulation time, two time units a clock
function automatic longint mz_now();
  return longint'($time / 2);
endfunction
