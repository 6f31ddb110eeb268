SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
SV_RTL = $(filter-out %.f,$(wildcard rtl/*.sv))
SV_DV = $(wildcard dv/models/*.sv dv/sva/*.sv)
MACRO_MODELS = dv/models/fakeram7_256x256.sv dv/models/fakeregfile_128x64.sv
LINT_BUILDS = large small layout
ELAB_BUILDS = large small proof layout

.PHONY: ci lint lint-format lint-verilator lint-slang elab test coverage coverage-report coverage-toggle \
        model synth pnr random-seeds \
        mutants formal gate unit-seeds

# the checks are independent, so they run side by side; the tests count coverage on the way
ci:
	$(MAKE) -j5 --output-sync=target lint elab formal test mutants COVERAGE=1
	$(MAKE) coverage-report
	@cat $(BUILD)/results/summary.txt

lint: lint-format lint-verilator lint-slang

lint-format:
	verible-verilog-format --verify --inplace $(SV_RTL) $(SV_DV)

lint-verilator:
	@for build in $(LINT_BUILDS); do \
	  echo "verilator lint: $$build"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f rtl/jfh_$$build.f $(MACRO_MODELS) \
	    --top-module jfh_top || exit 1; \
	done

lint-slang:
	@for build in $(LINT_BUILDS); do \
	  echo "slang: $$build"; \
	  slang -q -f rtl/jfh_$$build.f $(MACRO_MODELS) --top jfh_top || exit 1; \
	done

elab: $(addprefix elab-,$(ELAB_BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "yosys elab: $*"
	@yosys -q -l $(BUILD)/elab/$*.log \
	  -p "read_verilog -sv -lib $(MACRO_MODELS); read_slang -f rtl/jfh_$*.f --top jfh_top; script lint/elab.ys" \
	  >/dev/null || { tail -20 $(BUILD)/elab/$*.log; exit 1; }

test:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/run_suites.sh

# the random unit tests at seeds 1 to UNIT_SEEDS, SEED_JOBS runs at a time, outside CI
UNIT_SEEDS ?= 200
SEED_JOBS ?= 3

unit-seeds:
	@status=0; for unit in gapbuf arb; do \
	  UNIT_SEEDS=$(UNIT_SEEDS) SEED_JOBS=$(SEED_JOBS) $(MAKE) --no-print-directory -C dv/units/$$unit \
	    seeds BUILD=$(BUILD) JOBS=$(JOBS) || status=1; \
	done; exit $$status

coverage:
	$(MAKE) test COVERAGE=1
	$(MAKE) coverage-report

coverage-report:
	BUILD=$(BUILD) dv/coverage.sh $(BUILD)/coverage

# toggle coverage of rtl/ in the small top-level testbench, outside CI
coverage-toggle:
	$(MAKE) -C dv test-small COVERAGE=1 COVERAGE_TOGGLE=1 TB_BUILD=$(abspath $(BUILD))/tb_toggle
	BUILD=$(BUILD) dv/coverage.sh $(BUILD)/coverage_toggle $(BUILD)/tb_toggle/cov

model:
	model/run.sh $(BUILD)/model

# the random top-level mix at seeds 1 to SEEDS, outside CI
SEEDS ?= 200

random-seeds:
	$(MAKE) -C dv random-seeds SEEDS=$(SEEDS) TB_BUILD=$(abspath $(BUILD))/tb JOBS=$(JOBS)

UNIT ?= jfh_top
BUILD_SIZE ?= large

synth:
	BUILD_SIZE=$(BUILD_SIZE) syn/run.sh $(BUILD)/syn/$(BUILD_SIZE)/$(UNIT) $(UNIT)

# Layout runs outside CI, of UNIT alone or, for jfh_top, of every unit in turn. jfh_top has no
# logic of its own besides its units and the reset synchronizer wrapper.
PNR_UNITS ?= jfh_line_rx jfh_req_tx jfh_recover jfh_out jfh_csr jfh_arb jfh_gapbuf

pnr:
	pnr/run.sh $(BUILD)/pnr $(if $(filter jfh_top,$(UNIT)),$(PNR_UNITS),$(UNIT))

# top-level tests with the unit's routed netlist from make pnr in place of its RTL, at the build
# that the unit's layout configuration names; drain_alternate stands for the drain tests because
# drain itself misses the drain target on the RTL
GATE_TESTS ?= basic pairs abort drain_alternate recover
GATE_TESTS_LAYOUT ?= proof_dr2 proof_switch

gate:
	@build=$$(make --no-print-directory -s -C "$(FLOW_HOME)" \
	  DESIGN_CONFIG=$(abspath pnr/$(UNIT)/config.mk) print-JFH_BUILD | sed -n 's/^JFH_BUILD: //p'); \
	if [[ $$build == layout ]]; then tests="$(GATE_TESTS_LAYOUT)"; else tests="$(GATE_TESTS)"; fi; \
	JOBS=$(JOBS) dv/gate/run.sh $(BUILD)/gate/$(UNIT) $(UNIT) "$$build" \
	  $(BUILD)/pnr/$(UNIT)/results/asap7/$(UNIT)/base/6_final.v $$tests

# mutants build a copy each, so they share the machine with the other checks
MUTANT_JOBS ?= 4

mutants:
	JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(BUILD)/mutants

formal:
	formal/run.sh $(BUILD)/formal
