[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . ebc_pkg.sv ebc_sync_bit.sv ebc_fifo_sync.sv ebc_ingest_read.sv ingest_read_formal.sv --top ingest_read_formal
prep -top ingest_read_formal

[files]
rtl/include/ebc_assert.svh
rtl/pkg/ebc_pkg.sv
rtl/common/ebc_sync_bit.sv
rtl/common/ebc_fifo_sync.sv
rtl/ingest/ebc_ingest_read.sv
dv/formal/ingest_read_formal.sv
