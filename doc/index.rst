wh_core specification
=====================

``wh_core`` is the Whistler-CPU application core: a Linux-capable, 4-wide
out-of-order RV64IMAFDC core (with Zicsr and Zifencei) with an Sv39 MMU, M, S
and U privilege modes, a 128-entry reorder buffer, 32 KiB non-blocking L1
instruction and data caches, a 128-bit AXI4 master port, and a macro-op
scheduler that issues dependent single-cycle pairs back to back through a
pipelined two-stage wakeup/select loop. It is built for ASAP7 with a 400 MHz
core clock and a 250 MHz AXI clock, in two shipped configurations,
vision-host and bringup-min.

This specification is what the RTL and the tests are written from. It comes
before the RTL: where it and the RTL disagree, the disagreement is a defect of
one of them, to be resolved in the specification first.

Chapters
--------

* Architecture: block diagram, units and folders, configurations, pipeline
  and cycle timing, the macro-op scheme, load speculation and replay, and the
  rules for ordering, flow control, flush and errors across units.
* Interfaces: the SystemVerilog interfaces between the units.
* Registers: every CSR, its fields, reset value and legal values, the trap
  rules and the performance events.
* Integration: top-level ports, parameters and configuration records, memory
  map, reset sequence, clock crossings, interrupt, debug and trace ports, AXI
  usage.
* Common cells: RAM wrappers, FIFOs, synchronizers, arbiters and the other
  shared cells.
* Unit microarchitecture chapters, one per unit, as they are written.
* Test plan: every feature, corner case, target and sign-off check mapped to
  its test, with its state.

.. toctree::
   :maxdepth: 2

   architecture
   interfaces
   registers
   integration
   common_cells
   uarch_frontend
   uarch_icache
   uarch_decode
   uarch_rename
   uarch_issue
   uarch_execute
   uarch_lsu
   uarch_dcache
   uarch_mmu
   uarch_biu
   uarch_rob
   uarch_fpu
   uarch_fp_core
   verification_model
   verification
   test_plan
   known_issues

Conventions
-----------

* Cycle numbers are core-clock cycles unless a sentence names ``sys_clk``.
* Stage names: BP, IF0, IF1, IF2, ID, RN1, RN2, DS, WK, SL, RF, EX, WB, CM
  (architecture chapter, section "Stages").
* Figures are those of vision-host unless a configuration is named; the
  configuration records of ``wh_cfg_pkg`` hold every size.
* Documents are cited by title and section. The macro-op scheme follows the
  dissertation *Macro-op Scheduling and Execution* (I. Kim, University of
  Wisconsin-Madison, 2004).

Status
------

Written from the customer requirements and the architecture decisions before
the RTL. Each chapter says what it was checked against. The chapters were
parsed with docutils; no statement about timing, area or performance in them
has been measured yet. The test plan gives the state of every check.
