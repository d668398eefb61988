# Ordering models, checked with rumur outside CI

SHELL := /bin/bash
MODEL_BUILD := build/model
MODEL_RUN := model/run_model.sh
MODEL_JOBS ?= 2
# Address-space cap of one checker, in MiB
MODEL_MEM_MB ?= 3600
export MODEL_MEM_MB

# The whole pipeline model runs past five minutes, so each configuration leaves something out.
# With one read tag it runs without the DRAM fault or without the scrub (both also without the
# other requester's read), or with the merge fills of another line's slot in place of the two.
# With two read tags it also runs without the two-line burst and the other requester's read,
# once with the other line's fills and once with neither them, the fault nor the scrub.
MODEL_CONFIGS := ordering_msg.m ordering_pipe.m:FAULTS=0,OTHERS=0 ordering_pipe.m:SCRUBS=0,OTHERS=0 \
  ordering_pipe.m:FILLS=1 ordering_pipe.m:TAGS=2,FILLS=1,LONG_BURSTS=0,OTHERS=0 \
  ordering_pipe.m:TAGS=2,SCRUBS=0,FAULTS=0,LONG_BURSTS=0,OTHERS=0
MODEL_CONFIG_IDS := $(shell seq 1 $(words $(MODEL_CONFIGS)))
MODEL_WEAKENED := $(shell sed -n 's/^\([a-z0-9_]*\)@.*/\1/p' model/weakened.txt)
MODEL_VERDICTS := $(MODEL_CONFIG_IDS:%=config-%) $(MODEL_WEAKENED:%=weakened-%)

.PHONY: model model-clean

# Each run leaves one verdict file, so the runs can go side by side. A run
# without a verdict file, or whose file has no PASS line, counts as failed.
model:
	@rm -rf $(MODEL_BUILD)/verdict
	@mkdir -p $(MODEL_BUILD)/verdict
	@$(MAKE) --no-print-directory -f model/model.mk -k -j$(MODEL_JOBS) \
	  $(MODEL_VERDICTS:%=$(MODEL_BUILD)/verdict/%) || true
	@failed=0; \
	for verdict in $(MODEL_VERDICTS); do \
	  grep -q '^PASS ' $(MODEL_BUILD)/verdict/$$verdict 2>/dev/null || failed=$$((failed + 1)); \
	done; \
	test $$failed -eq 0 || { echo "FAIL model: $$failed of $(words $(MODEL_VERDICTS)) runs failed"; exit 1; }; \
	echo "PASS model: $(words $(MODEL_VERDICTS)) runs"

$(MODEL_BUILD)/verdict/config-%:
	@$(MODEL_RUN) $(MODEL_BUILD) "model/$(word $*,$(MODEL_CONFIGS))" > $@.log 2>&1; \
	status=$$?; cat $@.log; test $$status -eq 0 && mv $@.log $@

$(MODEL_BUILD)/verdict/weakened-%:
	@IFS='@' read -r name file line old new expect < <(grep "^$*@" model/weakened.txt); \
	$(MODEL_RUN) $(MODEL_BUILD) "model/$$file" "$$name" "$$line" "$$old" "$$new" "$$expect" \
	  > $@.log 2>&1; \
	status=$$?; cat $@.log; test $$status -eq 0 && mv $@.log $@

model-clean:
	rm -rf $(MODEL_BUILD)
