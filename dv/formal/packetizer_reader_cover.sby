[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D READER_COVER -I . ebc_pkg.sv ebc_ring_pkg.sv ebc_fifo_sync.sv ebc_ecc_merge.sv ebc_packetizer_decide.sv ebc_packetizer.sv packetizer_reader_formal.sv --top packetizer_reader_formal
prep -top packetizer_reader_formal

[files]
rtl/include/ebc_assert.svh
rtl/pkg/ebc_pkg.sv
rtl/ring/ebc_ring_pkg.sv
rtl/common/ebc_fifo_sync.sv
rtl/common/ebc_ecc_merge.sv
rtl/packetizer/ebc_packetizer_decide.sv
rtl/packetizer/ebc_packetizer.sv
dv/formal/packetizer_reader_formal.sv
