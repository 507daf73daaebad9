# M52: the elaboration check of the counter map subtracts the ingest block
#
# The check is an initial block on constants and is left out of synthesis,
# so the proof shows only that the counters' logic is unchanged.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -F gold/common.f gold/rtl/control/ebc_counters.sv --top ebc_counters
hierarchy -top ebc_counters
prep -top ebc_counters

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -F gate/common.f gate/rtl/control/ebc_counters.sv --top ebc_counters
hierarchy -top ebc_counters
prep -top ebc_counters

[strategy sat]
use sat
depth 2
timeout 120

[strategy pdr]
use sby
engine abc pdr
