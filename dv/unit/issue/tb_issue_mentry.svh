// tb_issue_mentry: one issue-queue entry of the reference model (the specification's
// "Entry state" table), with the payload as dispatched.
class tb_issue_mentry;
  longint unsigned age;           // allocation order
  bit pending;
  bit issued;
  bit is_pair;
  int unsigned link_wait;         // cycles until a split tail's link operand is ready
  bit at_head;
  bit tail_last;
  bit st_wait;                    // store-set hold: waits for the address of st_wait_idx
  int unsigned st_wait_idx;
  int unsigned port;
  tb_wake_e wake;
  tb_res_e res;
  bit is_div;
  bit src2_head;                  // source 2 is the head's third operand (an R4 FMA)
  bit is_csr;
  bit at_head_only;
  tb_tail_e tail_kind;
  bit src_valid[3];
  bit src_fp[3];
  bit src_ready[3];
  logic [TB_SLOTS-1:0] src_spec[3];
  int unsigned src_tag[3];
  int unsigned dst_tag;
  bit dst_valid;
  bit dst_fp;
  wh_core_pkg::br_mask_t head_mask;
  wh_core_pkg::br_mask_t tail_mask;
  int unsigned rob_idx;
  int unsigned tail_rob_idx;
  wh_core_pkg::exe_uop_t head;
  wh_core_pkg::exe_uop_t tail;
  wh_core_pkg::tail_link_t link;
  int outcome;                    // grant of the current cycle: -1 none, 0 freed, 1 issued, 2 split

  function logic [TB_SLOTS-1:0] spec();
    return src_spec[0] | src_spec[1] | src_spec[2];
  endfunction

  function bit src_ok(int s);
    return !src_valid[s] || src_ready[s];
  endfunction

  function bit head_ready();
    return src_ok(0) && src_ok(1) && (!src2_head || src_ok(2));
  endfunction

  // Set of the head's sources (0 and 1, and 2 for an R4 head)
  function logic [TB_SLOTS-1:0] head_spec();
    return src_spec[0] | src_spec[1] | (src2_head ? src_spec[2] : '0);
  endfunction
endclass
