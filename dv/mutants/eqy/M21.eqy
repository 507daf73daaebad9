# M21: logical instead of arithmetic shift before the 4+4 level is cut to width
#
# The gain RAM wrapper is read from the same unchanged files on both sides
# and is kept as a black box, so eqy proves its inputs equal.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -F gold/common.f gold/rtl/channel/ebc_channel.sv --top ebc_channel --blackboxed-module ebc_ram_1p
hierarchy -top ebc_channel
prep -top ebc_channel

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -F gate/common.f gate/rtl/channel/ebc_channel.sv --top ebc_channel --blackboxed-module ebc_ram_1p
hierarchy -top ebc_channel
prep -top ebc_channel

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
