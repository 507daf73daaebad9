# Equivalence proofs of surviving deliberate test bugs

PYTHON ?= python3
BUILD ?= build
JOBS ?= 2

EQY_MUTANTS ?= M16 M21 M26 M27 M31 M40 M52 M67

# Wall-clock seconds for each proof, past which it counts as not proved
EQY_TIME_LIMIT ?= 1800

# Set EQY_RESUME=1 to continue the proofs left in the build folder
EQY_RESUME ?=

# M20 is a known non-equivalent fault in the same file as M21, so eqy must refute it
EQY_CONTROLS ?= M20:M21

.PHONY: mutants-eqy

mutants-eqy:
	@$(PYTHON) dv/mutants/eqy/run_eqy.py --build $(BUILD) --jobs $(JOBS) --time-limit $(EQY_TIME_LIMIT) \
	  $(if $(EQY_RESUME),--resume) \
	  $(addprefix --control ,$(EQY_CONTROLS)) $(EQY_MUTANTS)
