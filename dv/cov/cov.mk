# Coverage of the RTL from the top-level suite and the ECC and refresh unit testbenches

COV_BUILD := $(BUILD)/cov
COV_DATA := $(COV_BUILD)/data
COV_RESULTS := $(COV_BUILD)/results.txt
COV_REPORT := $(COV_BUILD)/report.txt
COV_MERGED := $(COV_BUILD)/merged.dat
COV_FIGURES := $(COV_BUILD)/figures.txt
COV_TARGET := 90
COV_EXCLUSIONS := dv/cov/exclusions.vlt
COV_RUN := dv/cov/run_with_coverage.sh
COV_KNOWN := dv/cov/known_unhit.txt

# $fatal is replaced so that a failing test still writes its coverage file
COV_FLAGS := --coverage-line --coverage-user -CFLAGS -DVL_USER_FATAL $(COV_EXCLUSIONS) dv/cov/fatal.cpp
COV_DEPS := $(COV_EXCLUSIONS) dv/cov/fatal.cpp

# One cold function registers every coverage point of the top-level testbench (about 31,000),
# and GCC takes over an hour on it at -O1. Cold code runs once at start-up, so it builds at -O0.
COV_TB_OPT := $(subst OPT_SLOW=-O1,OPT_SLOW=-O0,$(TB_OPT))

COV_TB_BIN := $(COV_BUILD)/tb/Voxl_tb
COV_ECC_BIN := $(COV_BUILD)/ecc/Voxl_ecc_tb
COV_REFRESH_BIN := $(COV_BUILD)/refresh/Voxl_refresh_tb

.PHONY: coverage cov-exclusions cov-reanchor cov-top cov-ecc cov-refresh cov-report

$(COV_TB_BIN): $(TB_SRC) $(RTL_F) $(CHK_F) $(TB_F) $(COV_DEPS)
	mkdir -p $(COV_BUILD)/tb
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal $(COV_TB_OPT) \
	  --x-initial unique --x-assign unique $(COV_FLAGS) \
	  -f $(RTL_F) -f $(CHK_F) -f $(TB_F) --top-module oxl_tb \
	  -Mdir $(COV_BUILD)/tb/obj -o ../Voxl_tb > $(COV_BUILD)/tb/build.log 2>&1 \
	  || (tail -40 $(COV_BUILD)/tb/build.log; exit 1)

$(COV_ECC_BIN): $(ECC_SOURCES) $(COV_DEPS)
	mkdir -p $(COV_BUILD)/ecc
	verilator --binary --timing --assert -j 2 -Wno-fatal $(COV_FLAGS) \
	  --top-module oxl_ecc_tb $(ECC_SOURCES) \
	  -Mdir $(COV_BUILD)/ecc/obj -o ../Voxl_ecc_tb > $(COV_BUILD)/ecc/build.log 2>&1 \
	  || (tail -40 $(COV_BUILD)/ecc/build.log; exit 1)

$(COV_REFRESH_BIN): $(REFRESH_SOURCES) $(COV_DEPS)
	mkdir -p $(COV_BUILD)/refresh
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	  $(COV_FLAGS) --top-module oxl_refresh_tb $(REFRESH_SOURCES) \
	  -Mdir $(COV_BUILD)/refresh/obj -o ../Voxl_refresh_tb > $(COV_BUILD)/refresh/build.log 2>&1 \
	  || (tail -40 $(COV_BUILD)/refresh/build.log; exit 1)

# Every exclusion has a reason, and every line range still holds its expected text
cov-exclusions:
	python3 dv/cov/check_exclusions.py $(COV_EXCLUSIONS)

# Moves stale line ranges whose expected text occurs once, and prints each move
cov-reanchor:
	python3 dv/cov/check_exclusions.py --reanchor $(COV_EXCLUSIONS)

# Top-level suite. Listed known issues are run and counted like every other test.
cov-top: $(COV_TB_BIN)
	mkdir -p $(COV_DATA)/top
	COV_BIN=$(COV_TB_BIN) COV_DIR=$(COV_DATA)/top python3 scripts/run_tests.py $(COV_RUN) \
	  --list dv/tests/tests.txt --known dv/tests/known_issues.txt --logs $(COV_BUILD)/logs/top \
	  --jobs $(JOBS) --results $(COV_RESULTS)

# ECC unit tests through the fragment's own run rule, target 4 included
cov-ecc: ECC_BIN = COV_BIN=$(COV_ECC_BIN) COV_DIR=$(COV_DATA)/ecc $(COV_RUN)
cov-ecc: ECC_BUILD = $(COV_BUILD)/ecc
cov-ecc: ECC_RESULTS = $(COV_RESULTS)
cov-ecc: $(COV_ECC_BIN)
	@mkdir -p $(COV_DATA)/ecc
	$(call ecc_run,$(ECC_TESTS) $(ECC_TARGET_TESTS))

# Refresh unit tests, with the pass rule and known issues of refresh-test
cov-refresh: $(COV_REFRESH_BIN)
	@mkdir -p $(COV_DATA)/refresh $(COV_BUILD)/logs/refresh
	@status=0; for t in $(REFRESH_TESTS); do \
	  log=$(COV_BUILD)/logs/refresh/$$t.log; \
	  $(COV_REFRESH_BIN) +TEST=$$t +SEED=$(REFRESH_SEED) \
	    +verilator+coverage+file+$(COV_DATA)/refresh/$$t.$(REFRESH_SEED).dat > $$log 2>&1; code=$$?; \
	  if [ $$code -eq 0 ] && grep -q "^PASS $$t" $$log && ! grep -q "^FAIL" $$log \
	     && ! grep -q "%Error" $$log; then result=pass; \
	  elif echo " $(REFRESH_KNOWN) " | grep -q " $$t "; then result=known; \
	  else result=fail; status=1; fi; \
	  echo "$$result refresh_$$t (exit $$code, log $$log)"; echo "$$result refresh_$$t" >> $(COV_RESULTS); \
	done; exit $$status

# Every run must have left its coverage file
COV_EXPECTED := $(shell sed 's/\#.*//' dv/tests/tests.txt | awk 'NF { print "top/" $$1 "." $$2 }') \
	$(foreach t,$(ECC_TESTS) $(ECC_TARGET_TESTS),ecc/$(t).$(ECC_SEED)) \
	$(foreach t,$(REFRESH_TESTS),refresh/$(t).$(REFRESH_SEED))

cov-report:
	@missing=0; for f in $(COV_EXPECTED); do \
	  if [ ! -s $(COV_DATA)/$$f.dat ]; then echo "FAIL coverage: no coverage file from $$f"; missing=1; fi; \
	done; [ $$missing -eq 0 ]
	verilator_coverage --write $(COV_MERGED) $(addprefix $(COV_DATA)/,$(addsuffix .dat,$(COV_EXPECTED)))
	rm -rf $(COV_BUILD)/annotate
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_MERGED) > $(COV_REPORT)
	verilator_coverage --report summary,hier $(COV_MERGED) >> $(COV_REPORT)
	set -o pipefail; python3 dv/cov/check_figures.py $(COV_REPORT) $(COV_MERGED) --target $(COV_TARGET) \
	  --plan dv/cov/cover_points.txt --known $(COV_KNOWN) | tee $(COV_FIGURES)

coverage: cov-exclusions
	@mkdir -p $(COV_BUILD)
	rm -rf $(COV_DATA) $(COV_RESULTS)
	@status=0; $(MAKE) --no-print-directory -k -j3 --output-sync=target cov-ecc cov-refresh cov-top || status=1; \
	$(MAKE) --no-print-directory cov-report || status=1; \
	if [ $$status -ne 0 ]; then echo "FAIL coverage: a build, a run or a report failed (see above)"; fi; \
	exit $$status
