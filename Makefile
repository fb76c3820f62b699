TOP := dpq_top
RTL_F := rtl/dpq_top.f
MACRO_MODELS := rtl/macros/fakeregfile_128x64.sv rtl/macros/fakeram7_64x256.sv
MACROS := fakeregfile_128x64 fakeram7_64x256
BUILD := build

# the ML-DSA signing engine, a block of its own
DSA_TOP := dpq_dsa_top
DSA_RTL_F := rtl/dpq_dsa_top.f

include tools/tools.mk

# builds checked by lint, as TOP:PARAMETER with the top's file list rtl/TOP.f: each block's
# shipped default and the ends of each of its parameter ranges
LINT_BUILDS := $(addprefix $(TOP):,default \
	NUM_QUEUES=4 NUM_QUEUES=32 \
	NUM_KEY_SLOTS=16 NUM_KEY_SLOTS=128 \
	AXI_DATA_WIDTH=64) \
	$(addprefix $(DSA_TOP):,default AXI_DATA_WIDTH=64)

.PHONY: all ci lint lint-verilator lint-slang lint-format test regress elab synth coverage mutants formal clean

all: lint test elab

# everything CI runs: the proofs run beside the simulations, which use the other cores
.PHONY: ci-sim ci-formal
ci: lint elab
	$(MAKE) -j2 ci-sim ci-formal

ci-sim:
	$(MAKE) test
	$(MAKE) coverage
	$(MAKE) mutants

# beside the simulations a proof takes longer than alone, so its time limit is doubled
ci-formal:
	FORMAL_TIMEOUT=3600 $(MAKE) formal

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@set -e; for entry in $(LINT_BUILDS); do \
	  top=$${entry%%:*}; build=$${entry#*:}; \
	  param=$$( [ $$build = default ] || echo "-G$$build" ); \
	  echo "verilator lint: $$top $$build"; \
	  verilator --lint-only -Wall --top-module $$top $$param rtl/lint_waivers.vlt \
	    -f rtl/$$top.f $(MACRO_MODELS); \
	done

lint-slang:
	@set -e; for entry in $(LINT_BUILDS); do \
	  top=$${entry%%:*}; build=$${entry#*:}; \
	  param=$$( [ $$build = default ] || echo "-G $$build" ); \
	  echo "slang: $$top $$build"; \
	  slang --top $$top $$param -f rtl/$$top.f $(MACRO_MODELS) --quiet; \
	done

# every RTL and testbench file as the formatter writes it
lint-format:
	@echo "verible format check"
	@bad=0; for f in $$(find rtl dv -name '*.sv' -o -name '*.svh' | sort); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; bad=1; }; \
	done; exit $$bad

test:
	python3 dv/run_tests.py

# more seeds of the random top-level test, outside CI
REGRESS_JOBS ?= 8

regress:
	python3 dv/run_tests.py --listing dv/tests/regress_tests.txt --jobs $(REGRESS_JOBS)

formal:
	dv/formal/run.sh

# long runs outside CI: fairness and sustained throughput of the whole engine
.PHONY: perf
perf:
	SIM_THREADS=1 python3 dv/run_tests.py --perf --jobs 2

coverage:
	python3 dv/coverage.py

mutants:
	python3 dv/mutants/run.py --units "$(UNITS)"

elab:
	$(ELAB_CMD) $(TOP) $(RTL_F) rtl/macros/macros.sv $(MACROS)
	$(ELAB_CMD) $(DSA_TOP) $(DSA_RTL_F) rtl/macros/macros.sv $(MACROS)

synth:
	$(SYNTH_CMD) $(TOP) $(RTL_F) syn/constraints.sdc $(BUILD)/synth

# the ML-DSA signing engine's default build, outside CI
.PHONY: synth-dsa
synth-dsa:
	$(SYNTH_CMD) $(DSA_TOP) $(DSA_RTL_F) syn/constraints.sdc $(BUILD)/synth_dsa

# gate-level checks of the netlist of make synth, outside CI; synthesis reruns when the RTL changed
.PHONY: gate
$(BUILD)/synth/$(TOP).v: $(RTL_F) $(shell cat $(RTL_F)) syn/constraints.sdc
	$(MAKE) synth

gate: $(BUILD)/synth/$(TOP).v
	$(GATE_CMD) $< $(BUILD)/gate

# layout unit by unit: the whole design is past the 40,000 cells a layout run may take, and so is
# the sequencer, which goes as its context, seed store, stream router and issue logic
.PHONY: pnr
PNR_UNITS := dpq_codec dpq_keystore dpq_sampler dpq_regs dpq_cpl dpq_keccak dpq_poly \
	dpq_dma_rd dpq_dma_wr dpq_sched dpq_spad dpq_seq_ctx dpq_seed dpq_seq_route dpq_seq_issue
PNR_PARAMS_dpq_seed := WRITE_PORTS=5
PNR_JOBS := 2
PNR_CORES := 2

pnr:
	-$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))
	$(PNR_TABLE_CMD) $(BUILD)/pnr $(PNR_UNITS)

pnr-%:
	PNR_CORES=$(PNR_CORES) $(PNR_CMD) $* $(RTL_F) syn/constraints.sdc syn/config.mk \
	  $(BUILD)/pnr/$* $(PNR_PARAMS_$*)

clean:
	rm -rf $(BUILD)
