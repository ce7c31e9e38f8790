# ==============================================================================
# formal.mk : bounded and inductive proofs of the control units
# ==============================================================================

FORMAL_BUILD   ?= $(BUILD)/formal
FORMAL_PROOFS  ?= $(filter-out mutants,$(notdir $(patsubst %/,%,$(dir $(wildcard dv/formal/*/*.sby)))))
FORMAL_KNOWN   := dv/formal/known_issues.txt
SBY            ?= sby
YOSYS          ?= yosys
PYTHON         ?= python3
FORMAL_CHECKS  := rf_pins
FORMAL_RTL     := $(wildcard rtl/common/*.sv rtl/tx/*.sv rtl/rx/*.sv rtl/host/*.sv rtl/sts/*.sv rtl/aoa/*.sv)

.PHONY: formal formal-rtl formal-sva

formal: $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_CHECKS)) formal-sva
	@fail=0; \
	$(PYTHON) dv/scripts/known_issues.py formal --build $(FORMAL_BUILD) --list $(FORMAL_KNOWN) \
	  $(FORMAL_PROOFS) $(FORMAL_CHECKS) || fail=1; \
	status=$$(cat $(FORMAL_BUILD)/sva.status 2>/dev/null || echo MISSING); \
	echo "formal sva reruns: $$status"; [ "$$status" = PASS ] || fail=1; \
	exit $$fail

# ------------------------------------------------------------------------------
# The same properties as concurrent SVA, bound into unit tests
# ------------------------------------------------------------------------------
formal-sva:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/sva.status
	@$(PYTHON) dv/scripts/run_tests.py -j $(or $(FORMAL_JOBS),2) --build $(FORMAL_BUILD)/sva \
	  --lists dv/formal/sva/tests.yaml > $(FORMAL_BUILD)/sva.log 2>&1 \
	  && echo PASS > $(FORMAL_BUILD)/sva.status || echo FAIL > $(FORMAL_BUILD)/sva.status
	@tail -n 1 $(FORMAL_BUILD)/sva.log

# ------------------------------------------------------------------------------
# Structural checks of the elaborated top level
# ------------------------------------------------------------------------------
# Each script ends in select assertions, so any miss, parse error or missing
# tool leaves FAIL.
$(addprefix formal-,$(FORMAL_CHECKS)): formal-%: FORCE
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/$*.status
	@echo "formal $*"
	@$(YOSYS) -q -l $(FORMAL_BUILD)/$*.log dv/formal/$*/$*.ys > /dev/null 2>&1 \
	  && echo PASS > $(FORMAL_BUILD)/$*.status || echo FAIL > $(FORMAL_BUILD)/$*.status
	@echo "formal $*: $$(cat $(FORMAL_BUILD)/$*.status)"
	@grep -E 'ERROR|Assertion failed' $(FORMAL_BUILD)/$*.log | head -n 5 || true

# ------------------------------------------------------------------------------
# RTL without its concurrent assertions
# ------------------------------------------------------------------------------
# The prover reads only immediate assertions and single-expression properties,
# so each module's assertion section (from its Assertions title to endmodule)
# is cut from a copy. A cut line holding logic stops the build, unless it is a
# checker's own logic under ifndef SYNTHESIS.
formal-rtl:
	@mkdir -p $(FORMAL_BUILD)/rtl
	@set -e; for f in $(FORMAL_RTL); do \
	  awk -v file=$$f ' \
	    /^[ \t]*\/\/ Assertions[ \t]*$$/ { cut = 1 } \
	    /^endmodule/ { cut = 0; checker = 0 } \
	    cut && /^[ \t]*`ifndef SYNTHESIS/ { checker = 1 } \
	    cut && /^[ \t]*`endif/ { checker = 0 } \
	    cut && !checker && /(^|[^a-z_])(assign|always|always_ff|always_comb|logic)[^a-z_]/ { \
	      print file ": logic in the assertion section: " $$0 > "/dev/stderr"; bad = 1 } \
	    !cut { print } \
	    END { exit bad }' $$f > $(FORMAL_BUILD)/rtl/$$(basename $$f); \
	done

# ------------------------------------------------------------------------------
# One proof
# ------------------------------------------------------------------------------
# A proof that does not finish within its own time-out counts as failed. A
# script with tasks is a proof in parts: every task runs in its own folder,
# FORMAL_TASK_JOBS at a time, and the proof passes only when all of them do.
FORMAL_TASK_JOBS ?= 3

formal-%: formal-rtl FORCE
	@rm -rf $(FORMAL_BUILD)/$* $(FORMAL_BUILD)/$*.part_* $(FORMAL_BUILD)/$*.status
	@echo "formal $*"
	@start=$$(date +%s); \
	  tasks=$$(awk '/^\[tasks\]/ { t = 1; next } /^\[/ { t = 0 } t && NF { print $$1 }' dv/formal/$*/$*.sby); \
	  if [ -n "$$tasks" ]; then \
	    echo "$$tasks" | xargs -P $(FORMAL_TASK_JOBS) -I {} sh -c \
	      'cd dv/formal/$* && $(SBY) -f -d $(abspath $(FORMAL_BUILD))/$*.part_{} $*.sby {} \
	         > $(abspath $(FORMAL_BUILD))/$*.part_{}.log 2>&1; \
	       echo "{}: $$(cut -d" " -f1 $(abspath $(FORMAL_BUILD))/$*.part_{}/status 2>/dev/null || echo ERROR)"' \
	      > $(FORMAL_BUILD)/$*.log 2>&1; \
	    rc=0; status=PASS; \
	    for t in $$tasks; do \
	      s=$$(awk '{ print $$1 }' $(FORMAL_BUILD)/$*.part_$$t/status 2>/dev/null); \
	      cat $(FORMAL_BUILD)/$*.part_$$t.log >> $(FORMAL_BUILD)/$*.log 2>/dev/null; \
	      [ "$$s" = PASS ] || { [ "$$status" != PASS ] || status=$${s:-ERROR}; }; \
	    done; \
	  else \
	    (cd dv/formal/$* && $(SBY) -f -d $(abspath $(FORMAL_BUILD))/$* $*.sby) > $(FORMAL_BUILD)/$*.log 2>&1; \
	    rc=$$?; \
	    status=$$(cat $(FORMAL_BUILD)/$*/status 2>/dev/null | awk '{ print $$1 }'); \
	  fi; \
	  end=$$(date +%s); \
	  [ $$rc -eq 0 ] && [ "$$status" = PASS ] || status=$${status:-ERROR}; \
	  [ $$rc -eq 0 ] || [ "$$status" != PASS ] || status=ERROR; \
	  echo "$$status" > $(FORMAL_BUILD)/$*.status; \
	  echo "formal $*: $$status in $$((end - start)) s"; \
	  if [ -n "$$tasks" ]; then head -n $$(echo "$$tasks" | wc -l) $(FORMAL_BUILD)/$*.log | sed 's/^/  /'; fi; \
	  if [ "$$status" != PASS ]; then grep -E 'Assert failed|summary: (failed|engine|counterexample)' $(FORMAL_BUILD)/$*.log | head -n 20; fi

FORCE:
