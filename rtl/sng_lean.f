-f rtl/sng_rtl.f
-GNAV_PUB_EN=0
-GSHADOW_EN=0
