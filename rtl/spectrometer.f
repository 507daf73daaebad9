rtl/spectrometer/ebc_spectrometer_stream.sv
rtl/spectrometer/ebc_spectrometer.sv
