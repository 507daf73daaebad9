# M26: the elaboration check on the third-difference width reads || for &&
#
# The check is an initial block on package constants and is left out of
# synthesis, so both sides elaborate to the same netlist.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -F gold/common.f gold/rtl/model/ebc_model_eval.sv --top ebc_model_eval
prep -top ebc_model_eval

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -F gate/common.f gate/rtl/model/ebc_model_eval.sv --top ebc_model_eval
prep -top ebc_model_eval

[strategy sat]
use sat
depth 2
timeout 120

[strategy pdr]
use sby
engine abc pdr
