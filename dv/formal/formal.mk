# Every dv/formal/*.sby runs in $(BUILD)/formal, each of its tasks in its own directory, and up to
# $(FORMAL_JOBS) .sby files run at once. A proof passes only when sby writes PASS into its status
# file, so a missing tool, an error, a time-out or an undecided proof fails the target. A proof or
# task listed in $(KNOWN_ISSUES) as formal.<proof> or formal.<proof>.<task> is reported as a known
# failure when it ends in a counterexample.
FORMAL_PROOFS := $(sort $(wildcard dv/formal/*.sby))
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla
FORMAL_JOBS ?= 3

.PHONY: formal

formal:
	@mkdir -p $(BUILD)/formal $(BUILD)/status
	@rm -f $(BUILD)/status/formal
	@status=passed; \
	for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "formal: FAILED ($$tool not found)"; status=failed; }; \
	done; \
	if [ $$status = passed ]; then \
	  for proof in $(FORMAL_PROOFS); do \
	    rm -f $(abspath $(BUILD))/formal/$$(basename $$proof .sby).seconds; \
	  done; \
	  printf '%s\n' $(notdir $(basename $(FORMAL_PROOFS))) | \
	    xargs -P $(FORMAL_JOBS) -I NAME sh -c ' \
	      prefix=$(abspath $(BUILD))/formal/NAME; start=$$(date +%s); \
	      ( cd dv/formal && TMPDIR=/tmp sby -f NAME.sby --prefix $$prefix ) > $$prefix.log 2>&1; \
	      echo $$(( $$(date +%s) - start )) > $$prefix.seconds' || true; \
	  for proof in $(FORMAL_PROOFS); do \
	    name=$$(basename $$proof .sby); \
	    prefix=$(abspath $(BUILD))/formal/$$name; \
	    tasks=$$(awk '/^\[/ { inside = ($$0 == "[tasks]"); next } inside && NF { print $$1 }' $$proof); \
	    mode=$$(awk '$$1 == "mode" { print $$2 }' $$proof); \
	    depth=$$(awk '$$1 == "depth" { print $$2 }' $$proof); \
	    engine=$$(awk '/^\[engines\]/ { getline; print; exit }' $$proof); \
	    case "$$mode $$engine" in \
	      bmc*) bound="bmc, depth $$depth";; \
	      "prove smtbmc"*) bound="prove, k-induction depth $$depth";; \
	      *) bound="prove, $$engine";; \
	    esac; \
	    seconds=$$(cat $$prefix.seconds 2> /dev/null || echo "?"); \
	    for task in $${tasks:-.}; do \
	      if [ $$task = . ]; then dir=$$prefix; label=$$name; else dir=$${prefix}_$$task; label="$$name $$task"; fi; \
	      result=$$(cut -d' ' -f1 $$dir/status 2> /dev/null || echo "did not run"); \
	      if [ $$task = . ]; then key=formal.$$name; else key=formal.$$name.$$task; fi; \
	      if [ "$$result" = PASS ]; then \
	        echo "formal $$label: passed ($$bound, $$seconds s)"; \
	      elif [ "$$result" = FAIL ] && grep -q "^$$key[[:space:]]" $(KNOWN_ISSUES) 2> /dev/null; then \
	        echo "formal $$label: known failure ($$bound, $$result, see $$prefix.log)"; \
	      else \
	        echo "formal $$label: FAILED ($$bound, $$result, see $$prefix.log)"; status=failed; \
	        grep -E 'failed (assertion|cover)|Assert|ERROR' $$prefix.log | head -n 5 || true; \
	      fi; \
	    done; \
	  done; \
	fi; \
	echo $$status > $(BUILD)/status/formal; \
	[ $$status = passed ]
