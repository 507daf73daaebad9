# M27: wider sign extension of the upper third-difference chunk, cut back to 36 bits

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -F gold/common.f gold/rtl/model/ebc_model_eval.sv --top ebc_model_eval
prep -top ebc_model_eval

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -F gate/common.f gate/rtl/model/ebc_model_eval.sv --top ebc_model_eval
prep -top ebc_model_eval

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
