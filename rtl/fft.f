rtl/fft/ebc_fft_twiddle_rom.sv
rtl/fft/ebc_fft_twiddle.sv
rtl/fft/ebc_fft_cfg_delay.sv
rtl/fft/ebc_fft_stage.sv
rtl/fft/ebc_fft_reorder.sv
rtl/fft/ebc_fft.sv
