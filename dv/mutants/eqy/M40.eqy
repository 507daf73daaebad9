# M40: the previous-channel valid flag resets to 1
#
# The flag feeds only the channel-order assertion, which is left out of
# synthesis. The RAM wrapper is kept as a black box as for M31.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -I gold/rtl/include gold/rtl/pkg/ebc_pkg.sv gold/rtl/pkg/ebc_secded_pkg.sv gold/rtl/common/ebc_secded_enc.sv gold/rtl/common/ebc_secded_dec.sv gold/rtl/common/ebc_ram_macro_pkg.sv gold/rtl/common/ebc_ram_macro_1p.sv gold/rtl/common/ebc_ram_macro_1r1w.sv gold/rtl/common/ebc_ram_tiles_1p.sv gold/rtl/common/ebc_ram_tiles_1r1w.sv gold/rtl/common/ebc_ram_array_1p.sv gold/rtl/common/ebc_ram_array_1r1w.sv gold/rtl/common/ebc_scrub_port.sv gold/rtl/common/ebc_ram_1p.sv gold/rtl/common/ebc_ram_1r1w.sv gold/rtl/common/ebc_scrub.sv gold/rtl/common/ebc_ecc_merge.sv gold/rtl/common/ebc_count_cmp.sv gold/rtl/common/ebc_sync_bit.sv gold/rtl/common/ebc_sync_reset.sv gold/rtl/common/ebc_fifo_async.sv gold/rtl/common/ebc_fifo_sync.sv gold/rtl/spectrometer/ebc_spectrometer_stream.sv --top ebc_spectrometer_stream --blackboxed-module ebc_ram_1r1w
hierarchy -top ebc_spectrometer_stream
prep -top ebc_spectrometer_stream

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -I gate/rtl/include gate/rtl/pkg/ebc_pkg.sv gate/rtl/pkg/ebc_secded_pkg.sv gate/rtl/common/ebc_secded_enc.sv gate/rtl/common/ebc_secded_dec.sv gate/rtl/common/ebc_ram_macro_pkg.sv gate/rtl/common/ebc_ram_macro_1p.sv gate/rtl/common/ebc_ram_macro_1r1w.sv gate/rtl/common/ebc_ram_tiles_1p.sv gate/rtl/common/ebc_ram_tiles_1r1w.sv gate/rtl/common/ebc_ram_array_1p.sv gate/rtl/common/ebc_ram_array_1r1w.sv gate/rtl/common/ebc_scrub_port.sv gate/rtl/common/ebc_ram_1p.sv gate/rtl/common/ebc_ram_1r1w.sv gate/rtl/common/ebc_scrub.sv gate/rtl/common/ebc_ecc_merge.sv gate/rtl/common/ebc_count_cmp.sv gate/rtl/common/ebc_sync_bit.sv gate/rtl/common/ebc_sync_reset.sv gate/rtl/common/ebc_fifo_async.sv gate/rtl/common/ebc_fifo_sync.sv gate/rtl/spectrometer/ebc_spectrometer_stream.sv --top ebc_spectrometer_stream --blackboxed-module ebc_ram_1r1w
hierarchy -top ebc_spectrometer_stream
prep -top ebc_spectrometer_stream

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
