# Planted-fault runs, included from the top Makefile. The table lists deliberate
# test bugs, which are placed only in a copy of rtl/ under the build folder.

MUT_BUILD := $(BUILD)/mutants
MUT_TABLE := dv/mutants/mutants.tsv
MUT_SCRIPT := dv/mutants/mutants.py
MUT_SRC := $(MUT_BUILD)/src
MUT_BIN := $(MUT_BUILD)/tb/Voxl_tb
MUT_RTL := $(wildcard rtl/*.sv rtl/chk/*.sv) $(RTL_F) $(CHK_F)

# Unit testbenches on the copy, from the same source lists as their own targets
MUT_PKG := $(MUT_SRC)/rtl/oxl_mutant_pkg.sv
MUT_ECC_BIN := $(MUT_BUILD)/ecc/Voxl_ecc_tb
MUT_ECC_SOURCES := $(MUT_PKG) $(patsubst rtl/%,$(MUT_SRC)/rtl/%,$(ECC_SOURCES))
MUT_REFRESH_BIN := $(MUT_BUILD)/refresh/Voxl_refresh_tb
MUT_REFRESH_SOURCES := $(MUT_PKG) $(patsubst rtl/%,$(MUT_SRC)/rtl/%,$(REFRESH_SOURCES))

.PHONY: mutants mutants-build

# One build of each bench holds every mutant behind +MUTANT, so each run picks its own fault
$(MUT_SRC)/oxl.f: $(MUT_TABLE) $(MUT_SCRIPT) $(MUT_RTL)
	python3 $(MUT_SCRIPT) copy --table $(MUT_TABLE) --out $(MUT_SRC)

$(MUT_BIN): $(MUT_SRC)/oxl.f $(filter dv/%,$(TB_SRC)) $(TB_F)
	mkdir -p $(MUT_BUILD)/tb
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal $(TB_OPT) \
	  --x-initial unique --x-assign unique \
	  -f $(MUT_SRC)/oxl.f -f $(MUT_SRC)/oxl_chk.f -f $(TB_F) --top-module oxl_tb \
	  -Mdir $(MUT_BUILD)/tb/obj -o ../Voxl_tb > $(MUT_BUILD)/tb/build.log 2>&1 \
	  || (tail -40 $(MUT_BUILD)/tb/build.log; exit 1)

$(MUT_ECC_BIN): $(MUT_SRC)/oxl.f $(filter dv/%,$(ECC_SOURCES))
	mkdir -p $(MUT_BUILD)/ecc
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal --top-module oxl_ecc_tb \
	  -Mdir $(MUT_BUILD)/ecc/obj -o ../Voxl_ecc_tb $(MUT_ECC_SOURCES) \
	  > $(MUT_BUILD)/ecc/build.log 2>&1 || (tail -40 $(MUT_BUILD)/ecc/build.log; exit 1)

$(MUT_REFRESH_BIN): $(MUT_SRC)/oxl.f $(filter dv/%,$(REFRESH_SOURCES))
	mkdir -p $(MUT_BUILD)/refresh
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
	  --top-module oxl_refresh_tb -Mdir $(MUT_BUILD)/refresh/obj -o ../Voxl_refresh_tb \
	  $(MUT_REFRESH_SOURCES) > $(MUT_BUILD)/refresh/build.log 2>&1 \
	  || (tail -40 $(MUT_BUILD)/refresh/build.log; exit 1)

mutants-build: $(MUT_BIN) $(MUT_ECC_BIN) $(MUT_REFRESH_BIN)

mutants: mutants-build
	python3 $(MUT_SCRIPT) run --table $(MUT_TABLE) --bin top=$(MUT_BIN) --bin ecc=$(MUT_ECC_BIN) \
	  --bin refresh=$(MUT_REFRESH_BIN) --logs $(MUT_BUILD)/logs --jobs $(JOBS)

# Equivalence of m63 (m07 of the first draw) across reset: abc pdr on a miter
# of the refresh unit and its m63 copy, and a bounded run of the same miter
# with an unmutated copy, to show that the harness gives no counterexample of
# its own. The verdict must agree with the table, so PASS for equivalent and a
# counterexample otherwise. An unknown, an error or a time-out fails. The copy
# keeps its first-draw name oxl_refresh_m07, which the miter instantiates.
MUT_EQUIV := $(abspath $(MUT_BUILD))/equiv
MUT_EQUIV_TIMEOUT ?= 1800
MUT_EQUIV_RTL := oxl_pkg oxl_refresh_pkg oxl_maint_if oxl_issue_if oxl_cfg_if oxl_ram_1r1w \
  oxl_refresh_drfm oxl_refresh_frt oxl_refresh_raa oxl_refresh_sampler oxl_refresh

.PHONY: mutants-equiv

mutants-equiv:
	@expect=$$(awk -F'\t' '$$1 == "m63" {print $$14}' $(MUT_TABLE)); \
	failed=0; \
	for copy in self m07; do \
	  dir=$(MUT_EQUIV)/$$copy; rm -rf $$dir; mkdir -p $$dir/src; \
	  for name in $(MUT_EQUIV_RTL); do cp rtl/$$name.sv $$dir/src/; done; \
	  cp dv/mutants/equiv/oxl_refresh_miter.sv $$dir/src/; \
	  cp dv/mutants/equiv/refresh_m07.sby $$dir/; \
	  flag=; [ $$copy = self ] && flag=--unchanged; \
	  python3 $(MUT_SCRIPT) single --table $(MUT_TABLE) --mutant m63 --module oxl_refresh_m07 \
	    --out $$dir/src/oxl_refresh_m07.sv $$flag || exit 1; \
	  start=$$(date +%s); \
	  task=prove; [ $$copy = self ] && task=bmc; \
	  ( cd $$dir && TMPDIR=/tmp timeout $(MUT_EQUIV_TIMEOUT) sby -f -d run refresh_m07.sby $$task \
	    > run.log 2>&1 ); \
	  secs=$$(( $$(date +%s) - start )); \
	  verdict=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $$dir/run.log); \
	  want=PASS; [ $$copy = m07 ] && [ "$$expect" != equivalent ] && want=FAIL; \
	  if [ "$$verdict" = "$$want" ]; then \
	    echo "pass mutants-equiv $$copy $$task: $$verdict as expected, $${secs}s"; \
	  else \
	    echo "FAIL mutants-equiv $$copy $$task: $${verdict:-no verdict}, $$want expected, $${secs}s (log $$dir/run.log)"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	test $$failed -eq 0
