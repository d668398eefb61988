# Ordering models, checked with rumur outside CI

MODEL_BUILD := build/model
MODEL_RUN := model/run_model.sh

.PHONY: model model-clean

# The pipeline model runs twice: with scrub and fault, and with the merge fill of another
# line's slot in place of the scrub, because both together run past five minutes.
model:
	@failed=0; \
	for config in ordering_msg.m ordering_pipe.m ordering_pipe.m:FILLS=1; do \
	  $(MODEL_RUN) $(MODEL_BUILD) "model/$$config" || failed=$$((failed + 1)); \
	done; \
	grep -v '^#' model/weakened.txt | grep -v '^$$' > $(MODEL_BUILD)/weakened.list; \
	while IFS='@' read -r name file line old new expect; do \
	  $(MODEL_RUN) $(MODEL_BUILD) "model/$$file" "$$name" "$$line" "$$old" "$$new" "$$expect" \
	    || failed=$$((failed + 1)); \
	done < $(MODEL_BUILD)/weakened.list; \
	test $$failed -eq 0 || { echo "FAIL model: $$failed of the runs above failed"; exit 1; }

model-clean:
	rm -rf $(MODEL_BUILD)
