// Four-input build: every unit present, the ports of release 1.0
-F jnd_rtl.f
-F jnd_notch.f
-F jnd_codeless.f
-GNUM_INPUTS=4
