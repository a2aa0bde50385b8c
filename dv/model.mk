TESTS += refmodel_unit

MODEL_DIR := dv/model
MURPHI_BUILD := build/model/murphi
MURPHI_MODELS := hl_miss hl_pipe
MURPHI_TIME_LIMIT := 300

.PHONY: test-refmodel_unit model

test-refmodel_unit:
	python3 -m unittest discover -s $(MODEL_DIR) -p 'test_*.py'

model: $(addprefix model-,$(MURPHI_MODELS))

model-%: $(MODEL_DIR)/murphi/%.m
	@mkdir -p $(MURPHI_BUILD)
	rumur --threads 2 --output $(MURPHI_BUILD)/$*.c $<
	cc -O2 -mcx16 -o $(MURPHI_BUILD)/$* $(MURPHI_BUILD)/$*.c -lpthread
	timeout $(MURPHI_TIME_LIMIT) $(MURPHI_BUILD)/$* > $(MURPHI_BUILD)/$*.out 2>&1 \
	  || { tail -60 $(MURPHI_BUILD)/$*.out; echo "model $* failed or ran past $(MURPHI_TIME_LIMIT) s"; exit 1; }
	@grep -q "No error found" $(MURPHI_BUILD)/$*.out \
	  || { tail -60 $(MURPHI_BUILD)/$*.out; echo "model $* reported no result"; exit 1; }
	@grep -A2 "State Space Explored" $(MURPHI_BUILD)/$*.out
