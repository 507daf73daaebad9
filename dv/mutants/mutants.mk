# Equivalence proofs of surviving deliberate test bugs

PYTHON ?= python3
BUILD ?= build
JOBS ?= 2

EQY_MUTANTS := M16 M21 M26 M27

# M20 is a known non-equivalent fault in the same file as M21, so eqy must refute it
EQY_CONTROLS := M20:M21

.PHONY: mutants-eqy

mutants-eqy:
	@$(PYTHON) dv/mutants/eqy/run_eqy.py --build $(BUILD) --jobs $(JOBS) \
	  $(addprefix --control ,$(EQY_CONTROLS)) $(EQY_MUTANTS)
