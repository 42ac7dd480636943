-f rtl/tic_rtl.f
