// wh_tb_pkg: the class-based top-level verification environment of wh_core (plain
// classes, mailboxes and virtual interfaces). One class per file, included here in
// dependency order. The reference model comes from wh_model_pkg (dv/model).
package wh_tb_pkg;
  import wh_model_pkg::*;

  `include "wh_tb_rng.sv"
  `include "wh_tb_status.sv"
  `include "wh_tb_err_region.sv"
  `include "wh_tb_cfg.sv"
  `include "wh_tb_clock_count.sv"
  `include "wh_tb_mem.sv"
  `include "wh_tb_rv_asm.sv"
  `include "wh_tb_insn_info.sv"
  `include "wh_tb_io.sv"
  `include "wh_tb_axi_txn.sv"
  `include "wh_tb_axi_slave.sv"
  `include "wh_tb_axi_master.sv"
  `include "wh_tb_mtime_agent.sv"
  `include "wh_tb_irq_agent.sv"
  `include "wh_tb_debug_agent.sv"
  `include "wh_tb_trace_cycle.sv"
  `include "wh_tb_trace_monitor.sv"
  `include "wh_tb_qemu_log.sv"
  `include "wh_tb_trace_replay.sv"
  `include "wh_tb_coverage.sv"
  `include "wh_tb_scoreboard.sv"
  `include "wh_tb_watchdog.sv"
  `include "wh_tb_elf.sv"
  `include "wh_tb_perf.sv"
  `include "wh_tb_rand_cfg.sv"
  `include "wh_tb_rand_stream.sv"
  `include "wh_tb_env.sv"
  `include "wh_tb_test_base.sv"
  `include "wh_tb_test_program.sv"
  `include "wh_tb_test_kernels.sv"
  `include "wh_tb_test_random.sv"
  `include "wh_tb_test_reset.sv"
endpackage
