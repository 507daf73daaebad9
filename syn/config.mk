# Eburonia-BC OpenROAD flow setup

EBC_TREE ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
EBC_BUILD ?= default

EBC_UNIT ?= top

# Expand the build's file list, nested lists included
EBC_FLIST := $(shell cd $(EBC_TREE) && awk 'function expand(name, line) { \
  while ((getline line < name) > 0) { \
    if (line ~ /^-f /) expand(substr(line, 4)); else if (line != "") print line } \
  close(name) } BEGIN { expand("rtl/ebc_$(EBC_BUILD).f") }')

# Take the top's parameters from its declaration and the build's overrides
EBC_TOP_DEFAULTS := $(shell sed -n 's/^ *parameter [a-z ]*\([A-Z][A-Za-z0-9]*\) *= *\(1.b\)\{0,1\}\([0-9]*\).*/\1=\3/p' \
  $(EBC_TREE)/rtl/top/ebc_top.sv)
EBC_TOP_OVERRIDES := $(patsubst -G%,%,$(filter -G%,$(EBC_FLIST)))
ebc_param = $(lastword $(patsubst $(1)=%,%,$(filter $(1)=%,$(EBC_TOP_DEFAULTS) $(EBC_TOP_OVERRIDES))))
EBC_NumStreams := $(call ebc_param,NumStreams)
EBC_MaxLog2N := $(call ebc_param,MaxLog2N)
EBC_SkewRows := $(call ebc_param,SkewRows)
EBC_BeamEnable := $(call ebc_param,BeamEnable)
EBC_SpectrometerEnable := $(call ebc_param,SpectrometerEnable)

# Units and partitions: module, then the parameters that its parent passes.
# The four streams differ only in their table select bit and rotator seed, so
# stream 0 stands for all of them.
EBC_UNITS := top ingest control model_eval scrub ecc_merge resampler rotator pfb fft channel \
  packetizer spectrometer ring skew
EBC_MODULE_top := ebc_top
EBC_PARAMS_top := NumStreams=$(EBC_NumStreams) MaxLog2N=$(EBC_MaxLog2N) SkewRows=$(EBC_SkewRows) \
  BeamEnable=$(EBC_BeamEnable) SpectrometerEnable=$(EBC_SpectrometerEnable)
EBC_MODULE_ingest := ebc_ingest
EBC_PARAMS_ingest := NumStreams=$(EBC_NumStreams)
EBC_MODULE_control := ebc_control
EBC_PARAMS_control := $(EBC_PARAMS_top)
EBC_MODULE_model_eval := ebc_model_eval
EBC_PARAMS_model_eval := NumStreams=$(EBC_NumStreams)
EBC_MODULE_scrub := ebc_scrub
EBC_PARAMS_scrub := NumStreams=$(EBC_NumStreams)
EBC_MODULE_ecc_merge := ebc_ecc_merge
EBC_PARAMS_ecc_merge := NumSources=$(EBC_NumStreams)
EBC_MODULE_resampler := ebc_resampler
EBC_PARAMS_resampler := Stream=0
EBC_MODULE_rotator := ebc_rotator
EBC_PARAMS_rotator := Stream=0
EBC_MODULE_pfb := ebc_pfb
EBC_PARAMS_pfb := Stream=0 MaxLog2N=$(EBC_MaxLog2N)
EBC_MODULE_fft := ebc_fft
EBC_PARAMS_fft := Stream=0 MaxLog2N=$(EBC_MaxLog2N)
EBC_MODULE_channel := ebc_channel
EBC_PARAMS_channel := Stream=0 MaxLog2N=$(EBC_MaxLog2N)
EBC_MODULE_packetizer := ebc_packetizer
EBC_PARAMS_packetizer := NumStreams=$(EBC_NumStreams) MaxLog2N=$(EBC_MaxLog2N) \
  SkewRows=$(EBC_SkewRows) SpectrometerEnable=$(EBC_SpectrometerEnable)
EBC_MODULE_spectrometer := ebc_spectrometer
EBC_PARAMS_spectrometer := NumStreams=$(EBC_NumStreams) MaxLog2N=$(EBC_MaxLog2N)
EBC_MODULE_ring := ebc_ring
EBC_PARAMS_ring := NumStreams=$(EBC_NumStreams) MaxLog2N=$(EBC_MaxLog2N) SkewRows=$(EBC_SkewRows)
EBC_MODULE_skew := ebc_skew_buffer
EBC_PARAMS_skew := $(EBC_PARAMS_ring)

# Partitions of the units past about 40,000 cells, one per submodule. A
# submodule instanced more than once with the same parameters is one partition.
# The parent's own logic is a partition of its own, synthesized with its
# partitioned submodules as black boxes.
EBC_PARTITIONS := resampler_own resampler_mac resampler_window resampler_coef pfb_own pfb_mac \
  pfb_cfg packetizer_own packetizer_region packetizer_beams packetizer_beam packetizer_spectrum \
  packetizer_stage fft_own $(foreach stage,1 2 3 4 5 6 7 8 9 10 11 12 13,fft_stage$(stage)) \
  $(foreach stage,1 3 5 7 9 11,fft_twiddle$(stage)) fft_reorder \
  control_own control_table_port control_counters control_commit control_stream_bank \
  control_beam_bank ring_own ring_engine_east ring_engine_west ring_rows ring_lanes ring_lane \
  ring_tx
EBC_UNITS += $(EBC_PARTITIONS)

EBC_MODULE_resampler_own := ebc_resampler
EBC_PARAMS_resampler_own := $(EBC_PARAMS_resampler)
EBC_BLACKBOXES_resampler_own := ebc_mac_sum ebc_resampler_window ebc_resampler_coef
EBC_MODULE_resampler_mac := ebc_mac_sum
EBC_PARAMS_resampler_mac := Taps=24 SampleWidth=8 CoefWidth=16 ResultWidth=16 Shift=6 \
  RoundWithLastAdd=1
EBC_MODULE_resampler_window := ebc_resampler_window
EBC_PARAMS_resampler_window := FeedDepth=8
EBC_MODULE_resampler_coef := ebc_resampler_coef
EBC_PARAMS_resampler_coef := Stream=0 CoefWidth=16

EBC_MODULE_pfb_own := ebc_pfb
EBC_PARAMS_pfb_own := $(EBC_PARAMS_pfb)
EBC_BLACKBOXES_pfb_own := ebc_mac_sum ebc_chan_cfg
EBC_MODULE_pfb_mac := ebc_mac_sum
EBC_PARAMS_pfb_mac := Taps=8 SampleWidth=16 CoefWidth=18 ResultWidth=18 Shift=16 \
  RoundWithLastAdd=0
EBC_MODULE_pfb_cfg := ebc_chan_cfg
EBC_PARAMS_pfb_cfg := PayloadWidth=47

# The packetizer passes widths of its 256-beat output FIFO
# and, to each beam bank, the receive queue depth of the build (doc/ring.rst)
ebc_beam_packets_default := 128
ebc_beam_packets_correlator := 128
ebc_beam_packets_reduced := 64
ebc_spectrum_slots_1 := 7
ebc_spectrum_slots_2 := 8
ebc_spectrum_slots_4 := 9
EBC_MODULE_packetizer_own := ebc_packetizer
EBC_PARAMS_packetizer_own := $(EBC_PARAMS_packetizer)
EBC_BLACKBOXES_packetizer_own := ebc_packetizer_region ebc_packetizer_beams ebc_packetizer_spectrum \
  ebc_fifo_sync
EBC_MODULE_packetizer_region := ebc_packetizer_region
EBC_PARAMS_packetizer_region := NumStreams=$(EBC_NumStreams) SlotWidth=8 SizeWidth=4 WordBits=16 \
  HalfWords=1 DescriptorDepth=32
EBC_MODULE_packetizer_beams := ebc_packetizer_beams
EBC_PARAMS_packetizer_beams := NumLinks=2 Packets=$(ebc_beam_packets_$(EBC_BUILD)) SizeWidth=4
EBC_BLACKBOXES_packetizer_beams := ebc_packetizer_beam
EBC_MODULE_packetizer_beam := ebc_packetizer_beam
EBC_PARAMS_packetizer_beam := QueueDepth=6 AdmitLevel=3
EBC_MODULE_packetizer_spectrum := ebc_packetizer_spectrum
EBC_PARAMS_packetizer_spectrum := NumStreams=$(EBC_NumStreams) \
  SlotWidth=$(ebc_spectrum_slots_$(EBC_NumStreams)) SizeWidth=6
EBC_MODULE_packetizer_stage := ebc_fifo_sync
EBC_PARAMS_packetizer_stage := Width=513 Depth=6

# Every FFT stage has its own delay, so each is a partition of its own
EBC_MODULE_fft_own := ebc_fft
EBC_PARAMS_fft_own := $(EBC_PARAMS_fft)
EBC_BLACKBOXES_fft_own := ebc_fft_stage ebc_fft_twiddle ebc_fft_reorder
$(foreach stage,1 2 3 4 5 6 7 8 9 10 11 12 13, \
  $(eval EBC_MODULE_fft_stage$(stage) := ebc_fft_stage) \
  $(eval EBC_PARAMS_fft_stage$(stage) := Stage=$(stage)))
$(foreach stage,1 3 5 7 9 11, \
  $(eval EBC_MODULE_fft_twiddle$(stage) := ebc_fft_twiddle) \
  $(eval EBC_PARAMS_fft_twiddle$(stage) := Stage=$(stage)))
EBC_MODULE_fft_reorder := ebc_fft_reorder
EBC_PARAMS_fft_reorder := MaxLog2N=$(EBC_MaxLog2N)

# The ring's engines differ in their direction, so each is a partition. The
# receive queues and the skew buffer are partitioned apart from these.
EBC_MODULE_ring_own := ebc_ring
EBC_PARAMS_ring_own := $(EBC_PARAMS_ring)
EBC_BLACKBOXES_ring_own := ebc_skew_buffer ebc_ring_rx ebc_ring_engine ebc_ring_rows ebc_ring_tx
EBC_MODULE_ring_engine_east := ebc_ring_engine
EBC_PARAMS_ring_engine_east := $(EBC_PARAMS_ring) Dir=ebc_pkg::DirEast JobDepth=8
EBC_MODULE_ring_engine_west := ebc_ring_engine
EBC_PARAMS_ring_engine_west := $(EBC_PARAMS_ring) Dir=ebc_pkg::DirWest JobDepth=8
EBC_MODULE_ring_rows := ebc_ring_rows
EBC_PARAMS_ring_rows := NumStreams=$(EBC_NumStreams) JobDepth=8
EBC_BLACKBOXES_ring_rows := ebc_beam_lanes
EBC_MODULE_ring_lanes := ebc_beam_lanes
EBC_PARAMS_ring_lanes :=
EBC_BLACKBOXES_ring_lanes := ebc_beam_lane
EBC_MODULE_ring_lane := ebc_beam_lane
EBC_PARAMS_ring_lane :=
EBC_MODULE_ring_tx := ebc_ring_tx
EBC_PARAMS_ring_tx := Depth=128

EBC_MODULE_control_own := ebc_control
EBC_PARAMS_control_own := $(EBC_PARAMS_control)
EBC_BLACKBOXES_control_own := ebc_table_port ebc_counters ebc_commit ebc_stream_bank ebc_beam_bank
EBC_MODULE_control_table_port := ebc_table_port
EBC_PARAMS_control_table_port := NumStreams=$(EBC_NumStreams) BufferDepth=4 TimeoutCycles=64
EBC_MODULE_control_counters := ebc_counters
EBC_PARAMS_control_counters := NumStreams=$(EBC_NumStreams) BeamEnable=$(EBC_BeamEnable) \
  SpectrometerEnable=$(EBC_SpectrometerEnable)
EBC_MODULE_control_commit := ebc_commit
EBC_PARAMS_control_commit := NumStreams=$(EBC_NumStreams) MaxLog2N=$(EBC_MaxLog2N) \
  BeamEnable=$(EBC_BeamEnable)
EBC_MODULE_control_stream_bank := ebc_stream_bank
EBC_PARAMS_control_stream_bank := MaxLog2N=$(EBC_MaxLog2N) SpectrometerEnable=$(EBC_SpectrometerEnable)
EBC_MODULE_control_beam_bank := ebc_beam_bank
EBC_PARAMS_control_beam_bank := NumStreams=$(EBC_NumStreams) MaxLog2N=$(EBC_MaxLog2N) \
  SkewRows=$(EBC_SkewRows)

# Receive queue depth of the build, as rx_queue_depth in ebc_ring_pkg gives it
EBC_RxDepth := $(shell awk -v log2n=$(EBC_MaxLog2N) -v rows=$(EBC_SkewRows) ' \
  $$1 == "localparam" && $$5 == "=" { value[$$4] = $$6 + 0 } \
  $$4 == "CatchUpFlows" { flows_per = $$6 + 0 } \
  END { \
    split("RingWaitCycles SlotsPerPeriod SlotCycles DeadlineCap RowSamples RingReadyMargin " \
      "ReleaseLengths ChunkSamples MaxStreams CatchUpPassCycles", names); \
    for (name in names) if (!(names[name] in value)) exit 1; \
    wait = int((value["RingWaitCycles"] * value["SlotsPerPeriod"] + value["SlotCycles"] - 1) / \
      value["SlotCycles"]); \
    limit = value["DeadlineCap"]; \
    row_limit = value["RowSamples"] * rows - (value["RingReadyMargin"] + wait + 1); \
    bank_limit = (value["ReleaseLengths"] - 2) * 2 ^ log2n - \
      (value["RingReadyMargin"] - value["ChunkSamples"]) - wait - 1; \
    if (row_limit < limit) limit = row_limit; \
    if (bank_limit < limit) limit = bank_limit; \
    units = int(limit / value["ChunkSamples"]) + 2; \
    flows = flows_per * value["MaxStreams"]; \
    cycles = value["ChunkSamples"] * value["SlotCycles"] / value["SlotsPerPeriod"]; \
    packets = flows + 4 + int((units * value["CatchUpPassCycles"] * flows * flows + cycles - 1) / cycles); \
    depth = 1; while (depth < packets) depth *= 2; print depth }' \
  $(EBC_TREE)/rtl/pkg/ebc_pkg.sv $(EBC_TREE)/rtl/ring/ebc_ring_pkg.sv)
ifeq ($(EBC_RxDepth),)
  $(error syn/config.mk: the receive queue depth could not be computed from the packages)
endif

# Partitions of the ring's receive queue. The four entry stores of each
# queue have the same parameters, so ring_rx_entries stands for all of them.
EBC_RING_RX_PARTITIONS := ring_rx ring_rx_front ring_rx_entries ring_rx_arrival
EBC_PARTITIONS += $(EBC_RING_RX_PARTITIONS)
EBC_UNITS += $(EBC_RING_RX_PARTITIONS)

EBC_MODULE_ring_rx := ebc_ring_rx
EBC_PARAMS_ring_rx := NumStreams=$(EBC_NumStreams) Slots=$(EBC_RxDepth) Entries=$(EBC_RxDepth)
EBC_BLACKBOXES_ring_rx := ebc_ring_rx_front ebc_ring_rx_entries ebc_ring_rx_arrival
EBC_MODULE_ring_rx_front := ebc_ring_rx_front
EBC_PARAMS_ring_rx_front := Slots=$(EBC_RxDepth) Entries=$(EBC_RxDepth)
EBC_MODULE_ring_rx_entries := ebc_ring_rx_entries
EBC_PARAMS_ring_rx_entries := NumStreams=$(EBC_NumStreams) Entries=$(EBC_RxDepth)
EBC_MODULE_ring_rx_arrival := ebc_ring_rx_arrival
EBC_PARAMS_ring_rx_arrival := $(EBC_PARAMS_ring_rx)

# Raise the memory limit for the entry stores, whose 128 entries of 49 bits
# in the default build stay in flops (see the limit of the ring below)
ifeq ($(EBC_UNIT),ring_rx_entries)
  export SYNTH_MEMORY_MAX_BITS = 8192
endif

ifeq ($(EBC_MODULE_$(EBC_UNIT)),)
  $(error EBC_UNIT=$(EBC_UNIT) is not one of: $(EBC_UNITS))
endif

export PLATFORM = asap7
export DESIGN_NAME = $(EBC_MODULE_$(EBC_UNIT))
export DESIGN_NICKNAME = ebc_$(EBC_BUILD)_$(EBC_UNIT)

export VERILOG_FILES = $(addprefix $(EBC_TREE)/,$(filter %.sv,$(EBC_FLIST)) $(EBC_FILES_$(EBC_UNIT)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(EBC_TREE)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(EBC_FLIST))))
export VERILOG_TOP_PARAMS = $(subst =, ,$(EBC_PARAMS_$(EBC_UNIT)))
export VERILOG_DEFINES = -D EBC_MACROS
export EBC_BLACKBOXES = $(EBC_BLACKBOXES_$(EBC_UNIT))
export SDC_FILE = $(EBC_TREE)/syn/constraint.sdc

# Map one module at a time, because a flat mapping of the reduced build ran out of memory
export SYNTH_HIERARCHICAL ?= 1

export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit=100000
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(EBC_TREE)/syn/canonicalize.tcl

# Every macro that the RAM tiling can pick
EBC_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
  fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(EBC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(EBC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The fakeram macros have no layout
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Raise the memory limit for the ring and the top that holds it. The header
# entries of each receive queue (up to 128 of 217 bits) stay in flops,
# because the engine reads the entry at the pick pointer in the cycle after
# it moves the pointer, and a rewind sends the pointer back to the oldest
# entry, so a RAM read could not start early enough.
ifneq ($(filter $(EBC_UNIT),ring top),)
  export SYNTH_MEMORY_MAX_BITS = 32768
endif

# Map adders generically, not to the platform's full-adder cells
export ADDER_MAP_FILE =

# Keep cells 4 um from the macros of packetizer_beams, where clock tree
# synthesis left a buffer with no site in the channels between macros at 2 um
# (DPL-0036)
ifeq ($(EBC_UNIT),packetizer_beams)
  export MACRO_PLACE_HALO = 4 4
else
  export MACRO_PLACE_HALO = 2 2
endif

# Repair hold to 20 ps above zero, because the repair runs on global-route
# parasitics and detailed routing moved the spectrometer's worst hold path by
# about 8 ps past them
export HOLD_SLACK_MARGIN ?= 20

# Floorplan of a partition
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2

# Size the channel's core by hand, because its gain RAM macro (166.6 um tall)
# did not fit in a square core at 40 % utilization. Spread pfb_cfg, because
# its 1,138 pins did not fit around the core at 40 % (PPL-0024). Size the
# die of fft_own (3,945 pins, 379 um of perimeter asked) and resampler_own
# (3,353 pins, 322 um asked) by their pins for the same reason.
ifeq ($(EBC_UNIT),channel)
  export DIE_AREA ?= 0 0 220 220
  export CORE_AREA ?= 4 4 216 216
else ifeq ($(EBC_UNIT),fft_own)
  export DIE_AREA ?= 0 0 110 110
  export CORE_AREA ?= 2 2 108 108
else ifeq ($(EBC_UNIT),control_own)
  # Its 20,588 pins, most of them the settings that the banks hand through
  # to the top's outputs, asked for 1,976 um of perimeter (PPL-0024)
  export DIE_AREA ?= 0 0 500 500
  export CORE_AREA ?= 2 2 498 498
else ifneq ($(filter $(EBC_UNIT),ring_engine_east ring_engine_west),)
  # Their 10,681 pins asked for 1,025 um of perimeter at 40 % (PPL-0024)
  export DIE_AREA ?= 0 0 260 260
  export CORE_AREA ?= 2 2 258 258
else ifeq ($(EBC_UNIT),packetizer_own)
  # Its 7,077 pins asked for 679 um of perimeter at 40 % (PPL-0024)
  export DIE_AREA ?= 0 0 175 175
  export CORE_AREA ?= 2 2 173 173
else ifeq ($(EBC_UNIT),resampler_own)
  export DIE_AREA ?= 0 0 95 95
  export CORE_AREA ?= 2 2 93 93
else ifeq ($(EBC_UNIT)-$(EBC_BUILD),skew-reduced)
  # Place the 40 tiles in two rows along the bottom and top edges, each copy
  # in its own half (syn/skew_macros.tcl), with the standard cells between
  export DIE_AREA ?= 0 0 256 168
  export CORE_AREA ?= 2 2 254 166
  export MACRO_PLACEMENT_TCL ?= $(EBC_TREE)/syn/skew_macros.tcl
else ifeq ($(EBC_UNIT),pfb_own)
  # Power its 111 fakeram_512x8 tiles, which are narrower than the M5 strap
  # pitch, and leave room beside them, where clock tree synthesis could not
  # place a leaf buffer at 40 % (DPL-0036) and detailed placement could not
  # place the repair buffers at 25 %. A 4 um halo left the macro placer no
  # room to work in.
  export CORE_UTILIZATION ?= 20
  export PDN_TCL ?= $(EBC_TREE)/syn/pdn.tcl
else ifeq ($(EBC_UNIT),pfb_cfg)
  export CORE_UTILIZATION ?= 15
else ifneq ($(filter $(EBC_UNIT),packetizer_spectrum spectrometer),)
  # Leave room beside the macros (18 and 14), where clock tree synthesis
  # could not place a leaf buffer at 40 % (DPL-0036)
  export CORE_UTILIZATION ?= 30
else ifeq ($(EBC_UNIT),packetizer_beams)
  # Clock tree synthesis could not place a leaf buffer beside its 18 macros at
  # 40 % (DPL-0036), and at 30 % the macros left too little routing (GRT-0116)
  export CORE_UTILIZATION ?= 35
else ifeq ($(EBC_UNIT),ring_rx)
  # Leave room beside its 144 macros, where clock tree synthesis could not
  # place a leaf buffer at 40 % (DPL-0036)
  export CORE_UTILIZATION ?= 25
else
  export CORE_UTILIZATION ?= 40
endif
