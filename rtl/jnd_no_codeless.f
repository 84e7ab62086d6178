// Build without the codeless monitor
-F jnd_rtl.f
-GCODELESS_EN=0
