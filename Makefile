# Angler-HN build and test entry points

VARIANT ?= MESH
SEED    ?= 1
TEST    ?=
JOBS    ?= $(shell nproc)

ifeq ($(VARIANT),AXI)
  MEM_PORT_VALUE := 1
else
  MEM_PORT_VALUE := 0
endif

BUILD   ?= build
VFLAGS  := --timing --assert -Wno-fatal -O2 -j $(JOBS) --x-assign unique --x-initial unique
export TMPDIR ?= /tmp

.PHONY: all lint elab test model mutants clean

all: lint elab test

lint:
	@for v in MESH AXI; do \
	  echo "lint: verilator MEM_PORT=MEM_PORT_$$v"; \
	  verilator --lint-only -Wall -F rtl/ahn.f --top-module ahn_top \
	    -GMEM_PORT=$$( [ $$v = AXI ] && echo 1 || echo 0 ) -Mdir $(BUILD)/lint || exit 1; \
	  echo "lint: slang MEM_PORT=MEM_PORT_$$v"; \
	  slang -q -F rtl/ahn.f --top ahn_top -G MEM_PORT=ahn_pkg::MEM_PORT_$$v || exit 1; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# One test: make test TEST=name [VARIANT=MESH|AXI] [SEED=n]; all tests: make test
test:
	@BUILD=$(BUILD) bash dv/regress.sh "$(TEST)" "$(VARIANT)" "$(SEED)"

model:
	@command -v rumur >/dev/null || (apt-get update -qq && apt-get install -y -qq rumur)
	@mkdir -p $(BUILD)/model
	@for m in ahn_protocol ahn_sf_pipeline; do \
	  echo "model: $$m"; \
	  rumur --output $(BUILD)/model/$$m.c dv/model/$$m.m || exit 1; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$m || exit 1; \
	done

clean:
	rm -rf $(BUILD)

mutants:
	@bash dv/mutants/run.sh

# Synthesis in the ASAP7 flow with timing before placement (outside CI).
# UNITS names modules to synthesize on their own instead of the whole design.
UNITS ?=
.PHONY: synth
synth:
	@VARIANT=$(VARIANT) bash syn/synth.sh $(UNITS)
