# Oxlip-DMC build, test and sign-off targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

RTL_F := rtl/oxl.f
CHK_F := rtl/oxl_chk.f
TB_F := dv/tb.f
RESULTS := $(BUILD)/test/results.txt

TB_BIN := $(BUILD)/tb/Voxl_tb
# The testbench's generated C++ holds a few very large coroutines, which GCC
# takes many minutes to compile at Verilator's default -Os, so the top-level
# testbench builds compile at -O1
TB_OPT := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
TB_SRC := $(filter-out +%,$(shell cat $(RTL_F) $(CHK_F) $(TB_F) 2>/dev/null)) $(wildcard dv/tests/*.svh)

.PHONY: ci lint elab test test-top model clean

# The targets share no output, so CI runs them side by side. Coverage builds
# its own top-level testbench and runs the suite again, so it is the longest
# of the six.
ci:
	$(MAKE) --no-print-directory -j6 --output-sync=target lint test elab formal-ci mutants coverage

# Lint: Verilator -Wall and slang, with and without the bound checkers
lint:
	verilator --lint-only -Wall -f $(RTL_F) --top-module oxl_top
	verilator --lint-only -Wall --assert -f $(RTL_F) -f $(CHK_F) --top-module oxl_top
	slang --quiet -f $(RTL_F) --top oxl_top
	slang --quiet -f $(RTL_F) -f $(CHK_F) --top oxl_top

# Elaboration: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# Top-level testbench
$(TB_BIN): $(TB_SRC) $(RTL_F) $(CHK_F) $(TB_F)
	mkdir -p $(BUILD)/tb
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal $(TB_OPT) \
	  --x-initial unique --x-assign unique \
	  -f $(RTL_F) -f $(CHK_F) -f $(TB_F) --top-module oxl_tb \
	  -Mdir $(BUILD)/tb/obj -o ../Voxl_tb > $(BUILD)/tb/build.log 2>&1 \
	  || (tail -40 $(BUILD)/tb/build.log; exit 1)

# The unit testbenches build and run while the top-level testbench builds.
# A part that fails to build or run is recorded as a failed test.
TEST_PARTS := test-part-ecc test-part-refresh test-part-top
.PHONY: $(TEST_PARTS)

test:
	mkdir -p $(BUILD)/test
	rm -f $(RESULTS)
	$(MAKE) --no-print-directory -j3 --output-sync=target $(TEST_PARTS)
	python3 scripts/summary.py $(RESULTS)

test-part-ecc:
	$(MAKE) --no-print-directory ecc-test || echo "fail make-ecc-test" >> $(RESULTS)
	$(MAKE) --no-print-directory ecc-target4 || echo "fail make-ecc-target4" >> $(RESULTS)

test-part-refresh:
	$(MAKE) --no-print-directory refresh-test || echo "fail make-refresh-test" >> $(RESULTS)

test-part-top:
	$(MAKE) --no-print-directory test-top || echo "fail make-test-top" >> $(RESULTS)

test-top: $(TB_BIN)
	python3 scripts/run_tests.py $(TB_BIN) --list dv/tests/tests.txt \
	  --known dv/tests/known_issues.txt --logs $(BUILD)/test/logs \
	  --jobs $(JOBS) --results $(RESULTS)

model:
	$(MAKE) --no-print-directory -f model/model.mk model

clean:
	rm -rf $(BUILD)

include dv/ecc/ecc.mk
include dv/refresh/refresh.mk
include formal/formal.mk
include syn/synth.mk
include dv/mutants/mutants.mk
include dv/cov/cov.mk
include syn/pnr.mk
