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

  // Name the first check that fails. A host segment has no congestion check
  // of its own, and its reason tells a window block, which refuses the fires
  // behind it, from a wait for ring room or a descriptor.
  function automatic refuse_reason_e block_reason(logic host_seg, logic wnd, logic cwnd,
                                                  logic ring);
    if (!wnd) begin
      return RSN_PEER_WINDOW;
    end
    if (!host_seg && !cwnd) begin
      return RSN_CWND;
    end
    if (!ring) begin
      return RSN_RING;
    end
    return RSN_DESC;
  endfunction

  // A message starts whole, or alone on an idle session; later segments need the peer window
  always_comb begin
    if (chk.job.kind == JOB_HOST_SEG) begin
      ok = ring_ok && chk.desc && (chk.job.msg_start ? (msg_fit || (idle && wnd_ok)) : wnd_ok);
      ok_alt = ring_ok_alt && chk.desc &&
          (chk.job.msg_start ? (msg_fit_alt || (idle_alt && wnd_ok_alt)) : wnd_ok_alt);
    end else begin
      ok = wnd_ok && cwnd_ok && ring_ok && chk.desc;
      ok_alt = wnd_ok_alt && cwnd_ok_alt && ring_ok_alt && chk.desc;
    end
    reason = block_reason(chk.job.kind == JOB_HOST_SEG, wnd_ok, cwnd_ok, ring_ok);
    reason_alt = block_reason(chk.job.kind == JOB_HOST_SEG, wnd_ok_alt, cwnd_ok_alt, ring_ok_alt);
  end
endmodule
