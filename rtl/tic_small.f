+define+TIC_SMALL
-f rtl/tic_rtl.f
