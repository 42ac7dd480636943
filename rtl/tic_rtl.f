// SHARED
rtl/tic_pkg.sv
rtl/tic_csr_pkg.sv
rtl/tic_fir_pkg.sv
rtl/tic_rst_sync.sv
rtl/tic_ram_sp.sv
rtl/tic_esq.sv

// UNITS
rtl/tic_ingest.sv
rtl/tic_offgain_lane.sv
rtl/tic_offgain.sv
rtl/tic_fd_fir.sv
rtl/tic_fd_lane.sv
rtl/tic_fdcorr.sv
rtl/tic_out.sv
rtl/tic_ctx_ring.sv
rtl/tic_ctx.sv
rtl/tic_trim.sv
rtl/tic_csr.sv

// TOP
rtl/tic_top.sv
