[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . ebc_pkg.sv ebc_sync_bit.sv ebc_sync_reset.sv ebc_ingest_write.sv ingest_write_formal.sv --top ingest_write_formal
prep -top ingest_write_formal

[files]
rtl/include/ebc_assert.svh
rtl/pkg/ebc_pkg.sv
rtl/common/ebc_sync_bit.sv
rtl/common/ebc_sync_reset.sv
rtl/ingest/ebc_ingest_write.sv
dv/formal/ingest_write_formal.sv
