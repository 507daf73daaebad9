rtl/rotator/ebc_sincos_rom.sv
rtl/rotator/ebc_rotator.sv
