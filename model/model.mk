# Ordering models, checked with rumur outside CI

MODEL_BUILD := build/model
MODEL_RUN := model/run_model.sh

.PHONY: model model-clean

model:
	$(MODEL_RUN) $(MODEL_BUILD) model/ordering_msg.m
	$(MODEL_RUN) $(MODEL_BUILD) model/ordering_pipe.m
	@failed=0; \
	grep -v '^#' model/weakened.txt | grep -v '^$$' > $(MODEL_BUILD)/weakened.list; \
	while IFS='@' read -r name file line old new expect; do \
	  $(MODEL_RUN) $(MODEL_BUILD) "model/$$file" "$$name" "$$line" "$$old" "$$new" "$$expect" \
	    || failed=$$((failed + 1)); \
	done < $(MODEL_BUILD)/weakened.list; \
	test $$failed -eq 0 || { echo "FAIL model: $$failed weakened copies not caught"; exit 1; }

model-clean:
	rm -rf $(MODEL_BUILD)
