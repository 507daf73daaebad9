-f rtl/common.f
-f rtl/ingest.f
-f rtl/model.f
-f rtl/resampler.f
-f rtl/rotator.f
-f rtl/pfb.f
-f rtl/fft.f
-f rtl/channel.f
-f rtl/ring.f
-f rtl/packetizer.f
-f rtl/spectrometer.f
-f rtl/control.f
rtl/top/ebc_stream.sv
rtl/top/ebc_top.sv
