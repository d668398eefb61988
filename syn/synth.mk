# Synthesis and slow-corner timing on ASAP7, included by the top Makefile

SYN_DIR := $(abspath $(BUILD)/syn)
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_REPORTS := $(SYN_DIR)/reports/asap7/oxl_top/base
SYN_TIMING := $(SYN_DIR)/timing
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_DIR) NUM_CORES=2

SYN_UNITS := oxl_host oxl_map oxl_sched oxl_timing oxl_refresh oxl_ecc oxl_scrub oxl_regs
SYN_UNIT_DIR := $(abspath $(BUILD)/syn_units)
SYN_UNIT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_UNIT_DIR)/$* OXL_TOP=$* NUM_CORES=1

.PHONY: synth synth-units syn-sources lib-arcs $(addprefix synth-unit-,$(SYN_UNITS))

# Every run starts clean, so a stale report can never stand in for a new one.
synth: syn-sources
	rm -rf $(SYN_DIR)/logs $(SYN_DIR)/objects $(SYN_DIR)/reports $(SYN_DIR)/results $(SYN_TIMING)
	mkdir -p $(SYN_TIMING)
	$(SYN_FLOW) synth
	OXL_TIMING_DIR=$(SYN_TIMING) $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=oxl_sta
	set -o pipefail; python3 scripts/syn_report.py --design oxl_top \
	  --stat $(SYN_REPORTS)/synth_stat.txt --timing $(SYN_TIMING) | tee $(SYN_DIR)/summary.txt

# Each unit is its own top, from the same config and SDC. A unit whose flow
# fails leaves its log and no timing folder, and the report then fails on the
# missing sections. Two units can run at once with make -j2.
synth-units: $(addprefix synth-unit-,$(SYN_UNITS))
	set -o pipefail; python3 scripts/syn_report.py --units $(SYN_UNIT_DIR) $(SYN_UNITS) \
	  | tee $(SYN_UNIT_DIR)/summary.txt

$(addprefix synth-unit-,$(SYN_UNITS)): synth-unit-%: syn-sources
	rm -rf $(SYN_UNIT_DIR)/$*
	mkdir -p $(SYN_UNIT_DIR)/$*/timing
	echo "$(or $(strip $(OXL_PARAMS)),full size)" > $(SYN_UNIT_DIR)/$*/size.txt
	$(SYN_UNIT_FLOW) synth > $(SYN_UNIT_DIR)/$*/flow.log 2>&1 \
	  && OXL_TIMING_DIR=$(SYN_UNIT_DIR)/$*/timing $(SYN_UNIT_FLOW) run \
	    RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=oxl_sta >> $(SYN_UNIT_DIR)/$*/flow.log 2>&1 \
	  || { rm -rf $(SYN_UNIT_DIR)/$*/timing; echo "synth-units: flow failed for $*, see $(SYN_UNIT_DIR)/$*/flow.log"; }

syn-sources:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "synth: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@for file in $$(cat $(RTL_F)); do \
	  case $$file in \
	    *.sv|*.v) test -f $$file || { echo "synth: $$file of $(RTL_F) is missing"; exit 1; } ;; \
	    +incdir+*) test -d $${file#+incdir+} || { echo "synth: $$file of $(RTL_F) is missing"; exit 1; } ;; \
	    *) echo "synth: $(RTL_F) entry '$$file' is not a source file"; exit 1 ;; \
	  esac; \
	done

# Timing arcs of the WC and BC libraries, compared cell by cell, with the
# warnings that OpenSTA gives while it reads them. The run target hides the
# exit code of OpenSTA, so a run without its end line fails.
LIB_ARCS_DIR := $(SYN_DIR)/lib_arcs
lib-arcs: syn-sources
	rm -rf $(LIB_ARCS_DIR)
	mkdir -p $(LIB_ARCS_DIR)
	OXL_LIB_ARCS=$(LIB_ARCS_DIR)/arcs.txt $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/lib_arcs.tcl \
	  RUN_LOG_NAME_STEM=oxl_lib_arcs > $(LIB_ARCS_DIR)/read.log 2>&1
	@tail -1 $(LIB_ARCS_DIR)/arcs.txt 2>/dev/null | grep -qx end \
	  || { tail -20 $(LIB_ARCS_DIR)/read.log; echo "lib-arcs: the arc comparison did not finish"; exit 1; }
	@grep -h "STA-1111" $(LIB_ARCS_DIR)/read.log | sort -u
	@cat $(LIB_ARCS_DIR)/arcs.txt
