-GMSHR_COUNT=8
-f rtl/tky_lsu.f
