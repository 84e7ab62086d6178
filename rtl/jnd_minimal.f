// Build without the adaptive notch and the codeless monitor
-F jnd_rtl.f
-GNOTCH_EN=0
-GCODELESS_EN=0
