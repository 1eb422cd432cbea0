-GSQ_DEPTH=24
-f rtl/tky_lsu.f
