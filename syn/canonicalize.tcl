# Synthesis front-end additions

# Map the constant tables (twiddles, sine and cosine) to logic here. Yosys
# collects them as read-only memories, and the flow refuses every memory over
# 4,096 bits, a check that must stay in force for the RAMs. A table indexed as
# a constant array reaches Yosys as a wide multiplexer, which the flow's
# synthesis would turn into a memory after this point, so convert it first.
yosys proc
yosys memory_bmux2rom
yosys memory_collect
yosys memory_map -rom-only

# Return the other memories to their unpacked form, because the check pass of
# the flow had not finished after 12 minutes on the collected cells of the
# reduced build.
yosys memory_unpack
