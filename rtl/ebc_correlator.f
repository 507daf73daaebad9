-f rtl/ebc_default.f
-GBeamEnable=0
-GSpectrometerEnable=0
