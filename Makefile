# Angler-HN build and test entry points

VARIANT ?= MESH
SEED    ?= 1
TEST    ?=

BUILD   ?= build
VFLAGS  := --cc --exe --main --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique
export TMPDIR ?= /tmp

# COVERAGE=1 builds every testbench with line, branch and user coverage, and each
# run writes its own counts to $(BUILD)/coverage/<run>.dat
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
  VFLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
  COVERAGE_FILE = +verilator+coverage+file+$(BUILD)/coverage/$(notdir $@).dat
endif

# Optimization of the models' hot code. Verilator's default -Os took about ten
# times longer than -O1 on the largest generated functions with their coverage
# counters, and the runs take about as long.
MODEL_OPT ?= -O1

# Object cache shared by every build, mutant copies included
ifneq ($(shell command -v ccache),)
  export OBJCACHE ?= ccache
  export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
  export CCACHE_BASEDIR ?= $(abspath .)
  export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: all lint elab test coverage coverage-report model formal mutants clean pnr gates

all: lint elab test

lint: $(foreach v,MESH AXI,lint-verilator-$(v) lint-slang-$(v))

lint-verilator-%:
	@echo "lint: verilator MEM_PORT=MEM_PORT_$*"
	@verilator --lint-only -Wall -F rtl/ahn.f --top-module ahn_top \
	  -GMEM_PORT=$(if $(filter AXI,$*),1,0) -Mdir $(BUILD)/lint_$*

lint-slang-%:
	@echo "lint: slang MEM_PORT=MEM_PORT_$*"
	@slang -q -F rtl/ahn.f --top ahn_top -G MEM_PORT=ahn_pkg::MEM_PORT_$*

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# One test: make test TEST=name [VARIANT=MESH|AXI] [SEED=n]; all tests: make test
test:
	@BUILD=$(BUILD) bash dv/regress.sh "$(TEST)" "$(VARIANT)" "$(SEED)"

# Coverage of the RTL and the cover points: every test on the coverage build, then
# the report, which fails below 90% of lines or branches or on a missed cover point
# that known_misses.txt does not list. coverage-report reads the counts of the runs
# of the last make test COVERAGE=1. COVERAGE_KNOWN= turns every listed miss into a failure.
COVERAGE_KNOWN ?= dv/coverage/known_misses.txt

coverage:
	@rm -rf $(BUILD)/coverage
	@$(MAKE) -s test COVERAGE=1; status=$$?; \
	  $(MAKE) -s coverage-report || exit 1; exit $$status

coverage-report:
	@python3 dv/coverage/report.py --build $(BUILD) $(if $(COVERAGE_KNOWN),--known $(COVERAGE_KNOWN))

# Proofs at small sizes, one log and one line each. Anything but a pass (a
# failure, an undecided proof or a time-out) fails the target, except a
# proof listed in dv/formal/known_failures.txt, if that file is present, that
# fails with a counterexample. A proof is an sby file, or file:task for one of
# its tasks. dv/formal/prove.sh runs one, and xargs fails when any of them does.
# The proofs run side by side, each on one core.
FORMAL_JOBS ?= $(shell nproc)
FORMAL_PROOFS := ahn_credit_arb ahn_admission ahn_hazard ahn_link ahn_sf ahn_snoop:count \
                 ahn_snoop:count_8_ids ahn_snoop:any_data_id ahn_snoop:two_answers ahn_credit_arb_defined \
                 ahn_admission_defined

formal:
	@rm -rf $(BUILD)/formal
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} bash dv/formal/prove.sh {} $(abspath $(BUILD))/formal

model:
	@command -v rumur >/dev/null || (apt-get update -qq && apt-get install -y -qq rumur)
	@mkdir -p $(BUILD)/model
	@for m in ahn_protocol ahn_sf_pipeline; do \
	  echo "model: $$m"; \
	  rumur --output $(BUILD)/model/$$m.c dv/model/$$m.m || exit 1; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$m || exit 1; \
	done

# Testbench builds, called by dv/regress.sh. Verilator skips verilation when no
# source changed, and its C++ compile takes job slots from the calling make.
$(BUILD)/unit_%/Vtb: FORCE
	@mkdir -p $(BUILD)/logs
	@verilator $(VFLAGS) -f dv/unit/$*/tb.f --top-module tb_$* -o Vtb -Mdir $(@D) \
	  >$(BUILD)/logs/build_unit_$*.log 2>&1
	+@$(MAKE) -C $(@D) -f Vtb_$*.mk OPT_FAST=$(MODEL_OPT) >>$(BUILD)/logs/build_unit_$*.log 2>&1

$(BUILD)/tb_%/Vtb: FORCE
	@mkdir -p $(BUILD)/logs
	@verilator $(VFLAGS) -f dv/tb/tb.f --top-module tb_top -GMEM_PORT_SEL=$(if $(filter AXI,$*),1,0) \
	  -o Vtb -Mdir $(@D) >$(BUILD)/logs/build_tb_$*.log 2>&1
	+@$(MAKE) -C $(@D) -f Vtb_top.mk OPT_FAST=$(MODEL_OPT) >>$(BUILD)/logs/build_tb_$*.log 2>&1

# Test runs, named test.variant.seed; each writes PASS or FAIL and never stops make
.SECONDEXPANSION:
$(BUILD)/runs/unit.%: $(BUILD)/unit_$$(word 1,$$(subst ., ,$$*))/Vtb FORCE
	@BUILD=$(BUILD) bash dv/regress.sh --run $@ tb_$(word 1,$(subst ., ,$*)) $< +seed=$(word 2,$(subst ., ,$*)) $(COVERAGE_FILE)

$(BUILD)/runs/%: $(BUILD)/tb_$$(word 2,$$(subst ., ,$$*))/Vtb FORCE
	@BUILD=$(BUILD) bash dv/regress.sh --run $@ $(word 1,$(subst ., ,$*)) $< \
	  +test=$(word 1,$(subst ., ,$*)) +seed=$(word 3,$(subst ., ,$*)) $(COVERAGE_FILE)

# One proof as a test run, for the mutant copies: PASS, FAIL on a
# counterexample, and ERROR on anything else (a time-out or a tool error).
# Every counterexample counts here, listed as a known failure or not.
$(BUILD)/runs/formal.%: FORCE
	@mkdir -p $(@D) $(BUILD)/formal
	@start=$$(date +%s); \
	  FORMAL_KNOWN=/dev/null bash dv/formal/prove.sh $* $(abspath $(BUILD))/formal >/dev/null 2>&1; \
	  rc=$$?; took=$$(($$(date +%s) - start)); \
	  case $$rc in \
	    0) echo "PASS ($$took s)" ;; \
	    1) echo "FAIL (counterexample after $$took s, log in $(BUILD)/formal)" ;; \
	    *) echo "ERROR (no verdict after $$took s, log in $(BUILD)/formal)" ;; \
	  esac >$@

# Mutant copies prepared by dv/mutants/run.sh; each names its run in a file
# Each copy's models are removed once its run has written a result, so that the
# disk holds only the copies being built (about 0.5 GB each instead of 14 GB in all).
$(BUILD)/mutants/%/done: FORCE
	+@$(MAKE) -s -k -C $(BUILD)/mutants/$* BUILD=build $$(cat $(BUILD)/mutants/$*/flags 2>/dev/null) \
	  build/runs/$$(cat $(BUILD)/mutants/$*/run) \
	  >$(BUILD)/mutants/$*/result.log 2>&1; \
	  rm -rf $(BUILD)/mutants/$*/build/unit_* $(BUILD)/mutants/$*/build/tb_*; true

FORCE:

clean:
	rm -rf $(BUILD)

# ROWS="M01 M02" runs only the rows named
mutants:
	@bash dv/mutants/run.sh $(ROWS)

# Synthesis in the ASAP7 flow with timing before placement (outside CI).
# UNITS names modules to synthesize on their own instead of the whole design.
UNITS ?=
.PHONY: synth
synth:
	@VARIANT=$(VARIANT) bash syn/synth.sh $(UNITS)

# Layout in the ASAP7 flow at the reduced sizes of syn/config.mk, MESH build
# (outside CI), then the check of its reports. PNR_DESIGN names the module
# that is laid out. One layout at a time, on PNR_CORES cores.
PNR_DESIGN ?= ahn_sf
PNR_CORES  ?= 4
PNR_WORK   := $(abspath $(BUILD))/pnr
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
              AHN_SIZE=reduced FLOW_VARIANT=reduced WORK_HOME=$(PNR_WORK)

pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "PNR: FAIL, no flow in FLOW_HOME"; exit 1; }
	@mkdir -p $(PNR_WORK)
	+TMPDIR=/tmp $(PNR_FLOW) DESIGN_NAME=$(PNR_DESIGN) NUM_CORES=$(PNR_CORES) finish
	@python3 syn/pnr_check.py --logs $(PNR_WORK)/logs/asap7/$(PNR_DESIGN)/reduced \
	  --reports $(PNR_WORK)/reports/asap7/$(PNR_DESIGN)/reduced

# Gate-level run in Icarus from X (outside CI): the synthesized netlist of
# the whole design at the reduced sizes, with the platform's cell models and
# our own macro models. GATES_NETLIST runs another netlist of that build.
GATES_NETLIST ?= $(PNR_WORK)/results/asap7/ahn_top/reduced/1_2_yosys.v
CELL_MODELS   := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)

gates:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "gates: FAIL, no flow in FLOW_HOME"; exit 1; }
	@test -n "$(CELL_MODELS)" || { echo "gates: FAIL, no ASAP7 cell models in FLOW_HOME"; exit 1; }
	@mkdir -p $(BUILD)/gates $(PNR_WORK)
	+TMPDIR=/tmp $(PNR_FLOW) DESIGN_NAME=ahn_top NUM_CORES=1 synth
	@test -s "$(GATES_NETLIST)" || { echo "gates: FAIL, no netlist $(GATES_NETLIST)"; exit 1; }
	iverilog -g2012 -o $(BUILD)/gates/sim -s ahn_gates_tb dv/gates/ahn_gates_tb.sv dv/gates/ahn_macros.v \
	  $(GATES_NETLIST) $(CELL_MODELS) 2>$(BUILD)/gates/compile.log || { cat $(BUILD)/gates/compile.log; exit 1; }
	cd $(BUILD)/gates && vvp -n sim | tee run.log
	@grep -q '^gates: PASS' $(BUILD)/gates/run.log && ! grep -q '^gates: FAIL' $(BUILD)/gates/run.log
