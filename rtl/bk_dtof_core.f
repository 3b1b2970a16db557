// ============================================================================
// bk_dtof_core.f : sources shared by both variants
// ============================================================================

pkg/bk_pkg.sv
mac/bk_mac_pkg.sv
xtalk/bk_xtalk_pkg.sv
admit/bk_admit_pkg.sv
peak/bk_peak_pkg.sv
pileup/bk_pileup_pkg.sv
range/bk_range_pkg.sv
common/bk_ram_1p.sv
common/bk_ram_2p.sv
common/bk_skid.sv
common/bk_div.sv
ingress/bk_ingress_lane.sv
ingress/bk_ingress_ref.sv
ingress/bk_ingress.sv
admit/bk_admit_fifo.sv
admit/bk_admit_lane.sv
admit/bk_admit_pick.sv
admit/bk_admit.sv
hist/bk_hist_rmw.sv
hist/bk_hist.sv
hist/bk_ref_hist.sv
seq/bk_seq_lfsr.sv
seq/bk_seq_rate.sv
seq/bk_shot_seq.sv
dsp/bk_dsp_fifo.sv
dsp/bk_dsp_ref.sv
dsp/bk_dsp_reader.sv
dsp/bk_dsp_sched.sv
pileup/bk_cordic_ln.sv
pileup/bk_pileup_live.sv
pileup/bk_pileup_ambient.sv
pileup/bk_pileup.sv
mac/bk_mac_array.sv
mac/bk_mac_arb.sv
mac/bk_mfilt.sv
xtalk/bk_xtalk_stream.sv
xtalk/bk_xtalk_norm.sv
xtalk/bk_xtalk_issue.sv
xtalk/bk_xtalk_batch.sv
xtalk/bk_xtalk_wstore.sv
xtalk/bk_xtalk_control.sv
xtalk/bk_xtalk.sv
peak/bk_peak_nms.sv
peak/bk_peak_mul.sv
peak/bk_peak_keep.sv
peak/bk_peak_plan.sv
peak/bk_peak_echo.sv
peak/bk_peak_intake.sv
peak/bk_peak.sv
range/bk_range_emit.sv
range/bk_range.sv
host/bk_host_regs.sv
host/bk_rec_buf.sv
host/bk_host.sv
top/bk_period_track.sv
top/bk_abort_drop.sv
top/bk_host_taps.sv
top/bk_dtof_core.sv
