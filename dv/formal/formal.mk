# Formal proofs of the small control blocks (SymbiYosys), from the repository root:
#   make -f dv/formal/formal.mk formal
# Runs every dv/formal/*.sby, each task in build/formal/<proof>_<task>/, and fails unless every
# task of every proof reports PASS: a failed, unknown (undecided), timed-out or errored task,
# a proof that produced no status, or a missing tool is a failure. Results are summarised in
# build/formal/summary.txt; doc/testplan.rst ("Formal") lists the properties and engines.
SHELL := bash
.SHELLFLAGS := -o pipefail -c

FORMAL_DIR   := dv/formal
FORMAL_BUILD := build/formal
FORMAL_SBY   := $(sort $(wildcard $(FORMAL_DIR)/*.sby))
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2

.PHONY: formal formal-tools

formal-tools:
	@missing=0; for t in $(FORMAL_TOOLS); do \
	  command -v $$t > /dev/null || { echo "formal: missing tool $$t"; missing=1; }; \
	done; [[ $$missing -eq 0 ]]

formal: formal-tools
	@rm -rf $(FORMAL_BUILD)
	@mkdir -p $(FORMAL_BUILD)
	@[[ -n "$(FORMAL_SBY)" ]] || { echo "formal: no .sby file in $(FORMAL_DIR)"; exit 1; }
	@out="$$(pwd)/$(FORMAL_BUILD)"; bad=0; : > "$$out/summary.txt"; \
	for f in $(FORMAL_SBY); do \
	  p=$$(basename $$f .sby); \
	  tasks=$$(cd $(FORMAL_DIR) && sby --dumptasks $$p.sby); \
	  [[ -n "$$tasks" ]] || { echo "FAIL $$p: no task" | tee -a "$$out/summary.txt"; bad=1; continue; }; \
	  (cd $(FORMAL_DIR) && sby -f --prefix "$$out/$$p" $$p.sby) > "$$out/$$p.log" 2>&1; \
	  for t in $$tasks; do \
	    s=$$(cut -d' ' -f1 "$$out/$${p}_$$t/status" 2>/dev/null || echo NOSTATUS); \
	    e=$$(sed -n 's/.*summary: engine_0 (\(.*\)) returned.*/\1/p' "$$out/$${p}_$$t/logfile.txt" \
	      2>/dev/null | head -1); \
	    sec=$$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' \
	      "$$out/$${p}_$$t/logfile.txt" 2>/dev/null | head -1); \
	    line="$$s $$p $$t ($${e:-no engine result}, $${sec:-?} s)"; \
	    if [[ $$s != PASS ]]; then bad=1; \
	      fa=$$(grep -h 'failed assertion' "$$out/$${p}_$$t/logfile.txt" 2>/dev/null | head -3 \
	        | sed 's/.*summary: *//'); \
	      [[ -n "$$fa" ]] && line="$$line: $$fa"; \
	    fi; \
	    echo "$$line" | tee -a "$$out/summary.txt"; \
	  done; \
	done; \
	if [[ $$bad -ne 0 ]]; then echo "formal: FAILED (logs in $(FORMAL_BUILD))"; exit 1; fi; \
	echo "formal: every proof PASS"
