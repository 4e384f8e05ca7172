# Timing constraints of wh_core, and of one unit synthesized alone (unit-by-unit flow).
# Units of the ASAP7 libraries: ps.
#
# wh_core: core_clk 400 MHz and sys_clk 250 MHz, asynchronous to each other. Every path
# between them goes through a common crossing cell (wh_sync_2ff, wh_fifo_async,
# wh_sync_handshake, wh_reset_sync); the exceptions below name those cells' flops.
# A unit top has one clock port, clk, which is core_clk.

set core_period 2500.0
set sys_period 4000.0

# ----------------------------------------------------------------------------------------
# Port budgets
#
# Top-level ports of wh_core, and the system port (sys.*) of the AXI bridge alone: the SoC
# share. The SoC's launch logic and wiring take soc_share of the period before an input,
# its capture logic and wiring soc_share after an output.
#
# Unit boundaries: every signal between two units of wh_core has one arrival budget A,
# the fraction of the period after the clock edge at which it is valid at the boundary.
# The unit that drives it gets output delay (1 - A) x T, every unit that reads it input
# delay A x T. The segments of any path through the boundaries of several units then add
# up to one period: a path from a register of unit P to a register of unit C takes at most
# A x T in P and (1 - A) x T in C, and a unit that passes a signal from an input (budget
# A_in) to an output (A_out) in the same cycle has A_out - A_in for it. A signal without
# an entry has the default, half the period on each side; an entry moves the split to the
# side with the longer logic. Keys are <interface>.<signal> with the instance names of
# wh_core's interfaces, or top.<net> for a net of wh_core that is no interface (the first
# entry that matches, as a glob pattern, applies).
#
# Reference: the delays of a port are counted from the clock edge as one register of the
# block sees it (-reference_pin: the clock pin of the block's first register of that clock
# by name, a standard cell, not a RAM macro). The driver and the readers of a boundary
# signal sit on one clock tree in wh_core, balanced with the block's own registers, so
# their clock arrives with the block's insertion delay; the SoC's registers are balanced
# with it likewise. Before clock tree synthesis the clock is ideal and the reference adds
# nothing; after it, the tree's insertion delay cancels between the two sides of a port
# instead of being given to the inputs and taken from the outputs.
#
# Hold: every port also has a minimum delay of 0 (hold_delay) from that reference. A
# neighbouring register's output changes no earlier than the clock reaches it, and the
# clock-to-output time is not counted (no credit for it): an input is taken to change at
# the reference edge, and the block's own clock skew, hold times and the flow's hold margin
# are checked against its input paths. An output is required not to change before the
# reference edge; the reader's input check, made with the same 0, covers the rest of the
# path. A minimum delay of 0 at the ideal clock port instead would take the block's whole
# insertion delay as the hold requirement of every input: tried first, the clock tree
# step's hold repair ran out of its buffer limit on the CSR unit and the PMU.
# ----------------------------------------------------------------------------------------
set soc_share 0.3
set hold_delay 0.0

# Entries (A, then the reason). Early (small A): the driver's flop or one gate, so that the
# readers, which pass the signal on in the same cycle or have long logic behind it, get
# the rest. Late (large A): the reader takes the signal into a register with little
# logic, so that the driver, or a unit that passes it through, gets the rest.
# key                          A     reason ({}: that of the entry above)
set wh_budgets {
  top.core_debug_req           0.10  {wh_core's synchronizer flop; the CSR unit passes it
                                      on as trap.debug_req}
  top.core_irq_*               0.10  {wh_core's synchronizer flops and mtime handshake
                                      register; the CSR unit reads them into
                                      csr_access.resp_rdata and pmu_csr.wr_data}
  top.core_mtime               0.10  {}
  top.hart_id                  0.10  {ports of wh_core, static while reset is released
                                      (false paths there); read like the above}
  top.boot_addr                0.10  {}
  top.sys_ready                0.10  {wh_core's synchronizer flop; the bus interface gates
                                      its request readies with it}
  top.core_rst_sync_n          0.20  {wh_core's reset synchronizer flops; the tree to the
                                      unit's registers is the unit's}
  top.sys_rst_sync_n           0.20  {}
  flush.valid                  0.20  {ROB registers; execute passes flush.valid on into
                                      lsu_issue.st_base, the LSU into its wakeups and
                                      completions}
  flush.kind                   0.20  {}
  flush.pc                     0.20  {}
  flush.fence_i                0.20  {}
  flush.dcache_clean_req       0.20  {}
  flush.icache_inval_done      0.10  {an I-cache register; the front end's next request
                                      follows it}
  branch.kill*                 0.15  {registers of execute (wh_execute_kill: kill and its
                                      record kill_resolve); the LSU passes kill on into its
                                      D-cache and DTLB requests, completions, wakeups and
                                      events, the front end repairs its return stack with
                                      the record}
  wakeup.ld_resolve            0.15  {an LSU register (S+5); execute passes it on into
                                      lsu_issue.st_base, the scheduler has its free count
                                      behind it}
  issue.div_ready              0.20  {the dividers' idle state in execute; the scheduler's
                                      select and free count follow it}
  issue.fdiv_ready             0.20  {}
  decode.valid                 0.20  {decode's output register; rename's first stage has
                                      its decode behind it}
  decode.uop                   0.20  {}
  decode.ready                 0.15  {rename's skid register; decode passes it on as
                                      fetch.ready}
  fetch.ready                  0.30  {decode.ready through one gate of decode}
  lsq_alloc.*_free_count       0.20  {LSU and ROB registers (a gate); rename passes the
                                      free counts on into iq_alloc.entry}
  lsq_alloc.*_tail             0.20  {}
  rob_alloc.free_count         0.20  {}
  rob_alloc.tail               0.20  {}
  csr_status.trig              0.30  {the CSR unit's trigger record through its enable
                                      decode; the readers register their compares}
  csr_status.*                 0.20  {CSR registers; the LSU passes mwhctl on into
                                      lsu_issue.ld_wb}
  commit.head                  0.20  {a ROB register; the LSU passes it on into
                                      dtlb.req_nonspec}
  commit.slot                  0.60  {the ROB's retirement decision, also from
                                      trap.irq_pending and trap.debug_req in the same
                                      cycle; its readers register it}
  commit.head_valid            0.35  {the ROB's head state, also from trap.debug_step and
                                      trap.debug_req; the LSU passes it on into
                                      dtlb.req_nonspec}
  commit.sq_empty              0.20  {an LSU register; the ROB passes it on as
                                      trap.sq_empty}
  trap.sq_empty                0.30  {commit.sq_empty through the ROB}
  trap.irq_pending             0.20  {CSR registers (trap.debug_req one gate after
                                      top.core_debug_req); the ROB's retirement decision
                                      follows them into commit.slot, commit.head_valid and
                                      trap.fflags_accrue}
  trap.irq_cause               0.20  {}
  trap.debug_req               0.20  {}
  trap.debug_step              0.20  {}
  trap.wfi_wakeup              0.20  {}
  trap.priv                    0.20  {}
  trap.debug_mode              0.20  {}
  trap.tsr                     0.20  {}
  trap.tw                      0.20  {}
  trap.ebreak_debug            0.20  {}
  trap.trap_valid              0.20  {the ROB's event register (wh_rob_event); the CSR
                                      unit computes trap.target_pc and target_priv from it}
  trap.trap_interrupt          0.20  {}
  trap.trap_cause              0.20  {}
  trap.xret_valid              0.20  {}
  trap.xret_op                 0.20  {}
  trap.debug_entry             0.20  {}
  trap.debug_cause             0.20  {}
  trap.target_pc               0.80  {the trap vector, xepc or dpc from the event above;
                                      the ROB takes it into its flush register}
  trap.target_priv             0.80  {}
  trap.fflags_accrue           0.80  {the OR over the retiring slots, after the retirement
                                      decision; the CSR unit takes it into fflags and
                                      mstatus.FS}
  trap.fp_dirty                0.80  {}
  sfence.busy                  0.20  {the L2 TLB's invalidation state in the MMU; the CSR
                                      unit passes it on into csr_access.resp_valid}
  pmu_csr.rd_addr              0.12  {a CSR register; the monitor reads a counter with it}
  pmu_csr.rd_hit               0.42  {the monitor's read multiplexer after rd_addr; the
                                      CSR unit passes it on into csr_access.resp_rdata and
                                      pmu_csr.wr_data}
  pmu_csr.rd_data              0.42  {}
  pmu_csr.wr_data              0.60  {the CSR unit's write value after the read above; the
                                      monitor registers it}
  pmu_csr.stop_count           0.20  {CSR registers (a gate); the monitor gates its
                                      counters' increments with it}
  csr_access.resp_valid        0.55  {the CSR unit's read multiplexer, after
                                      pmu_csr.rd_data; lane 0 registers it}
  csr_access.resp_rdata        0.55  {}
  csr_access.resp_illegal      0.55  {}
  perf.*                       0.85  {the monitor registers every event; the units pass
                                      kills and readies on into their events}
  complete.load                0.55  {the LSU's completions after branch.kill; the ROB
                                      writes them into its entries}
  complete.store               0.55  {}
  complete.lsu_head            0.55  {}
  dtlb.resp_*                  0.15  {registers of the L1 TLB (the lookup and its checks
                                      are in the request cycle); the LSU passes the
                                      address on into dcache_ld.s4_paddr and its faults
                                      into dcache_ld.s4_kill}
  itlb.resp_*                  0.15  {registers of the L1 TLB, as dtlb.resp_*; the I-cache
                                      compares its tags with the address and passes the
                                      result on into icache_fetch.resp_*}
  icache_fetch.resp_*          0.45  {the I-cache's IF1 tag compare and block select after
                                      itlb.resp_*; the front end writes the block into its
                                      fetch-block queue}
  icache_fetch.retry           0.10  {an I-cache register; the front end's next request
                                      follows it}
  icache_fetch.req_ready       0.35  {the I-cache's line-write and invalidation state
                                      through a few gates; the front end passes it on into
                                      mpt.rd_valid}
  icache_fetch.req_vaddr       0.51  {the front end's IF0 address, after the redirect
                                      multiplexer (flush.valid); the I-cache passes it on
                                      into itlb.req_vaddr and its RAM address}
  icache_fetch.req_valid       0.42  {the front end's IF0 request; the I-cache passes it
                                      on, gated with its readiness, into itlb.req_valid
                                      and the enables of its RAMs}
  icache_fetch.req_*           0.45  {the front end's IF1 kill; the I-cache passes it on
                                      into itlb.req_kill}
  itlb.req_vaddr               0.535 {icache_fetch.req_vaddr through the I-cache's wires;
                                      the MMU's lookup and checks register the answer}
  itlb.req_valid               0.52  {icache_fetch.req_valid through the I-cache's gate;
                                      the MMU registers its answer with it}
  itlb.req_*                   0.50  {icache_fetch.req_* through the I-cache; the MMU
                                      registers its answer}
  dcache_ld.s4_paddr           0.25  {dtlb.resp_paddr through the LSU}
  dcache_ld.s4_kill            0.40  {the LSU's S+4 kill after branch.kill and
                                      dtlb.resp_*; the D-cache drops the access with it}
  dcache_ld.req_valid          0.55  {the LSU's S+3 request after branch.kill; the D-cache
                                      starts its tag and data reads with it, the MMU its
                                      lookup}
  dtlb.req_valid               0.55  {}
  dcache_st.req_ready          0.60  {the D-cache's store acceptance after the store-side
                                      tag read and hit; the LSU registers it}
  dcache_head.req_ready        0.70  {the D-cache's head and walker arbitration after the
                                      request (req_io, req_valid); the LSU and the MMU
                                      register it}
  ptw.req_ready                0.70  {}
  dcache_ld.resp_valid         0.30  {the D-cache's S+4 stage register; the LSU's load
                                      queue update follows it}
  dcache_ld.resp_data          0.66  {the D-cache's S+4 data: tag compare with s4_paddr,
                                      way and word select; the LSU aligns it into
                                      lsu_issue.ld_wb}
  dcache_ld.resp_replay        0.66  {the D-cache's replay decision after the tag compare
                                      with s4_paddr; the LSU's load queue update follows
                                      it}
  dcache_ld.resp_*             0.68  {the D-cache's S+4 answer: tag compare with s4_paddr,
                                      data select, replay decision; the LSU passes it on
                                      into lsu_issue.ld_wb and updates its queues}
  lsu_issue.ld_wb              0.92  {the LSU's load result after the D-cache's response;
                                      execute registers it (R_LOAD, R_FLOAD)}
  ftq_*.rd_idx                 0.30  {the readers' registers; the FTQ reads its flop array
                                      with them}
  ftq_*.rd_block_pc            0.70  {the FTQ's read multiplexer; the readers register it}
  ftq_*.rd_next_pc             0.70  {}
  core_axi.aw_ready            0.20  {the bridge's FIFO state; the bus interface passes it
                                      on into the requesters' readies}
  core_axi.ar_ready            0.20  {}
  core_axi.w_ready             0.20  {}
  icache_mem.rd_req_valid      0.30  {the requesters' request state; the bus interface's
                                      arbitration passes it on into the readies}
  icache_mem.wr_req_valid      0.30  {}
  icache_mem.wr_data_valid     0.30  {}
  dcache_mem.rd_req_valid      0.30  {}
  dcache_mem.wr_req_valid      0.30  {}
  dcache_mem.wr_data_valid     0.30  {}
  *                            0.50  {default: half the period on each side}
}

# Port names of each unit top, mapped to the keys of the table: a prefix ending in . or _
# maps every port that starts with it (the rest of the name is the signal); any other name
# maps that port alone. An interface port of a unit top is named <port>.<signal>, a flat
# port of a syn/wh_syn_*.sv wrapper <interface>_<signal>.
set wh_map_common {clk {} rst_n top.core_rst_sync_n}
set wh_port_maps [dict create]
dict set wh_port_maps wh_frontend {boot_addr top.boot_addr icache_o. icache_fetch.
  mpt_o. mpt. fetch_o. fetch. ftq_exe_rd. ftq_exe. ftq_cm_rd. ftq_commit.
  ftq_dec_rd. ftq_decode. ftq_rn_rd. ftq_rename. branch_i. branch. flush_i. flush.
  commit_i. commit. csr_i. csr_status. perf_o. perf.}
dict set wh_port_maps wh_syn_frontend [concat [dict get $wh_port_maps wh_frontend] \
  {ftq_exe_rd_ ftq_exe. ftq_cm_rd_ ftq_commit. ftq_rn_rd_ ftq_rename.}]
dict set wh_port_maps wh_icache {fetch_i. icache_fetch. tlb_o. itlb. mem_o. icache_mem.
  flush_i. flush. csr_i. csr_status.}
dict set wh_port_maps wh_decode {fetch_i. fetch. decode_o. decode. mpt_i. mpt.
  feedback_i. mop_feedback. ftq_o. ftq_decode. flush_i. flush. branch_i. branch.
  csr_status_i. csr_status. perf_o. perf.}
dict set wh_port_maps wh_rename {decode_i. decode. rob_o. rob_alloc. iq_o. iq_alloc.
  lsq_o. lsq_alloc. ftq_o. ftq_rename. branch_i. branch. flush_i. flush. commit_i. commit.
  csr_status_i. csr_status. perf_o. perf.}
dict set wh_port_maps wh_syn_rename [concat [dict get $wh_port_maps wh_rename] \
  {decode_ decode. rob_ rob_alloc. iq_ iq_alloc. lsq_ lsq_alloc. ftq_ ftq_rename.
  commit_ commit.}]
dict set wh_port_maps wh_issue {alloc_i. iq_alloc. issue_o. issue. wakeup_i. wakeup.
  branch_i. branch. flush_i. flush. commit_i. commit. feedback_o. mop_feedback.
  perf_o. perf. csr_status_i. csr_status.}
dict set wh_port_maps wh_syn_issue [concat [dict get $wh_port_maps wh_issue] \
  {alloc_ iq_alloc. commit_ commit.}]
dict set wh_port_maps wh_execute {issue_i. issue. wakeup_o. wakeup. complete_o. complete.
  branch_o. branch. flush_i. flush. commit_i. commit. lsu_o. lsu_issue. csr_o. csr_access.
  ftq_i. ftq_exe. prf_o. prf_read. perf_o. perf.}
dict set wh_port_maps wh_syn_execute [concat [dict get $wh_port_maps wh_execute] \
  {ftq_ ftq_exe.}]
dict set wh_port_maps wh_lsu {alloc_i. lsq_alloc. issue_i. lsu_issue. dtlb_o. dtlb.
  dcache_ld_o. dcache_ld. dcache_st_o. dcache_st. dcache_head_o. dcache_head.
  wakeup_o. wakeup. complete_o. complete. commit_i. commit. branch_i. branch.
  flush_i. flush. csr_status_i. csr_status. perf_o. perf.}
dict set wh_port_maps wh_syn_lsu [concat [dict get $wh_port_maps wh_lsu] \
  {alloc_ lsq_alloc. commit_ commit.}]
dict set wh_port_maps wh_dcache {ld_i. dcache_ld. st_i. dcache_st. head_i. dcache_head.
  ptw_i. ptw. flush_i. flush. mem_o. dcache_mem. csr_i. csr_status. perf_o. perf.
  bus_err_valid top.bus_err_valid bus_err_refill top.bus_err_refill
  bus_err_line top.bus_err_line}
dict set wh_port_maps wh_syn_dcache {ld. dcache_ld. st. dcache_st. head. dcache_head.
  ptw. ptw. flush. flush. csr. csr_status. perf. perf. mem_ dcache_mem.
  bus_err_valid top.bus_err_valid bus_err_refill top.bus_err_refill
  bus_err_line top.bus_err_line}
dict set wh_port_maps wh_mmu {itlb. itlb. dtlb. dtlb. ptw. ptw. sfence. sfence.
  status. csr_status. perf. perf.}
dict set wh_port_maps wh_syn_mmu [dict get $wh_port_maps wh_mmu]
dict set wh_port_maps wh_rob {alloc. rob_alloc. complete. complete. commit. commit.
  branch. branch. flush. flush. ftq. ftq_commit. trap. trap. trace. trace. prf. prf_read.
  perf. perf.}
dict set wh_port_maps wh_syn_rob [concat [dict get $wh_port_maps wh_rob] \
  {alloc_ rob_alloc. commit_ commit. ftq_ ftq_commit. trace_ trace. prf_ prf_read.}]
dict set wh_port_maps wh_csr {hart_id top.hart_id core_mtime top.core_mtime
  irq_m_ext top.core_irq_m_ext irq_s_ext top.core_irq_s_ext
  irq_m_timer top.core_irq_m_timer irq_m_soft top.core_irq_m_soft
  debug_req top.core_debug_req bus_err_valid top.bus_err_valid
  bus_err_refill top.bus_err_refill bus_err_line top.bus_err_line
  proto_err_valid top.proto_err_valid proto_err_cause top.proto_err_cause
  proto_err_id top.proto_err_id proto_err_more top.proto_err_more
  debug_mode top.debug_mode debug_halted top.debug_halted
  trap. trap. access. csr_access. status. csr_status. sfence. sfence. pmu. pmu_csr.}
dict set wh_port_maps wh_syn_csr [dict get $wh_port_maps wh_csr]
dict set wh_port_maps wh_pmu {perf. perf. csr. pmu_csr. branch. branch. issue. issue.
  commit. commit. flush. flush.}
dict set wh_port_maps wh_syn_pmu [concat [dict get $wh_port_maps wh_pmu] {commit_ commit.}]
dict set wh_port_maps wh_biu {sys_ready top.sys_ready icache. icache_mem.
  dcache. dcache_mem. axi. core_axi. proto_err_valid top.proto_err_valid
  proto_err_cause top.proto_err_cause proto_err_id top.proto_err_id
  proto_err_more top.proto_err_more}
dict set wh_port_maps wh_syn_biu [concat [dict get $wh_port_maps wh_biu] \
  {icache_ icache_mem. dcache_ dcache_mem.}]
# The bridge's resets come from wh_core's reset synchronizers; sys.* is the SoC's
dict set wh_port_maps wh_axi_async_bridge {core_clk {} sys_clk {} core. core_axi.
  core_rst_n top.core_rst_sync_n sys_rst_n top.sys_rst_sync_n sys. soc}

# The key of a port (the bus name without its bit index), "soc" for an SoC port, {} for a
# clock; an error for a port that the map of a mapped top does not name
proc wh_port_key {map port_name} {
  regsub {(\[[0-9]+\])+$} $port_name {} name
  set best {}
  set best_len -1
  foreach {from to} $map {
    set last [string index $from end]
    if {$last eq "." || $last eq "_"} {
      if {[string first $from $name] == 0 && [string length $from] > $best_len} {
        # A prefix mapped to an interface (ending in .) keeps the signal's name
        if {[string index $to end] eq "."} {
          set best "$to[string range $name [string length $from] end]"
        } else {
          set best $to
        }
        set best_len [string length $from]
      }
    } elseif {$name eq $from} {
      return $to
    }
  }
  if {$best_len < 0} {
    error "wh_core.sdc: port $port_name of a unit top is not in its port map"
  }
  return $best
}

# The arrival budget of a key: the first entry of the table that matches it
proc wh_budget {key} {
  foreach {pattern share reason} $::wh_budgets {
    if {[string match $pattern $key]} {
      return $share
    }
  }
  error "wh_core.sdc: no budget for $key"
}

# wh_core (and its AXI bridge alone) has core_clk and sys_clk; a unit has clk
set is_top [expr {[llength [get_ports -quiet core_clk]] > 0}]
# The top's name (the flow's DESIGN_NAME)
set design $::env(DESIGN_NAME)

if {$is_top} {
  create_clock -name core_clk -period $core_period [get_ports core_clk]
  create_clock -name sys_clk -period $sys_period [get_ports sys_clk]
} else {
  create_clock -name core_clk -period $core_period [get_ports clk]
}

# The clock of a port: the AXI4 ports, mtime and sys_rst_n of wh_core and the bridge's
# sys.* and sys_rst_n belong to sys_clk, every other port to core_clk
proc wh_port_clock {port_name} {
  foreach pattern {m_axi_* sys.* mtime* sys_rst_n} {
    if {[string match $pattern $port_name]} {
      return sys_clk
    }
  }
  return core_clk
}

# Each port's maximum delay from its budget (the SoC share, or A of its key) and the
# minimum delay hold_delay; ports of equal delay are constrained together
set delay_ports [dict create]
set in_ports [all_inputs -no_clocks]
foreach port [concat $in_ports [all_outputs]] {
  set name [get_full_name $port]
  set dir [expr {[lsearch -exact $in_ports $port] >= 0 ? "in" : "out"}]
  if {$design eq "wh_core"} {
    set key soc
  } elseif {[dict exists $wh_port_maps $design]} {
    set key [wh_port_key [concat $wh_map_common [dict get $wh_port_maps $design]] $name]
  } else {
    # A block that is not a unit of wh_core (an FP execution unit alone): every port at
    # the default budget
    set key default
  }
  if {$key eq {}} {
    continue
  }
  set clk [wh_port_clock $name]
  set period [expr {$clk eq "sys_clk" ? $sys_period : $core_period}]
  if {$key eq "soc"} {
    set share $soc_share
  } else {
    set arrival [wh_budget $key]
    set share [expr {$dir eq "in" ? $arrival : 1.0 - $arrival}]
  }
  dict lappend delay_ports [list $dir $clk [expr {$share * $period}]] $port
}
# The reference pin of a clock: the clock pin of the first of the block's standard-cell
# registers of that clock, by name (an error if it has none)
proc wh_reference_pin {clk} {
  set names {}
  foreach pin [all_registers -clock [get_clocks $clk] -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {![string match fake* [get_property $cell ref_name]]} {
      lappend names [get_full_name $pin]
    }
  }
  if {[llength $names] == 0} {
    error "wh_core.sdc: no register of $clk for the port delays' reference"
  }
  return [get_pins [lindex [lsort $names] 0]]
}
set reference_pin(core_clk) [wh_reference_pin core_clk]
if {$is_top} {
  set reference_pin(sys_clk) [wh_reference_pin sys_clk]
}
dict for {group ports} $delay_ports {
  lassign $group dir clk delay
  set ref $reference_pin($clk)
  if {$dir eq "in"} {
    set_input_delay -max $delay -clock $clk -reference_pin $ref $ports
    set_input_delay -min $hold_delay -clock $clk -reference_pin $ref $ports
  } else {
    set_output_delay -max $delay -clock $clk -reference_pin $ref $ports
    set_output_delay -min $hold_delay -clock $clk -reference_pin $ref $ports
  }
}

# Inputs are driven by a buffer and outputs see a few gate loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4.0 [all_outputs]  ;# fF

proc wh_ports {patterns} {
  return [get_ports -quiet $patterns]
}

if {$is_top} {
  # The two clocks come from unrelated sources, with no phase relation. -allow_paths
  # keeps the paths between them timed: each crossing below gets its own bound, and a
  # path between the domains that is not one of them is checked as a synchronous path
  # (at the closest pair of edges, 0.5 ns) and fails, which exposes a crossing that
  # bypasses the common cells.
  set_clock_groups -asynchronous -allow_paths -group core_clk -group sys_clk

  # Asynchronous inputs. irq_* and debug_req are levels that the SoC changes at any
  # time; each goes straight into the first flop of a wh_sync_2ff, which may go
  # metastable and is given a full cycle to resolve by the next stage.
  set levels [wh_ports {irq_m_ext irq_s_ext irq_m_timer irq_m_soft debug_req}]
  if {[llength $levels] > 0} {
    set_false_path -from $levels
  }
  # core_rst_n and sys_rst_n are asserted asynchronously (no clock may run) and reach
  # only the asynchronous clear of their wh_reset_sync; the release is resynchronized
  # by its flop chain, so the port has no timing relation to either clock. Only
  # wh_core has the reset synchronizers (and test_en); the bridge alone takes its
  # resets already synchronized, and there they are timed.
  set resets [wh_ports {core_rst_n sys_rst_n}]
  if {[llength [wh_ports test_en]] > 0} {
    set_false_path -from $resets
  }
  # boot_addr and hart_id are static: they must not change while core_rst_n is released
  set static [wh_ports {boot_addr* hart_id*}]
  if {[llength $static] > 0} {
    set_false_path -from $static
  }
  # test_en is 0 in functional operation (scan mode is not timed here): the reset
  # synchronizers' bypass multiplexers are then fixed to the synchronized reset
  if {[llength [wh_ports test_en]] > 0} {
    set_case_analysis 0 [get_ports test_en]
  }
}

# ----------------------------------------------------------------------------------------
# Crossings between core_clk and sys_clk (wh_core only; a unit has no second clock).
# Flops are named after the RTL registers, with . or / between instance names (a module
# kept by hierarchical synthesis adds /).
# ----------------------------------------------------------------------------------------
proc wh_flops {pattern} {
  return [get_cells -quiet -hierarchical -regexp $pattern]
}

if {$is_top} {
  set sync_first [wh_flops {.*u_sync_(rd|wr)_gray[./]sync_q\[0\].*}]
  set async_fifo_data [wh_flops {.*u_(aw|w|ar|b|r)_fifo[./]mem_q.*}]
  set handshake_hold [wh_flops {.*hold_q.*}]
  # The destination register of a handshake drives the cell's output directly, and
  # synthesis may name the flop after that output (dst_data) instead of dst_data_q
  set handshake_data [wh_flops {.*[./]dst_data(_q)?\[.*}]

  # Gray-coded FIFO pointers into the other domain's synchronizer: the bits of one
  # pointer may differ in delay by less than one period of the faster clock, so that a
  # sample is never more than one increment (one Gray bit) away from a true value.
  # Clock latency is not counted (the clocks are unrelated), and there is no hold
  # requirement on an asynchronous capture. The bound is set on every path into these
  # synchronizers, not only from the flops named *_gray_q: synthesis merges a Gray
  # pointer flop with an equal binary pointer flop (the top bit of the Gray code is the
  # top bit of the binary pointer), and the merged flop keeps the binary name.
  if {[llength $sync_first] > 0} {
    set_max_delay $core_period -ignore_clock_latency -to $sync_first
    set_false_path -hold -to $sync_first
  }
  # FIFO entries are read in the other domain only after the write pointer that covers
  # them has crossed (at least two destination cycles): their path must settle within
  # one period of the faster clock.
  if {[llength $async_fifo_data] > 0} {
    set_max_delay $core_period -ignore_clock_latency -from $async_fifo_data \
      -to [get_clocks {core_clk sys_clk}]
    set_false_path -hold -from $async_fifo_data
  }
  # The handshake's holding register is stable from capture until the acknowledge has
  # returned; the destination copies it two or three cycles after the request rises.
  # One core period bounds its skew well inside that window.
  if {[llength $handshake_hold] > 0} {
    set_max_delay $core_period -ignore_clock_latency -from $handshake_hold \
      -to $handshake_data
    set_false_path -hold -from $handshake_hold -to $handshake_data
  }
  # Every other path into the first flop of a synchronizer (a request, an acknowledge,
  # a status level) is a single bit whose capture may go metastable by design: no timing
  # relation exists, and the next synchronizer stage resolves it.
  set sync_first_bit [wh_flops {.*sync_q\[0\].*}]
  foreach cell [wh_flops {.*u_sync_(rd|wr)_gray[./]sync_q\[0\].*}] {
    set sync_first_bit [lsearch -all -inline -not -exact $sync_first_bit $cell]
  }
  if {[llength $sync_first_bit] > 0} {
    set_false_path -to $sync_first_bit
  }
}
