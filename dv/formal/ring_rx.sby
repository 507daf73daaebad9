[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . ebc_pkg.sv ebc_secded_pkg.sv ebc_ring_pkg.sv ebc_first_set.sv ram_1r1w_abstract.sv ebc_ring_rx_front.sv ebc_ring_rx_entries.sv ebc_ring_rx_arrival.sv ebc_ring_rx.sv ring_rx_formal.sv --top ring_rx_formal
prep -top ring_rx_formal

[files]
rtl/include/ebc_assert.svh
rtl/pkg/ebc_pkg.sv
rtl/pkg/ebc_secded_pkg.sv
rtl/ring/ebc_ring_pkg.sv
rtl/common/ebc_first_set.sv
rtl/ring/ebc_ring_rx_front.sv
rtl/ring/ebc_ring_rx_entries.sv
rtl/ring/ebc_ring_rx_arrival.sv
rtl/ring/ebc_ring_rx.sv
dv/formal/ram_1r1w_abstract.sv
dv/formal/ring_rx_formal.sv
