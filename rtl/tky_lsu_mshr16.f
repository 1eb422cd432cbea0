-GMSHR_COUNT=16
-f rtl/tky_lsu.f
