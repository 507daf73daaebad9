rtl/pfb/ebc_chan_cfg.sv
rtl/pfb/ebc_pfb.sv
