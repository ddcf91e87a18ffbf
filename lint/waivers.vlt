// Lint waivers
//
// One lint_off line for each waiver, limited by -file and, where it helps,
// -match, with the reason in a comment above it.
`verilator_config

// ---------------------------------------------------------------------------
// Reduced builds
// ---------------------------------------------------------------------------

// Session IDs keep their full six bits in every build, so per-session arrays of
// the layout and formal builds are indexed by a wider value. The command
// decoder refuses a session number at or above the build's session count.
lint_off -rule WIDTHTRUNC -file "*rtl/sess/mz_sess_*.sv" -match "Bit extraction of *requires ? bit index, not 6 bits*"
lint_off -rule WIDTHTRUNC -file "*rtl/rtx/mz_rtx_rd.sv" -match "Bit extraction of *requires ? bit index, not 6 bits*"

// The same full-width session IDs leave their upper bits unread in the
// reduced builds
lint_off -rule UNUSEDSIGNAL -file "*rtl/rtx/mz_rtx_desc.sv" -match "Bits of signal are not used: '*_sid'[5:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rtx/mz_rtx_rd.sv" -match "Bits of signal are not used: 'cur_sid'[5:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_*.sv" -match "Bits of signal are not used: '*_sid'[5:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_table.sv" -match "Bits of signal are not used: 'hdr_raddr'[5:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tmr/mz_tmr_state.sv" -match "Bits of function variable are not used: 'sid'[5:*"

// Template numbers and host buffer addresses keep their full-size widths,
// so the reduced builds leave the upper bits unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_bind_if.sv" -match "Bits of signal are not used: 'tmpl'[8:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_hbuf_rd_if.sv" -match "Bits of signal are not used: 'addr'[11:*"

// A macro tiling of one row has no read row to select, so the registered
// row select is left unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mz_ram_sp_macro.sv" -match "Signal is not used: 'row_sel_q'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mz_ram_1r1w_macro.sv" -match "Signal is not used: 'rrow_q'"

// A word that does not fill its last macro column leaves the padding bits of
// that column unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mz_ram_1r1w_macro.sv" -match "Bits of signal are not used: 'rdata_wide'*"

// ---------------------------------------------------------------------------
// Signals read by the bound checkers alone
// ---------------------------------------------------------------------------

// The builds without checkers leave these unread. They are read by the
// assertions of rtl/chk.f, which the full build is also linted with.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_hit_if.sv" -match "Signal is not used: 'tick_first'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_hit_if.sv" -match "Signal is not used: 'tick_last'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_job_if.sv" -match "Signal is not used: 'trg'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_tpl_rd_if.sv" -match "Signal is not used: 'keep'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_tpl_rd_if.sv" -match "Signal is not used: 'last'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_rtx_req_if.sv" -match "Signal is not used: 'seq'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_rtx_req_if.sv" -match "Signal is not used: 'kind'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/trig/mz_trig.sv" -match "Signal is not used: 'retire_full'"

// ---------------------------------------------------------------------------
// Outputs that their reader does not need
// ---------------------------------------------------------------------------

// The report and frame-done FIFOs hold one entry for every frame in flight,
// so they never fill. The FIFO checker asserts that no push meets a full FIFO.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_evt.sv" -match "Signal is not used: 'rep_full'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_evt.sv" -match "Signal is not used: 'fd_full'"

// Fill counts and full flags that the ring manager does not use are left
// open by name
lint_off -rule PINCONNECTEMPTY -file "*rtl/rtx/mz_rtx*.sv" -match "Instance pin connected by name with empty reference: 'count'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rtx/mz_rtx_wpack.sv" -match "Instance pin connected by name with empty reference: 'full'"

// The ring manager issues one AXI ID, so responses return in order and their
// IDs carry nothing
lint_off -rule UNUSEDSIGNAL -file "*rtl/rtx/mz_rtx_rd.sv" -match "Signal is not used: 'rid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rtx/mz_rtx_wr.sv" -match "Signal is not used: 'bid'"

// The host folds its own sweep into its status bit, so the top level has no
// use for its init_done
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mz_top.sv" -match "Signal is not used: 'host_init_done'"

// The tick stream carries no user bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_axis_if.sv" -match "Signal is not used: 'tuser'"

// The session table finds a finished frame by its job ID in its own flight
// table, which holds the session, kind and counters. IDs of the eight-entry
// flight table need three of the four bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_frame_done_if.sv" -match "Signal is not used: 'sid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_frame_done_if.sv" -match "Signal is not used: 'kind'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_frame_done_if.sv" -match "Signal is not used: 'ctr_mask'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_frame_done_if.sv" -match "Signal is not used: 'tod_bcd'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_frame_done_if.sv" -match "Bits of signal are not used: '*id'[3]"

// The frame builder takes the payload length and keep from the job, and the
// refusal reason goes to the event path from the session table
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_tpl_rd_if.sv" -match "Signal is not used: 'info_len'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_resend_if.sv" -match "Signal is not used: 'keep'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_job_if.sv" -match "Signal is not used: 'go_reason'"

// The resend reader has two slots, so one bit of the slot number is read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_resend_if.sv" -match "Bits of signal are not used: 'rd_slot'[3:1]"

// The ring manager holds resends back at its own written-through sequence
// number, so the session table does not read it
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_ring_stat_if.sv" -match "Signal is not used: 'wt_*'"

// The timer unit times one segment per round trip itself and counts duplicate
// ACKs from the dup_ack flag, so the timestamp echo and the receive path's
// sample and count are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_ackupd_if.sv" -match "Signal is not used: 'dup_count'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_ackupd_if.sv" -match "Signal is not used: 'ts_present'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_ackupd_if.sv" -match "Signal is not used: 'ts_ecr'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_ackupd_if.sv" -match "Signal is not used: 'rtt_valid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_ackupd_if.sv" -match "Signal is not used: 'rtt_sample'"

// ---------------------------------------------------------------------------
// TLS fields
// ---------------------------------------------------------------------------

// The cipher units are not yet connected at the top level. They read the
// session mode and record numbers of a job and the key, IV and timestamp
// offset words of an install.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_job_if.sv" -match "Signal is not used: 'mode'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_job_if.sv" -match "Signal is not used: 'rec_seq'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_job_if.sv" -match "Signal is not used: 'alt_rec_seq'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_install_if.sv" -match "Bits of signal are not used: 'words'[895:512]"

// ---------------------------------------------------------------------------
// Unused package parameters and struct fields
// ---------------------------------------------------------------------------

// The package defines every constant of the specification, among them
// register addresses, TCP flags and TLS sizes that no unit of this build reads
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mz_pkg.sv"

// A unit casts a command word or table entry to its packed struct and reads
// only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/rtx/mz_rtx.sv" -match "Bits of signal are not used: 'inst_w?'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess.sv" -match "Bits of signal are not used: 'out_job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_commit.sv" -match "Bits of signal are not used: 'inst_words'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_commit.sv" -match "Bits of signal are not used: 'alloc_job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_commit.sv" -match "Bits of signal are not used: 'done_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_commit.sv" -match "Bits of signal are not used: 'aborted'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_commit.sv" -match "Bits of signal are not used: 'w?'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_ctl.sv" -match "Bits of signal are not used: 'head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_ctl.sv" -match "Bits of signal are not used: 'w?'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_ctl.sv" -match "Bits of signal are not used: '*_word'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_sched.sv" -match "Bits of signal are not used: 'lead'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_table.sv" -match "Bits of signal are not used: 'inst_words'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_table.sv" -match "Bits of signal are not used: 'w?'*"

// Template and session numbers keep their full-size widths on the TLS channels
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_gh_tmpl_if.sv" -match "Bits of signal are not used: '*_tmpl'[8:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_gh_tmpl_if.sv" -match "Bits of signal are not used: 'load_sid'[5:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_gh_rdy_if.sv" -match "Bits of signal are not used: 'tmpl'[8:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_rec_if.sv" -match "Bits of signal are not used: 'give_sid'[5:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_hs_tag_if.sv" -match "Bits of signal are not used: 'sid'[5:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_gh_fix_if.sv" -match "Bits of signal are not used: 'tmpl'[8:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_rec_if.sv" -match "Bits of signal are not used: 'read_done_sid'[5:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_ks_rd_if.sv" -match "Bits of signal are not used: 'sid'[5:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mz_ks_rd_if.sv" -match "Bits of signal are not used: 'fill_sid'[5:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_fire.sv" -match "Bits of function variable are not used: 'tmpl'[8:*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sess/mz_sess_fire.sv" -match "Bits of function variable are not used: 'sid'[5:*"

// The tag queue of the template rows moves in step with the byte queue, so
// its own status outputs are left open by name
lint_off -rule PINCONNECTEMPTY -file "*rtl/tmpl/mz_tmpl_stream.sv" -match "Instance pin connected by name with empty reference: '*'"
