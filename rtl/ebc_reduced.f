-f rtl/ebc_default.f
-GNumStreams=2
-GMaxLog2N=10
-GSkewRows=256
