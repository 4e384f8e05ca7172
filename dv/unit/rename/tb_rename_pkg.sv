// tb_rename_pkg: classes and records of the rename unit bench (dv/unit/rename).
package tb_rename_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // An instruction dispatched and not yet retired or removed
  typedef struct {
    int unsigned seq;
    dec_uop_t u;
    rob_ptr_t ptr;
    bit alloc;
    preg_t pdst;
    preg_t wake;
    bit is_br;
    br_tag_t tag;
    bit resolved;
    bit mispredicting;
    bit is_load;
    bit is_sq;
    int unsigned disp_cycle;
    int unsigned done_cycle;
  } rob_rec_t;

  // Producer of an architectural register as the committed state knows it
  typedef struct {
    preg_t pdst;
    preg_t wake;
    int unsigned cycle;
    bit at_reset;
  } cm_rec_t;

  `include "tb_rename_rules.svh"
  `include "tb_rename_group.svh"
  `include "tb_rename_stream.svh"

endpackage
