# epoch-keys: lint, test, elab (CI), format, and per-block sign-off (pnr,
# gls). Run from the repository root; BLOCK=<name> narrows any target.
SHELL        := /bin/bash
BUILD        := build
ALL_BLOCKS   := $(foreach d,$(wildcard rtl/*),$(if $(wildcard $(d)/$(notdir $(d)).f),$(notdir $(d))))
BLOCKS       := $(or $(BLOCK),$(ALL_BLOCKS))
block_rtl     = $(shell cat rtl/$(1)/$(1).f)
block_sources = $(wildcard rtl/$(1)/*.sv sva/$(1)/*.sv) $(shell find tests/$(1) -name '*.sv' -o -name '*.svh' 2>/dev/null)

FORMAT_FLAGS := --indentation_spaces=2 --column_limit=100 --wrap_spaces=2 \
                --port_declarations_alignment=align --named_port_alignment=align \
                --module_net_variable_alignment=align --assignment_statement_alignment=align \
                --case_items_alignment=align --struct_union_members_alignment=align

# Simulation: assertions on, random initial state; never -march=native.
SIM_FLAGS    := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --x-initial unique --x-assign unique -O2 --build-jobs 2 \
                -CFLAGS -O2 -CFLAGS -Wno-unused
SIM_PLUSARGS := +verilator+rand+reset+2
TEST_TIMEOUT := 1500

# A test directory with its own main.cpp drives the clock from C++ (much
# faster than a timed clock process); the others use Verilator's own main.
SIM_MAIN      = $(if $(wildcard $(1)/main.cpp),$(filter-out --binary,$(SIM_FLAGS)) --cc --exe --build --timing $(abspath $(1)/main.cpp),$(SIM_FLAGS))

# Every test directory under tests/<block>/ holds files.f (Verilator options
# and sources, paths from the repository root, with --top-module) and
# runs.txt (run name, plusargs).
TEST_DIRS    := $(sort $(patsubst %/files.f,%,$(foreach b,$(BLOCKS),$(shell find tests/$(b) -name files.f 2>/dev/null))))
RUN_LINES    := $(foreach d,$(TEST_DIRS),$(shell awk -v d=$(d) '!/^[[:space:]]*(#|$$)/ {print d"@"$$1}' $(d)/runs.txt))
test_block    = $(word 2,$(subst /, ,$(1)))

.PHONY: all lint test elab format pnr gls clean
.PHONY: coverage
all: lint test elab

lint: $(addprefix lint-,$(BLOCKS))
	@echo "lint: clean ($(BLOCKS))"
lint-%:
	verilator --lint-only -Wall -f rtl/$*/$*.f $(wildcard flow/$*/lint_waivers.vlt) --top-module $*
	slang -q --top $* $(call block_rtl,$*)
	@bad=0; for f in $(call block_sources,$*); do \
	  verible-verilog-format --verify $(FORMAT_FLAGS) $$f > /dev/null 2>&1 || { echo "format: $$f"; bad=1; }; \
	done; [ $$bad -eq 0 ]

format:
	verible-verilog-format --inplace $(FORMAT_FLAGS) $(or $(FILES),$(foreach b,$(BLOCKS),$(call block_sources,$(b))))

# Yosys's frontend gives an undriven variable an x value without a word, so
# slang's analysis catches those.
elab: $(addprefix elab-,$(BLOCKS))
	@echo "elab: clean ($(BLOCKS))"
elab-%:
	mkdir -p $(BUILD)/elab/$*
	ELAB_BLOCK=$* TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*/yosys.log -c flow/elab.tcl
	slang -q --top $* -Werror=unassigned-variable $(call block_rtl,$*)

# A bench is rebuilt when any source of its block's RTL, checkers or tests
# changes (a bench may include files from a neighbouring folder).
define TEST_DIR_RULE
$(BUILD)/$(1)/obj/sim: $(wildcard rtl/$(call test_block,$(1))/*.sv) $(wildcard sva/$(call test_block,$(1))/*.sv) $(shell find tests/$(call test_block,$(1)) -name '*.sv*' -o -name '*.cpp' -o -name files.f)
	rm -rf $(BUILD)/$(1)/obj $(BUILD)/$(1).build_failed
	if ! verilator $(call SIM_MAIN,$(1)) -f $(1)/files.f --Mdir $(BUILD)/$(1)/obj -o sim > $(BUILD)/$(1).build.log 2>&1; then \
	  tail -40 $(BUILD)/$(1).build.log; touch $(BUILD)/$(1).build_failed; fi
endef
$(foreach d,$(TEST_DIRS),$(shell mkdir -p $(BUILD)/$(d)))
$(foreach d,$(TEST_DIRS),$(eval $(call TEST_DIR_RULE,$(d))))

# One result file per run: PASS only with exit code 0, a TEST PASSED line and
# no error line. A run listed in tests/<block>/known_failing.txt (test dir,
# run, expected text, reason; tab-separated) is KNOWN-FAIL only if it failed
# and every error line holds the expected text; passing, or failing another
# way, is FAIL.
ERROR_LINE   := ^ERROR|%Error|%Fatal
define RUN_RULE
$(BUILD)/$(word 1,$(subst @, ,$(1)))/$(word 2,$(subst @, ,$(1))).result: $(BUILD)/$(word 1,$(subst @, ,$(1)))/obj/sim
	@d=$(word 1,$(subst @, ,$(1))); r=$(word 2,$(subst @, ,$(1))); kf=tests/$(call test_block,$(word 1,$(subst @, ,$(1))))/known_failing.txt; \
	args=$$$$(awk -v r=$$$$r '$$$$1==r {$$$$1=""; print}' $$$$d/runs.txt); \
	listed=$$$$(awk -F'\t' -v d=$$$$d -v r=$$$$r '$$$$1==d && $$$$2==r {print "@" $$$$3 "\t" $$$$4}' $$$$kf 2>/dev/null); \
	expect=$$$${listed%%$$$$'\t'*}; expect=$$$${expect#@}; reason=$$$${listed#*$$$$'\t'}; \
	log=$(BUILD)/$$$$d/$$$$r.log; \
	if [ -e $(BUILD)/$$$$d.build_failed ] || [ ! -x $(BUILD)/$$$$d/obj/sim ]; then \
	  echo "FAIL $$$$d $$$$r (build failed)" > $$@; \
	else \
	  timeout $(TEST_TIMEOUT) $(BUILD)/$$$$d/obj/sim $(SIM_PLUSARGS) $$$$args > $$$$log 2>&1; rc=$$$$?; \
	  errors=$$$$(grep -E '$(ERROR_LINE)' $$$$log); \
	  if [ $$$$rc -eq 0 ] && grep -q '^TEST PASSED' $$$$log && ! grep -q 'TEST FAILED' $$$$log && [ -z "$$$$errors" ]; then \
	    if [ -n "$$$$listed" ]; then echo "FAIL $$$$d $$$$r (listed as known failing, but passed)" > $$@; \
	    else echo "PASS $$$$d $$$$r" > $$@; fi; \
	  elif [ -n "$$$$listed" ] && [ -n "$$$$expect" ] && [ -n "$$$$errors" ] && ! grep -qvF -- "$$$$expect" <<< "$$$$errors"; then \
	    echo "KNOWN-FAIL $$$$d $$$$r ($$$$reason)" > $$@; \
	  else \
	    echo "FAIL $$$$d $$$$r (exit $$$$rc$$$${listed:+, not the known failure: $$$$expect})" > $$@; tail -15 $$$$log; \
	  fi; \
	fi; cat $$@
endef
$(foreach r,$(RUN_LINES),$(eval $(call RUN_RULE,$(r))))
RESULTS := $(foreach r,$(RUN_LINES),$(BUILD)/$(word 1,$(subst @, ,$(r)))/$(word 2,$(subst @, ,$(r))).result)

KNOWN_LISTS   = $(wildcard $(foreach b,$(BLOCKS),tests/$(b)/known_failing.txt))
test:
	@rm -f $(RESULTS)
	@$(MAKE) --no-print-directory -k $(RESULTS) || true
	@cat $(RESULTS) 2>/dev/null | sort > $(BUILD)/test_summary.txt; cat $(BUILD)/test_summary.txt; \
	runs=$(words $(RESULTS)); pass=$$(grep -c '^PASS' $(BUILD)/test_summary.txt); \
	known=$$(grep -c '^KNOWN-FAIL' $(BUILD)/test_summary.txt); fail=$$((runs - pass - known)); \
	echo "$$pass passed, $$fail failed"; echo "$$known known failing ($(or $(KNOWN_LISTS),no known_failing.txt))"; \
	echo "blocks: $(BLOCKS)"; [ $$runs -gt 0 ] && [ $$fail -eq 0 ]

# Coverage of every block, from its run list tests/<block>/coverage_runs.txt
# (lines `<test dir> <run> [plusargs]`; without plusargs the run is the one of
# that name in the directory's runs.txt); a block without one fails. Each
# listed bench is built again under $(BUILD)/coverage/ with line, branch and
# cover-property coverage, with the block's bound cover modules; each run
# writes its own database, and the databases are merged and checked by
# flow/coverage_report.py against the thresholds, the waivers and the cover
# points. Run it with -j (3 or 4).
COV_MIN       := 90
COV_DIR       := $(BUILD)/coverage
COV_BLOCKS    := $(BLOCKS)
# After files.f, so that these win: -O1 builds in half the time of -O2 and
# runs about a quarter slower; link-time optimization costs more than it saves.
COV_FLAGS     := --coverage-line --coverage-user -CFLAGS -O1 -CFLAGS -fno-lto -LDFLAGS -fno-lto -LDFLAGS -O1
cov_sources    = $(wildcard flow/$(1)/coverage_*.vlt sva/$(1)/*_cover.sv) $(abspath $(wildcard flow/$(1)/coverage_*.cpp))
cov_lines      = $(if $(wildcard tests/$(1)/coverage_runs.txt),$(shell awk '!/^[[:space:]]*(#|$$)/ {print $$1"@"$$2}' tests/$(1)/coverage_runs.txt))
COV_RUN_LINES := $(foreach b,$(COV_BLOCKS),$(call cov_lines,$(b)))
COV_TEST_DIRS := $(sort $(foreach r,$(COV_RUN_LINES),$(word 1,$(subst @, ,$(r)))))
cov_result     = $(COV_DIR)/$(word 1,$(subst @, ,$(1)))/$(word 2,$(subst @, ,$(1))).result
cov_results    = $(foreach r,$(call cov_lines,$(1)),$(call cov_result,$(r)))

define COV_DIR_RULE
$(COV_DIR)/$(1)/obj/sim: $(wildcard rtl/$(call test_block,$(1))/*.sv) $(wildcard sva/$(call test_block,$(1))/*.sv) $(shell find tests/$(call test_block,$(1)) -name '*.sv*' -o -name '*.cpp' -o -name files.f) $(call cov_sources,$(call test_block,$(1)))
	@rm -rf $(COV_DIR)/$(1)/obj; mkdir -p $(COV_DIR)/$(1)
	@echo "coverage: building $(1)"
	@verilator $(call SIM_MAIN,$(1)) -f $(1)/files.f $(COV_FLAGS) $(call cov_sources,$(call test_block,$(1))) \
	  --Mdir $(COV_DIR)/$(1)/obj -o sim > $(COV_DIR)/$(1).build.log 2>&1 || { tail -40 $(COV_DIR)/$(1).build.log; exit 1; }
endef
$(foreach d,$(COV_TEST_DIRS),$(eval $(call COV_DIR_RULE,$(d))))

# One database per run; a run counts only if it passes as in make test.
define COV_RUN_RULE
$(call cov_result,$(1)): $(COV_DIR)/$(word 1,$(subst @, ,$(1)))/obj/sim
	@d=$(word 1,$(subst @, ,$(1))); r=$(word 2,$(subst @, ,$(1))); b=$(call test_block,$(word 1,$(subst @, ,$(1)))); \
	args=$$$$(awk -v d=$$$$d -v r=$$$$r '$$$$1==d && $$$$2==r {$$$$1=""; $$$$2=""; print}' tests/$$$$b/coverage_runs.txt); \
	[ -n "$$$${args// }" ] || args=$$$$(awk -v r=$$$$r '$$$$1==r {$$$$1=""; print}' $$$$d/runs.txt); \
	log=$(COV_DIR)/$$$$d/$$$$r.log; dat=$(COV_DIR)/$$$$d/$$$$r.dat; rm -f $$$$dat; \
	if [ -z "$$$${args// }" ]; then echo "FAIL $$$$d $$$$r (no such run)" > $$@; else \
	timeout $(TEST_TIMEOUT) $(COV_DIR)/$$$$d/obj/sim $(SIM_PLUSARGS) $$$$args +verilator+coverage+file+$$$$dat > $$$$log 2>&1; rc=$$$$?; \
	if [ $$$$rc -eq 0 ] && [ -s $$$$dat ] && grep -q '^TEST PASSED' $$$$log && ! grep -q 'TEST FAILED\|%Error\|%Fatal' $$$$log; then \
	  echo "PASS $$$$d $$$$r" > $$@; else echo "FAIL $$$$d $$$$r (exit $$$$rc)" > $$@; tail -15 $$$$log; fi; fi; cat $$@
endef
$(foreach r,$(COV_RUN_LINES),$(eval $(call COV_RUN_RULE,$(r))))

coverage: $(addprefix coverage-,$(COV_BLOCKS))
	@echo "coverage: PASS ($(COV_BLOCKS))"
coverage-%:
	@[ -f tests/$*/coverage_runs.txt ] || { echo "coverage: FAIL ($*), not measured: tests/$*/coverage_runs.txt missing"; exit 1; }
	@rm -f $(call cov_results,$*) $(COV_DIR)/$*.merged.dat
	@$(MAKE) --no-print-directory -k $(call cov_results,$*) || true
	@runs=$(words $(call cov_results,$*)); pass=$$(cat $(call cov_results,$*) 2>/dev/null | grep -c '^PASS'); \
	echo "coverage: $$pass of $$runs instrumented runs passed ($*)"; \
	[ $$runs -gt 0 ] && [ $$pass -eq $$runs ] || { echo "coverage: FAIL ($*)"; exit 1; }
	@verilator_coverage --write $(COV_DIR)/$*.merged.dat $(patsubst %.result,%.dat,$(call cov_results,$*)) > $(COV_DIR)/$*.merge.log 2>&1 \
	  || { cat $(COV_DIR)/$*.merge.log; echo "coverage: FAIL ($*), merge"; exit 1; }
	@python3 flow/coverage_report.py $(COV_DIR)/$*.merged.dat rtl/$* flow/$*/coverage_waivers.txt $(COV_MIN) \
	  $(COV_DIR)/$*.cover_points.txt $(wildcard sva/$*/*_cover.sv)
# Mutation test of every block: each row of tests/<block>/mutants.tsv is
# planted in a copy of rtl/ sva/ tests/ and run against its test, once that
# test has passed unmutated. A block fails on a survivor that is not waived,
# more than two waived, a time-out, a build error or a missing table. ccache,
# where installed, shares the unchanged objects between copies.
MUTANT_DIR      = $(BUILD)/mutants
MUTANT_TIMEOUT := 600
mutant_table    = tests/$(1)/mutants.tsv
mutant_rows     = $(if $(wildcard $(call mutant_table,$(1))),$(shell awk -F'\t' '!/^#/ && NF {print $$1 "@" $$6 "/" $$7}' $(call mutant_table,$(1))))
mutant_ids      = $(foreach r,$(call mutant_rows,$(1)),$(word 1,$(subst @, ,$(r))))
mutant_results  = $(foreach m,$(call mutant_ids,$(1)),$(MUTANT_DIR)/$(1)/$(m).result)
mutant_killers  = $(sort $(foreach r,$(call mutant_rows,$(1)),$(BUILD)/$(word 2,$(subst @, ,$(r))).result))
MUTANT_ENV      = MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) SIM_FLAGS='$(SIM_FLAGS)' SIM_PLUSARGS='$(SIM_PLUSARGS)' \
                  $(if $(shell command -v ccache),OBJCACHE=ccache CCACHE_DIR=$(abspath $(MUTANT_DIR))/ccache)
.PHONY: mutants
mutants: $(addprefix mutants-,$(BLOCKS))
	@echo "mutants: PASS ($(BLOCKS))"
mutants-%:
	@[ -f $(call mutant_table,$*) ] || { echo "mutants: FAIL ($*), no mutant table $(call mutant_table,$*)"; exit 1; }
	@rm -f $(call mutant_results,$*) $(call mutant_killers,$*); mkdir -p $(MUTANT_DIR)/$*
	@$(MAKE) --no-print-directory -k $(call mutant_results,$*) || true
	@bad=0; for k in $(call mutant_killers,$*); do grep -q '^PASS' $$k 2>/dev/null || { echo "unmutated run fails: $$k"; bad=1; }; done; \
	sum=$(MUTANT_DIR)/$*/summary.txt; \
	for m in $(call mutant_ids,$*); do cat $(MUTANT_DIR)/$*/$$m.result 2>/dev/null || echo "no-result $$m"; done > $$sum; \
	echo "---- mutants ($*)"; cat $$sum; \
	runs=$(words $(call mutant_ids,$*)); killed=$$(grep -c '^killed ' $$sum); \
	waived=$$(grep -c '^SURVIVED .*(waived: ' $$sum); \
	echo "mutants: $$killed of $$runs killed, $$waived waived, score $$((100 * killed / (runs ? runs : 1)))% ($*)"; \
	[ $$bad -eq 0 ] && [ $$runs -gt 0 ] && [ $$waived -le 2 ] && [ $$((killed + waived)) -eq $$runs ]
define MUTANT_BLOCK_RULE
$(foreach r,$(call mutant_rows,$(1)),$(eval $(MUTANT_DIR)/$(1)/$(word 1,$(subst @, ,$(r))).result: $(BUILD)/$(word 2,$(subst @, ,$(r))).result))
$(MUTANT_DIR)/$(1)/%.result: $(call mutant_table,$(1)) flow/mutants.sh
	@MUTANT_TABLE=$(call mutant_table,$(1)) $$(MUTANT_ENV) flow/mutants.sh $$* $(MUTANT_DIR)/$(1)
endef
$(foreach b,$(BLOCKS),$(if $(wildcard $(call mutant_table,$(b))),$(eval $(call MUTANT_BLOCK_RULE,$(b)))))

clean:
	rm -rf $(BUILD)

# Formal proofs (CI): every sva/<block>/formal/<proof>.sby under SymbiYosys,
# one work folder each in $(BUILD)/formal/<block>/<proof>; they run in
# parallel under make -j. Only sby's PASS passes: FAIL, UNKNOWN (induction
# not closed), TIMEOUT, ERROR, a missing tool or file, or a block without a
# proof fail the target.
FORMAL_SBY     := $(foreach b,$(BLOCKS),$(wildcard sva/$(b)/formal/*.sby))
formal_id       = $(subst /formal/,/,$(patsubst sva/%.sby,%,$(1)))
FORMAL_RESULTS := $(foreach f,$(FORMAL_SBY),$(BUILD)/formal/$(call formal_id,$(f)).result)
FORMAL_TIMEOUT := 600
FORMAL_UNPROVED = $(foreach b,$(BLOCKS),$(if $(wildcard sva/$(b)/formal/*.sby),,$(b)))
define FORMAL_RULE
$(BUILD)/formal/$(call formal_id,$(1)).result: $(1) $(wildcard $(dir $(1))*.sv) $(wildcard rtl/$(word 2,$(subst /, ,$(1)))/*.sv)
	@mkdir -p $(BUILD)/formal/$(word 2,$(subst /, ,$(1))); start=$$$$(date +%s); \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$(call formal_id,$(1)) $(1) \
	  > $(BUILD)/formal/$(call formal_id,$(1)).log 2>&1; rc=$$$$?; secs=$$$$(( $$$$(date +%s) - start )); \
	status=$$$$(grep -o 'DONE ([A-Z]*' $(BUILD)/formal/$(call formal_id,$(1)).log | tail -1 | cut -c7-); \
	if [ $$$$rc -eq 0 ] && [ "$$$$status" = PASS ]; then res="PASS $(call formal_id,$(1))"; \
	else res="FAIL $(call formal_id,$(1)): $$$${status:-no result} (exit $$$$rc)"; fi; \
	echo "$$$$res, $$$${secs} s" > $$@; cat $$@
endef
$(foreach f,$(FORMAL_SBY),$(eval $(call FORMAL_RULE,$(f))))

.PHONY: formal
formal:
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -k $(FORMAL_RESULTS) || true
	@mkdir -p $(BUILD)/formal; cat $(FORMAL_RESULTS) 2>/dev/null | sort > $(BUILD)/formal/summary.txt; \
	echo "formal summary:"; cat $(BUILD)/formal/summary.txt; \
	proofs=$(words $(FORMAL_RESULTS)); pass=$$(grep -c '^PASS' $(BUILD)/formal/summary.txt); \
	echo "$$pass of $$proofs proofs passed ($(BLOCKS))"; bad=0; \
	for b in $(FORMAL_UNPROVED); do echo "formal: FAIL ($$b), no proof sva/$$b/formal/*.sby"; bad=1; done; \
	[ $$bad -eq 0 ] && [ $$proofs -gt 0 ] && [ $$pass -eq $$proofs ]

# Release sign-off of one block, outside CI: the stock OpenROAD flow on
# ASAP7 with flow/<block>/config.mk, then the gate flow/pnr_check.tcl (slack
# per corner, unrouted nets, router DRC, cell figures), which fails the target.
one_block     = $(if $(filter 1,$(words $(BLOCKS))),$(BLOCKS),$(error name one block: BLOCK=<name>))
PNR_DIR       = $(abspath $(BUILD)/pnr/$(call one_block))
PNR_MAKE      = TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath flow/$(call one_block)/config.mk) \
                PROJECT_ROOT=$(CURDIR) WORK_HOME=$(PNR_DIR) NUM_CORES=$(NUM_CORES)
PNR_LOG       = $(PNR_DIR)/logs/asap7/$(call one_block)/base/pnr_check.log
NUM_CORES    ?= $(shell nproc)
pnr:
	mkdir -p $(PNR_DIR)
	$(PNR_MAKE) $(or $(PNR_TARGET),finish)
	@rm -f $(PNR_LOG); set -o pipefail; $(PNR_MAKE) RUN_SCRIPT=$(abspath flow/pnr_check.tcl) RUN_LOG_NAME_STEM=pnr_check run \
	  | grep -E '^pnr:|ERROR|Error' && grep -q '^pnr: PASS' $(PNR_LOG)

# Release sign-off, outside CI, after pnr: the synthesized netlist (the flow
# writes it as 1_2_yosys.v; GLS_NETLIST may name 6_final.v instead) with the
# platform's cell models in Icarus, zero delay (specify blocks ignored).
# GLS_PLUSARGS=+frame_speedup=10 shortens ps2_host's device frames tenfold.
GLS_NETLIST  ?= $(PNR_DIR)/results/asap7/$(call one_block)/base/1_2_yosys.v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_TB        = tests/$(call one_block)/gls/tb_$(call one_block)_gls.sv
GLS_PLUSARGS ?=
GLS_TIMEOUT  ?= 7200
gls:
	@[ -f "$(GLS_NETLIST)" ] || { echo "gls: $(GLS_NETLIST) missing: run make pnr first"; exit 1; }
	@[ -f "$(GLS_CELL_DIR)/empty.v" ] || { echo "gls: no ASAP7 cell models under FLOW_HOME=$(FLOW_HOME)"; exit 1; }
	@[ -f "$(GLS_TB)" ] || { echo "gls: no gate-level bench $(GLS_TB)"; exit 1; }
	mkdir -p $(BUILD)/gls/$(call one_block)
	rm -f $(BUILD)/gls/$(call one_block)/sim.vvp $(BUILD)/gls/$(call one_block)/sim.log
	iverilog -g2012 -gno-specify -s tb_$(call one_block)_gls -o $(BUILD)/gls/$(call one_block)/sim.vvp \
	  $(GLS_TB) $(GLS_NETLIST) $(GLS_CELLS) > $(BUILD)/gls/$(call one_block)/compile.log 2>&1 || { cat $(BUILD)/gls/$(call one_block)/compile.log; exit 1; }
	@log=$(BUILD)/gls/$(call one_block)/sim.log; timeout $(GLS_TIMEOUT) vvp -n $(BUILD)/gls/$(call one_block)/sim.vvp $(GLS_PLUSARGS) > $$log 2>&1; rc=$$?; \
	tail -12 $$log; \
	if [ $$rc -eq 0 ] && grep -q '^TEST PASSED' $$log && ! grep -q 'TEST FAILED\|ERROR\|FATAL' $$log; then \
	  echo "PASS gls $(GLS_NETLIST)"; else echo "FAIL gls $(GLS_NETLIST) (exit $$rc)"; exit 1; fi
