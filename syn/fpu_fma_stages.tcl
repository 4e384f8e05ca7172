# Worst setup path into each stage of the FMA pipe (wh_fpu_fma synthesized alone by
# make synth SYN_TOPS=wh_fpu_fma SYN_FLOW_ARGS=SYN_FLIST=rtl/fpu/wh_fpu.f), from registers
# and from input ports, at the slow corner; the stage budget of the FPU chapter. Run by the
# flow's `run` target on that netlist:
#   make -C build/synth/vision_host/wh_fpu_fma -f $FLOW_HOME/Makefile \
#     DESIGN_CONFIG=$PWD/syn/config.mk SYN_CONFIG=vision_host SYN_TOP=wh_fpu_fma \
#     SYN_FLIST=rtl/fpu/wh_fpu.f run RUN_SCRIPT=$PWD/syn/fpu_fma_stages.tcl
# Registers are found by their RTL names: s2_* (written by stage 1), s3_* (stage 2), s4_*
# (stage 3), res_* and res_o (stage 4), u_ws/* (the waiting station).
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb wh_timing.sdc

foreach {stage pattern} {1 {s2_* u_s2*} 2 {s3_* u_s3*} 3 {s4_* u_s4*} 4 {res_* res_o* u_res*}
  station {u_ws/*}} {
  set ends {}
  foreach p $pattern {
    set ends [concat $ends [get_cells -quiet -hierarchical $p]]
  }
  foreach {from start} [list registers [all_registers] inputs [all_inputs]] {
    puts "wh_fma_stage: stage $stage, from $from"
    report_checks -path_delay max -from $start -to $ends -format end -group_path_count 1
  }
}
puts "wh_fma_stage: done"
