-GLQ_DEPTH=32
-f rtl/tky_lsu.f
