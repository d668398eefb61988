# Refresh and hammer unit testbench and the DRAM model's own test, included from the top Makefile.
# The testbench mixes int arithmetic with field widths, so its width warnings are off.

REFRESH_BUILD := $(BUILD)/hammer
REFRESH_BIN := $(REFRESH_BUILD)/obj/Voxl_refresh_tb
REFRESH_RTL := $(filter rtl/oxl_pkg.sv rtl/oxl_refresh%.sv rtl/oxl_issue_if.sv rtl/oxl_maint_if.sv \
	rtl/oxl_cfg_if.sv rtl/oxl_ram_1r1w.sv,$(shell cat $(RTL_F)))
REFRESH_CHK := $(filter rtl/chk/oxl_refresh% rtl/chk/oxl_ram_1r1w_chk.sv,$(shell cat $(CHK_F)))
REFRESH_SOURCES := $(REFRESH_RTL) $(REFRESH_CHK) dv/refresh/oxl_refresh_tb.sv
REFRESH_TESTS := refresh refresh_same_bank hammer hammer_same_bank hammer_saturated raa guard_reset \
	guard_power_up guard_mode_change sampler refresh_behind_drfm rfm_behind_refresh drfm_yield drfm_reset_cold refresh_same_bank_block refresh_same_bank_limit_one \
	refresh_recovery_same_bank postpone_lowered ref_enable_drain ref_enable_drain_same_bank ref_enable_timer \
	ref_enable_take ref_enable_take_owed ref_enable_take_owed_same_bank mode_take_early_close ref_enable_commit ref_enable_commit_same_bank ref_enable_commit_urgent \
	ref_enable_commit_urgent_same_bank ref_enable_due_at_clear ref_enable_due_at_clear_same_bank
REFRESH_SEED ?= 1

# Known issues: tests that fail and stay in the list without failing the run
REFRESH_KNOWN :=

# The DRAM-and-PHY model's own test, run with the unit tests
MODEL_TEST_BIN := $(REFRESH_BUILD)/model/Voxl_dram_model_tb
MODEL_TEST_SOURCES := rtl/oxl_pkg.sv dv/model/oxl_dram_model.sv dv/model/tests/oxl_dram_model_tb.sv

.PHONY: refresh-test refresh-scripts model-test refresh-proof

# Proof that no DRFM post finds its bank's pending register set, so no post is merged
REFRESH_PROOF_DIR := $(abspath $(REFRESH_BUILD))/merge_proof

refresh-proof:
	@mkdir -p $(REFRESH_BUILD)
	@( cd dv/refresh && TMPDIR=/tmp timeout 600 sby -f -d $(REFRESH_PROOF_DIR) refresh_merge.sby \
	  > $(REFRESH_PROOF_DIR).log 2>&1 ); rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $(REFRESH_PROOF_DIR).log; then \
	  echo "pass refresh merge proof"; \
	else echo "FAIL refresh merge proof rc=$$rc (log $(REFRESH_PROOF_DIR).log)"; exit 1; fi

$(MODEL_TEST_BIN): $(MODEL_TEST_SOURCES)
	@mkdir -p $(REFRESH_BUILD)/model
	verilator --binary --timing -j 2 -Wno-fatal --top-module oxl_dram_model_tb \
	  -Mdir $(REFRESH_BUILD)/model -o Voxl_dram_model_tb $(MODEL_TEST_SOURCES) \
	  > $(REFRESH_BUILD)/model/build.log 2>&1 || { tail -40 $(REFRESH_BUILD)/model/build.log; exit 1; }

model-test: $(MODEL_TEST_BIN)
	@mkdir -p $(REFRESH_BUILD)/logs $(dir $(RESULTS))
	@log=$(REFRESH_BUILD)/logs/dram_model.log; $(MODEL_TEST_BIN) > $$log 2>&1; code=$$?; \
	grep -E "^(FAIL|PASS)" $$log; \
	if [ $$code -eq 0 ] && grep -q "^PASS oxl_dram_model_tb" $$log && ! grep -q "^FAIL" $$log; then \
	  echo "pass dram_model_selftest" >> $(RESULTS); \
	else echo "fail dram_model_selftest" >> $(RESULTS); exit 1; fi

$(REFRESH_BIN): $(REFRESH_SOURCES)
	@mkdir -p $(REFRESH_BUILD)
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --top-module oxl_refresh_tb \
	  -Mdir $(REFRESH_BUILD)/obj -o Voxl_refresh_tb $(REFRESH_SOURCES) \
	  > $(REFRESH_BUILD)/build.log 2>&1 || { tail -40 $(REFRESH_BUILD)/build.log; exit 1; }

refresh-scripts:
	python3 scripts/check_lfsr.py

# A test passes only with exit status 0, its own PASS line and no FAIL line.
# Each outcome is also added to the results file that make test summarizes,
# and a listed known issue that fails is recorded as known.
refresh-test: $(REFRESH_BIN) $(MODEL_TEST_BIN)
	@mkdir -p $(REFRESH_BUILD)/logs $(dir $(RESULTS))
	@status=0; \
	$(MAKE) --no-print-directory model-test || status=1; \
	if $(MAKE) --no-print-directory refresh-proof; then echo "pass refresh_merge_proof" >> $(RESULTS); \
	else echo "fail refresh_merge_proof" >> $(RESULTS); status=1; fi; \
	if python3 scripts/check_lfsr.py; then echo "pass refresh_check_lfsr" >> $(RESULTS); \
	else echo "fail refresh_check_lfsr" >> $(RESULTS); status=1; fi; \
	for t in $(REFRESH_TESTS); do \
	  log=$(REFRESH_BUILD)/logs/$$t.log; \
	  $(REFRESH_BIN) +TEST=$$t +SEED=$(REFRESH_SEED) > $$log 2>&1; code=$$?; \
	  grep -E "^(RESULT|ERROR)" $$log; \
	  if [ $$code -eq 0 ] && grep -q "^PASS $$t" $$log && ! grep -q "^FAIL" $$log \
	     && ! grep -q "%Error" $$log; then \
	    grep "^PASS $$t" $$log; echo "pass refresh_$$t" >> $(RESULTS); \
	  elif echo " $(REFRESH_KNOWN) " | grep -q " $$t "; then \
	    echo "KNOWN $$t fails as listed (log $$log)"; echo "known refresh_$$t" >> $(RESULTS); \
	  else \
	    echo "FAIL $$t (exit $$code, log $$log)"; echo "fail refresh_$$t" >> $(RESULTS); status=1; \
	  fi; \
	done; exit $$status
