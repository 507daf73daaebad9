[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . ebc_pkg.sv ebc_mac_sum.sv mac_sum_formal.sv --top mac_sum_formal
prep -top mac_sum_formal

[files]
rtl/include/ebc_assert.svh
rtl/pkg/ebc_pkg.sv
rtl/common/ebc_mac_sum.sv
dv/formal/mac_sum_formal.sv
