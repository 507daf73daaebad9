[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D REGION_OVERRUN -I . ebc_pkg.sv ebc_first_set.sv ram_1r1w_abstract.sv ebc_packetizer_space.sv ebc_packetizer_decide.sv ebc_packetizer_region.sv packetizer_region_formal.sv --top packetizer_region_formal
prep -top packetizer_region_formal

[files]
rtl/include/ebc_assert.svh
rtl/pkg/ebc_pkg.sv
rtl/common/ebc_first_set.sv
rtl/packetizer/ebc_packetizer_space.sv
rtl/packetizer/ebc_packetizer_decide.sv
rtl/packetizer/ebc_packetizer_region.sv
dv/formal/ram_1r1w_abstract.sv
dv/formal/packetizer_region_formal.sv
