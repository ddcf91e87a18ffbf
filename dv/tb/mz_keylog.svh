// TLS key log in NSS format

class mz_keylog;
  int fd;

  function new(string path);
    fd = $fopen(path, "w");
    if (fd == 0) $error("cannot open key log %s", path);
  endfunction

  // Session line for the checkers, a comment to every other reader
  function void session(int sid, string client_random, string suite, logic [31:0] src_ip,
                        logic [15:0] src_port, logic [31:0] dst_ip, logic [15:0] dst_port,
                        longint unsigned rec_seq, logic [31:0] snd_nxt, logic [31:0] rcv_nxt);
    if (fd == 0) return;
    $fwrite(
        fd,
        "# SESSION sid=%0d random=%s suite=%s src=%0d.%0d.%0d.%0d:%0d dst=%0d.%0d.%0d.%0d:%0d rec=%0d snd_nxt=%0d rcv_nxt=%0d\n",
        sid, client_random, suite, src_ip[31:24], src_ip[23:16], src_ip[15:8], src_ip[7:0],
        src_port, dst_ip[31:24], dst_ip[23:16], dst_ip[15:8], dst_ip[7:0], dst_port, rec_seq,
        snd_nxt, rcv_nxt);
  endfunction

  function void secret(string label, string client_random, string value);
    if (fd == 0) return;
    $fwrite(fd, "%s %s %s\n", label, client_random, value);
  endfunction

  // Retransmission a test caused on purpose
  function void induced(int sid, logic [31:0] seq);
    if (fd == 0) return;
    $fwrite(fd, "# INDUCED sid=%0d seq=%0d\n", sid, seq);
  endfunction

  function void flush();
    if (fd != 0) $fflush(fd);
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
