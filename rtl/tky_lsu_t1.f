-GTHREADS=1
-f rtl/tky_lsu.f
