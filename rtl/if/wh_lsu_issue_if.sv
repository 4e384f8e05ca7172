// wh_lsu_issue_if: operands of memory instructions from execute to the LSU, and load
// results from the LSU back to the register file.
//
// Load pipeline (port P4): SL at S, RF S+1 in execute, ld_valid at S+2 with the base
// register value and the uop; the LSU adds the immediate (AGU, S+2), translates and reads
// the cache in S+3, and returns the data in S+4 on ld_wb (written in S+5, the consumer's
// EX, through the bypass). ld_slot is the speculation slot given by the scheduler. A load
// reaches S+2 only once every load it was woken by has resolved (the scheduler's timing,
// checked in execute), so it carries no speculative load set.
// Store pipeline (port P5, or lane 1 for a store tail): st_valid with base and data, or,
// with st_addr_computed, the address already computed by lane 1 in base. The scheduler
// never issues both in one cycle. Killed or squashed instructions are never sent.
interface wh_lsu_issue_if;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // Load issue (S+2)
  logic ld_valid;
  exe_uop_t ld_uop;
  xlen_t ld_base;
  logic [$clog2(LD_SPEC_SLOTS)-1:0] ld_slot;
  // Store issue
  logic st_valid;
  exe_uop_t st_uop;
  xlen_t st_base;
  logic st_addr_computed;
  logic st_data_valid;        // a store tail may bring its data one cycle later
  xlen_t st_data;
  // Load result (S+4)
  reg_write_t ld_wb;

  modport exe(
      output ld_valid, ld_uop, ld_base, ld_slot,
      output st_valid, st_uop, st_base, st_addr_computed, st_data_valid, st_data,
      input ld_wb
  );
  modport lsu(
      input ld_valid, ld_uop, ld_base, ld_slot,
      input st_valid, st_uop, st_base, st_addr_computed, st_data_valid, st_data,
      output ld_wb
  );
endinterface
