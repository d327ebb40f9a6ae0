-f rtl/sng_rtl.f
-GNAV_PUB_EN=1
-GSHADOW_EN=1
