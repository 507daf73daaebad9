# Synthesis front-end additions

# Cut the partitioned submodules out of an own-logic partition. Each becomes a
# black box after elaboration, the parent is flattened, and every black-box
# instance is turned into ports of the partition named after its pins
# (u_coef.coef_o), so the partition is a block of its own with the port budget
# on both sides of each submodule. The clock and reset pins of the submodules
# are dropped, because the top drives them directly.
if { [info exists ::env(EBC_BLACKBOXES)] && $::env(EBC_BLACKBOXES) != "" } {
  foreach module $::env(EBC_BLACKBOXES) {
    yosys blackbox "${module}\$*"
  }
  yosys hierarchy -top $::env(DESIGN_NAME)
  yosys proc
  yosys flatten
  foreach module $::env(EBC_BLACKBOXES) {
    yosys expose -evert "t:${module}\$*"
  }
  yosys delete -port "w:*.clk_i" "w:*.rst_ni"
  yosys opt_clean
  yosys hierarchy -top $::env(DESIGN_NAME)
}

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
