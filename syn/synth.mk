# Synthesis and slow-corner timing on ASAP7, included by the top Makefile

SYN_DIR := $(abspath $(BUILD)/syn)
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_REPORTS := $(SYN_DIR)/reports/asap7/oxl_top/base
SYN_TIMING := $(SYN_DIR)/timing
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_DIR) NUM_CORES=2

# Every run starts clean, so a stale report can never stand in for a new one.
synth:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "synth: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@for file in $$(cat $(RTL_F)); do \
	  case $$file in \
	    *.sv|*.v) test -f $$file || { echo "synth: $$file of $(RTL_F) is missing"; exit 1; } ;; \
	    +incdir+*) test -d $${file#+incdir+} || { echo "synth: $$file of $(RTL_F) is missing"; exit 1; } ;; \
	    *) echo "synth: $(RTL_F) entry '$$file' is not a source file"; exit 1 ;; \
	  esac; \
	done
	rm -rf $(SYN_DIR)/logs $(SYN_DIR)/objects $(SYN_DIR)/reports $(SYN_DIR)/results $(SYN_TIMING)
	mkdir -p $(SYN_TIMING)
	$(SYN_FLOW) synth
	OXL_TIMING_DIR=$(SYN_TIMING) $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=oxl_sta
	set -o pipefail; python3 scripts/syn_report.py --stat $(SYN_REPORTS)/synth_stat.txt \
	  --timing $(SYN_TIMING) | tee $(SYN_DIR)/summary.txt
