# Equivalence proofs of surviving deliberate test bugs

PYTHON ?= python3
BUILD ?= build
JOBS ?= 2

EQY_MUTANTS ?= M16 M21 M26 M27 M31 M40 M80 M99 M130 M145

# Proofs that take a minute at most, run by make mutants
EQY_CI ?= M16 M21 M26 M27 M31 M40 M80 M99 M130 M145

# Wall-clock seconds for each proof, past which it counts as not proved
EQY_TIME_LIMIT ?= 600

# Set EQY_RESUME=1 to continue the eqy proofs left in the build folder
EQY_RESUME ?=

# Faults that the tests catch, each proved under a survivor's configuration,
# which the proof must refute so that a setup that cannot fail is noticed
EQY_CONTROLS ?= M20:M21 M18:M16 M51:M80 M42:M40 M25:M27 M98:M99 M146:M145

# Controls short enough for make mutants
EQY_CI_CONTROLS ?= M20:M21 M18:M16 M98:M99 M146:M145

.PHONY: mutants-eqy

mutants-eqy:
	@$(PYTHON) dv/mutants/eqy/run_eqy.py --build $(BUILD) --jobs $(JOBS) --time-limit $(EQY_TIME_LIMIT) \
	  $(if $(EQY_RESUME),--resume) \
	  $(addprefix --control ,$(EQY_CONTROLS)) $(EQY_MUTANTS)
