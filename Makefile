# olive_sync build: lint, test and elab for CI; pnr for a release.
# Every target fails when a tool it needs is missing.

RTL_LIST := rtl/olive_sync/olive_sync.f
TOP := olive_sync_top
BUILD ?= build
RTL_FILES := $(shell cat $(RTL_LIST))
SV_FILES := $(sort $(wildcard rtl/olive_sync/*.sv tests/olive_sync/*/*.sv tests/olive_sync/*/*.v))
FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2

# Named fixed seeds: every test runs once per seed
SEED_NAMES := amber:1 basalt:2 cobalt:3
TESTBENCHES := $(sort $(basename $(notdir $(wildcard tests/olive_sync/unit/tb_*.sv tests/olive_sync/top/tb_*.sv))))
TB := $(TESTBENCHES)
TEST_RUNS := $(foreach tb,$(TB),$(foreach s,$(SEED_NAMES),$(BUILD)/test/$(tb)/$(word 1,$(subst :, ,$(s))).result))

VERILATOR_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --build-jobs 2

.PHONY: all lint test elab pnr gatesim tools help clean
.SECONDARY:

all: lint test elab

help:
	@echo "make lint   Verilator -Wall, slang and Verible format check"
	@echo "make test   every unit and top-level test on the named seeds ($(SEED_NAMES))"
	@echo "make test TB=tb_rx_filter   one test"
	@echo "make elab   Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make pnr    OpenROAD flow on sky130hd (release only)"
	@echo "make gatesim   gate-level checks of the netlist from make pnr (release only)"

define need_tool
	@command -v $(1) >/dev/null 2>&1 || { echo "FAIL: $(1) not found"; exit 1; }
endef

tools:
	$(call need_tool,verilator)
	$(call need_tool,slang)
	$(call need_tool,verible-verilog-format)
	$(call need_tool,yosys)

lint: tools
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall -f $(RTL_LIST) --top-module $(TOP)
	slang -f $(RTL_LIST) --top $(TOP) 2>&1 | tee $(BUILD)/lint/slang.log
	@! grep -E "(warning|error):" $(BUILD)/lint/slang.log
	@grep -q "Build succeeded: 0 errors, 0 warnings" $(BUILD)/lint/slang.log || \
	  { echo "FAIL: slang summary line missing"; exit 1; }
	@status=0; for f in $(SV_FILES); do \
	  verible-verilog-format $(FORMAT_FLAGS) --verify $$f >/dev/null 2>&1 || \
	    { echo "FAIL: format $$f"; status=1; }; \
	done; exit $$status
	@echo "lint: verilator, slang and format clean ($(words $(SV_FILES)) files checked)"

elab: tools
	@mkdir -p $(BUILD)/elab
	yosys -l $(BUILD)/elab/yosys.log -p "read_slang --ignore-assertions -D SYNTHESIS -f $(RTL_LIST) \
	  --top $(TOP); hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	  check -noinit -initdrv -nolatches; select -assert-none t:\$$dlatch t:\$$adlatch \
	  t:\$$dlatchsr t:\$$sr; stat" >/dev/null
	@grep -q "Found and reported 0 problems" $(BUILD)/elab/yosys.log || \
	  { grep -E -i "warning|problem|loop|driver" $(BUILD)/elab/yosys.log; \
	    echo "FAIL: elab check found problems or did not report"; exit 1; }
	@echo "elab: $(TOP) elaborates; 0 problems (no latch, loop, undriven or multiply driven net)"

# One Verilator build per testbench, then one run per named seed
TB_SOURCES := $(wildcard tests/olive_sync/*/*.sv tests/olive_sync/*/*.f tests/olive_sync/*/*.py)

define testbench_rules
$(BUILD)/test/$(1)/V$(1): $(TB_SOURCES) $(wildcard $(RTL_FILES)) $(RTL_LIST)
	$$(call need_tool,verilator)
	@mkdir -p $(BUILD)/test/$(1)
	@dir=$$$$(dirname $$$$(ls tests/olive_sync/*/$(1).sv)); \
	verilator $(VERILATOR_SIM_FLAGS) --top-module $(1) -Mdir $(BUILD)/test/$(1)/obj \
	  -o ../V$(1) -f $$$$dir/$(1).f $$$$dir/$(1).sv > $(BUILD)/test/$(1)/build.log 2>&1 || \
	  { tail -30 $(BUILD)/test/$(1)/build.log; echo "FAIL: build $(1)"; exit 1; }
$(foreach s,$(SEED_NAMES),$(call seed_rule,$(1),$(word 1,$(subst :, ,$(s))),$(word 2,$(subst :, ,$(s)))))
endef

define seed_rule
$(BUILD)/test/$(1)/$(2).result: $(BUILD)/test/$(1)/V$(1)
	@bash tests/run_test.sh $(1) $(2) $(3) $(BUILD)/test

endef

$(foreach tb,$(TESTBENCHES),$(eval $(call testbench_rules,$(tb))))

JOBS ?= $(shell nproc)

# The CRC-8 model checks the specification's worked examples and the committed test vectors
CRC_CHECK := $(BUILD)/test/spi_crc8/check.result

test: tools
	$(call need_tool,python3)
	@rm -f $(TEST_RUNS) $(CRC_CHECK)
	@$(MAKE) --no-print-directory -j$(JOBS) -k $(TEST_RUNS) || true
	@mkdir -p $(dir $(CRC_CHECK))
	@if python3 tests/olive_sync/common/spi_crc8.py --check tests/cases/olive_sync/spi_crc_vectors.txt \
	  > $(BUILD)/test/spi_crc8/run.log 2>&1; then verdict=PASS; else verdict=FAIL; fi; \
	  echo "$$verdict spi_crc8 worked examples and vectors log $(BUILD)/test/spi_crc8/run.log" \
	  > $(CRC_CHECK)
	@bash tests/summarize.sh $(TEST_RUNS) $(CRC_CHECK)

# Stock OpenROAD flow on sky130hd; work and results stay in the build folder
pnr:
	$(call need_tool,openroad)
	@test -n "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "FAIL: PDK_ROOT not set"; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath flow/olive_sync/config.mk) \
	  WORK_HOME=$(abspath $(BUILD)/pnr) NUM_CORES=$(JOBS)

# Gate-level check of the synthesized netlist (release only, after make pnr): from X in Icarus
# every output leaves reset known; then the sample-point test and the traffic test (SPI
# configuration and commit, a frame sent and one received) run on the netlist in Verilator.
GATE_NETLIST ?= $(BUILD)/pnr/results/sky130hd/olive_sync/base/1_2_yosys.v
GATE_CELLS = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/verilog
GATE_MODELS = $(GATE_CELLS)/primitives.v $(GATE_CELLS)/sky130_fd_sc_hd.v
# Synthesis fixed the default timing; the header gets the top-level parameters back so that the
# bench elaborates, and the bench measures only the default set
GATE_PARAMS = PRESCALER = 5, PROP_SEG = 8, PHASE_SEG1 = 4, PHASE_SEG2 = 3, SJW = 3, \
  DOM_TIMEOUT_CLKS = 40000, SPI_MAX_BYTES = 8
# The traffic test reads pins only: its models from its file list, the netlist for the RTL. It
# runs on the named seeds and its bus trace goes through the sigrok check as in make test.
GATE_TRAFFIC_TB = tb_top_gate_traffic
GATE_TRAFFIC_MODELS = $(shell grep -E '^tests/' tests/olive_sync/top/$(GATE_TRAFFIC_TB).f)
GATE_TRAFFIC_DIR = $(BUILD)/gate/$(GATE_TRAFFIC_TB)
GATE_TRAFFIC_SEEDS = $(SEED_NAMES)

gatesim:
	$(call need_tool,iverilog)
	$(call need_tool,verilator)
	$(call need_tool,python3)
	$(call need_tool,sigrok-cli)
	@test -n "$(PDK_ROOT)" || { echo "FAIL: PDK_ROOT not set"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "FAIL: $(GATE_NETLIST) missing: run make pnr"; exit 1; }
	@mkdir -p $(BUILD)/gate
	iverilog -g2012 -DFUNCTIONAL -DUNIT_DELAY=#1 -s tb_gate_reset -o $(BUILD)/gate/tb_gate_reset.vvp \
	  $(GATE_MODELS) $(GATE_NETLIST) tests/olive_sync/gate/tb_gate_reset.v
	vvp -n $(BUILD)/gate/tb_gate_reset.vvp > $(BUILD)/gate/tb_gate_reset.log 2>&1 || \
	  { tail -20 $(BUILD)/gate/tb_gate_reset.log; echo "FAIL: tb_gate_reset"; exit 1; }
	@grep -qE "^RESULT tb_gate_reset cases=[1-9][0-9]* errors=0$$" $(BUILD)/gate/tb_gate_reset.log || \
	  { echo "FAIL: tb_gate_reset result"; exit 1; }
	sed 's/^module olive_sync_top *(/module olive_sync_top #(parameter $(GATE_PARAMS)) (/' \
	  $(GATE_NETLIST) > $(BUILD)/gate/olive_sync_top_gate.v
	verilator $(VERILATOR_SIM_FLAGS) -DFUNCTIONAL -DUNIT_DELAY= --top-module tb_top_sample_point \
	  -Mdir $(BUILD)/gate/tb_top_sample_point -o Vtb_top_sample_point $(GATE_MODELS) \
	  rtl/olive_sync/olive_sync_pkg.sv $(BUILD)/gate/olive_sync_top_gate.v \
	  tests/olive_sync/top/tb_top_sample_point.sv > $(BUILD)/gate/tb_top_sample_point.build.log 2>&1 || \
	  { tail -30 $(BUILD)/gate/tb_top_sample_point.build.log; echo "FAIL: build gate test"; exit 1; }
	$(BUILD)/gate/tb_top_sample_point/Vtb_top_sample_point +verilator+rand+reset+2 \
	  +verilator+seed+1 +seed=1 +default_set_only > $(BUILD)/gate/tb_top_sample_point.log 2>&1 || \
	  { tail -20 $(BUILD)/gate/tb_top_sample_point.log; echo "FAIL: gate tb_top_sample_point"; exit 1; }
	@grep -E "^(FIGURE|RESULT)" $(BUILD)/gate/tb_top_sample_point.log
	@grep -qE "^RESULT tb_top_sample_point cases=[1-9][0-9]* errors=0$$" \
	  $(BUILD)/gate/tb_top_sample_point.log || { echo "FAIL: gate tb_top_sample_point"; exit 1; }
	@test -n "$(GATE_TRAFFIC_MODELS)" || { echo "FAIL: no models for $(GATE_TRAFFIC_TB)"; exit 1; }
	verilator $(VERILATOR_SIM_FLAGS) -DFUNCTIONAL -DUNIT_DELAY= --top-module $(GATE_TRAFFIC_TB) \
	  -Mdir $(GATE_TRAFFIC_DIR) -o V$(GATE_TRAFFIC_TB) $(GATE_MODELS) \
	  rtl/olive_sync/olive_sync_pkg.sv $(BUILD)/gate/olive_sync_top_gate.v $(GATE_TRAFFIC_MODELS) \
	  tests/olive_sync/top/$(GATE_TRAFFIC_TB).sv > $(GATE_TRAFFIC_DIR).build.log 2>&1 || \
	  { tail -30 $(GATE_TRAFFIC_DIR).build.log; echo "FAIL: build gate $(GATE_TRAFFIC_TB)"; exit 1; }
	@for named in $(GATE_TRAFFIC_SEEDS); do \
	  name=$${named%%:*}; seed=$${named##*:}; out=$(GATE_TRAFFIC_DIR)/$$name; log=$$out/run.log; \
	  mkdir -p $$out; \
	  $(GATE_TRAFFIC_DIR)/V$(GATE_TRAFFIC_TB) +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed +outdir=$$out > $$log 2>&1 || \
	    { tail -20 $$log; echo "FAIL: gate $(GATE_TRAFFIC_TB) seed $$name"; exit 1; }; \
	  python3 tests/olive_sync/top/sigrok_check.py $$out/$(GATE_TRAFFIC_TB).vcd \
	    $$out/$(GATE_TRAFFIC_TB).frames >> $$log 2>&1 || \
	    { tail -5 $$log; echo "FAIL: gate $(GATE_TRAFFIC_TB) seed $$name sigrok check"; exit 1; }; \
	  grep -E "^(FIGURE|SIGROK|RESULT)" $$log | sed "s/^/  [gate $$name] /"; \
	  grep -qE "^RESULT $(GATE_TRAFFIC_TB) cases=[1-9][0-9]* errors=0$$" $$log || \
	    { echo "FAIL: gate $(GATE_TRAFFIC_TB) seed $$name result"; exit 1; }; \
	done
	@echo "gatesim: reset known from X; tb_top_sample_point, $(GATE_TRAFFIC_TB) pass on the netlist"

clean:
	rm -rf $(BUILD)

# Mutation testing: the deliberate one-line faults of the mutant table, each applied to a copy of
# rtl/ in the build folder and run against its named bench and seed with the flags above. The
# unmutated bench and seed run first; a mutant counts as killed only against a passing baseline.
MUTANT_DIR := tests/olive_sync/mutants
MUTANT_TABLE := $(MUTANT_DIR)/mutants.tsv
MUTANT_RUNNER := $(MUTANT_DIR)/run_mutants.sh
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 600
# id:bench:seed of every row
MUTANT_ROWS := $(shell awk -F'\t' '!/^\#/ && $$1 != "id" {print $$1 ":" $$7 ":" $$8}' $(MUTANT_TABLE))
mutant_field = $(word $(2),$(subst :, ,$(1)))
MUTANT_RESULTS := $(foreach r,$(MUTANT_ROWS),$(BUILD)/mutants/$(call mutant_field,$(r),1).result)
MUTANT_BASELINES := $(sort $(foreach r,$(MUTANT_ROWS),\
  $(BUILD)/test/$(call mutant_field,$(r),2)/$(call mutant_field,$(r),3).result))

define mutant_rule
$(BUILD)/mutants/$(1).run: $(MUTANT_TABLE) $(MUTANT_RUNNER) $(wildcard rtl/olive_sync/*.sv)
	@VERILATOR_SIM_FLAGS="$(VERILATOR_SIM_FLAGS)" SEED_NAMES="$(SEED_NAMES)" \
	  MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) bash $(MUTANT_RUNNER) run $(1) $(BUILD)

$(BUILD)/mutants/$(1).result: $(BUILD)/mutants/$(1).run $(BUILD)/test/$(2)/$(3).result
	@bash $(MUTANT_RUNNER) judge $(1) $(BUILD)

endef
$(foreach r,$(MUTANT_ROWS),$(eval $(call mutant_rule,$(call mutant_field,$(r),1),$(call mutant_field,$(r),2),$(call mutant_field,$(r),3))))

.PHONY: mutants
mutants: tools
	$(call need_tool,python3)
	@test -n "$(MUTANT_ROWS)" || { echo "FAIL: no mutant in $(MUTANT_TABLE)"; exit 1; }
	@rm -f $(MUTANT_RESULTS) $(MUTANT_RESULTS:.result=.run) $(MUTANT_BASELINES)
	@$(MAKE) --no-print-directory -j$(MUTANT_JOBS) -k $(MUTANT_RESULTS) || true
	@bash $(MUTANT_RUNNER) summary $(BUILD)
