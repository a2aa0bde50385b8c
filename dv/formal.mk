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

# the tag proof past the depth of make formal, and its induction, both outside CI
FORMAL_DEEP_JOBS := tag_deep tag_deep_cover
FORMAL_DEEP_OUT := $(BUILD)/formal-deep
FORMAL_INDUCT_JOBS := tag_induct tag_induct_bmc
FORMAL_INDUCT_OUT := $(BUILD)/formal-induct

.PHONY: formal-deep formal-induct

# jobs, folder: a job passes only on its own PASS line, so a time-out or a missing log fails
# the target, and a failing job sets status in the calling shell
formal_verdicts = for job in $(1); do \
	  verdict=$$(grep -o 'DONE ([A-Z]*' $(2)/$$job/logfile.txt 2>/dev/null | tail -1 | cut -c7-); \
	  depth=$$(sed -n 's/^depth *//p' dv/formal/$$job.sby); \
	  echo "$$job $${verdict:-missing} at depth $$depth"; \
	  [ "$$verdict" = PASS ] || status=1; \
	done

formal-deep:
	@rm -rf $(FORMAL_DEEP_OUT) && mkdir -p $(FORMAL_DEEP_OUT)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_PARALLEL) $(addprefix $(FORMAL_DEEP_OUT)/,$(addsuffix .done,$(FORMAL_DEEP_JOBS))) || true
	@status=0; \
	$(call formal_verdicts,$(FORMAL_DEEP_JOBS),$(FORMAL_DEEP_OUT)); \
	for name in $$(sed -n 's/^ *\([cd]_[a-z0-9_]*\) *: *cover.*/\1/p' dv/formal/hl_tag_prove.sv); do \
	  step=$$(sed -n "s/.*Reached cover statement in step \([0-9]*\) at [a-z_]*: $$name$$/\1/p" \
	    $(FORMAL_DEEP_OUT)/tag_deep_cover/logfile.txt 2>/dev/null | head -1); \
	  if [ -n "$$step" ]; then echo "$$name reached in step $$step"; \
	  else echo "$$name unreached"; status=1; fi; \
	done; \
	exit $$status

# the invariants of the induction bounded from reset, and the induction itself
formal-induct:
	@rm -rf $(FORMAL_INDUCT_OUT) && mkdir -p $(FORMAL_INDUCT_OUT)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_PARALLEL) $(addprefix $(FORMAL_INDUCT_OUT)/,$(addsuffix .done,$(FORMAL_INDUCT_JOBS))) || true
	@status=0; \
	$(call formal_verdicts,$(FORMAL_INDUCT_JOBS),$(FORMAL_INDUCT_OUT)); \
	exit $$status

define formal_job
@start=$$(date +%s); \
(cd dv/formal && sby -f -d $(abspath $(@D))/$* $*.sby) > $(@D)/$*.log 2>&1; \
echo "$* $$(( $$(date +%s) - start )) s" > $@; cat $@
endef

$(FORMAL_DEEP_OUT)/%.done: dv/formal/%.sby
	$(formal_job)

$(FORMAL_INDUCT_OUT)/%.done: dv/formal/%.sby
	$(formal_job)
