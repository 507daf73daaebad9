+incdir+rtl/include
rtl/pkg/ebc_pkg.sv
rtl/pkg/ebc_secded_pkg.sv
rtl/common/ebc_secded_enc.sv
rtl/common/ebc_secded_dec.sv
rtl/common/ebc_ram_macro_pkg.sv
rtl/common/ebc_ram_macro_1p.sv
rtl/common/ebc_ram_macro_1r1w.sv
rtl/common/ebc_ram_tiles_1p.sv
rtl/common/ebc_ram_tiles_1r1w.sv
rtl/common/ebc_ram_array_1p.sv
rtl/common/ebc_ram_array_1r1w.sv
rtl/common/ebc_scrub_port.sv
rtl/common/ebc_ram_ecc_read.sv
rtl/common/ebc_ram_1p.sv
rtl/common/ebc_ram_1r1w.sv
rtl/common/ebc_scrub.sv
rtl/common/ebc_ecc_merge.sv
rtl/common/ebc_count_cmp.sv
rtl/common/ebc_mac_sum.sv
rtl/common/ebc_mac_tree.sv
rtl/common/ebc_sync_bit.sv
rtl/common/ebc_sync_reset.sv
rtl/common/ebc_fifo_async.sv
rtl/common/ebc_fifo_sync.sv
rtl/common/ebc_first_set.sv
