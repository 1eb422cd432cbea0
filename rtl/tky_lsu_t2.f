-GTHREADS=2
-f rtl/tky_lsu.f
