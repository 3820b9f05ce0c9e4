+incdir+rtl/include
rtl/common/erh_reset_sync.v
rtl/common/erh_clkgate.v
rtl/common/erh_fifo.v
rtl/common/erh_ram_flops.v
rtl/common/erh_ram_1rw.v
rtl/common/erh_ram_1r1w.v
rtl/units/erh_demap_ring.v
rtl/units/erh_detect_cordic.v
rtl/units/erh_detect_corr.v
rtl/units/erh_detect_floor.v
rtl/units/erh_detect_mf.v
rtl/units/erh_detect_search.v
rtl/units/erh_llrbuf_depunct.v
rtl/units/erh_plan_axil.v
rtl/units/erh_plan_entries.v
rtl/units/erh_plan_ring.v
rtl/units/erh_qpp_net.v
rtl/units/erh_siso_acs.v
rtl/units/erh_siso_ext.v
rtl/units/erh_siso_maxstar_corr.v
rtl/units/erh_siso_terms.v
rtl/units/erh_snr_math.v
rtl/units/erh_snr_tap.v
rtl/units/erh_snr_calc.v
rtl/units/erh_snr_erase.v
rtl/units/erh_sync_cordic.v
rtl/units/erh_sync_farrow.v
rtl/units/erh_sync_uwfreq.v
rtl/units/erh_sync_phase_track.v
rtl/units/erh_sync_phase_noise.v
rtl/units/erh_sync_phase_gain.v
rtl/units/erh_sync_phase_loop.v
rtl/units/erh_sync_phase_jobs.v
rtl/units/erh_sync_phase.v
rtl/units/erh_sync_prepass.v
rtl/units/erh_sync_release.v
rtl/units/erh_sync_freq_terms.v
rtl/units/erh_sync_freq_anchor.v
rtl/units/erh_sync_freq_hold.v
rtl/units/erh_sync_freq_score.v
rtl/units/erh_sync_freq.v
rtl/units/erh_sync_timing_loop.v
rtl/units/erh_sync_timing.v
rtl/units/erh_demap.v
rtl/units/erh_detect.v
rtl/units/erh_ingest.v
rtl/units/erh_iter_cap.v
rtl/units/erh_iter_engines.v
rtl/units/erh_iter_stop.v
rtl/units/erh_iter.v
rtl/units/erh_llrbuf.v
rtl/units/erh_out.v
rtl/units/erh_plan.v
rtl/units/erh_qpp.v
rtl/units/erh_siso.v
rtl/units/erh_snr.v
rtl/units/erh_snr_known.v
rtl/units/erh_snr_flag.v
rtl/units/erh_sync.v
rtl/units/erh_top.v
