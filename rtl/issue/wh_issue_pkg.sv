// wh_issue_pkg: types and constants internal to the scheduler (rtl/issue).
//
// Timing constants of the load pipeline and of the FP ports, the broadcast bus layout used
// by the issue queue modules, and the records passed between them (entry write data, entry
// status for select, per-port issue control, broadcast records) and two pure functions
// (the pair ports, the load resolution's slot sets). No state.
package wh_issue_pkg;

  import wh_core_pkg::*;

  // Positions on the effective broadcast bus: one per issue port (P0 .. P7), then the three
  // wakeups that come from outside the scheduler (integer divider, LSU, FP divide and square
  // root).
  localparam int unsigned NUM_WAKE = NUM_PORTS + 3;
  localparam int unsigned WAKE_POS_DIV = NUM_PORTS;
  localparam int unsigned WAKE_POS_LSU = NUM_PORTS + 1;
  localparam int unsigned WAKE_POS_FDIV = NUM_PORTS + 2;

  // Ports that execute a pair: the ALU lanes P0, P1 and the FP ports P6, P7. Index k of the
  // pair ports is port pair_port(k); the issue interface carries the ALU lanes' tails in
  // tail[1:0] and the FP ports' in fp_tail[1:0].
  localparam int unsigned NUM_PAIR_PORTS = 4;
  localparam int unsigned NUM_ALU_LANES = 2;

  function automatic int unsigned pair_port(int unsigned k);
    return (k < NUM_ALU_LANES) ? k : k - NUM_ALU_LANES + 32'(PORT_FP0);
  endfunction

  // A load granted in S broadcasts in S+2 and is resolved by ld_resolve in S+5 (the LSU
  // decides hit or replay in S+4 and sends it from a register).
  localparam int unsigned LOAD_WAKE_DELAY = 2;
  localparam int unsigned LOAD_RESOLVE_DELAY = 5;
  // A CSR access granted in t broadcasts in t+2 (the CSR unit answers in t+3).
  localparam int unsigned CSR_WAKE_DELAY = 2;
  // Cycles after a divide grant in which the scheduler itself grants no divide, and the same
  // for the FP divide and square-root unit (it takes the operation in EX, grant + 2).
  localparam int unsigned DIV_HOLD_CYCLES = 2;
  localparam int unsigned FDIV_HOLD_CYCLES = 2;
  // An FP operation selected in t enters its unit in t + FP_EX_DELAY; FMISC and FCVT
  // operations have their result in the port's result register SHORT_LATENCY cycles later
  // (the FPU's MISC_LATENCY and CVT_LATENCY), FMA operations FMA_LATENCY cycles later.
  localparam int unsigned FP_EX_DELAY = 2;
  localparam int unsigned SHORT_LATENCY = 2;
  // Delay-line stages a broadcast record may need (multiplier up to 8 stages, an FP pair
  // 2 * FMA_LATENCY - 1).
  localparam int unsigned MAX_WAKE_DELAY = 7;
  localparam int unsigned WAKE_DELAY_BITS = 3;

  localparam int unsigned LD_SLOT_BITS = $clog2(LD_SPEC_SLOTS);
  typedef logic [LD_SLOT_BITS-1:0] ld_slot_t;
  typedef logic [WAKE_DELAY_BITS-1:0] wake_delay_t;

  // How the destination tag of an entry is broadcast
  typedef enum logic [2:0] {
    WAKE_NONE,    // no destination, or woken from outside (divider, LSU)
    WAKE_FIXED1,  // single-cycle: ALU, pair, JAL/JALR link, split tail
    WAKE_MUL,     // multiplier: MUL_LATENCY - 1 cycles after the grant
    WAKE_LOAD,    // load, speculative: LOAD_WAKE_DELAY cycles after the grant
    WAKE_CSR,     // CSR access: CSR_WAKE_DELAY cycles after the grant
    WAKE_FMA      // FMA: FMA_LATENCY - 1 cycles after the grant, a pair 2 * FMA_LATENCY - 1
  } wake_kind_e;

  // Use of an FP port's result register by an entry: which result-slot test masks its
  // request on P6 and P7 (RES_NONE on the integer ports, and for FDIV, whose unit writes
  // the FP file through its own port and is masked by its busy state instead)
  typedef enum logic [1:0] {
    RES_NONE,
    RES_SHORT,    // FMISC, FCVT: result in t + FP_EX_DELAY + SHORT_LATENCY
    RES_FMA,      // FMA: result in t + FP_EX_DELAY + FMA_LATENCY (a pair's tail FMA_LATENCY
                  // later)
    RES_FDIV      // FP divide and square root: fdiv_ready and the scheduler's own hold
  } res_kind_e;

  // Kind of a pair's tail
  typedef enum logic [1:0] {
    TAIL_ALU,
    TAIL_BRANCH,
    TAIL_STORE,
    TAIL_FMA      // an FP pair's tail (FMA)
  } tail_kind_e;

  // State of one source of an entry; spec is empty while the source is not ready. An
  // invalid source is kept ready with an empty set.
  typedef struct packed {
    logic valid;
    logic ready;
    ld_spec_t spec;
    logic fp;         // tag class: an FP physical register
    preg_t tag;
  } src_state_t;

  // Entry control written at DS
  typedef struct packed {
    logic pending;
    logic is_pair;
    port_e port;
    logic at_head_only;
    wake_kind_e wake_kind;
    res_kind_e res_kind;
    logic is_div;
    logic is_csr;
    tail_kind_e tail_kind;
    logic src2_head;        // source 2 is the head's third operand (an R4 FMA head)
    src_state_t [IQ_SRCS-1:0] src;
    preg_t dst_tag;
    logic dst_valid;
    logic dst_fp;
    br_mask_t head_mask;
    br_mask_t tail_mask;
    rob_idx_t rob_idx;
    rob_idx_t tail_rob_idx;
  } entry_wr_t;

  // Tail written into the pending entry
  typedef struct packed {
    src_state_t src;
    br_mask_t tail_mask;
    tail_kind_e tail_kind;
    rob_idx_t tail_rob_idx;
  } pend_wr_t;

  // Entry status towards select and the issue capture, from the entry's registers only:
  // select applies this cycle's kill, flush, replay, resolution and mask clears to the
  // captured status of each port, after the capture.
  typedef struct packed {
    logic req_normal;       // all sources ready (and oldest in the ROB if head-only)
    logic req_split;        // deadlock breaker: head ready, tail source not
    port_e port;
    logic is_div;
    res_kind_e res_kind;
    logic is_pair;
    logic tail_last;        // the tail's own source was the last to become ready
    ld_spec_t spec;         // speculative load set (union of the sources' sets)
    ld_spec_t head_spec;    // the same of the head's sources (0, 1, and 2 for an R4 head)
    logic has_wake;         // a destination the scheduler broadcasts
    wake_kind_e wake_kind;
    logic dst_fp;
    preg_t dst_tag;
    tail_kind_e tail_kind;
    logic is_csr;
    br_mask_t head_mask;
    br_mask_t tail_mask;
  } entry_stat_t;

  // Issue control of one port, registered at SL (RF stage)
  typedef struct packed {
    logic valid;
    ld_spec_t spec;
    logic is_pair;
    tail_kind_e tail_kind;
    logic split;
    logic feedback;
    br_mask_t head_mask;
    br_mask_t tail_mask;
  } iss_ctrl_t;

  // Broadcast record of a port: broadcasts in the delay-line stage equal to delay
  // (stage 1 is the issue register)
  typedef struct packed {
    logic valid;
    logic fp;         // tag class
    preg_t tag;
    ld_spec_t spec;   // the producer's speculative set
    ld_spec_t own;    // a load's own slot, added to the set at its broadcast
    br_mask_t mask;
    wake_delay_t delay;
  } wake_rec_t;

  // Load resolution of a cycle as slot sets: the slot resolved (hit or replay), the slot
  // replayed, the slot resolved as a hit, and the slots whose sets are cleared (replayed in
  // this or in the previous cycle, replay_prev).
  typedef struct packed {
    ld_spec_t resolved;
    ld_spec_t replayed;
    ld_spec_t hits;
    ld_spec_t replay_clr;
  } ld_sets_t;

  function automatic ld_sets_t ld_sets(logic valid, ld_slot_t slot, logic replay,
                                       ld_spec_t replay_prev);
    ld_sets_t s;
    s.resolved = valid ? (ld_spec_t'(1) << slot) : '0;
    s.replayed = replay ? s.resolved : '0;
    s.hits = s.resolved & ~s.replayed;
    s.replay_clr = s.replayed | replay_prev;
    return s;
  endfunction

endpackage
