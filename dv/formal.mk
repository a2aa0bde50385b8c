# the longest jobs first, so that two cores finish together
FORMAL_JOBS := tag port_bound tag_cover port wb wb_bound port_cover wb_cover mshr mshr_cover
FORMAL_OUT := $(BUILD)/formal
FORMAL_PARALLEL ?= 2

FORMAL_KNOWN :=

.PHONY: formal

# each proof writes its verdict into its own folder, and the report reads them all
formal:
	@rm -rf $(FORMAL_OUT) && mkdir -p $(FORMAL_OUT)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_PARALLEL) $(addprefix $(FORMAL_OUT)/,$(addsuffix .done,$(FORMAL_JOBS))) || true
	@FORMAL_KNOWN='$(FORMAL_KNOWN)' dv/formal/report.sh $(FORMAL_OUT)

$(FORMAL_OUT)/%.done: dv/formal/%.sby
	@start=$$(date +%s); \
	(cd dv/formal && sby -f -d $(abspath $(FORMAL_OUT))/$* $*.sby) > $(FORMAL_OUT)/$*.log 2>&1; \
	echo "$* $$(( $$(date +%s) - start )) s" > $@; cat $@
