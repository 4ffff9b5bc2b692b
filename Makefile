# olive_sync and olive_bsp build: lint, test and elab for CI; pnr for a release.
# Every target fails when a tool it needs is missing.

# olive_sync's file list and top, used by the release targets
RTL_LIST := rtl/olive_sync/olive_sync.f
TOP := olive_sync_top
BUILD ?= build

# Blocks: each has rtl/<block>/<block>.f, top <block>_top and tests/<block>/. BLOCK=olive_bsp
# restricts lint, test and elab to one block; the default takes every block and tests/system.
BLOCKS := olive_sync olive_bsp
BLOCK ?= $(BLOCKS)
TEST_TREES := $(BLOCK) $(if $(filter-out $(BLOCK),$(BLOCKS)),,system)
RTL_FILES := $(foreach block,$(BLOCKS),$(shell cat rtl/$(block)/$(block).f))
SV_FILES := $(sort $(foreach tree,$(BLOCK),$(wildcard rtl/$(tree)/*.sv)) \
  $(foreach tree,$(TEST_TREES),$(wildcard tests/$(tree)/*/*.sv tests/$(tree)/*/*.v)))
FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2

# Named fixed seeds: every test runs once per seed
SEED_NAMES := amber:1 basalt:2 cobalt:3
TESTBENCHES := $(sort $(basename $(notdir $(foreach tree,$(TEST_TREES), \
  $(wildcard tests/$(tree)/unit/tb_*.sv tests/$(tree)/top/tb_*.sv)))))
TB := $(TESTBENCHES)
TEST_RUNS := $(foreach tb,$(TB),$(foreach s,$(SEED_NAMES),$(BUILD)/test/$(tb)/$(word 1,$(subst :, ,$(s))).result))

VERILATOR_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --build-jobs 2

.PHONY: all lint test elab coverage formal pnr pnr_check synth_bsp gatesim tools help clean
.SECONDARY:

all: lint test elab

help:
	@echo "make lint   Verilator -Wall, slang and Verible format check"
	@echo "make test   every unit and top-level test on the named seeds ($(SEED_NAMES))"
	@echo "make test TB=tb_rx_filter   one test"
	@echo "make elab   Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make lint test elab BLOCK=olive_bsp   one block ($(BLOCKS))"
	@echo "make coverage   olive_sync line, branch and cover-point coverage over every test and seed"
	@echo "make pnr    OpenROAD flow on sky130hd, then pnr_check (release only)"
	@echo "make pnr_check   judge a finished layout: setup slow, hold fast, DRC, antenna (PNR_WORK=)"
	@echo "make synth_bsp   olive_bsp synthesis and timing before placement (slow corner)"
	@echo "make gatesim   gate-level checks of the netlist from make pnr (release only)"
	@echo "make formal   SymbiYosys proofs of the control properties, one task per property"
	@echo "make mutants   the 30 planted RTL faults of the mutant table, each against its test"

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
	@status=0; for block in $(BLOCK); do \
	  echo "verilator --lint-only -Wall -f rtl/$$block/$$block.f --top-module $${block}_top"; \
	  verilator --lint-only -Wall -f rtl/$$block/$$block.f --top-module $${block}_top || \
	    { echo "FAIL: verilator lint $$block"; status=1; }; \
	  log=$(BUILD)/lint/slang_$$block.log; \
	  slang -f rtl/$$block/$$block.f --top $${block}_top > $$log 2>&1; cat $$log; \
	  ! grep -E "(warning|error):" $$log || { echo "FAIL: slang $$block"; status=1; }; \
	  grep -q "Build succeeded: 0 errors, 0 warnings" $$log || \
	    { echo "FAIL: slang summary line missing for $$block"; status=1; }; \
	done; exit $$status
	@status=0; for f in $(SV_FILES); do \
	  verible-verilog-format $(FORMAT_FLAGS) --verify $$f >/dev/null 2>&1 || \
	    { echo "FAIL: format $$f"; status=1; }; \
	done; exit $$status
	@echo "lint: verilator, slang ($(BLOCK)) and format clean ($(words $(SV_FILES)) files checked)"

elab: tools
	@mkdir -p $(BUILD)/elab
	@status=0; for block in $(BLOCK); do \
	  top=$${block}_top; log=$(BUILD)/elab/yosys_$$block.log; \
	  echo "yosys: $$top from rtl/$$block/$$block.f, log $$log"; \
	  yosys -l $$log -p "read_slang --ignore-assertions -D SYNTHESIS -f rtl/$$block/$$block.f \
	    --top $$top; hierarchy -check -top $$top; proc; flatten; opt_clean; \
	    check -noinit -initdrv -nolatches; select -assert-none t:\$$dlatch t:\$$adlatch \
	    t:\$$dlatchsr t:\$$sr; stat" >/dev/null 2>&1; \
	  if grep -q "Found and reported 0 problems" $$log; then \
	    echo "elab: $$top elaborates; 0 problems (no latch, loop, undriven or multiply driven net)"; \
	  else \
	    grep -E -i "error|warning|problem|loop|driver" $$log | head -40; \
	    echo "FAIL: elab $$top found problems or did not report"; status=1; \
	  fi; \
	done; exit $$status

# One Verilator build per testbench, then one run per named seed
TB_SOURCES := $(wildcard tests/*/*/*.sv tests/*/*/*.f tests/*/*/*.py)
RTL_LISTS := $(foreach block,$(BLOCKS),rtl/$(block)/$(block).f)

define testbench_rules
$(BUILD)/test/$(1)/V$(1): $(TB_SOURCES) $(wildcard $(RTL_FILES)) $(RTL_LISTS)
	$$(call need_tool,verilator)
	@mkdir -p $(BUILD)/test/$(1)
	@dir=$$$$(dirname $$$$(ls tests/*/*/$(1).sv)); \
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

# The CRC models check their specification's worked examples (and olive_sync's test vectors)
CRC_CHECK := $(BUILD)/test/spi_crc8/check.result
CRC15_CHECK := $(BUILD)/test/bsp_crc15/check.result
MODEL_CHECKS := $(if $(filter olive_sync,$(BLOCK)),$(CRC_CHECK)) \
  $(if $(filter olive_bsp,$(BLOCK)),$(CRC15_CHECK))
# A selected block without any testbench fails (unless one bench is named with TB=)
MISSING_BENCHES := $(if $(filter file,$(origin TB)),$(foreach block,$(BLOCK), \
  $(if $(wildcard tests/$(block)/unit/tb_*.sv tests/$(block)/top/tb_*.sv),,$(block))))
MISSING_RESULTS := $(foreach block,$(MISSING_BENCHES),$(BUILD)/test/missing/$(block).result)

test: tools
	$(call need_tool,python3)
	@rm -f $(TEST_RUNS) $(CRC_CHECK) $(CRC15_CHECK)
	@$(if $(strip $(TEST_RUNS)),$(MAKE) --no-print-directory -j$(JOBS) -k $(TEST_RUNS) || true,true)
	@if [ -n "$(filter olive_sync,$(BLOCK))" ]; then mkdir -p $(dir $(CRC_CHECK)); \
	  if python3 tests/olive_sync/common/spi_crc8.py --check tests/cases/olive_sync/spi_crc_vectors.txt \
	    > $(BUILD)/test/spi_crc8/run.log 2>&1; then verdict=PASS; else verdict=FAIL; fi; \
	  echo "$$verdict spi_crc8 worked examples and vectors log $(BUILD)/test/spi_crc8/run.log" \
	    > $(CRC_CHECK); fi
	@if [ -n "$(filter olive_bsp,$(BLOCK))" ]; then mkdir -p $(dir $(CRC15_CHECK)); \
	  if python3 tests/olive_bsp/common/bsp_crc15.py --check doc/olive_bsp.rst \
	    > $(BUILD)/test/bsp_crc15/run.log 2>&1; then verdict=PASS; else verdict=FAIL; fi; \
	  echo "$$verdict bsp_crc15 worked examples log $(BUILD)/test/bsp_crc15/run.log" \
	    > $(CRC15_CHECK); fi
	@for block in $(MISSING_BENCHES); do mkdir -p $(BUILD)/test/missing; \
	  echo "FAIL $$block: no testbench found" > $(BUILD)/test/missing/$$block.result; done
	@bash tests/summarize.sh $(TEST_RUNS) $(MODEL_CHECKS) $(MISSING_RESULTS)

# Coverage: every test of make test on the same seeds, built a second time with line, branch and
# user coverage and with the cover points bound into the units. The check merges the runs' data
# and fails below 90 % of the RTL's lines or branches, on any cover point never hit, and on any
# run that left no data (a failing test writes none).
COV_DIR := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_POINTS := $(sort $(wildcard tests/olive_sync/cover/*.sv))
COV_CONFIG := tests/olive_sync/cover/olive_sync_cover.vlt
COV_EXCLUSIONS := tests/olive_sync/coverage_exclusions.txt
# olive_sync's own benches only: coverage is olive_sync's release check
SYNC_TESTBENCHES := $(sort $(basename $(notdir $(wildcard tests/olive_sync/unit/tb_*.sv \
  tests/olive_sync/top/tb_*.sv))))
COV_TB := $(filter $(SYNC_TESTBENCHES),$(TB))
COV_RUNS := $(foreach tb,$(COV_TB),$(foreach s,$(SEED_NAMES),$(COV_DIR)/$(tb)/$(word 1,$(subst :, ,$(s))).dat))

define coverage_rules
$(COV_DIR)/$(1)/V$(1): $(TB_SOURCES) $(COV_POINTS) $(COV_CONFIG) $(wildcard $(RTL_FILES)) $(RTL_LIST)
	$$(call need_tool,verilator)
	@mkdir -p $(COV_DIR)/$(1)
	@dir=$$$$(dirname $$$$(ls tests/olive_sync/*/$(1).sv)); \
	verilator $(VERILATOR_SIM_FLAGS) $(COV_FLAGS) --top-module $(1) -Mdir $(COV_DIR)/$(1)/obj \
	  -o ../V$(1) $(COV_CONFIG) -f $$$$dir/$(1).f $$$$dir/$(1).sv $(COV_POINTS) \
	  > $(COV_DIR)/$(1)/build.log 2>&1 || \
	  { tail -30 $(COV_DIR)/$(1)/build.log; echo "FAIL: coverage build $(1)"; exit 1; }
$(foreach s,$(SEED_NAMES),$(call coverage_seed_rule,$(1),$(word 1,$(subst :, ,$(s))),$(word 2,$(subst :, ,$(s)))))
endef

define coverage_seed_rule
$(COV_DIR)/$(1)/$(2).dat: $(COV_DIR)/$(1)/V$(1)
	@mkdir -p $(COV_DIR)/$(1)/$(2)
	@timeout 1800 $(COV_DIR)/$(1)/V$(1) +verilator+rand+reset+2 +verilator+seed+$(3) +seed=$(3) \
	  +outdir=$(COV_DIR)/$(1)/$(2) +verilator+coverage+file+$(COV_DIR)/$(1)/$(2)/coverage.dat \
	  > $(COV_DIR)/$(1)/$(2)/run.log 2>&1 || \
	  { echo "FAIL: coverage run $(1) seed $(2): exit code $$$$?, log $(COV_DIR)/$(1)/$(2)/run.log"; \
	    exit 1; }
	@grep -qE "^RESULT $(1) cases=[1-9][0-9]* errors=0$$$$" $(COV_DIR)/$(1)/$(2)/run.log || \
	  { echo "FAIL: coverage run $(1) seed $(2): no passing RESULT line"; exit 1; }
	@mv $(COV_DIR)/$(1)/$(2)/coverage.dat $$@

endef

$(foreach tb,$(SYNC_TESTBENCHES),$(eval $(call coverage_rules,$(tb))))

coverage:
	$(call need_tool,verilator)
	$(call need_tool,verilator_coverage)
	$(call need_tool,python3)
	@rm -f $(COV_RUNS) $(COV_DIR)/merged.dat $(COV_DIR)/merged.info
	@$(MAKE) --no-print-directory -j$(JOBS) -k $(COV_RUNS) || true
	@present=$$(ls $(COV_RUNS) 2>/dev/null); \
	  if [ -n "$$present" ]; then \
	    verilator_coverage --write $(COV_DIR)/merged.dat $$present > $(COV_DIR)/merge.log 2>&1 && \
	    verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat \
	      >> $(COV_DIR)/merge.log 2>&1 || { cat $(COV_DIR)/merge.log; echo "FAIL: merge"; exit 1; }; \
	  fi
	@python3 tests/coverage_check.py --merged $(COV_DIR)/merged.dat --rtl rtl/olive_sync/ \
	  --exclusions $(COV_EXCLUSIONS) --plan doc/olive_sync.rst --report $(COV_DIR)/uncovered.txt \
	  --points $(COV_POINTS) --runs $(COV_RUNS)

# Stock OpenROAD flow on sky130hd; work and results stay in the build folder. The flow stops only
# on unrouted nets or a failed placement or route, so pnr_check then judges its final results.
SKY130_LIB_DIR = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
SLOW_LIB = $(SKY130_LIB_DIR)/sky130_fd_sc_hd__ss_100C_1v60.lib
FAST_LIB = $(SKY130_LIB_DIR)/sky130_fd_sc_hd__ff_n40C_1v95.lib
PNR_WORK ?= $(BUILD)/pnr

pnr:
	$(call need_tool,openroad)
	@test -n "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "FAIL: PDK_ROOT not set"; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath flow/olive_sync/config.mk) \
	  WORK_HOME=$(abspath $(BUILD)/pnr) NUM_CORES=$(JOBS)
	@$(MAKE) --no-print-directory pnr_check PNR_WORK=$(BUILD)/pnr

# Sign-off of a finished layout without rerunning the flow (PNR_WORK= names another work folder,
# only read): OpenSTA on the routed netlist with its extracted parasitics and propagated clocks,
# worst setup slack at the slow corner and worst hold slack at the fast corner, and the router's
# DRC and antenna counts. A negative slack, any violation, a missing report or an unparsable
# figure fails.
pnr_check:
	$(call need_tool,sta)
	$(call need_tool,jq)
	@test -n "$(PDK_ROOT)" || { echo "FAIL: PDK_ROOT not set"; exit 1; }
	@bash flow/check_layout.sh $(abspath $(PNR_WORK)) $(abspath $(BUILD)/pnr_check) olive_sync \
	  $(TOP) $(abspath constraints/olive_sync.sdc) $(SLOW_LIB) $(FAST_LIB)

# olive_bsp alone: the stock flow's synthesis, then timing before placement at the slow corner
# (data pins only: resets are unbuffered until placement). Work and reports stay in the build folder.
# A negative worst setup slack fails. Hold is not judged before placement: the clocks are still
# ideal and hold repair comes only after clock-tree synthesis; make pnr judges hold.
BSP_SYNTH_DIR = $(abspath $(BUILD)/synth_bsp)
BSP_NETLIST = $(BSP_SYNTH_DIR)/results/sky130hd/olive_bsp/base/1_2_yosys.v
BSP_SLOW_LIB = $(SLOW_LIB)

synth_bsp:
	$(call need_tool,openroad)
	$(call need_tool,sta)
	@test -n "$(FLOW_HOME)" || { echo "FAIL: FLOW_HOME not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "FAIL: PDK_ROOT not set"; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath flow/olive_bsp/config.mk) \
	  WORK_HOME=$(BSP_SYNTH_DIR) NUM_CORES=2 synth
	@test -f $(BSP_NETLIST) || { echo "FAIL: $(BSP_NETLIST) missing"; exit 1; }
	@printf '%s\n' "read_liberty $(BSP_SLOW_LIB)" "read_verilog $(BSP_NETLIST)" \
	  "link_design olive_bsp_top" "read_sdc $(abspath constraints/olive_bsp.sdc)" \
	  "report_checks -path_delay max -format full_clock_expanded -digits 3" \
	  "report_checks -path_delay max -from [all_registers] -to [all_registers] -digits 3" \
	  "report_worst_slack -max -digits 3" "report_tns -digits 3" "exit" \
	  > $(BSP_SYNTH_DIR)/sta_slow.tcl
	sta -no_splash $(BSP_SYNTH_DIR)/sta_slow.tcl > $(BSP_SYNTH_DIR)/sta_slow.log 2>&1 || \
	  { tail -20 $(BSP_SYNTH_DIR)/sta_slow.log; echo "FAIL: sta olive_bsp"; exit 1; }
	@slack=$$(sed -n 's/^worst slack max \(-\{0,1\}[0-9][0-9]*\.[0-9][0-9]*\)$$/\1/p' \
	  $(BSP_SYNTH_DIR)/sta_slow.log); \
	  [ $$(echo "$$slack" | wc -w) -eq 1 ] || \
	    { echo "FAIL: no parsable worst slack in $(BSP_SYNTH_DIR)/sta_slow.log"; exit 1; }; \
	  echo "FIGURE synth_bsp setup_slack_slow=$$slack ns target>=0 before placement, from" \
	    "report_worst_slack -max in $(BSP_SYNTH_DIR)/sta_slow.log"; \
	  awk -v s=$$slack 'BEGIN { exit !(s >= 0) }' || \
	    { echo "FAIL: olive_bsp worst setup slack $$slack ns at the slow corner"; exit 1; }
	@grep -E "Chip area|[0-9] cells$$|dfxtp" $(BSP_SYNTH_DIR)/reports/sky130hd/olive_bsp/base/synth_stat.txt \
	  || { echo "FAIL: no synthesis statistics"; exit 1; }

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

# Formal: one SymbiYosys prove-mode task per property (tests/olive_sync/formal/olive_sync.sby), at
# most four at a time; a property passes only with sby's PASS, so a bounded-only, undecided or
# failed proof, a missing status or a missing tool fails the target
FORMAL_DIR := tests/olive_sync/formal
FORMAL_SBY := $(FORMAL_DIR)/olive_sync.sby
FORMAL_TASKS := $(shell sed -n '/^\[tasks\]/,/^\[options\]/s/^\([a-z_][a-z0-9_]*\) .*/\1/p' $(FORMAL_SBY))
FORMAL_RUNS := $(foreach task,$(FORMAL_TASKS),$(BUILD)/formal/$(task).result)

.PHONY: formal

$(BUILD)/formal/%.result:
	@bash $(FORMAL_DIR)/run_task.sh $* $(BUILD)/formal

formal:
	$(call need_tool,sby)
	$(call need_tool,yosys)
	$(call need_tool,yosys-smtbmc)
	$(call need_tool,yices-smt2)
	$(call need_tool,yosys-abc)
	@test -n "$(FORMAL_TASKS)" || { echo "FAIL: no task in $(FORMAL_SBY)"; exit 1; }
	@rm -f $(FORMAL_RUNS)
	@$(MAKE) --no-print-directory -j4 -k $(FORMAL_RUNS) || true
	@proved=0; for result in $(FORMAL_RUNS); do \
	  if [ -f $$result ]; then line=$$(cat $$result); else line="FAIL $$result (not run)"; fi; \
	  echo "$$line"; case "$$line" in PASS*) proved=$$((proved + 1)) ;; esac; \
	done; \
	echo "FIGURE formal properties_proved=$$proved of $(words $(FORMAL_TASKS))"; \
	[ $$proved -eq $(words $(FORMAL_TASKS)) ]

# Mutation testing: the deliberate one-line faults of the mutant table, each applied to a copy of
# rtl/ in the build folder and run against its named bench and seed with the flags above. The
# unmutated bench and seed run first; a mutant counts as killed only against a passing baseline.
MUTANT_DIR := tests/olive_sync/mutants
MUTANT_TABLE := $(MUTANT_DIR)/mutants.tsv
MUTANT_RUNNER := $(MUTANT_DIR)/run_mutants.sh
MUTANT_JOBS ?= $(JOBS)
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
