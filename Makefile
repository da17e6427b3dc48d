# Neckar-VR build and check targets
BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
COVERAGE ?=
TEST_JOBS ?= $(JOBS)
# C++ optimization of the testbench model. Its test programs always compile at -O0 (dv/run_top.py).
TEST_CXX_OPT ?= -O2
FORMAL_JOBS ?= $(JOBS)
MUTANT_JOBS ?= $(JOBS)
# Rows of a mutant run, every row of the table unless --only M03,M17 is given
MUTANT_ROWS ?=

# Job budget of the checks that run side by side in CI
CI_FORMAL_JOBS := $(shell [ $(JOBS) -ge 8 ] && echo 2 || echo 1)

FILELIST := rtl/nvr.f
RTL_SOURCES := $(sort $(wildcard rtl/*.sv))
COVERAGE_FLAG := $(if $(COVERAGE),--coverage)
TOP := nvr_top
PARAMS_large := -GNUM_RAILS=2 -GNUM_PHASES=12
PARAMS_small := -GNUM_RAILS=1 -GNUM_PHASES=4
BUILDS := large small

# The droop-response and power-capping controller, a companion block with its own top
DPC_FILELIST := rtl/nvr_dpc.f
DPC_TOP := nvr_dpc_top
DPC_PARAMS_large := -GNUM_DOMAINS=4 -GSENSORS_PER_DOMAIN=4 -GNUM_EVENTS=8 -GNUM_RAILS=2
DPC_PARAMS_small := -GNUM_DOMAINS=1 -GSENSORS_PER_DOMAIN=2 -GNUM_EVENTS=8 -GNUM_RAILS=1

.PHONY: all ci ci-checks-coverage ci-checks-formal ci-checks-mutants lint lint-format elab test test-header test-model test-units test-top \
	test-dpc test-dpc-model test-dpc-units test-dpc-top coverage coverage-figures \
	formal formal-dpc mutants mutants-dpc mutants-draw synth synth-nvr synth-dpc area pnr pnr-nvr pnr-dpc gls clean

all: lint elab test

# Per-landing CI. The coverage run holds the only run of the tests, and the proofs run beside it.
# The mutants come last because their testbench builds would share the memory with the coverage
# builds. Every target runs even when an earlier one fails, so one run reports them all.
ci:
	@status=0; \
	$(MAKE) -k lint elab || status=1; \
	$(MAKE) -k -j2 -Otarget ci-checks-coverage ci-checks-formal || status=1; \
	$(MAKE) -k ci-checks-mutants || status=1; \
	exit $$status

ci-checks-coverage:
	$(MAKE) coverage TEST_JOBS=$(JOBS)

ci-checks-formal:
	$(MAKE) formal FORMAL_JOBS=$(CI_FORMAL_JOBS)

ci-checks-mutants:
	@status=0; \
	$(MAKE) mutants MUTANT_JOBS=$(JOBS) || status=1; \
	$(MAKE) mutants-dpc MUTANT_JOBS=$(JOBS) || status=1; \
	exit $$status

# Lint with Verilator and slang on each shipped build
lint: $(addprefix lint-,$(BUILDS)) $(addprefix lint-dpc-,$(BUILDS)) lint-format

# Every RTL file must be in Verible's default format
lint-format:
	@failed=0; \
	for file in $(RTL_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1; status=$$?; \
	  if [ $$status -eq 1 ]; then echo "$$file differs from verible-verilog-format"; failed=1; \
	  elif [ $$status -ne 0 ]; then echo "$$file: verible-verilog-format failed ($$status)"; failed=1; fi; \
	done; \
	exit $$failed

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) $(PARAMS_$*) rtl/nvr_lint.vlt -f $(FILELIST)
	slang --quiet --top $(TOP) $(PARAMS_$*) -f $(FILELIST)

lint-dpc-%:
	verilator --lint-only -Wall --top-module $(DPC_TOP) $(DPC_PARAMS_$*) rtl/nvr_dpc_lint.vlt -f $(DPC_FILELIST)
	slang --quiet --top $(DPC_TOP) $(DPC_PARAMS_$*) -f $(DPC_FILELIST)

# Elaboration: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-dpc-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang $(PARAMS_$*) --top $(TOP) -f $(FILELIST); script syn/elab.ys"

# The DPC's clock-gate latches are intended and checked by count
elab-dpc-%:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/dpc-$*.log -p "read_slang --keep-hierarchy $(DPC_PARAMS_$*) --top $(DPC_TOP) -f $(DPC_FILELIST); script syn/dpc_elab.ys"

# Self-checking tests
test: test-header test-model test-units test-top test-dpc

test-header:
	$(PYTHON) dv/tests/check_header.py

test-model:
	bash dv/model/run_checks.sh

test-units:
	bash dv/unit/run_units.sh $(BUILD)/unit $(COVERAGE_FLAG)

test-top:
	$(PYTHON) dv/run_top.py $(BUILD)/top --build large --build small -j $(TEST_JOBS) --cxx-opt=$(TEST_CXX_OPT) $(COVERAGE_FLAG)

# The DPC is not in the coverage figures yet, so its tests always build without coverage
test-dpc: test-dpc-model test-dpc-units test-dpc-top

test-dpc-model:
	$(PYTHON) dv/dpc/model/test_dpc_model.py

test-dpc-units:
	bash dv/dpc/unit/run_clock.sh $(BUILD)/dpc_unit

test-dpc-top:
	$(PYTHON) dv/dpc/run_dpc.py $(BUILD)/dpc --build large --build small -j $(TEST_JOBS)

# The tests once more, built with coverage, then the merged figures against their targets. The
# figures are printed even when a test has failed.
coverage:
	$(MAKE) test BUILD=$(BUILD)/coverage COVERAGE=1 || { $(MAKE) coverage-figures; exit 1; }
	$(MAKE) coverage-figures

coverage-figures:
	$(PYTHON) scripts/coverage.py $(BUILD)/coverage

# Every proof, each task in its own job
formal:
	$(PYTHON) scripts/run_formal.py --out $(BUILD)/formal --jobs $(FORMAL_JOBS) dv/formal/*.sby

# The DPC's proofs, outside CI until the DPC's closure
formal-dpc:
	$(PYTHON) scripts/run_formal.py --out $(BUILD)/formal_dpc --jobs $(FORMAL_JOBS) dv/dpc/formal/*.sby

# Deliberate one-line faults from the committed table, top-level rows on one gated build per size
mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants.tsv --out $(BUILD)/mutants --jobs $(MUTANT_JOBS) \
	  --cxx-opt=$(TEST_CXX_OPT) $(MUTANT_ROWS)

# The DPC's own table, on a gated copy of its own
mutants-dpc:
	$(PYTHON) scripts/mutants.py run --table dv/dpc/mutants.tsv --out $(BUILD)/dpc_mutants --jobs $(MUTANT_JOBS) \
	  --cxx-opt=$(TEST_CXX_OPT) $(MUTANT_ROWS)

# Synthesis and timing of the large build of the regulator and of the DPC. Both blocks run even
# when the first fails, and the target fails if either does.
synth:
	@status=0; \
	$(MAKE) synth-nvr || status=1; \
	$(MAKE) synth-dpc || status=1; \
	exit $$status

synth-nvr:
	bash syn/run_synth.sh $(BUILD)/synth

synth-dpc:
	NVR_DESIGN=dpc bash syn/run_synth.sh $(BUILD)/synth_dpc

# Cells and flops per unit of the large build, from a hierarchical synthesis
area:
	bash syn/area.sh $(BUILD)/area

# Layout of the small build outside the per-landing CI: every unit of the regulator one by one,
# then the whole DPC. Each block prints its own summary, and the target fails if either misses.
pnr:
	@status=0; \
	$(MAKE) pnr-nvr || status=1; \
	$(MAKE) pnr-dpc || status=1; \
	exit $$status

pnr-nvr:
	bash syn/run_pnr.sh $(BUILD)/pnr

pnr-dpc:
	NVR_DESIGN=dpc bash syn/run_pnr.sh $(BUILD)/pnr_dpc

# Gate-level checks of the small build's netlist, outside the per-landing CI
gls:
	bash syn/run_gls.sh $(BUILD)/gls

clean:
	rm -rf $(BUILD)
