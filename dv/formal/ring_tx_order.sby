[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D TX_ORDER -I . ebc_pkg.sv ebc_secded_pkg.sv ebc_fifo_sync.sv ram_1r1w_abstract.sv ebc_ring_tx.sv ring_tx_formal.sv --top ring_tx_formal
prep -top ring_tx_formal

[files]
rtl/include/ebc_assert.svh
rtl/pkg/ebc_pkg.sv
rtl/pkg/ebc_secded_pkg.sv
rtl/common/ebc_fifo_sync.sv
rtl/ring/ebc_ring_tx.sv
dv/formal/ram_1r1w_abstract.sv
dv/formal/ring_tx_formal.sv
