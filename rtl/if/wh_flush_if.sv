// wh_flush_if: flush from commit (CM), and fence.i invalidation.
//
// valid for one cycle drops every instruction in flight in every unit (the committed
// state is kept: committed stores in the store queue still drain). kind says why; pc is
// where fetch restarts: the trap vector, the instruction to refetch, xepc or the debug
// halt address. fence_i (with a FLUSH_REFETCH flush) also invalidates the I-cache and the
// MOP pointer table. The ROB raises fence_i only after the D-cache has written back its
// dirty lines (dcache_clean_req held until dcache_clean_done), so that instruction refills
// see the stores older than the FENCE.I; the front end does not fetch until
// icache_inval_done.
interface wh_flush_if;
  import wh_core_pkg::*;

  logic valid;
  flush_kind_e kind;
  vaddr_t pc;
  logic fence_i;
  logic icache_inval_done;
  logic dcache_clean_req;
  logic dcache_clean_done;

  modport rob(
      output valid, kind, pc, fence_i, dcache_clean_req,
      input icache_inval_done, dcache_clean_done
  );
  modport icache(input valid, kind, pc, fence_i, output icache_inval_done);
  modport dcache(input valid, kind, pc, dcache_clean_req, output dcache_clean_done);
  modport sink(input valid, kind, pc, fence_i, icache_inval_done);
endinterface
