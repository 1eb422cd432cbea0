-GLQ_DEPTH=64
-f rtl/tky_lsu.f
