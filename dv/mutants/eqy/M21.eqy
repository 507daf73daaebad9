# M21: logical instead of arithmetic shift before the 4+4 level is cut to width
#
# The gain RAM wrapper is read from the same unchanged files on both sides
# and is kept as a black box, so eqy proves its inputs equal.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -I gold/rtl/include gold/rtl/pkg/ebc_pkg.sv gold/rtl/pkg/ebc_secded_pkg.sv gold/rtl/common/ebc_secded_enc.sv gold/rtl/common/ebc_secded_dec.sv gold/rtl/common/ebc_ram_array_1p.sv gold/rtl/common/ebc_ram_1p.sv gold/rtl/channel/ebc_channel.sv --top ebc_channel
blackbox ebc_ram_1p*
hierarchy -top ebc_channel
prep -top ebc_channel

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -I gate/rtl/include gate/rtl/pkg/ebc_pkg.sv gate/rtl/pkg/ebc_secded_pkg.sv gate/rtl/common/ebc_secded_enc.sv gate/rtl/common/ebc_secded_dec.sv gate/rtl/common/ebc_ram_array_1p.sv gate/rtl/common/ebc_ram_1p.sv gate/rtl/channel/ebc_channel.sv --top ebc_channel
blackbox ebc_ram_1p*
hierarchy -top ebc_channel
prep -top ebc_channel

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
