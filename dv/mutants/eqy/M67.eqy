# M67: the rounding of the imaginary sum shifts logically instead of arithmetically
#
# The rounded value keeps SumWidth - Shift bits of the shifted sum, and the two
# shifts differ only in the Shift bits above them, which the cast drops. The
# tree is proved at the resampler's sizes through ebc_mac_tree_view.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -I gold/rtl/include gold/rtl/pkg/ebc_pkg.sv gold/rtl/common/ebc_mac_tree.sv gold/dv/mutants/eqy/ebc_mac_tree_view.sv --top ebc_mac_tree_view
hierarchy -top ebc_mac_tree_view
prep -top ebc_mac_tree_view

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -I gate/rtl/include gate/rtl/pkg/ebc_pkg.sv gate/rtl/common/ebc_mac_tree.sv gold/dv/mutants/eqy/ebc_mac_tree_view.sv --top ebc_mac_tree_view
hierarchy -top ebc_mac_tree_view
prep -top ebc_mac_tree_view

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
