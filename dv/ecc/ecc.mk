# ECC unit testbench, included from the top Makefile

ECC_BUILD := $(BUILD)/ecc
ECC_BIN := $(ECC_BUILD)/obj/Voxl_ecc_tb
ECC_SOURCES := rtl/oxl_pkg.sv rtl/oxl_gf_pkg.sv rtl/oxl_ecc_pkg.sv rtl/oxl_ecc_if.sv \
	rtl/oxl_cfg_if.sv rtl/oxl_ecc_enc.sv rtl/oxl_ecc_lane.sv rtl/oxl_ecc_check.sv \
	rtl/oxl_ecc_dec.sv rtl/oxl_ecc.sv rtl/chk/oxl_ecc_chk.sv dv/ecc/oxl_ecc_tb.sv
ECC_VECTORS := dv/tests/cases/ecc_vectors.hex
ECC_KNOWN := dv/tests/known_issues.txt
ECC_TESTS := ecc_encode_vectors ecc_encode_random ecc_decode_vectors ecc_mark_in_flight \
	ecc_device_sweep ecc_two_symbols ecc_mark_plus_one ecc_mark_second_dead ecc_mark_alias \
	ecc_lost_lines ecc_order_mix ecc_reset_in_flight ecc_msequence
ECC_TARGET_TESTS := ecc_target4_unmarked ecc_target4_marked
ECC_SEED ?= 1
# result lines ("pass name", "fail name", "known name") are appended here when set
ECC_RESULTS ?= $(RESULTS)

# A test passes only with exit status 0 and its own PASS line. A failing test
# whose test, seed and failure are listed in the known-issues file is reported
# as known. A listed test that passes fails the run, so that its entry is taken
# off the list.
define ecc_run
	@mkdir -p $(ECC_BUILD)/logs
	@status=0; for t in $(1); do \
	  log=$(ECC_BUILD)/logs/$$t.log; \
	  $(ECC_BIN) +TEST=$$t +SEED=$(ECC_SEED) +VECTORS=$(ECC_VECTORS) > $$log 2>&1; \
	  code=$$?; grep -E "^(TARGET|  )" $$log; \
	  if [ $$code -eq 0 ] && grep -q "^PASS $$t" $$log; then passed=1; else passed=0; fi; \
	  result=$$(python3 scripts/known_issues.py --known $(ECC_KNOWN) --test $$t --seed $(ECC_SEED) \
	    --log $$log --code $$code --passed $$passed) || result=fail; \
	  case $$result in \
	    pass) grep "^PASS $$t" $$log ;; \
	    known) echo "KNOWN $$t (fails as listed, exit $$code, log $$log)" ;; \
	    listed-pass) echo "LISTED-PASS $$t (listed known issue that passed, log $$log)"; status=1 ;; \
	    *) echo "FAIL $$t (exit $$code, log $$log)"; result=fail; status=1 ;; \
	  esac; \
	  if [ -n "$(ECC_RESULTS)" ]; then echo "$$result $$t" >> "$(ECC_RESULTS)"; fi; \
	done; exit $$status
endef


.PHONY: ecc-test ecc-unit ecc-target4 ecc-vectors ecc-scripts ecc-build

$(ECC_BIN): $(ECC_SOURCES)
	@mkdir -p $(ECC_BUILD)
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal --top-module oxl_ecc_tb \
	  -Mdir $(ECC_BUILD)/obj -o Voxl_ecc_tb $(ECC_SOURCES) > $(ECC_BUILD)/build.log 2>&1 \
	  || { tail -40 $(ECC_BUILD)/build.log; exit 1; }

# A build failure is recorded as a failed test.
ecc-build:
	@$(MAKE) --no-print-directory $(ECC_BIN) \
	  || { if [ -n "$(ECC_RESULTS)" ]; then echo "fail ecc_build" >> "$(ECC_RESULTS)"; fi; exit 1; }

# The committed tables and vectors must match what their generators write now.
ecc-scripts:
	@mkdir -p $(ECC_BUILD); status=0; \
	check() { name=$$1; shift; \
	  if "$$@"; then result=pass; else result=fail; status=1; echo "FAIL $$name"; fi; \
	  if [ -n "$(ECC_RESULTS)" ]; then echo "$$result $$name" >> "$(ECC_RESULTS)"; fi; }; \
	check check_primitive python3 scripts/check_primitive.py rtl/oxl_gf_pkg.sv; \
	check check_msequence python3 scripts/check_msequence.py; \
	check ecc_tables_current sh -c "python3 scripts/gen_gf_tables.py --out $(ECC_BUILD)/oxl_gf_pkg.sv \
	  && cmp $(ECC_BUILD)/oxl_gf_pkg.sv rtl/oxl_gf_pkg.sv && echo 'PASS ecc_tables_current'"; \
	check ecc_vectors_current sh -c "python3 scripts/gen_ecc_vectors.py --out $(ECC_BUILD)/ecc_vectors.hex \
	  && cmp $(ECC_BUILD)/ecc_vectors.hex $(ECC_VECTORS) && echo 'PASS ecc_vectors_current'"; \
	exit $$status

ecc-test: ecc-build
	@status=0; $(MAKE) --no-print-directory ecc-scripts || status=1; \
	$(MAKE) --no-print-directory ecc-unit || status=1; exit $$status

ecc-unit:
	$(call ecc_run,$(ECC_TESTS))

ecc-target4: ecc-build
	$(call ecc_run,$(ECC_TARGET_TESTS))

# Regenerates the committed tables and vectors; needs galois and reedsolo.
ecc-vectors:
	python3 scripts/gen_gf_tables.py --out rtl/oxl_gf_pkg.sv
	python3 scripts/gen_ecc_vectors.py --out $(ECC_VECTORS)
