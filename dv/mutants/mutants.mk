# Planted-fault runs, included from the top Makefile. The table lists deliberate
# test bugs, which are placed only in a copy of rtl/ under the build folder.

MUT_BUILD := $(BUILD)/mutants
MUT_TABLE := dv/mutants/mutants.tsv
MUT_SCRIPT := dv/mutants/mutants.py
MUT_SRC := $(MUT_BUILD)/src
MUT_BIN := $(MUT_BUILD)/tb/Voxl_tb
MUT_RTL := $(wildcard rtl/*.sv rtl/chk/*.sv) $(RTL_F) $(CHK_F)

.PHONY: mutants

# One build holds every mutant behind +MUTANT, so each run picks its own fault
$(MUT_SRC)/oxl.f: $(MUT_TABLE) $(MUT_SCRIPT) $(MUT_RTL)
	python3 $(MUT_SCRIPT) copy --table $(MUT_TABLE) --out $(MUT_SRC)

$(MUT_BIN): $(MUT_SRC)/oxl.f $(filter dv/%,$(TB_SRC)) $(TB_F)
	mkdir -p $(MUT_BUILD)/tb
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal \
	  --x-initial unique --x-assign unique \
	  -f $(MUT_SRC)/oxl.f -f $(MUT_SRC)/oxl_chk.f -f $(TB_F) --top-module oxl_tb \
	  -Mdir $(MUT_BUILD)/tb/obj -o ../Voxl_tb > $(MUT_BUILD)/tb/build.log 2>&1 \
	  || (tail -40 $(MUT_BUILD)/tb/build.log; exit 1)

mutants: $(MUT_BIN)
	python3 $(MUT_SCRIPT) run --table $(MUT_TABLE) --bin $(MUT_BIN) \
	  --logs $(MUT_BUILD)/logs --jobs $(JOBS)
