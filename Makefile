# Whistler-CPU build and checks. Run from the repository root.
#
#   make lint   verilator --lint-only -Wall and slang on each shipped configuration,
#               and Verible's format check over every .sv/.svh in rtl/ and dv/
#   make elab   Yosys reads each configuration and fails on an unintended latch, a
#               combinational loop, an undriven or a multiply driven net (syn/elab.ys)
#   make test   builds and runs every test of dv/tests.list (dv/run_tests.sh);
#               make test TESTS="name ..." runs only those
#   make ci     lint, test and elab; ends with the line "N passed, N failed" summed over
#               the checks (each lint or elab configuration, the program build and each
#               test is one check)
#
# Each lint or elab check prints one line, PASS or FAIL with its log under build/log/,
# and each target ends with "N passed, N failed". A check that cannot run (missing tool,
# missing file, crash) fails. Up to JOBS checks or test builds run at once.

SHELL := bash
JOBS ?= 2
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

.PHONY: all lint elab test ci clean $(LINT_CHECKS) $(ELAB_CHECKS)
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

# Test programs: dv/tests/cases/programs.mk builds each program (ELF, memory image, QEMU
# commit log) and adds them to `programs`; programs-qemu-check also checks that each one
# passes on QEMU. The tests need them, so `test` runs that first as one more check.
include dv/tests/cases/programs.mk

test:
	$(call check,programs,$(MAKE) --no-print-directory -j$(JOBS) programs-qemu-check)
	@CHECK_RESULTS=$(RES)/programs dv/run_tests.sh $(TESTS)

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
