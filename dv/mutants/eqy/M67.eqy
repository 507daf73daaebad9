# M67: the rounding of the imaginary sum shifts logically instead of arithmetically
#
# The rounded value keeps SumWidth - Shift bits of the shifted sum, and the two
# shifts differ only in the Shift bits above them, which the cast drops. The
# tree is proved at the resampler's sizes through ebc_mac_tree_view.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -F gold/common.f gold/dv/mutants/eqy/ebc_mac_tree_view.sv --top ebc_mac_tree_view
hierarchy -top ebc_mac_tree_view
prep -top ebc_mac_tree_view

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -F gate/common.f gold/dv/mutants/eqy/ebc_mac_tree_view.sv --top ebc_mac_tree_view
hierarchy -top ebc_mac_tree_view
prep -top ebc_mac_tree_view

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
