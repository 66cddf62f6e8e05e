# Rockpool-AE build and verification targets.

SHELL        := /bin/bash
BUILD        ?= build
VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys
JOBS         ?= $(shell nproc)
PKG_FILES    := rtl/pkg/rp_pkg.sv rtl/pkg/rp_sched_pkg.sv rtl/pkg/rp_reg_pkg.sv
LINT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: all lint test coverage elab formal mutants mutants-ci schedules synth synth-trigger synth-tile ports ports-unit pnr pnr-unit pnr-flops gate gate-trigger ci clean

all: lint test elab

# LINT
lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) $(PKG_FILES) -f rtl/array.f --top-module rp_array
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) $(PKG_FILES) -f rtl/core.f -f rtl/encoder.f --top-module rp_encoder_top
	$(SLANG) -q --top rp_array $(PKG_FILES) $$(cat rtl/array.f)
	$(SLANG) -q --top rp_encoder_top $(PKG_FILES) $$(cat rtl/core.f rtl/encoder.f)
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) $(PKG_FILES) -f rtl/core.f -f rtl/trigger.f --top-module rp_trigger_top
	$(SLANG) -q --top rp_trigger_top $(PKG_FILES) $$(cat rtl/core.f rtl/trigger.f)
	@echo "lint: clean"

# TESTS
test:
	@bash scripts/run_tests.sh $(BUILD)/test $(JOBS)

# COVERAGE
# Merges the databases of the last make test (and runs it when there are none).
coverage:
	@bash scripts/coverage.sh $(BUILD)/test $(BUILD)/coverage $(JOBS)

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	bash scripts/elab.sh $(BUILD)/elab

# FORMAL
formal:
	@mkdir -p $(BUILD)/formal
	bash scripts/formal.sh $(BUILD)/formal

# SCHEDULES (outside CI, minutes per case)
# Solves the reference-network cases again and fails if a solve misses the committed II,
# egress time or links, or does not reproduce the reference latents.
schedules:
	@mkdir -p $(BUILD)/schedules
	bash scripts/schedules.sh $(BUILD)/schedules

# MUTANTS
mutants:
	@bash scripts/mutants.sh run all $(BUILD)/mutants $(JOBS)

mutants-ci:
	@bash scripts/mutants.sh run ci $(BUILD)/mutants $(JOBS)

# SYNTHESIS (outside CI)
synth:
	@mkdir -p $(BUILD)/synth
	bash syn/synth.sh $(BUILD)/synth

synth-trigger:
	@mkdir -p $(BUILD)/synth
	bash syn/synth.sh $(BUILD)/synth rp_trigger_top

synth-tile:
	@mkdir -p $(BUILD)/synth
	bash syn/synth.sh $(BUILD)/synth rp_tile

# LAYOUT (outside CI, hours)
# The encoder is laid out unit by unit, two cores a unit and as many units at a time as the
# machine has pairs of cores, the largest first. The last two units belong to the trigger
# variant.
PNR_UNITS ?= rp_tile rp_raw_pipe rp_fe_port rp_scorer rp_selftest rp_seq_swap rp_regfile \
             rp_cfg_store rp_upset_mon rp_uplink_fmt rp_egress rp_i2c_target rp_edge_reg rp_rst_sync
PNR_CORES ?= $(if $(filter 1,$(shell nproc)),1,2)
PNR_JOBS  ?= $(shell n=$$(( $$(nproc) / $(PNR_CORES) )); [ $$n -ge 1 ] || n=1; echo $$n)
UNIT      ?= rp_tile

pnr:
	@mkdir -p $(BUILD)/pnr
	rc=0; printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I{} $(MAKE) --no-print-directory pnr-unit UNIT={} || rc=1; \
	python3 syn/pnr_report.py --build $(BUILD)/pnr $(PNR_UNITS) || rc=1; exit $$rc

pnr-unit:
	@mkdir -p $(BUILD)/pnr
	{ echo "hash $$(python3 syn/unit_sources.py $(UNIT))"; echo "commit $$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn || echo -modified)"; } \
	  >$(BUILD)/pnr/$(UNIT).source
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/orfs/unit.mk UNIT=$(UNIT) \
	  NUM_CORES=$(PNR_CORES) WORK_HOME=$(abspath $(BUILD))/pnr/$(UNIT) >$(BUILD)/pnr/$(UNIT).log 2>&1
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/orfs/unit.mk UNIT=$(UNIT) \
	  NUM_CORES=$(PNR_CORES) WORK_HOME=$(abspath $(BUILD))/pnr/$(UNIT) run \
	  RUN_SCRIPT=$(CURDIR)/syn/orfs/unit_report.tcl RUN_LOG_NAME_STEM=unit_report >/dev/null 2>&1

# Worst setup slack to a flip-flop of a laid-out unit, for the units whose latch paths report 0
pnr-flops:
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/orfs/unit.mk UNIT=$(UNIT) \
	  NUM_CORES=1 WORK_HOME=$(abspath $(BUILD))/pnr/$(UNIT) run RUN_SCRIPT=$(CURDIR)/syn/pnr_flop_slack.tcl \
	  RUN_LOG_NAME_STEM=flop_slack >$(BUILD)/pnr/$(UNIT).flops 2>&1 || { cat $(BUILD)/pnr/$(UNIT).flops; exit 1; }
	@grep '^flop setup' $(BUILD)/pnr/$(UNIT).flops | awk '{ print; n++; if ($$4 < 0) bad = 1 } \
	  END { if (n != 2 || bad) { print "pnr-flops: expected two corners with positive slack"; exit 1 } }'

# PORT-TO-PORT PATHS (outside CI, minutes per unit)
# Every layout unit goes through the flow's synthesis step only, and an OpenSTA script lists
# its paths from an input to an output. A path that the SDC does not give two cycles fails.
ports:
	@mkdir -p $(BUILD)/ports
	rc=0; printf '%s\n' $(PNR_UNITS) | xargs -P $(JOBS) -I{} $(MAKE) --no-print-directory ports-unit UNIT={} || rc=1; \
	for unit in $(PNR_UNITS); do \
	  grep -s '^ports ' $(BUILD)/ports/$$unit/logs/ihp-sg13g2/$$unit/base/unit_ports.log || { echo "ports $$unit: no result"; rc=1; }; \
	done; \
	if [ $$rc = 0 ]; then echo "ports: no port-to-port path in one cycle"; else echo "ports: FAIL"; fi; exit $$rc

ports-unit:
	@mkdir -p $(BUILD)/ports
	rm -f $(BUILD)/ports/$(UNIT)/logs/ihp-sg13g2/$(UNIT)/base/unit_ports.log
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/orfs/unit.mk UNIT=$(UNIT) \
	  NUM_CORES=1 WORK_HOME=$(abspath $(BUILD))/ports/$(UNIT) synth >$(BUILD)/ports/$(UNIT).log 2>&1
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/orfs/unit.mk UNIT=$(UNIT) \
	  NUM_CORES=1 WORK_HOME=$(abspath $(BUILD))/ports/$(UNIT) run \
	  RUN_SCRIPT=$(CURDIR)/syn/orfs/unit_ports.tcl RUN_LOG_NAME_STEM=unit_ports >/dev/null 2>&1

# GATE LEVEL (outside CI, after make synth or make synth-trigger)
gate:
	@mkdir -p $(BUILD)/gate
	bash scripts/gate.sh $(BUILD)/gate encoder

gate-trigger:
	@mkdir -p $(BUILD)/gate_trigger
	bash scripts/gate.sh $(BUILD)/gate_trigger trigger

ci: lint test coverage elab formal mutants-ci

clean:
	rm -rf $(BUILD)
