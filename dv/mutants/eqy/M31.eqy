# M31: the reset loop of the chunk records runs one slot past the array
#
# The write to the slot past the end is ignored, so both sides should reset
# the same records. The RAM wrapper is read from the same unchanged files on
# both sides and kept as a black box, so eqy proves its inputs equal. The
# proof uses the reduced build's sizes, because the partition step at the
# default sizes runs out of memory on a shared machine.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -I gold/rtl/include gold/rtl/pkg/ebc_pkg.sv gold/rtl/pkg/ebc_secded_pkg.sv gold/rtl/common/ebc_secded_enc.sv gold/rtl/common/ebc_secded_dec.sv gold/rtl/common/ebc_ram_macro_pkg.sv gold/rtl/common/ebc_ram_macro_1p.sv gold/rtl/common/ebc_ram_macro_1r1w.sv gold/rtl/common/ebc_ram_tiles_1p.sv gold/rtl/common/ebc_ram_tiles_1r1w.sv gold/rtl/common/ebc_ram_array_1p.sv gold/rtl/common/ebc_ram_array_1r1w.sv gold/rtl/common/ebc_scrub_port.sv gold/rtl/common/ebc_ram_1p.sv gold/rtl/common/ebc_ram_1r1w.sv gold/rtl/common/ebc_scrub.sv gold/rtl/common/ebc_ecc_merge.sv gold/rtl/common/ebc_count_cmp.sv gold/rtl/common/ebc_sync_bit.sv gold/rtl/common/ebc_sync_reset.sv gold/rtl/common/ebc_fifo_async.sv gold/rtl/common/ebc_fifo_sync.sv gold/rtl/ring/ebc_skew_buffer.sv --top ebc_skew_buffer -G NumStreams=2 -G MaxLog2N=10 -G SkewRows=256 --blackboxed-module ebc_ram_1r1w
hierarchy -top ebc_skew_buffer
prep -top ebc_skew_buffer

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -I gate/rtl/include gate/rtl/pkg/ebc_pkg.sv gate/rtl/pkg/ebc_secded_pkg.sv gate/rtl/common/ebc_secded_enc.sv gate/rtl/common/ebc_secded_dec.sv gate/rtl/common/ebc_ram_macro_pkg.sv gate/rtl/common/ebc_ram_macro_1p.sv gate/rtl/common/ebc_ram_macro_1r1w.sv gate/rtl/common/ebc_ram_tiles_1p.sv gate/rtl/common/ebc_ram_tiles_1r1w.sv gate/rtl/common/ebc_ram_array_1p.sv gate/rtl/common/ebc_ram_array_1r1w.sv gate/rtl/common/ebc_scrub_port.sv gate/rtl/common/ebc_ram_1p.sv gate/rtl/common/ebc_ram_1r1w.sv gate/rtl/common/ebc_scrub.sv gate/rtl/common/ebc_ecc_merge.sv gate/rtl/common/ebc_count_cmp.sv gate/rtl/common/ebc_sync_bit.sv gate/rtl/common/ebc_sync_reset.sv gate/rtl/common/ebc_fifo_async.sv gate/rtl/common/ebc_fifo_sync.sv gate/rtl/ring/ebc_skew_buffer.sv --top ebc_skew_buffer -G NumStreams=2 -G MaxLog2N=10 -G SkewRows=256 --blackboxed-module ebc_ram_1r1w
hierarchy -top ebc_skew_buffer
prep -top ebc_skew_buffer

[strategy sat]
use sat
depth 2
timeout 120

[strategy pdr]
use sby
engine abc pdr
