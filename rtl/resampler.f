rtl/resampler/ebc_resampler_window.sv
rtl/resampler/ebc_resampler_coef.sv
rtl/resampler/ebc_resampler.sv
