-f rtl/common.f
rtl/ingest/ebc_ingest_write.sv
rtl/ingest/ebc_ingest_read.sv
rtl/ingest/ebc_ingest.sv
rtl/model/ebc_model_eval.sv
rtl/resampler/ebc_resampler_window.sv
rtl/resampler/ebc_resampler_coef.sv
rtl/resampler/ebc_resampler_mac.sv
rtl/resampler/ebc_resampler.sv
rtl/rotator/ebc_sincos_rom.sv
rtl/rotator/ebc_rotator.sv
rtl/pfb/ebc_chan_cfg.sv
rtl/pfb/ebc_pfb_mac.sv
rtl/pfb/ebc_pfb.sv
rtl/fft/ebc_fft_twiddle_rom.sv
rtl/fft/ebc_fft_twiddle.sv
rtl/fft/ebc_fft_cfg_delay.sv
rtl/fft/ebc_fft_stage.sv
rtl/fft/ebc_fft_reorder.sv
rtl/fft/ebc_fft.sv
rtl/channel/ebc_channel.sv
rtl/ring/ebc_ring_pkg.sv
rtl/ring/ebc_skew_buffer.sv
rtl/ring/ebc_beam_lanes.sv
rtl/ring/ebc_ring_tx.sv
rtl/ring/ebc_ring_rx.sv
rtl/ring/ebc_ring_engine.sv
rtl/ring/ebc_ring_rows.sv
rtl/ring/ebc_ring.sv
rtl/packetizer/ebc_packetizer_beam.sv
rtl/packetizer/ebc_packetizer_beams.sv
rtl/packetizer/ebc_packetizer_spectrum.sv
rtl/packetizer/ebc_packetizer.sv
rtl/spectrometer/ebc_spectrometer_stream.sv
rtl/spectrometer/ebc_spectrometer.sv
rtl/control/ebc_counters.sv
rtl/control/ebc_table_port.sv
rtl/control/ebc_commit.sv
rtl/control/ebc_stream_bank.sv
rtl/control/ebc_beam_bank.sv
rtl/control/ebc_control.sv
rtl/top/ebc_stream.sv
rtl/top/ebc_top.sv
