# M16: the reorder output data register also loads when the read slot is idle
#
# The mutant changes the data output only in cycles with the valid output low,
# and its consumers ignore the data then. The proof therefore compares the
# reorder buffer through ebc_fft_reorder_view, which masks the data while valid
# is low. The valid and data registers and the unmasked output are left
# unmatched, and valid starts at its reset value. The bank RAM wrappers are
# read from the same unchanged files on both sides and are kept as black
# boxes, so eqy proves their inputs equal.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -F gold/common.f gold/rtl/fft/ebc_fft_reorder.sv gold/dv/mutants/eqy/ebc_fft_reorder_view.sv --top ebc_fft_reorder_view --blackboxed-module ebc_ram_1p
hierarchy -top ebc_fft_reorder_view
setattr -set init 1'b0 ebc_fft_reorder*/w:out_valid_o
flatten
prep -top ebc_fft_reorder_view

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -F gate/common.f gate/rtl/fft/ebc_fft_reorder.sv gold/dv/mutants/eqy/ebc_fft_reorder_view.sv --top ebc_fft_reorder_view --blackboxed-module ebc_ram_1p
hierarchy -top ebc_fft_reorder_view
setattr -set init 1'b0 ebc_fft_reorder*/w:out_valid_o
flatten
prep -top ebc_fft_reorder_view

[match *]
gold-nomatch *out_valid*
gate-nomatch *out_valid*
gold-nomatch *out_data_q*
gate-nomatch *out_data_q*
gold-nomatch *out_o*
gate-nomatch *out_o*
gold-nomatch reorder_out
gate-nomatch reorder_out

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
