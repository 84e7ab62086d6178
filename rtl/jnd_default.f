// Default build: every unit present
-F jnd_rtl.f
-F jnd_notch.f
-F jnd_codeless.f
