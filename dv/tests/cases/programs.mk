# Directed test programs: build (ELF, hex image for the bench memory,
# disassembly) and reference commit logs from QEMU's virt machine, which stands
# in for Spike (not available to the build). Included by the top-level Makefile; paths are
# relative to the repository root.
#   make programs              every ELF, .hex, .dis and qemu.commits
#   make programs-qemu-check   every QEMU-run program must end with the
#                              finisher pass value (QEMU exit status 0) and
#                              print PASS; a time-out is a failure
# Output: $(PROG_BUILD)/<name>/{<name>.elf,<name>.hex,<name>.dis,qemu.commits}

PROG_DIR ?= dv/tests/cases
PROG_SCRIPTS ?= dv/tests/scripts
PROG_BUILD ?= build/programs
PROG_CROSS ?= riscv64-unknown-elf-
PROG_CC := $(PROG_CROSS)gcc
PROG_OBJCOPY := $(PROG_CROSS)objcopy
PROG_OBJDUMP := $(PROG_CROSS)objdump
PROG_NM := $(PROG_CROSS)nm
PROG_QEMU ?= qemu-system-riscv64
PROG_QEMU_TIMEOUT ?= 120

PROG_ARCH_FLAGS := -march=rv64imafdc_zicsr_zifencei -mabi=lp64 -mcmodel=medany
PROG_CFLAGS := $(PROG_ARCH_FLAGS) -O2 -nostdlib -nostartfiles -ffreestanding \
  -fno-tree-loop-distribute-patterns -Wall -Wextra -Werror -I$(PROG_DIR)
PROG_LDFLAGS := -static -T $(PROG_DIR)/link.ld -Wl,--no-warn-rwx-segments
PROG_COMMON := $(PROG_DIR)/crt0.S $(PROG_DIR)/link.ld $(PROG_DIR)/wh_test.h $(PROG_DIR)/wh_sv39.h \
  $(PROG_DIR)/wh_trig.h $(PROG_DIR)/programs.mk

# Programs run on QEMU and on the bench.
PROG_NAMES := rv64i_alu rv64i_branch rv64i_mem rv64m rv64a rvc zicsr traps \
  misaligned fencei add_chain sort crc32 linked_list matmul \
  smode_kernel interrupts pair_corners pmu_csr priv_mstatus load_use stream \
  debug_triggers stset_alias \
  mmu_dirty_spec lrsc_evict mmu_pte_rewrite
# Bench only: programs that use the core's custom CSRs (QEMU has no mwhctl) or whose
# interrupts depend on the core's timing (corner_irq_between_pair).
# sscofpmf: QEMU 10's Sscofpmf (TCG) keeps mie.LCOFIE at 0 after a write of 1 and
# reads sip.LCOFIP as 0 while mip.LCOFIP is set and delegated, so the delegated
# counter-overflow interrupt cannot be taken there; the program is bench only.
# triggers: QEMU 10 executes no further instruction (time-out) after the mret that
# returns to an instruction whose execute trigger the M-mode handler has disabled;
# the program is bench only; triggers_chain for the same reason.
# dcache_secondary: checks the core's D-cache miss counts (events 30 and 31), which QEMU
# does not model.
# pmu_events: QEMU does not keep the mode-inhibit bits of mhpmevent as the registers
# chapter does, and the bench compares the core's counter values, not QEMU's.
PROG_BENCH_ONLY := add_chain_nogroup sscofpmf triggers corner_irq_between_pair \
  triggers_chain dcache_secondary pmu_events

# Source and extra flags of a program whose source is not <name>.c or <name>.S.
PROG_SRC_add_chain_nogroup := $(PROG_DIR)/add_chain.S
PROG_DEFS_add_chain_nogroup := -DWH_GROUPING_OFF

PROG_ALL := $(PROG_NAMES) $(PROG_BENCH_ONLY)
PROG_SRC_OF = $(or $(PROG_SRC_$(1)),$(wildcard $(PROG_DIR)/$(1).c $(PROG_DIR)/$(1).S))

define PROG_RULES
$(PROG_BUILD)/$(1)/$(1).elf: $(call PROG_SRC_OF,$(1)) $(PROG_COMMON)
	@mkdir -p $$(@D)
	$(PROG_CC) $(PROG_CFLAGS) $(PROG_DEFS_$(1)) $(PROG_LDFLAGS) -o $$@ \
	  $(PROG_DIR)/crt0.S $(call PROG_SRC_OF,$(1))

$(PROG_BUILD)/$(1)/$(1).hex: $(PROG_BUILD)/$(1)/$(1).elf
	$(PROG_OBJCOPY) -O verilog $$< $$@

$(PROG_BUILD)/$(1)/$(1).dis: $(PROG_BUILD)/$(1)/$(1).elf
	$(PROG_OBJDUMP) -d $$< > $$@

$(PROG_BUILD)/$(1)/qemu.commits: $(PROG_BUILD)/$(1)/$(1).elf $(PROG_SCRIPTS)/run_qemu.sh \
    $(PROG_SCRIPTS)/qemu_log_to_commits.py
	QEMU=$(PROG_QEMU) NM=$(PROG_NM) $(PROG_SCRIPTS)/run_qemu.sh $$< $$(@D) \
	  $(PROG_QEMU_TIMEOUT)
endef
$(foreach p,$(PROG_ALL),$(eval $(call PROG_RULES,$(p))))

PROG_IMAGES := $(foreach p,$(PROG_ALL),$(addprefix $(PROG_BUILD)/$(p)/$(p),.elf .hex .dis))
PROG_COMMITS := $(foreach p,$(PROG_NAMES),$(PROG_BUILD)/$(p)/qemu.commits)

.PHONY: programs programs-qemu-check
programs: $(PROG_IMAGES) $(PROG_COMMITS)

programs-qemu-check: programs
	@fail=0; for p in $(PROG_NAMES); do \
	  d=$(PROG_BUILD)/$$p; st=$$(cat $$d/qemu.exit); \
	  if [ "$$st" = 0 ] && [ "$$(tail -n 1 $$d/qemu.uart)" = PASS ]; then \
	    echo "PASS $$p ($$(wc -l < $$d/qemu.commits) records)"; \
	  else \
	    echo "FAIL $$p (QEMU exit status $$st, UART: $$(tail -n 1 $$d/qemu.uart))"; \
	    fail=1; \
	  fi; \
	done; \
	echo "not run on QEMU (custom CSRs, or a QEMU limit stated above): $(PROG_BENCH_ONLY)"; \
	exit $$fail
