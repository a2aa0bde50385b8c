TESTS += refmodel_unit

MODEL_DIR := dv/model
MURPHI_BUILD := build/model/murphi
MURPHI_MODELS := hl_miss hl_pipe hl_miss_demand hl_pipe_demand
MURPHI_TIME_LIMIT := 300

# four demand requests and no prefetch, so the prefetch covers are removed
MURPHI_DEMAND_SIZE := -e 's/^  NUM_REQS: [0-9]*;/  NUM_REQS: 4;/' \
  -e 's/^  NUM_PREFETCHES: [0-9]*;/  NUM_PREFETCHES: 0;/' \
  -e '/^ *cover "prefetch /d'

.PHONY: test-refmodel_unit model

test-refmodel_unit:
	python3 -m unittest discover -s $(MODEL_DIR) -p 'test_*.py'

model: $(addprefix model-,$(MURPHI_MODELS))

$(MURPHI_BUILD)/%.m: $(MODEL_DIR)/murphi/%.m
	@mkdir -p $(MURPHI_BUILD)
	cp $< $@

$(MURPHI_BUILD)/%_demand.m: $(MODEL_DIR)/murphi/%.m
	@mkdir -p $(MURPHI_BUILD)
	sed $(MURPHI_DEMAND_SIZE) $< > $@
	@grep -q '^  NUM_REQS: 4;' $@ && grep -q '^  NUM_PREFETCHES: 0;' $@ \
	  || { rm -f $@; echo "model $* has no NUM_REQS or NUM_PREFETCHES constant to resize"; exit 1; }

model-%: $(MURPHI_BUILD)/%.m
	rumur --threads 2 --output $(MURPHI_BUILD)/$*.c $<
	cc -O2 -mcx16 -o $(MURPHI_BUILD)/$* $(MURPHI_BUILD)/$*.c -lpthread
	timeout $(MURPHI_TIME_LIMIT) $(MURPHI_BUILD)/$* > $(MURPHI_BUILD)/$*.out 2>&1 \
	  || { tail -60 $(MURPHI_BUILD)/$*.out; echo "model $* failed or ran past $(MURPHI_TIME_LIMIT) s"; exit 1; }
	@grep -q "No error found" $(MURPHI_BUILD)/$*.out \
	  || { tail -60 $(MURPHI_BUILD)/$*.out; echo "model $* reported no result"; exit 1; }
	@grep -A2 "State Space Explored" $(MURPHI_BUILD)/$*.out
