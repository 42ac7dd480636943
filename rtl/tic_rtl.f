// SHARED
rtl/tic_pkg.sv
rtl/tic_csr_pkg.sv
rtl/tic_fir_pkg.sv
rtl/tic_rst_sync.sv
rtl/tic_ram_sp.sv
rtl/tic_ram_rf.sv
rtl/tic_esq.sv
rtl/tic_copy_reg.sv

// UNITS
rtl/tic_ingest.sv
rtl/tic_est_delay.sv
rtl/tic_msd_acc.sv
rtl/tic_msd_pairs.sv
rtl/tic_offgain_lane.sv
rtl/tic_og_est.sv
rtl/tic_og_win.sv
rtl/tic_og_defer.sv
rtl/tic_og_loop.sv
rtl/tic_offgain.sv
rtl/tic_fd_fir.sv
rtl/tic_fd_lane.sv
rtl/tic_fdcorr.sv
rtl/tic_capture.sv
rtl/tic_out.sv
rtl/tic_msd_tree.sv
rtl/tic_msd_lane.sv
rtl/tic_msd_sums.sv
rtl/tic_msd_est.sv
rtl/tic_msd.sv
rtl/tic_qual.sv
rtl/tic_radix4_select.sv
rtl/tic_div.sv
rtl/tic_sqrt.sv
rtl/tic_solve.sv
rtl/tic_track_error.sv
rtl/tic_track_ring.sv
rtl/tic_track.sv
rtl/tic_loop_gains.sv
rtl/tic_calseq.sv
rtl/tic_ctx_ring.sv
rtl/tic_ctx.sv
rtl/tic_trim_auto.sv
rtl/tic_trim_prep.sv
rtl/tic_trim_learn.sv
rtl/tic_trim.sv
rtl/tic_csr_cal.sv
rtl/tic_csr_snap.sv
rtl/tic_csr.sv

// TOP
rtl/tic_top.sv
