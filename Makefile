# Whistler-CPU build and checks. Run from the repository root.
#
#   make lint   verilator --lint-only -Wall and slang on each shipped configuration and
#               on each FP execution unit alone, and Verible's format check over every
#               .sv/.svh in rtl/ and dv/
#   make elab   Yosys reads each configuration and fails on an unintended latch, a
#               combinational loop, an undriven or a multiply driven net (syn/elab.ys)
#   make test   builds and runs every test of dv/tests.list (dv/run_tests.sh);
#               make test TESTS="name ..." runs only those
#   make regress SEEDS=N  the random top-level test on N more seeds in each configuration
#               (seeds SEED0.. , default 1000; plain, traps, interrupts and halt requests,
#               AXI stress in turn; privilege drawn from the seed); not part of make ci
#   make coverage  line and branch coverage of rtl/ over the tests of dv/tests.list, at
#               least 90% each, exclusions in dv/coverage/exclusions.list, and the cover
#               points of dv/coverage/cover_points.list (dv/coverage/coverage.sh). It runs
#               the tests built with coverage (make test COVERAGE=1) first, unless
#               COVERAGE_REUSE=1 says that such a run has just been made
#   make formal SymbiYosys proofs of small control blocks, one check per dv/formal/*.sby,
#               and one that each proved property is also a concurrent assertion of the
#               cell's bound checker, built by a test (dv/formal/check_twins.sh);
#               make formal-faults shows that each proof fails on the planted faults of
#               dv/formal/faults.list, applied to copies of the cells (dv/formal/README.rst);
#               make formal is part of make ci, make formal-faults is not
#   make mutants   the deliberate test bugs of dv/mutants/mutants.list, each applied to a
#               copy of the tree and run against its test (dv/mutants/run_mutant.sh); a
#               mutant's check passes when its test kills it or eqy proves it equivalent
#   make gl     gate-level check of bringup-min's synthesized netlist in Icarus (dv/gl)
#   make ci     lint, test (built with coverage), elab, coverage, formal and mutants; ends
#               with the line "N passed, N failed" summed over the checks (each lint or
#               elab configuration, the program build, each test, each coverage figure and
#               cover point, each proof and each mutant is one check)
#   make synth  the OpenROAD flow's synthesis of vision-host (syn/config.mk, syn/wh_core.sdc)
#               and static timing at the slow corner (syn/timing.tcl): worst setup slack
#               per clock, cell count and area, worst paths in build/synth/<config>/<top>/
#               reports/; make synth SYN_TOPS="wh_issue wh_rename ..." synthesizes units
#   make pnr    the flow from synthesis to routing of bringup-min unit by unit (PNR_TOPS,
#               by default every syn/wh_syn_*.sv with a CONFIG parameter and the AXI
#               bridge, which has no configuration parameter), with the
#               router's DRC and setup and hold slack at both corners (syn/signoff.tcl)
#               Neither runs in make ci.
#
# Each lint or elab check prints one line, PASS or FAIL with its log under build/log/,
# and each target ends with "N passed, N failed". A check that cannot run (missing tool,
# missing file, crash) fails. Up to JOBS checks or test builds run at once (JOBS: the
# number of processors, at most 8).

SHELL := bash
JOBS ?= $(shell n=$$(nproc 2>/dev/null || echo 2); [ $$n -gt 8 ] && n=8; echo $$n)
TOP := wh_core
CONFIGS := vision_host bringup_min

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_SYNTAX ?= verible-verilog-syntax
COVERAGE ?= 0
export JOBS VERILATOR COVERAGE

LOG := build/log
RES := build/results

# The FP execution units (rtl/fpu) are linted with wh_core and, each alone as its own top,
# after the packages it needs.
FPU_TOPS := wh_fpu_fma wh_fpu_misc wh_fpu_cvt wh_fpu_divsqrt
FPU_LINT_FILES := rtl/pkg/wh_cfg_pkg.sv rtl/pkg/wh_isa_pkg.sv rtl/pkg/wh_core_pkg.sv \
  rtl/execute/wh_execute_pkg.sv -f rtl/fpu/wh_fpu.f
LINT_CHECKS := $(CONFIGS:%=lint-verilator-%) $(CONFIGS:%=lint-slang-%) lint-verible \
  $(FPU_TOPS:%=lint-verilator-%) $(FPU_TOPS:%=lint-slang-%)
ELAB_CHECKS := $(CONFIGS:%=elab-yosys-%)
SV_FILES = $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

.PHONY: all lint elab test regress ci clean $(LINT_CHECKS) $(ELAB_CHECKS)
all: ci

# $(call check,NAME,COMMAND): runs COMMAND with its output in build/log/NAME.log, prints
# one PASS or FAIL line (with the log's last lines on a failure) and keeps the result in
# build/results/NAME for the summary.
define check
@mkdir -p $(LOG) $(RES); rm -f $(RES)/$(1); \
if ( $(2) ) > $(LOG)/$(1).log 2>&1; then \
  echo pass > $(RES)/$(1); echo "PASS  $(1)"; \
else \
  echo fail > $(RES)/$(1); echo "FAIL  $(1)  (log: $(LOG)/$(1).log)"; \
  tail -n 12 $(LOG)/$(1).log | sed 's/^/      /'; \
fi
endef

# $(call summary,CHECKS): "N passed, N failed" over CHECKS; a check without a result failed.
define summary
p=0; f=0; \
for c in $(1); do \
  if [ "$$(cat $(RES)/$$c 2>/dev/null)" = pass ]; then p=$$((p + 1)); \
  else f=$$((f + 1)); [ -f $(RES)/$$c ] || echo "FAIL  $$c  (no result)"; fi; \
done; \
echo "$$p passed, $$f failed"; [ $$f -eq 0 ]
endef

lint:
	@rm -f $(addprefix $(RES)/,$(LINT_CHECKS))
	@$(MAKE) --no-print-directory -O -j$(JOBS) $(LINT_CHECKS) || true
	@$(call summary,$(LINT_CHECKS))

$(CONFIGS:%=lint-verilator-%): lint-verilator-%:
	$(call check,$@,$(VERILATOR) --lint-only -Wall lint/verilator_waivers.vlt \
	  -f rtl/cfg/$*.f --top-module $(TOP))

$(CONFIGS:%=lint-slang-%): lint-slang-%:
	$(call check,$@,$(SLANG) -f lint/slang.flags -f rtl/cfg/$*.f --top $(TOP))

$(FPU_TOPS:%=lint-verilator-%): lint-verilator-%:
	$(call check,$@,$(VERILATOR) --lint-only -Wall lint/verilator_waivers.vlt \
	  lint/verilator_fpu_waivers.vlt $(FPU_LINT_FILES) --top-module $*)

$(FPU_TOPS:%=lint-slang-%): lint-slang-%:
	$(call check,$@,$(SLANG) -f lint/slang.flags $(FPU_LINT_FILES) --top $*)

# verible-verilog-format --verify exits 0 on a file it cannot parse, so each file is
# parsed by verible-verilog-syntax first.
lint-verible:
	$(call check,$@,files="$(SV_FILES)"; [ -n "$$files" ] || { echo "no .sv/.svh files"; exit 1; }; \
	  bad=0; for f in $$files; do \
	    if ! $(VERIBLE_SYNTAX) $$f; then echo "$$f: does not parse"; bad=1; \
	    elif ! $(VERIBLE_FORMAT) --flagfile=lint/verible_format.flags --verify $$f >/dev/null; \
	    then bad=1; fi; \
	  done; echo "$$(wc -w <<< "$$files") files checked"; exit $$bad)

elab:
	@rm -f $(addprefix $(RES)/,$(ELAB_CHECKS))
	@$(MAKE) --no-print-directory -O -j$(JOBS) $(ELAB_CHECKS) || true
	@$(call summary,$(ELAB_CHECKS))

$(CONFIGS:%=elab-yosys-%): elab-yosys-%:
	$(call check,$@,$(YOSYS) -p 'read_slang --keep-hierarchy -f rtl/cfg/$*.f --top $(TOP); \
	  script syn/elab.ys')

# Synthesis and layout with the OpenROAD flow scripts ($(FLOW_HOME)), one flow folder per
# configuration and top under build/synth/. SYN_TOPS: wh_core, or units synthesized alone
# (vision-host only). A check fails if the flow fails or a report is missing; the timing
# figures are printed, and a negative slack is reported, not failed, by make synth.
# SYN_FLOW_ARGS adds settings of the flow (e.g. SYNTH_HIERARCHICAL=0).
FLOW_HOME ?= /opt/orfs/flow
SYN_TOPS ?= $(TOP)
# bringup-min is past the 40,000 cells up to which it is laid out whole: make pnr lays out
# the units that have a bringup-min synthesis wrapper (syn/README.rst) and the AXI bridge
# (the same in both configurations, synthesized from rtl/biu/wh_biu.f by syn/config.mk),
# one after the other
PNR_TOPS ?= $(patsubst syn/%.sv,%,$(shell grep -l 'parameter int unsigned CONFIG' syn/wh_syn_*.sv)) \
  wh_axi_async_bridge
SYN_BUILD := build/synth
SYN_FLOW_ARGS ?=
SYN_CHECKS := $(SYN_TOPS:%=synth-vision_host-%)
PNR_CHECKS := $(PNR_TOPS:%=pnr-bringup_min-%)
.PHONY: synth pnr $(SYN_CHECKS) $(PNR_CHECKS)

# $(call flow,CONFIG,TOP,TARGETS): the flow's Makefile in the folder of CONFIG and TOP.
# Synthesis runs up to JOBS tops at once on one core each; layout runs alone on JOBS cores.
flow = mkdir -p $(SYN_BUILD)/$(1)/$(2) && env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp \
  make -C $(SYN_BUILD)/$(1)/$(2) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SYN_CONFIG=$(1) SYN_TOP=$(2) $(SYN_FLOW_ARGS) $(3)
# $(call flow_reports,CONFIG,TOP), flow_logs: the flow's reports and logs of CONFIG and TOP
flow_reports = $(SYN_BUILD)/$(1)/$(2)/reports/asap7/$(2)_$(1)/base
flow_logs = $(SYN_BUILD)/$(1)/$(2)/logs/asap7/$(2)_$(1)/base

synth:
	@rm -f $(addprefix $(RES)/,$(SYN_CHECKS))
	@$(MAKE) --no-print-directory -O -j$(JOBS) $(SYN_CHECKS) || true
	@for t in $(SYN_TOPS); do \
	  sed -n 's/^/  /p' $(call flow_reports,vision_host,$${t})/wh_timing.rpt 2>/dev/null | \
	    sed -n '1,/^  $$/p'; \
	done
	@$(call summary,$(SYN_CHECKS))

$(SYN_CHECKS): synth-vision_host-%:
	$(call check,$@,$(call flow,vision_host,$*,NUM_CORES=1 synth) && \
	  $(call flow,vision_host,$*,run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	    RUN_LOG_NAME_STEM=wh_timing) && \
	  grep -q '^wh_timing: done' $(call flow_logs,vision_host,$*)/wh_timing.log && \
	  test -s $(call flow_reports,vision_host,$*)/synth_stat.txt && \
	  test -s $(call flow_reports,vision_host,$*)/wh_timing.rpt)

pnr:
	@rm -f $(addprefix $(RES)/,$(PNR_CHECKS))
	@$(MAKE) --no-print-directory $(PNR_CHECKS) || true
	@for t in $(PNR_TOPS); do \
	  r=$(call flow_reports,bringup_min,$${t})/wh_signoff.rpt; \
	  if head -n 1 $$r 2>/dev/null | grep -q "^summary $$t: .*: \(pass\|fail\)$$"; then \
	    head -n 1 $$r | sed 's/^summary /  /'; \
	  else echo "  $$t: sign-off report or its summary line missing ($$r): fail"; fi; \
	done
	@$(call summary,$(PNR_CHECKS))

# The flow to the final stage, then syn/signoff.tcl on the routed design; it fails on an
# unrouted net, a router DRC violation, a negative setup or hold slack at either corner, or
# a missing input of these checks. The report of an earlier run is removed first, so that
# the summary never shows a stale one.
$(PNR_CHECKS): pnr-bringup_min-%:
	$(call check,$@,rm -f $(call flow_reports,bringup_min,$*)/wh_signoff.rpt && \
	  $(call flow,bringup_min,$*,NUM_CORES=$(JOBS) finish) && \
	  $(call flow,bringup_min,$*,run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl \
	    RUN_LOG_NAME_STEM=wh_signoff) && \
	  grep -q '^wh_signoff: pass' $(call flow_logs,bringup_min,$*)/wh_signoff.log && \
	  head -n 1 $(call flow_reports,bringup_min,$*)/wh_signoff.rpt | \
	    grep -q '^summary $*: .*: pass$$')

# Gate-level check of bringup-min (dv/gl): the flow's synthesis netlist of wh_core (made
# by the flow into build/synth/bringup_min/wh_core/ if it is not there, or GL_NETLIST),
# simulated in Icarus from X with the ASAP7 cell models and the project's macro models.
# The netlist's commit log is compared with the RTL bench's log of the same program (the
# top-level test top_bringup_min_$(GL_PROGRAM), run first when its log is not there).
# Not part of make ci: synthesis and the gate-level simulation take too long for it. The
# compile needs about 7 GB (dv/gl/run_gl.sh fails without GL_MIN_MEM_GB of free memory).
GL_NETLIST ?= $(SYN_BUILD)/bringup_min/$(TOP)/results/asap7/$(TOP)_bringup_min/base/1_2_yosys.v
GL_PROGRAM ?= fencei
GL_RTL_LOG := build/tests/top_bringup_min_$(GL_PROGRAM)/core.commits
.PHONY: gl gl-bringup_min
gl:
	@rm -f $(RES)/gl-bringup_min
	@$(MAKE) --no-print-directory gl-bringup_min || true
	@$(call summary,gl-bringup_min)

gl-bringup_min:
	$(call check,$@,{ [ -s $(GL_NETLIST) ] || $(call flow,bringup_min,$(TOP),NUM_CORES=1 synth); } && \
	  $(MAKE) --no-print-directory programs && \
	  { [ -s $(GL_RTL_LOG) ] || \
	    $(MAKE) --no-print-directory test TESTS=top_bringup_min_$(GL_PROGRAM); } && \
	  GL_RTL_LOG=$(GL_RTL_LOG) dv/gl/run_gl.sh $(GL_NETLIST) $(GL_PROGRAM))

# Formal proofs (dv/formal/README.rst). Each .sby runs from the repository root with its
# work folders under build/formal/, one task after the other (--sequential) and outside
# make's job server (sby would wait for job slots that the running checks hold); the
# check passes only when sby reports PASS for every task. A failed, undecided (UNKNOWN, timeout) or erroring proof
# fails. The fifo_async proof takes longest, so it starts first.
SBY ?= sby
FORMAL_BUILD := build/formal
FORMAL_SBY := $(wildcard dv/formal/wh_fifo_async.sby) \
  $(filter-out dv/formal/wh_fifo_async.sby,$(sort $(wildcard dv/formal/*.sby)))
FORMAL_CHECKS := $(FORMAL_SBY:dv/formal/%.sby=formal-%)
FORMAL_FAULTS := $(shell sed -n 's/^fault \([A-Za-z0-9_]*\) .*/\1/p' \
  dv/formal/faults.list 2>/dev/null)
FAULT_CHECKS := $(FORMAL_FAULTS:%=formal-fault-%)
.PHONY: formal formal-faults $(FORMAL_CHECKS) $(FAULT_CHECKS)

formal:
	@[ -n "$(FORMAL_CHECKS)" ] || { echo "FAIL  formal  (no dv/formal/*.sby)"; exit 1; }
	@rm -f $(addprefix $(RES)/,$(FORMAL_CHECKS) formal-sva-twins)
	@$(MAKE) --no-print-directory -O -j$(JOBS) formal-sva-twins $(FORMAL_CHECKS) || true
	@$(call summary,formal-sva-twins $(FORMAL_CHECKS))

# Each proved property also a concurrent assertion of the cell's checker, which a test of
# dv/tests.list builds (dv/formal/check_twins.sh).
.PHONY: formal-sva-twins
formal-sva-twins:
	$(call check,$@,dv/formal/check_twins.sh)

$(FORMAL_CHECKS): formal-%:
	$(call check,$@,env -u MAKEFLAGS -u MFLAGS $(SBY) -f --sequential --prefix $(FORMAL_BUILD)/$* \
	  dv/formal/$*.sby)

# Each planted fault is applied to a copy of the cells in build/formal/faults/<name>/ by
# dv/formal/run_fault.sh; its check passes when the proof fails there on an expected
# property.
formal-faults:
	@[ -n "$(FAULT_CHECKS)" ] || { echo "FAIL  formal-faults  (no fault listed)"; exit 1; }
	@rm -f $(addprefix $(RES)/,$(FAULT_CHECKS))
	@$(MAKE) --no-print-directory -O -j$(JOBS) $(FAULT_CHECKS) || true
	@$(call summary,$(FAULT_CHECKS))

$(FAULT_CHECKS): formal-fault-%:
	$(call check,$@,env -u MAKEFLAGS -u MFLAGS SBY=$(SBY) dv/formal/run_fault.sh $*)

# Test programs: dv/tests/cases/programs.mk builds each program (ELF, memory image, QEMU
# commit log) and adds them to `programs`; programs-qemu-check also checks that each one
# passes on QEMU. The tests need them, so `test` runs that first as one more check.
include dv/tests/cases/programs.mk

test:
	$(call check,programs,$(MAKE) --no-print-directory -j$(JOBS) programs-qemu-check)
	@CHECK_RESULTS=$(RES)/programs dv/run_tests.sh $(TESTS)

# make regress: a generated test list in build/regress (the CI builds' file list and
# arguments, so the simulations are the same) and an empty known-failures list. A seed
# that fails is added to dv/tests.list (and dv/known_failures.list while it fails).
SEEDS ?= 32
SEED0 ?= 1000
regress:
	@mkdir -p build/regress; l=build/regress/tests.list; : > $$l; \
	opts=("" "+rand_traps=1" "+rand_irq=1 +rand_debug=1 +rand_traps=1" "+rand_stress=1"); \
	for c in 0 1; do \
	  n=$$([ $$c -eq 0 ] && echo vision_host || echo bringup_min); \
	  for ((i = 0; i < $(SEEDS); i++)); do \
	    echo "regress_$${n}_s$$(($(SEED0) + i)) dv/tb/tb_wh_core.f --top-module tb_wh_core" \
	      "-GCONFIG=$$c -- +test=random +seed=$$(($(SEED0) + i)) $${opts[$$((i % 4))]}" >> $$l; \
	  done; \
	done; \
	: > build/regress/known_failures.list; \
	TESTS_LIST=$$l KNOWN_LIST=build/regress/known_failures.list dv/run_tests.sh

# Code coverage (dv/coverage/coverage.sh) over the runs of the tests built with coverage.
COVERAGE_REUSE ?= 0
.PHONY: coverage
coverage:
	@if [ "$(COVERAGE_REUSE)" != 1 ]; then \
	  $(MAKE) --no-print-directory test COVERAGE=1 TESTS= || true; fi
	@dv/coverage/coverage.sh

# Mutants (dv/mutants): one check per row of the table, up to JOBS at once.
MUTANT_IDS := $(shell sed -n 's/^\(m[0-9][0-9]*\) | .*/\1/p' dv/mutants/mutants.list 2>/dev/null)
MUTANT_CHECKS := $(MUTANT_IDS:%=mutant-%)
.PHONY: mutants $(MUTANT_CHECKS)
mutants:
	@[ -n "$(MUTANT_CHECKS)" ] || { echo "FAIL  mutants  (no mutant in dv/mutants/mutants.list)"; exit 1; }
	@rm -f $(addprefix $(RES)/,$(MUTANT_CHECKS))
	@$(MAKE) --no-print-directory -O -j$(JOBS) $(MUTANT_CHECKS) || true
	@w=0; nw=; for c in $(MUTANT_CHECKS); do \
	  if [ "$$(cat $(RES)/$$c 2>/dev/null)" = waived ]; then w=$$((w + 1)); else nw="$$nw $$c"; fi; \
	done; \
	echo "$$w waived (reasons in dv/mutants/mutants.list; at most 2 allowed)"; \
	if [ $$w -gt 2 ]; then echo "fail" > $(RES)/mutants-waivers; nw="$$nw mutants-waivers"; \
	  echo "FAIL  mutants-waivers  (more than 2 waived)"; fi; \
	$(call summary,$$nw)

# A mutant's check passes when it is killed or proved equivalent; a waived survivor is
# reported WAIVED and counted neither as passed nor as failed. Its test is built in the copy
# as make ci's test target builds it (with coverage, MUTANT_COVERAGE=1) and with this
# tree's compiler cache, so that the C++ of every file the mutant leaves as it is comes
# from the cache of the test run; only the changed files are compiled again.
MUTANT_COVERAGE ?= 1
$(MUTANT_CHECKS): mutant-%:
	@mkdir -p $(LOG) $(RES); rm -f $(RES)/$@; \
	env -u MAKEFLAGS -u MFLAGS CCACHE_DIR=$${CCACHE_DIR:-$(CURDIR)/build/ccache} \
	  COVERAGE=$(MUTANT_COVERAGE) dv/mutants/run_mutant.sh $* > $(LOG)/$@.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ]; then echo pass > $(RES)/$@; echo "PASS  $@"; \
	elif [ $$rc -eq 3 ]; then echo waived > $(RES)/$@; echo "WAIVED $@"; \
	else echo fail > $(RES)/$@; echo "FAIL  $@  (log: $(LOG)/$@.log)"; fi; \
	tail -n 1 $(LOG)/$@.log | sed 's/^/      /'

# The last "N passed, N failed" of each target is added up; a target that fails without
# counting a failure, or prints no such line, counts as one failure. The tests are built
# once, with coverage, and make coverage reads their runs. Each target's time is printed.
CI_TARGETS := lint test elab coverage formal mutants
ci:
	@mkdir -p build; p=0; f=0; k=0; \
	for t in $(CI_TARGETS); do \
	  echo "== make $$t"; args=; \
	  [ $$t = test ] && args=COVERAGE=1; [ $$t = coverage ] && args=COVERAGE_REUSE=1; \
	  s=$$(date +%s); \
	  $(MAKE) --no-print-directory $$t $$args 2>&1 | tee build/ci-$$t.log; rc=$${PIPESTATUS[0]}; \
	  echo "== make $$t: $$(( $$(date +%s) - s )) s"; \
	  last=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' build/ci-$$t.log | tail -n 1); \
	  if [ -z "$$last" ]; then echo "FAIL  $$t  (no result line)"; f=$$((f + 1)); continue; fi; \
	  set -- $$last; p=$$((p + $$1)); f=$$((f + $$3)); \
	  if [ $$rc -ne 0 ] && [ $$3 -eq 0 ]; then \
	    echo "FAIL  $$t  (exit status $$rc)"; f=$$((f + 1)); fi; \
	  kf=$$(sed -n 's/^\([0-9]*\) known failures$$/\1/p' build/ci-$$t.log | tail -n 1); \
	  k=$$((k + $${kf:-0})); \
	done; \
	echo "== make ci: $(CI_TARGETS)"; \
	echo "$$k known failures"; \
	echo "$$p passed, $$f failed"; [ $$f -eq 0 ]

clean:
	rm -rf build/log build/results build/tests build/ccache build/ci-*.log build/coverage \
	  build/mutants $(PROG_BUILD)
