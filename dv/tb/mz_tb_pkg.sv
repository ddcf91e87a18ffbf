// Top-level testbench classes

package mz_tb_pkg;
  typedef class mz_tb_env;
  typedef class mz_scoreboard;
  typedef class mz_fire_recipe;

  `include "mz_prng.svh"
  `include "mz_frame.svh"
  `include "mz_net.svh"
  `include "mz_pcap_writer.svh"
  `include "mz_mac_tx_sink.svh"
  `include "mz_mac_rx_source.svh"
  `include "mz_ddr_model.svh"
  `include "mz_feed.svh"
  `include "mz_host.svh"
  `include "mz_peer.svh"
  `include "mz_aes_gcm.svh"
  `include "mz_ref_model.sv"
  `include "mz_keylog.svh"
  `include "mz_scoreboard.svh"
  `include "mz_tb_env.svh"
  `include "mz_test.svh"
  `include "tests/mz_test_fire_basic.svh"
  `include "tests/mz_test_fire_order.svh"
  `include "tests/mz_test_second_fire.svh"
  `include "tests/mz_test_disarm_race.svh"
  `include "tests/mz_test_peer_window.svh"
  `include "tests/mz_test_rate_limit.svh"
  `include "tests/mz_test_kill_switch.svh"
  `include "tests/mz_test_stale_session.svh"
  `include "tests/mz_test_tick_to_wire.svh"
  `include "tests/mz_test_mac_backpressure.svh"
  `include "tests/mz_test_ddr_error.svh"
  `include "tests/mz_test_reset_traffic.svh"
  `include "tests/mz_test_first_access.svh"
  `include "tests/mz_test_dr1_second_fire.svh"
  `include "tests/mz_test_dr2_two_ticks.svh"
  `include "tests/mz_test_dr6_generation.svh"
  `include "tests/mz_test_dr7_tmpl_in_use.svh"
  `include "tests/mz_test_dr10_churn.svh"
  `include "tests/mz_test_dr12_reserves.svh"
  `include "tests/mz_test_dec2_moves.svh"
  `include "tests/mz_test_dec3_fire_wait.svh"
  `include "tests/mz_test_dec4_tls_fires.svh"
  `include "tests/mz_test_tls_install.svh"
  `include "tests/mz_test_tls_tick_to_wire.svh"
  `include "tests/mz_test_dec5_handback.svh"
  `include "tests/mz_test_dec6_resend.svh"
  `include "tests/mz_test_model_selfcheck.svh"
  `include "tests/mz_test_rx_path.svh"
  `include "tests/mz_tcp_test.svh"
  `include "tests/mz_test_rx_delivery.svh"
  `include "tests/mz_test_host_send.svh"
  `include "tests/mz_test_fast_retransmit.svh"
  `include "tests/mz_test_rto_backoff.svh"
  `include "tests/mz_test_ring_wrap_race.svh"
  `include "tests/mz_test_zero_window.svh"
  `include "tests/mz_test_keepalive.svh"
  `include "tests/mz_test_rst_fin.svh"
  `include "tests/mz_test_dr9_multiburst.svh"
  `include "tests/mz_test_host_send_line_rate.svh"
  `include "tests/mz_race_test.svh"
  `include "tests/mz_test_late_abort.svh"
  `include "tests/mz_test_stat_frames.svh"
  `include "tests/mz_test_handback_queue.svh"
  `include "tests/mz_test_tls_short_body.svh"
  `include "tests/mz_test_pm1_resend_acked.svh"
  `include "tests/mz_test_pm2_abort_follower.svh"
  `include "tests/mz_test_pm3_message_behind_abort.svh"
  `include "tests/mz_test_pm4_rebuild_queue.svh"
  `include "tests/mz_test_sr2_move_sweep.svh"
  `include "tests/mz_test_sr3_slow_session.svh"
  `include "tests/mz_test_sr5_handback_drain.svh"
  `include "tests/mz_test_sr6_resend_1460.svh"
  `include "tests/mz_test_tls_tick_to_wire_variants.svh"
  `include "tests/mz_test_ht1_first_build.svh"
  `include "tests/mz_test_ht1_three_hits.svh"
  `include "tests/mz_test_ht2_stalled_session.svh"
  `include "tests/mz_test_ht3_four_rows.svh"
  `include "tests/mz_test_ht5_send_time.svh"
  `include "tests/mz_test_second_fire_short.svh"
  `include "tests/mz_test_tls_second_fire_abort.svh"
  `include "tests/mz_test_tls_arm_to_fireable.svh"
  `include "tests/mz_test_rearm_after_host_send.svh"
  `include "tests/mz_test_tls_precompute_load.svh"
  `include "tests/mz_recovery_test.svh"
  `include "tests/mz_test_resend_partial_ack.svh"
  `include "tests/mz_test_gbn_three_drops.svh"
  `include "tests/mz_test_rto_resend_once.svh"
  `include "tests/mz_test_persist_small_window.svh"
  `include "tests/mz_test_ring_ack_room.svh"
  `include "tests/mz_test_persist_short_last.svh"
  `include "tests/mz_test_tls_short_stream.svh"
  `include "tests/mz_test_drain_drop.svh"
  `include "tests/mz_test_tick_update_rate.svh"
  `include "tests/mz_test_template_rules.svh"
  `include "tests/mz_test_rto_init.svh"
  `include "tests/mz_test_drain_order.svh"
  `include "tests/mz_test_full_tick.svh"
  `include "tests/mz_test_drain_persist.svh"
  `include "tests/mz_tls_send_test.svh"
  `include "tests/mz_test_hs_window_shrink.svh"
  `include "tests/mz_test_hs_between_arm_fire.svh"
  `include "tests/mz_test_hs2_start_order.svh"
  `include "tests/mz_test_drain_lost_tail.svh"
  `include "tests/mz_test_stopped_rx.svh"
  `include "tests/mz_test_tls_host_send_line_rate.svh"
  `include "tests/mz_test_sp1_same_session_order.svh"
  `include "tests/mz_test_sp3_tick_beside_held_fire.svh"
  `include "tests/mz_test_sp4_alt_only_neighbour.svh"
  `include "tests/mz_test_sp6_third_busy.svh"
  `include "tests/mz_test_sp2_stale_vector.svh"
  `include "tests/mz_test_random.svh"
  `include "tests/mz_test_abort_beat.svh"
  `include "tests/mz_test_ht2_refused_ahead.svh"
  `include "tests/mz_test_tod_step.svh"
  `include "tests/mz_test_refuse_cwnd.svh"
  `include "tests/mz_test_refuse_desc.svh"
  `include "tests/mz_test_tick_held.svh"
  `include "tests/mz_test_tmr_backlog.svh"
  `include "tests/mz_test_stop_host_segment.svh"
  `include "tests/mz_test_fire_order_behind_message.svh"
  `include "tests/mz_test_tick_order_sessions.svh"
  `include "tests/mz_test_held_pool_neighbour.svh"
  `include "tests/mz_test_abort_long_follower.svh"
  `include "tests/mz_test_stop_queued_segments.svh"
  `include "tests/mz_test_tick_lone_beat.svh"
  `include "tests/mz_test_enable_hold.svh"
  `include "tests/mz_test_stat_resends.svh"
  `include "tests/mz_test_formal_tls_templates.svh"
  `include "tests/mz_test_arm_after_reserve.svh"
  `include "tests/mz_test_drain_lowest.svh"
  `include "tests/mz_test_tls_short_fire.svh"
  `include "tests/mz_test_short_body_fire.svh"
  `include "tests/mz_test_fire_behind_abort.svh"
  `include "tests/mz_test_fire_behind_frame.svh"
  `include "tests/mz_test_formal_fire_behind_frame.svh"
  `include "tests/mz_wire_test.svh"
  `include "tests/mz_test_checker_legal.svh"
  `include "tests/mz_test_tmr_queues.svh"
  `include "tests/mz_test_hit_order_sessions.svh"
  `include "tests/mz_test_fire_behind_message.svh"
  `include "tests/mz_test_fire_pool_sessions.svh"
  `include "tests/mz_test_handback_ring.svh"
  `include "tests/mz_test_resend_stopped.svh"
  `include "tests/mz_test_desc_pop_push.svh"
  `include "tests/mz_test_ack_beside_install.svh"
  `include "tests/mz_test_held_fire_start.svh"
  `include "tests/mz_test_fire_run_sessions.svh"
  `include "tests/mz_test_tmr_short_tick.svh"
  `include "tests/mz_test_held_message_order.svh"
  `include "tests/mz_test_held_fire_none.svh"
  `include "tests/mz_test_held_second_fire_desc.svh"
  `include "tests/mz_test_meeting_stress.svh"

  // Test by name
  function automatic mz_test mz_make_test(string name, mz_tb_env env);
    case (name)
      "fire_basic": begin
        mz_test_fire_basic test = new(env);
        return test;
      end
      "fire_order": begin
        mz_test_fire_order test = new(env);
        return test;
      end
      "second_fire": begin
        mz_test_second_fire test = new(env);
        return test;
      end
      "disarm_race": begin
        mz_test_disarm_race test = new(env);
        return test;
      end
      "peer_window": begin
        mz_test_peer_window test = new(env);
        return test;
      end
      "rate_limit": begin
        mz_test_rate_limit test = new(env);
        return test;
      end
      "kill_switch": begin
        mz_test_kill_switch test = new(env);
        return test;
      end
      "stale_session": begin
        mz_test_stale_session test = new(env);
        return test;
      end
      "tick_to_wire": begin
        mz_test_tick_to_wire test = new(env);
        return test;
      end
      "mac_backpressure": begin
        mz_test_mac_backpressure test = new(env);
        return test;
      end
      "ddr_error": begin
        mz_test_ddr_error test = new(env);
        return test;
      end
      "reset_traffic": begin
        mz_test_reset_traffic test = new(env);
        return test;
      end
      "first_access": begin
        mz_test_first_access test = new(env);
        return test;
      end
      "dr1_second_fire": begin
        mz_test_dr1_second_fire test = new(env);
        return test;
      end
      "dr2_two_ticks": begin
        mz_test_dr2_two_ticks test = new(env);
        return test;
      end
      "dr6_generation": begin
        mz_test_dr6_generation test = new(env);
        return test;
      end
      "dr7_tmpl_in_use": begin
        mz_test_dr7_tmpl_in_use test = new(env);
        return test;
      end
      "dr10_churn": begin
        mz_test_dr10_churn test = new(env);
        return test;
      end
      "dr12_reserves": begin
        mz_test_dr12_reserves test = new(env);
        return test;
      end
      "dec2_moves": begin
        mz_test_dec2_moves test = new(env);
        return test;
      end
      "dec3_fire_wait": begin
        mz_test_dec3_fire_wait test = new(env);
        return test;
      end
      "dec4_tls_fires": begin
        mz_test_dec4_tls_fires test = new(env);
        return test;
      end
      "tls_install": begin
        mz_test_tls_install test = new(env);
        return test;
      end
      "tls_tick_to_wire": begin
        mz_test_tls_tick_to_wire test = new(env);
        return test;
      end
      "dec5_handback": begin
        mz_test_dec5_handback test = new(env);
        return test;
      end
      "dec6_resend": begin
        mz_test_dec6_resend test = new(env);
        return test;
      end
      "rx_path": begin
        mz_test_rx_path test = new(env);
        return test;
      end
      "rx_delivery": begin
        mz_test_rx_delivery test = new(env);
        return test;
      end
      "host_send": begin
        mz_test_host_send test = new(env);
        return test;
      end
      "fast_retransmit": begin
        mz_test_fast_retransmit test = new(env);
        return test;
      end
      "rto_backoff": begin
        mz_test_rto_backoff test = new(env);
        return test;
      end
      "ring_wrap_race": begin
        mz_test_ring_wrap_race test = new(env);
        return test;
      end
      "zero_window": begin
        mz_test_zero_window test = new(env);
        return test;
      end
      "keepalive": begin
        mz_test_keepalive test = new(env);
        return test;
      end
      "resend_stopped": begin
        mz_test_resend_stopped test = new(env);
        return test;
      end
      "rst_fin": begin
        mz_test_rst_fin test = new(env);
        return test;
      end
      "dr9_multiburst": begin
        mz_test_dr9_multiburst test = new(env);
        return test;
      end
      "host_send_line_rate": begin
        mz_test_host_send_line_rate test = new(env);
        return test;
      end
      "pm1_resend_acked": begin
        mz_test_pm1_resend_acked test = new(env);
        return test;
      end
      "pm2_abort_follower": begin
        mz_test_pm2_abort_follower test = new(env);
        return test;
      end
      "pm3_message_behind_abort": begin
        mz_test_pm3_message_behind_abort test = new(env);
        return test;
      end
      "pm4_rebuild_queue": begin
        mz_test_pm4_rebuild_queue test = new(env);
        return test;
      end
      "sr2_move_sweep": begin
        mz_test_sr2_move_sweep test = new(env);
        return test;
      end
      "sr3_slow_session": begin
        mz_test_sr3_slow_session test = new(env);
        return test;
      end
      "sr5_handback_drain": begin
        mz_test_sr5_handback_drain test = new(env);
        return test;
      end
      "sr6_resend_1460": begin
        mz_test_sr6_resend_1460 test = new(env);
        return test;
      end
      "resend_partial_ack": begin
        mz_test_resend_partial_ack test = new(env);
        return test;
      end
      "gbn_three_drops": begin
        mz_test_gbn_three_drops test = new(env);
        return test;
      end
      "rto_resend_once": begin
        mz_test_rto_resend_once test = new(env);
        return test;
      end
      "persist_small_window": begin
        mz_test_persist_small_window test = new(env);
        return test;
      end
      "ring_ack_room": begin
        mz_test_ring_ack_room test = new(env);
        return test;
      end
      "persist_short_last": begin
        mz_test_persist_short_last test = new(env);
        return test;
      end
      "tls_short_stream": begin
        mz_test_tls_short_stream test = new(env);
        return test;
      end
      "drain_drop": begin
        mz_test_drain_drop test = new(env);
        return test;
      end
      "tick_update_rate": begin
        mz_test_tick_update_rate test = new(env);
        return test;
      end
      "template_rules": begin
        mz_test_template_rules test = new(env);
        return test;
      end
      "rto_init": begin
        mz_test_rto_init test = new(env);
        return test;
      end
      "drain_order": begin
        mz_test_drain_order test = new(env);
        return test;
      end
      "full_tick": begin
        mz_test_full_tick test = new(env);
        return test;
      end
      "drain_persist": begin
        mz_test_drain_persist test = new(env);
        return test;
      end
      "late_abort": begin
        mz_test_late_abort test = new(env);
        return test;
      end
      "stat_frames": begin
        mz_test_stat_frames test = new(env);
        return test;
      end
      "handback_queue": begin
        mz_test_handback_queue test = new(env);
        return test;
      end
      "tls_short_body": begin
        mz_test_tls_short_body test = new(env);
        return test;
      end
      "model_selfcheck": begin
        mz_test_model_selfcheck test = new(env);
        return test;
      end
      "tls_tick_to_wire_variants": begin
        mz_test_tls_tick_to_wire_variants test = new(env);
        return test;
      end
      "tls_second_fire_abort": begin
        mz_test_tls_second_fire_abort test = new(env);
        return test;
      end
      "tls_arm_to_fireable": begin
        mz_test_tls_arm_to_fireable test = new(env);
        return test;
      end
      "rearm_after_host_send": begin
        mz_test_rearm_after_host_send test = new(env);
        return test;
      end
      "tls_precompute_load": begin
        mz_test_tls_precompute_load test = new(env);
        return test;
      end
      "hs_window_shrink": begin
        mz_test_hs_window_shrink test = new(env);
        return test;
      end
      "hs_between_arm_fire": begin
        mz_test_hs_between_arm_fire test = new(env);
        return test;
      end
      "hs2_start_order": begin
        mz_test_hs2_start_order test = new(env);
        return test;
      end
      "drain_lost_tail": begin
        mz_test_drain_lost_tail test = new(env);
        return test;
      end
      "stopped_rx": begin
        mz_test_stopped_rx test = new(env);
        return test;
      end
      "tls_host_send_line_rate": begin
        mz_test_tls_host_send_line_rate test = new(env);
        return test;
      end
      "ht1_first_build": begin
        mz_test_ht1_first_build test = new(env);
        return test;
      end
      "ht1_three_hits": begin
        mz_test_ht1_three_hits test = new(env);
        return test;
      end
      "ht2_stalled_session": begin
        mz_test_ht2_stalled_session test = new(env);
        return test;
      end
      "ht3_four_rows": begin
        mz_test_ht3_four_rows test = new(env);
        return test;
      end
      "ht5_send_time": begin
        mz_test_ht5_send_time test = new(env);
        return test;
      end
      "second_fire_short": begin
        mz_test_second_fire_short test = new(env);
        return test;
      end
      "sp1_same_session_order": begin
        mz_test_sp1_same_session_order test = new(env);
        return test;
      end
      "sp3_tick_beside_held_fire": begin
        mz_test_sp3_tick_beside_held_fire test = new(env);
        return test;
      end
      "sp4_alt_only_neighbour": begin
        mz_test_sp4_alt_only_neighbour test = new(env);
        return test;
      end
      "sp6_third_busy": begin
        mz_test_sp6_third_busy test = new(env);
        return test;
      end
      "sp2_stale_vector": begin
        mz_test_sp2_stale_vector test = new(env);
        return test;
      end
      "random": begin
        mz_test_random test = new(env);
        return test;
      end
      "abort_beat": begin
        mz_test_abort_beat test = new(env);
        return test;
      end
      "ht2_refused_ahead": begin
        mz_test_ht2_refused_ahead test = new(env);
        return test;
      end
      "tod_step": begin
        mz_test_tod_step test = new(env);
        return test;
      end
      "refuse_cwnd": begin
        mz_test_refuse_cwnd test = new(env);
        return test;
      end
      "refuse_desc": begin
        mz_test_refuse_desc test = new(env);
        return test;
      end
      "tick_held": begin
        mz_test_tick_held test = new(env);
        return test;
      end
      "tmr_backlog": begin
        mz_test_tmr_backlog test = new(env);
        return test;
      end
      "stop_host_segment": begin
        mz_test_stop_host_segment test = new(env);
        return test;
      end
      "stop_queued_segments": begin
        mz_test_stop_queued_segments test = new(env);
        return test;
      end
      "fire_order_behind_message": begin
        mz_test_fire_order_behind_message test = new(env);
        return test;
      end
      "tick_order_sessions": begin
        mz_test_tick_order_sessions test = new(env);
        return test;
      end
      "held_pool_neighbour": begin
        mz_test_held_pool_neighbour test = new(env);
        return test;
      end
      "abort_long_follower": begin
        mz_test_abort_long_follower test = new(env);
        return test;
      end
      "tick_lone_beat": begin
        mz_test_tick_lone_beat test = new(env);
        return test;
      end
      "enable_hold": begin
        mz_test_enable_hold test = new(env);
        return test;
      end
      "stat_resends": begin
        mz_test_stat_resends test = new(env);
        return test;
      end
      "formal_tls_templates": begin
        mz_test_formal_tls_templates test = new(env);
        return test;
      end
      "arm_after_reserve": begin
        mz_test_arm_after_reserve test = new(env);
        return test;
      end
      "drain_lowest": begin
        mz_test_drain_lowest test = new(env);
        return test;
      end
      "tls_short_fire": begin
        mz_test_tls_short_fire test = new(env);
        return test;
      end
      "short_body_fire": begin
        mz_test_short_body_fire test = new(env);
        return test;
      end
      "fire_behind_abort": begin
        mz_test_fire_behind_abort test = new(env);
        return test;
      end
      "fire_behind_frame": begin
        mz_test_fire_behind_frame test = new(env);
        return test;
      end
      "formal_fire_behind_frame": begin
        mz_test_formal_fire_behind_frame test = new(env);
        return test;
      end
      "checker_legal": begin
        mz_test_checker_legal test = new(env);
        return test;
      end
      "tmr_queues": begin
        mz_test_tmr_queues test = new(env);
        return test;
      end
      "hit_order_sessions": begin
        mz_test_hit_order_sessions test = new(env);
        return test;
      end
      "fire_behind_message": begin
        mz_test_fire_behind_message test = new(env);
        return test;
      end
      "fire_pool_sessions": begin
        mz_test_fire_pool_sessions test = new(env);
        return test;
      end
      "handback_ring": begin
        mz_test_handback_ring test = new(env);
        return test;
      end
      "desc_pop_push": begin
        mz_test_desc_pop_push test = new(env);
        return test;
      end
      "ack_beside_install": begin
        mz_test_ack_beside_install test = new(env);
        return test;
      end
      "held_fire_start": begin
        mz_test_held_fire_start test = new(env);
        return test;
      end
      "fire_run_sessions": begin
        mz_test_fire_run_sessions test = new(env);
        return test;
      end
      "tmr_short_tick": begin
        mz_test_tmr_short_tick test = new(env);
        return test;
      end
      "held_message_order": begin
        mz_test_held_message_order test = new(env);
        return test;
      end
      "held_fire_none": begin
        mz_test_held_fire_none test = new(env);
        return test;
      end
      "held_second_fire_desc": begin
        mz_test_held_second_fire_desc test = new(env);
        return test;
      end
      "meeting_stress": begin
        mz_test_meeting_stress test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction
endpackage
