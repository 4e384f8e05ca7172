`verilator_config
// Waivers for `verilator --lint-only -Wall` on the shipped configurations (make lint).
// Each waiver is one lint_off line naming the rule, the file and, where it can, the signal
// (-match), with the reason in a comment above it. -file patterns match the path as the
// file lists give it (relative to the repository root).

// The packages define complete encoding sets (opcodes, CSR addresses, fields, causes) and
// configuration limits; a design uses only some of each, so an unused package constant
// is not a fault. Parameters and localparams of modules stay checked.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/*_pkg.sv"

// cfg_check tests only the fields of the configuration record that have constraints; the
// other fields of its argument are free.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/wh_cfg_pkg.sv" -match "*function variable*'cfg'*"

// `interrupt` is the field name the privileged architecture uses for a trap's interrupt
// bit; the warning only says that Verilator renames the symbol in the C++ it generates.
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/wh_core_pkg.sv" -match "*'interrupt'*"

// Load-store unit. The issued uops (exe_uop_t) carry fields for every unit (operand
// registers, branch tag, FTQ position, the other queue's index) that the LSU pipeline does
// not read; the WB stage does not need to know where TR read the address from; the head
// engine keeps the captured record whole although its valid bit is only the capture strobe.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/wh_lsu_pipe.sv" -match "*'ld_uop'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/wh_lsu_pipe.sv" -match "*'st_uop'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/wh_lsu_wb.sv" -match "*'op'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/wh_lsu_head.sv" -match "*'cap_q'*"

// Front end (rtl/frontend). Index types of wh_core_pkg are sized for the largest
// configuration; in a smaller one the high bits of these FTQ indices and of the return-stack
// pointer are zero and not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_ftq.sv" -match "*'fix_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_ftq.sv" -match "*'release_idx_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_bp_train.sv" -match "*'ftq_head_idx_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_ras.sv" -match "*'restore_ptr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_ras.sv" -match "*'restore_ckpt_ptr'*"
// The FTQ reads entries by index; the fetch pointer's wrap bit serves only wh_fetch.
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_ftq.sv" -match "*'fetch_ptr_i'*"
// A kill record carries the checkpoint and ROB fields for rename and the ROB; the FTQ and
// training read only its FTQ position, length, type, direction and target.
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_ftq.sv" -match "*'kill_resolve_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_bp_train.sv" -match "*'kill_resolve_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_bp_train.sv" -match "*'res'*"
// Training reads only the prediction fields it decides on, and the pc bits that form the
// BTB set, the partial tag and the counter row.
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_bp_train.sv" -match "*'pred'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_bp_train.sv" -match "*'start_pc'*"
// IF0 needs only the start pc and the taken transfer's position and length of an entry.
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_fetch.sv" -match "*'ftq_wr_block_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wh_fetch.sv" -match "*'entry_pred'*"

// A user of a common cell leaves an output it does not need unconnected by name, e.g.
// the count of wh_fifo_sync when push_ready already bounds the queue; the empty
// connection is intended.
lint_off -rule PINCONNECTEMPTY

// Interface signals that some instances of an interface do not read. The FTQ read port
// gives a block's start and predicted next PC; the ROB's and the MOP detector's ports read
// only the start. The MOP pointer table is indexed and tagged by the 16-byte block address
// (bits 3:0 are the offset in the block). The I-cache's wh_mem_if never writes, so nothing
// reads the write-channel handshakes the bus interface drives on it, nor, as it makes no
// exclusive access, the EXOKAY of its read beats. SFENCE.VMA selects a
// page (the page offset of its address is ignored, as the privileged architecture says).
// Page-table entries are 8-byte aligned, so the low address bits of a walker read are zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wh_ftq_read_if.sv" -match "*'rd_next_pc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wh_mpt_if.sv" -match "*'rd_vaddr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wh_mem_if.sv" -match "*'wr_req_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wh_mem_if.sv" -match "*'wr_data_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wh_mem_if.sv" -match "*'wr_resp_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wh_mem_if.sv" -match "*'rd_resp_exokay'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wh_sfence_if.sv" -match "*'vaddr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wh_ptw_if.sv" -match "*'req_paddr'*"
// The store-set holds have one position per dispatch slot of the widest configuration;
// the positions from decode_width on are driven zero and not read (bringup-min: 2 of 4).
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wh_wakeup_if.sv" -match "*'stset_hold'*"
