# M31: the reset loop of the chunk records runs one slot past the array
#
# The write to the slot past the end is ignored, so both sides should reset
# the same records. The RAM wrapper is read from the same unchanged files on
# both sides and kept as a black box, so eqy proves its inputs equal. The
# proof uses the reduced build's sizes, because the partition step at the
# default sizes runs out of memory on a shared machine.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -F gold/common.f gold/rtl/ring/ebc_skew_buffer.sv --top ebc_skew_buffer -G NumStreams=2 -G MaxLog2N=10 -G SkewRows=256 --blackboxed-module ebc_ram_1r1w
hierarchy -top ebc_skew_buffer
prep -top ebc_skew_buffer

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -F gate/common.f gate/rtl/ring/ebc_skew_buffer.sv --top ebc_skew_buffer -G NumStreams=2 -G MaxLog2N=10 -G SkewRows=256 --blackboxed-module ebc_ram_1r1w
hierarchy -top ebc_skew_buffer
prep -top ebc_skew_buffer

[strategy sat]
use sat
depth 2
timeout 120

[strategy pdr]
use sby
engine abc pdr
