# M40: the previous-channel valid flag resets to 1
#
# The flag feeds only the channel-order assertion, which is left out of
# synthesis. The RAM wrapper is kept as a black box as for M31.

[gold]
read_slang --unroll-limit=100000 --keep-hierarchy -F gold/common.f gold/rtl/spectrometer/ebc_spectrometer_stream.sv --top ebc_spectrometer_stream --blackboxed-module ebc_ram_1r1w
hierarchy -top ebc_spectrometer_stream
prep -top ebc_spectrometer_stream

[gate]
read_slang --unroll-limit=100000 --keep-hierarchy -F gate/common.f gate/rtl/spectrometer/ebc_spectrometer_stream.sv --top ebc_spectrometer_stream --blackboxed-module ebc_ram_1r1w
hierarchy -top ebc_spectrometer_stream
prep -top ebc_spectrometer_stream

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
