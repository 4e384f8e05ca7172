// wh_mpt_if: MOP pointer table read with the fetch block.
//
// The fetch unit presents the block address at IF0 (rd_valid, rd_vaddr); in IF1 the table
// returns a pointer for each of the block's FETCH_PARCELS parcel positions (rd_ptr, all
// invalid on a table miss or with grouping disabled). The pointer of an instruction is the
// one at the position of its first parcel. The table is owned by the decode unit, which
// trains it; its content is a hint that formation re-checks.
interface wh_mpt_if;
  import wh_core_pkg::*;

  logic rd_valid;
  vaddr_t rd_vaddr;
  mop_ptr_t [FETCH_PARCELS-1:0] rd_ptr;

  modport frontend(output rd_valid, rd_vaddr, input rd_ptr);
  modport mpt(input rd_valid, rd_vaddr, output rd_ptr);
endinterface
