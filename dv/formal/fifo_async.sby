[options]
mode prove
depth 12
multiclock on

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . fifo_async_sync_late.sv ebc_fifo_async.sv fifo_async_formal.sv --top fifo_async_formal
prep -top fifo_async_formal

[files]
rtl/include/ebc_assert.svh
dv/formal/fifo_async_sync_late.sv
rtl/common/ebc_fifo_async.sv
dv/formal/fifo_async_formal.sv
