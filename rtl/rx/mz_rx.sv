// Receive path

module mz_rx
  import mz_pkg::*;
  import mz_rx_pkg::*;
(
    input logic clk,
    input logic rst,
    output logic init_done,
    mz_stat_if.src stat,
    mz_cfg_if.dst cfg,
    input ptp_t ptp_time,
    mz_axis_if.dst mac_rx,
    mz_install_if.dst install,
    mz_txcommit_if.dst txcommit,
    mz_ackupd_if.src ackupd,
    mz_rxevt_if.src rxevt
);
  // The CAM valid bits are flops cleared by reset, so no sweep is needed
  always_ff @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  assign mac_rx.tready = init_done;

  // Register each beat, keeping only frames that start after initialization
  logic mid_frame;
  logic frame_live;
  logic beat_valid;
  logic parse_valid;
  logic beat_next;
  logic beat_first;
  logic beat_last;
  logic beat_user;
  logic [MacDataW-1:0] beat_data;
  logic [MacDataW/8-1:0] beat_keep;

  assign beat_next = mac_rx.tvalid && (mid_frame ? frame_live : init_done);

  always_ff @(posedge clk) begin
    if (rst) begin
      mid_frame   <= 1'b0;
      frame_live  <= 1'b0;
      beat_valid  <= 1'b0;
      parse_valid <= 1'b0;
    end else begin
      if (mac_rx.tvalid) begin
        mid_frame <= !mac_rx.tlast;
        if (!mid_frame) begin
          frame_live <= init_done;
        end
      end
      // Give the parser a copy of its own, to split the fan-out of one
      // register between the parser and the buffer
      beat_valid  <= beat_next;
      parse_valid <= beat_next;
    end
  end

  always_ff @(posedge clk) begin
    beat_first <= !mid_frame;
    beat_last  <= mac_rx.tlast;
    beat_user  <= mac_rx.tuser[0];
    beat_data  <= mac_rx.tdata;
    beat_keep  <= mac_rx.tkeep;
  end

  // Parse
  logic win_valid;
  logic win_first;
  logic win_last;
  logic [1:0][MacDataW-1:0] ip_sum_win;
  logic ip_sum_vlan;
  logic [MacDataW/8-1:0] ip_sum_keep;
  logic [MacDataW-1:0] tcp_sum_win;
  logic [MacDataW/8-1:0] tcp_sum_keep;
  logic [18:0] pseudo_sum;
  logic opt_valid;
  logic [OptWinW-1:0] opt_index;
  logic [MacDataW-1:0] opt_win;
  logic [5:0] tcp_hdr_len;
  logic key_valid;
  tuple_t key;
  logic rec_valid;
  rx_frame_t rec;

  mz_rx_parse u_parse (
      .clk(clk),
      .rst(rst),
      .beat_valid(parse_valid),
      .beat_first(beat_first),
      .beat_last(beat_last),
      .beat_user(beat_user),
      .beat_data(beat_data),
      .beat_keep(beat_keep),
      .win_valid(win_valid),
      .win_first(win_first),
      .win_last(win_last),
      .ip_sum_win(ip_sum_win),
      .ip_sum_vlan(ip_sum_vlan),
      .ip_sum_keep(ip_sum_keep),
      .tcp_sum_win(tcp_sum_win),
      .tcp_sum_keep(tcp_sum_keep),
      .pseudo_sum(pseudo_sum),
      .opt_valid(opt_valid),
      .opt_index(opt_index),
      .opt_win(opt_win),
      .tcp_hdr_len(tcp_hdr_len),
      .key_valid(key_valid),
      .key(key),
      .rec_valid(rec_valid),
      .rec(rec)
  );

  // Checksums
  logic sum_valid;
  logic ip_ok;
  logic tcp_ok;

  mz_rx_csum u_csum (
      .clk(clk),
      .rst(rst),
      .win_valid(win_valid),
      .win_first(win_first),
      .win_last(win_last),
      .ip_sum_win(ip_sum_win),
      .ip_sum_vlan(ip_sum_vlan),
      .ip_sum_keep(ip_sum_keep),
      .tcp_sum_win(tcp_sum_win),
      .tcp_sum_keep(tcp_sum_keep),
      .pseudo_sum(pseudo_sum),
      .sum_valid(sum_valid),
      .ip_ok(ip_ok),
      .tcp_ok(tcp_ok)
  );

  // Timestamp option
  logic ts_valid;
  logic ts_found;
  logic [31:0] ts_val;
  logic [31:0] ts_ecr;

  mz_rx_opt u_opt (
      .clk(clk),
      .rst(rst),
      .opt_valid(opt_valid),
      .opt_index(opt_index),
      .opt_win(opt_win),
      .tcp_hdr_len(tcp_hdr_len),
      .frame_end(win_valid && win_last),
      .ts_valid(ts_valid),
      .ts_found(ts_found),
      .ts_val(ts_val),
      .ts_ecr(ts_ecr)
  );

  // Session lookup
  logic cam_hit;
  sid_t cam_sid;
  logic [CfgSessions-1:0] cam_touched;

  mz_rx_cam u_cam (
      .clk(clk),
      .rst(rst),
      .install(install),
      .key_valid(key_valid),
      .key(key),
      .hit(cam_hit),
      .hit_sid(cam_sid),
      .touched(cam_touched)
  );

  // Receive FIFO
  logic done_valid;
  logic done_stored;
  logic [RxCountW-1:0] done_entries;
  logic rd_en;
  logic [RxPtrW-1:0] rd_addr;
  logic [RxEntryW-1:0] rd_data;
  logic release_valid;
  logic [RxCountW-1:0] release_entries;
  logic desc_pop;

  mz_rx_fifo u_fifo (
      .clk(clk),
      .rst(rst),
      .beat_valid(beat_valid),
      .beat_first(beat_first),
      .beat_last(beat_last),
      .beat_data(beat_data),
      .done_valid(done_valid),
      .done_stored(done_stored),
      .done_entries(done_entries),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .release_valid(release_valid),
      .release_entries(release_entries),
      .desc_pop(desc_pop)
  );

  // Align the storage outcome with the header record
  logic rec_stored;
  logic [RxCountW-1:0] rec_entries;

  always_ff @(posedge clk) begin
    if (rst) begin
      rec_stored <= 1'b0;
    end else if (done_valid) begin
      rec_stored <= done_stored;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) begin
      rec_entries <= done_entries;
    end
  end

  // Register the event room on entry
  logic [RoomW-1:0] room_beats;

  always_ff @(posedge clk) begin
    if (rst) begin
      room_beats <= '0;
    end else begin
      room_beats <= rxevt.room_beats;
    end
  end

  // Segment processing
  logic desc_valid;
  rx_desc_t desc;
  logic [PendW-1:0] commit_beats;
  logic [PendW-1:0] pending_beats;
  logic [StatCount-1:0] stat_inc;
  logic rx_drop;

  mz_rx_ack u_ack (
      .clk(clk),
      .rst(rst),
      .install(install),
      .txcommit(txcommit),
      .ackupd(ackupd),
      .rec_valid(rec_valid),
      .rec(rec),
      .rec_stored(rec_stored),
      .rec_entries(rec_entries),
      .cam_hit(cam_hit),
      .cam_sid(cam_sid),
      .cam_touched(cam_touched),
      .ip_ok(ip_ok),
      .tcp_ok(tcp_ok),
      .ts_found(ts_found),
      .ts_val(ts_val),
      .ts_ecr(ts_ecr),
      .room_beats(room_beats),
      .pending_beats(pending_beats),
      .desc_valid(desc_valid),
      .desc(desc),
      .commit_beats(commit_beats),
      .stat_inc(stat_inc),
      .rx_drop(rx_drop)
  );

  // Events
  mz_rx_deliver u_deliver (
      .clk(clk),
      .rst(rst),
      .desc_valid(desc_valid),
      .desc_in(desc),
      .commit_beats(commit_beats),
      .desc_pop(desc_pop),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .release_valid(release_valid),
      .release_entries(release_entries),
      .pending_beats(pending_beats),
      .rxevt(rxevt)
  );

  // Statistics
  assign stat.inc = stat_inc;
  assign stat.ddr_error = 1'b0;
  assign stat.rx_drop = rx_drop;

  // Registers, time and the stream ready are not used on this path
  logic unused_inputs;

  assign unused_inputs = cfg.ready ^ cfg.enable ^ cfg.kill_all ^ (^cfg.kill_sess)
      ^ (^cfg.tod_offset) ^ (^cfg.timer_tick) ^ (^cfg.rto_init) ^ (^cfg.rto_min)
      ^ (^cfg.rto_max) ^ (^cfg.retry_limit) ^ (^cfg.delack) ^ (^cfg.keepalive_idle)
      ^ (^cfg.keepalive_intvl) ^ (^cfg.keepalive_probes) ^ (^cfg.persist)
      ^ (^cfg.fire_wait_limit) ^ (^cfg.handback_drain_limit) ^ (^cfg.ts_shift) ^ (^ptp_time)
      ^ sum_valid ^ ts_valid ^ (^txcommit.kind) ^ (^txcommit.seq) ^ (^txcommit.pay_len)
      ^ (^txcommit.pay_sum) ^ (^txcommit.tcp_flags) ^ (^txcommit.tsval) ^ (^install.gen);
endmodule
