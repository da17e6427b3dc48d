# Neckar-VR build and check targets
BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

FILELIST := rtl/nvr.f
TOP := nvr_top
PARAMS_large := -GNUM_RAILS=2 -GNUM_PHASES=12
PARAMS_small := -GNUM_RAILS=1 -GNUM_PHASES=4
BUILDS := large small

.PHONY: all ci lint elab test test-header test-model test-units test-top formal mutants mutants-draw synth clean

all: lint elab test

ci: lint elab test mutants

# Lint with Verilator and slang on each shipped build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) $(PARAMS_$*) rtl/nvr_lint.vlt -f $(FILELIST)
	slang --quiet --top $(TOP) $(PARAMS_$*) -f $(FILELIST)

# Elaboration: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang $(PARAMS_$*) --top $(TOP) -f $(FILELIST); script syn/elab.ys"

# Self-checking tests
test: test-header test-model test-units test-top

test-header:
	$(PYTHON) dv/tests/check_header.py

test-model:
	bash dv/model/run_checks.sh

test-units:
	bash dv/unit/run_units.sh $(BUILD)/unit

test-top:
	$(PYTHON) dv/run_top.py $(BUILD)/top --build large --build small -j $(JOBS)

# Proofs, run outside the per-landing CI
formal:
	$(PYTHON) scripts/run_formal.py --out $(BUILD)/formal dv/formal/*.sby

# Deliberate one-line faults from the committed table
mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants.tsv --out $(BUILD)/mutants --jobs $(JOBS)

synth:
	bash syn/run_synth.sh $(BUILD)/synth

clean:
	rm -rf $(BUILD)
