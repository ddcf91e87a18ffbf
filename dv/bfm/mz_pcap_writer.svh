// Capture file writer

class mz_pcap_writer;
  int fd;
  string path;
  int frames;
  // Clock period in picoseconds for timestamps
  longint period_ps;

  function new(string path, longint period_ps = 1739);
    this.path = path;
    this.period_ps = period_ps;
    frames = 0;
    fd = $fopen(path, "wb");
    if (fd == 0) $error("cannot open capture file %s", path);
    else begin
      // Nanosecond-resolution header, Ethernet link type
      put32(32'ha1b23c4d);
      put16(16'd2);
      put16(16'd4);
      put32(32'd0);
      put32(32'd0);
      put32(32'd65535);
      put32(32'd1);
    end
  endfunction

  function void put16(logic [15:0] value);
    $fwrite(fd, "%c%c", value[7:0], value[15:8]);
  endfunction

  function void put32(logic [31:0] value);
    $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function void write(const ref mz_bytes_t data, input longint cycle);
    longint unsigned stamp_ns;
    if (fd == 0) return;
    stamp_ns = longint'(cycle) * period_ps / 1000;
    put32(32'(stamp_ns / 64'd1000000000));
    put32(32'(stamp_ns % 64'd1000000000));
    put32(32'(data.size()));
    put32(32'(data.size()));
    foreach (data[i]) $fwrite(fd, "%c", data[i]);
    frames++;
  endfunction

  function void flush();
    if (fd != 0) $fflush(fd);
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
