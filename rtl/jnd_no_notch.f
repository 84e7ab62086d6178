// Build without the adaptive notch
-F jnd_rtl.f
-GNOTCH_EN=0
