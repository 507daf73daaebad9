[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I . ebc_pkg.sv ebc_commit.sv commit_formal.sv --top commit_formal
prep -top commit_formal

[files]
rtl/include/ebc_assert.svh
rtl/pkg/ebc_pkg.sv
rtl/control/ebc_commit.sv
dv/formal/commit_formal.sv
