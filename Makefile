# Whistler-CPU build and checks. Run from the repository root.
#
#   make lint   verilator --lint-only -Wall and slang on each shipped configuration,
#               and Verible's format check over every .sv/.svh in rtl/ and dv/
#   make elab   Yosys reads each configuration and fails on an unintended latch, a
#               combinational loop, an undriven or a multiply driven net (syn/elab.ys)
#   make test   builds and runs every test of dv/tests.list (dv/run_tests.sh);
#               make test TESTS="name ..." runs only those
#   make regress SEEDS=N  the random top-level test on N more seeds in each configuration
#               (seeds SEED0.. , default 1000; plain, traps, interrupts and halt requests,
#               AXI stress in turn; privilege drawn from the seed); not part of make ci
#   make ci     lint, test and elab; ends with the line "N passed, N failed" summed over
#               the checks (each lint or elab configuration, the program build and each
#               test is one check)
#   make formal SymbiYosys proofs of small control blocks, one check per dv/formal/*.sby;
#               make formal-faults shows that each proof fails on the planted faults of
#               dv/formal/faults.list, applied to copies of the cells (dv/formal/README.rst);
#               neither is part of make ci
#   make synth  the OpenROAD flow's synthesis of vision-host (syn/config.mk, syn/wh_core.sdc)
#               and static timing at the slow corner (syn/timing.tcl): worst setup slack
#               per clock, cell count and area, worst paths in build/synth/<config>/<top>/
#               reports/; make synth SYN_TOPS="wh_issue wh_rename ..." synthesizes units
#   make pnr    the flow from synthesis to routing of bringup-min (wh_core), with the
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
export JOBS VERILATOR

LOG := build/log
RES := build/results

LINT_CHECKS := $(CONFIGS:%=lint-verilator-%) $(CONFIGS:%=lint-slang-%) lint-verible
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
PNR_TOP ?= $(TOP)
SYN_BUILD := build/synth
SYN_FLOW_ARGS ?=
SYN_CHECKS := $(SYN_TOPS:%=synth-vision_host-%)
PNR_CHECKS := pnr-bringup_min-$(PNR_TOP)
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
	  sed -n 's/^/  /p' $(call flow_reports,vision_host,$$t)/wh_timing.rpt 2>/dev/null | \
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
	@sed -n 's/^/  /p' $(call flow_reports,bringup_min,$(PNR_TOP))/wh_signoff.rpt 2>/dev/null
	@$(call summary,$(PNR_CHECKS))

# The flow to the final stage, then syn/signoff.tcl on the routed design; it fails on an
# unrouted net, a router DRC violation or a negative setup or hold slack at either corner.
$(PNR_CHECKS): pnr-bringup_min-%:
	$(call check,$@,$(call flow,bringup_min,$*,NUM_CORES=$(JOBS) finish) && \
	  $(call flow,bringup_min,$*,run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl \
	    RUN_LOG_NAME_STEM=wh_signoff) && \
	  grep -q '^wh_signoff: pass' $(call flow_logs,bringup_min,$*)/wh_signoff.log)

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
	@rm -f $(addprefix $(RES)/,$(FORMAL_CHECKS))
	@$(MAKE) --no-print-directory -O -j$(JOBS) $(FORMAL_CHECKS) || true
	@$(call summary,$(FORMAL_CHECKS))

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

# The last "N passed, N failed" of each target is added up; a target that fails without
# counting a failure, or prints no such line, counts as one failure.
ci:
	@mkdir -p build; p=0; f=0; k=0; \
	for t in lint test elab; do \
	  echo "== make $$t"; \
	  $(MAKE) --no-print-directory $$t 2>&1 | tee build/ci-$$t.log; rc=$${PIPESTATUS[0]}; \
	  last=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' build/ci-$$t.log | tail -n 1); \
	  if [ -z "$$last" ]; then echo "FAIL  $$t  (no result line)"; f=$$((f + 1)); continue; fi; \
	  set -- $$last; p=$$((p + $$1)); f=$$((f + $$3)); \
	  if [ $$rc -ne 0 ] && [ $$3 -eq 0 ]; then \
	    echo "FAIL  $$t  (exit status $$rc)"; f=$$((f + 1)); fi; \
	  kf=$$(sed -n 's/^\([0-9]*\) known failures$$/\1/p' build/ci-$$t.log | tail -n 1); \
	  k=$$((k + $${kf:-0})); \
	done; \
	echo "== make ci: lint, test and elab"; \
	echo "$$k known failures"; \
	echo "$$p passed, $$f failed"; [ $$f -eq 0 ]

clean:
	rm -rf build/log build/results build/tests build/ccache build/ci-*.log $(PROG_BUILD)
