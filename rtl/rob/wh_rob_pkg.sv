// wh_rob_pkg: types and pointer arithmetic of the reorder buffer (rtl/rob).
//
// rob_static_t is the part of an entry written at dispatch and read at commit (held in the
// static banks); the dynamic flags, the FP exception flags among them, are separate flops.
// rob_event_t is the event chosen at commit and registered for the trap stage (X1). Pointer
// helpers step a rob_ptr_t over a ROB of n entries, n not necessarily a power of two, by
// compare and subtract.
package wh_rob_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // Fields of an entry that commit needs, written once at dispatch
  typedef struct packed {
    ftq_idx_t ftq_idx;
    ftq_offset_t ftq_offset;
    insn_t insn;
    logic is_rvc;
    fu_e fu;
    uop_op_u op;
    areg_t rd;
    logic rd_valid;
    logic rd_fp;              // rd, pdst and stale_pdst are FP registers
    logic fp_dirty;           // sets mstatus.FS to Dirty when it retires
    logic fp_insn;            // an F or D instruction (counted in perf_rob_t.fp_committed)
    preg_t pdst;
    preg_t stale_pdst;
    logic serialize;
    logic is_load;
    logic is_store;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    early_exc_t exc;
    logic pair_head;
    logic pair_tail;
    trig_action_e trig;       // execute trigger fired on this instruction
  } rob_static_t;

  // Per-entry state changed by completion
  typedef struct packed {
    logic done;
    logic exc;
    exc_code_e exc_code;
    logic ov;
    fflags_t fflags;          // FP exception flags reported at completion
  } rob_flags_t;

  // Unit state: running, trap stage (X1) of a chosen event, flush cycle
  typedef enum logic [1:0] {
    ROB_RUN,
    ROB_EVENT,
    ROB_FLUSH
  } rob_state_e;

  typedef enum logic [1:0] {
    EV_TRAP,     // exception or interrupt
    EV_DEBUG,    // debug-mode entry (or ebreak in debug mode)
    EV_XRET,     // mret, sret, dret retired
    EV_REFETCH   // serializing instruction retired, or ordering violation
  } ev_kind_e;

  // Source of the trap value
  typedef enum logic [2:0] {
    TVAL_ZERO,
    TVAL_PC,       // head pc (breakpoint, fetch fault on the first parcel)
    TVAL_PC_INC,   // head pc + 2 (fetch fault on the second parcel)
    TVAL_INSN,     // instruction bits (illegal instruction)
    TVAL_REG       // value captured at completion
  } tval_sel_e;

  typedef struct packed {
    logic valid;
    ev_kind_e kind;
    logic irq;                // interrupt (else exception) for EV_TRAP
    logic [4:0] cause;        // exception or interrupt code, or dbg_cause_e in [2:0]
    tval_sel_e tval_sel;
    logic use_next;           // epc / refetch pc is the head pc + 2 or + 4
    logic fence_i;
    sys_op_e xret_op;
    logic order_violation;
  } rob_event_t;

  // Trap record of the commit trace (see the integration chapter's trace fields)
  typedef struct packed {
    logic valid;
    logic irq;                // interrupt
    logic debug;
    xlen_t cause;
    xlen_t tval;
    vaddr_t epc;
    priv_e priv;
  } trace_trap_t;

  typedef logic [ROB_IDX_BITS:0] rob_count_t;  // 0 .. MAX_ROB_ENTRIES

  // p + k over a ROB of n entries (k <= n)
  function automatic rob_ptr_t ptr_add(rob_ptr_t p, rob_count_t k, rob_count_t n);
    rob_count_t sum;
    rob_ptr_t r;
    sum = {1'b0, p[ROB_IDX_BITS-1:0]} + k;
    if (sum >= n) begin
      r[ROB_IDX_BITS-1:0] = ROB_IDX_BITS'(sum - n);
      r[ROB_IDX_BITS] = ~p[ROB_IDX_BITS];
    end else begin
      r[ROB_IDX_BITS-1:0] = sum[ROB_IDX_BITS-1:0];
      r[ROB_IDX_BITS] = p[ROB_IDX_BITS];
    end
    return r;
  endfunction

  // Distance from index `from` forward to index `to` (0 .. n-1)
  function automatic rob_count_t idx_dist(rob_idx_t from, rob_idx_t to, rob_count_t n);
    rob_count_t d;
    if (to >= from) begin
      d = {1'b0, to} - {1'b0, from};
    end else begin
      d = {1'b0, to} + n - {1'b0, from};
    end
    return d;
  endfunction

endpackage
