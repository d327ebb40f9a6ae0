// Crossbar at a quarter of its buffering, for layout
-f rtl/sng_rtl.f
-GSHARED=40
-GCAP=16
