// Window, cwnd, ring and descriptor checks

module mz_sess_admit
  import mz_pkg::*;
  import mz_sess_pkg::*;
(
    input check_t chk,
    output logic ok,
    output logic ok_alt,
    output refuse_reason_e reason,
    output refuse_reason_e reason_alt
);
  logic wnd_ok;
  logic cwnd_ok;
  logic ring_ok;
  logic wnd_ok_alt;
  logic cwnd_ok_alt;
  logic ring_ok_alt;
  logic msg_fit;
  logic msg_fit_alt;
  logic idle;
  logic idle_alt;

  // Whether an end lies at or before a limit in sequence space, the sign of their
  // difference, with the upper half formed for both borrows and selected by the
  // lower half's, because the stage advance waits on these results
  function automatic logic fits(seq_t limit, seq_t last);
    logic borrow;
    logic sign_plain;
    logic sign_borrow;
    borrow = limit[15:0] < last[15:0];
    sign_plain = 1'((limit[31:16] - last[31:16]) >> 15);
    sign_borrow = 1'((limit[31:16] - last[31:16] - 16'd1) >> 15);
    return !(borrow ? sign_borrow : sign_plain);
  endfunction

  // Compare each end with the session's edges
  assign wnd_ok = fits(chk.wnd_edge, chk.end_seq);
  assign cwnd_ok = fits(chk.cwnd_edge, chk.end_seq);
  assign ring_ok = fits(chk.ring_edge, chk.end_seq);
  assign wnd_ok_alt = fits(chk.wnd_edge, chk.alt_end);
  assign cwnd_ok_alt = fits(chk.cwnd_edge, chk.alt_end);
  assign ring_ok_alt = fits(chk.ring_edge, chk.alt_end);
  assign msg_fit = fits(
      chk.wnd_edge, chk.msg_end
  ) && fits(
      chk.cwnd_edge, chk.msg_end
  ) && fits(
      chk.ring_edge, chk.msg_end
  );
  assign msg_fit_alt = fits(
      chk.wnd_edge, chk.alt_msg_end
  ) && fits(
      chk.cwnd_edge, chk.alt_msg_end
  ) && fits(
      chk.ring_edge, chk.alt_msg_end
  );
  assign idle = (chk.una == chk.job.seq);
  assign idle_alt = (chk.una == chk.job.alt_seq);

  // A message starts whole, or alone on an idle session; later segments need the peer window.
  // A segment's reason tells a window block, which refuses the fires behind it, from a
  // wait for ring room or a descriptor.
  always_comb begin
    reason = RSN_PEER_WINDOW;
    reason_alt = RSN_PEER_WINDOW;
    if (chk.job.kind == JOB_HOST_SEG) begin
      ok = ring_ok && chk.desc && (chk.job.msg_start ? (msg_fit || (idle && wnd_ok)) : wnd_ok);
      ok_alt = ring_ok_alt && chk.desc &&
          (chk.job.msg_start ? (msg_fit_alt || (idle_alt && wnd_ok_alt)) : wnd_ok_alt);
      if (!wnd_ok) begin
        reason = RSN_PEER_WINDOW;
      end else if (!ring_ok) begin
        reason = RSN_RING;
      end else begin
        reason = RSN_DESC;
      end
      if (!wnd_ok_alt) begin
        reason_alt = RSN_PEER_WINDOW;
      end else if (!ring_ok_alt) begin
        reason_alt = RSN_RING;
      end else begin
        reason_alt = RSN_DESC;
      end
    end else begin
      ok = wnd_ok && cwnd_ok && ring_ok && chk.desc;
      ok_alt = wnd_ok_alt && cwnd_ok_alt && ring_ok_alt && chk.desc;
      if (!wnd_ok) begin
        reason = RSN_PEER_WINDOW;
      end else if (!cwnd_ok) begin
        reason = RSN_CWND;
      end else if (!ring_ok) begin
        reason = RSN_RING;
      end else begin
        reason = RSN_DESC;
      end
      if (!wnd_ok_alt) begin
        reason_alt = RSN_PEER_WINDOW;
      end else if (!cwnd_ok_alt) begin
        reason_alt = RSN_CWND;
      end else if (!ring_ok_alt) begin
        reason_alt = RSN_RING;
      end else begin
        reason_alt = RSN_DESC;
      end
    end
  end
endmodule
