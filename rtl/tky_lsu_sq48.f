-GSQ_DEPTH=48
-f rtl/tky_lsu.f
