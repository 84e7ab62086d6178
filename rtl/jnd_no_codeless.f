// Build without the codeless monitor
-F jnd_rtl.f
-F jnd_notch.f
-GCODELESS_EN=0
