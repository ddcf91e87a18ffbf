// Receive path test

class mz_test_rx_path extends mz_top_test;
  function new(mz_tb_env env);
    super.new(env, "rx_path");
  endfunction

  function mz_bytes_t text(int count, int seed);
    mz_bytes_t bytes;
    for (int i = 0; i < count; i++) bytes.push_back(8'(seed + 3 * i));
    return bytes;
  endfunction

  task body();
    mz_session_cfg cfg = new(35);
    mz_peer_session peer;
    logic [31:0] first_seq;
    logic [31:0] value;
    logic [1:0] resp;
    mz_bytes_t broken;
    mz_bytes_t stray;
    cfg.ts_on = 1'b1;
    open_session(cfg);
    peer = env.peer.by_sid(35);

    progress("in-order data");
    for (int i = 0; i < 4; i++) env.peer.send_data(35, text(100 + 50 * i, i));
    env.wait_cycles(500);
    check(count_events(mz_pkg::EVT_RX) == 4, "four RX events");

    // The second of two segments arrives first: it is dropped and acknowledged at once
    progress("reordered pair");
    first_seq = peer.snd_nxt;
    env.peer.reorder_next = 1'b1;
    env.peer.send_data(35, text(80, 7));
    env.peer.send_data(35, text(90, 8));
    env.wait_cycles(500);
    check(count_events(mz_pkg::EVT_RX) == 5, "only the in-order segment of the pair delivered");
    env.peer.send_data_at(35, first_seq + 80, text(90, 8));
    env.wait_cycles(500);
    check(count_events(mz_pkg::EVT_RX) == 6, "the resent segment delivered");
    env.host.read_reg(12'h124, value, resp);
    check(value == 1, $sformatf("RX_OOO counts one segment, reads %0d", value));

    // A frame with the error flag and one with a bad TCP checksum are dropped
    progress("error flag and bad checksum");
    broken = mz_build_frame(
        cfg.local_mac,
        cfg.peer_mac,
        1'b0,
        16'h0,
        8'h0,
        16'h77,
        8'd64,
        cfg.peer_ip,
        cfg.local_ip,
        cfg.peer_port,
        cfg.local_port,
        peer.snd_nxt,
        peer.rcv_nxt,
        TcpFlagAck | TcpFlagPsh,
        16'd100,
        1'b0,
        32'h0,
        32'h0,
        text(
            40, 9)
    );
    env.mac_rx.send(broken, 1'b1);
    broken[broken.size()-1] ^= 8'h01;
    env.mac_rx.send(broken, 1'b0, 1'b1);
    env.wait_cycles(500);
    check(count_events(mz_pkg::EVT_RX) == 6, "no RX event for dropped frames");
    env.host.read_reg(12'h11c, value, resp);
    check(value == 2, $sformatf("RX_BAD_CSUM counts two frames, reads %0d", value));

    // An ARP-like frame for no session goes to the host whole
    progress("frame for no session");
    stray = text(60, 11);
    stray[12] = 8'h08;
    stray[13] = 8'h06;
    env.mac_rx.send(stray);
    wait_events(mz_pkg::EVT_RX_RAW, 1, 1000);
    drain();
    check_capture();
  endtask
endclass
