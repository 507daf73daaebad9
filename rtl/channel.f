rtl/channel/ebc_channel.sv
