+incdir+rtl/include
+incdir+dv/common
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram_256x64.v
rtl/common/erh_fifo.v
rtl/common/erh_ram_flops.v
rtl/common/erh_ram_1rw.v
rtl/units/erh_sync_cordic.v
rtl/units/erh_sync_farrow.v
rtl/units/erh_sync_uwfreq.v
rtl/units/erh_sync_phase_track.v
rtl/units/erh_sync_prepass.v
rtl/units/erh_sync_timing_loop.v
rtl/units/erh_sync_timing.v
rtl/units/erh_sync_phase_noise.v
rtl/units/erh_sync_phase_gain.v
rtl/units/erh_sync_phase_loop.v
rtl/units/erh_sync_phase_jobs.v
rtl/units/erh_sync_phase.v
rtl/units/erh_sync_release.v
rtl/units/erh_sync_freq_terms.v
rtl/units/erh_sync_freq_anchor.v
rtl/units/erh_sync_freq_hold.v
rtl/units/erh_sync_freq_score.v
rtl/units/erh_sync_freq.v
rtl/units/erh_sync.v
dv/checkers/erh_sync_checker.sv
dv/unit/sync/tb_sync.sv
