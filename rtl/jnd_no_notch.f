// Build without the adaptive notch
-F jnd_rtl.f
-F jnd_codeless.f
-GNOTCH_EN=0
