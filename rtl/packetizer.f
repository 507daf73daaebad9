rtl/packetizer/ebc_packetizer_space.sv
rtl/packetizer/ebc_packetizer_decide.sv
rtl/packetizer/ebc_packetizer_region.sv
rtl/packetizer/ebc_packetizer_beam.sv
rtl/packetizer/ebc_packetizer_beams.sv
rtl/packetizer/ebc_packetizer_spectrum.sv
rtl/packetizer/ebc_packetizer.sv
