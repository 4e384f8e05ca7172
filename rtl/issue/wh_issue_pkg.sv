// wh_issue_pkg: types and constants internal to the scheduler (rtl/issue).
//
// Timing constants of the load pipeline and the broadcast bus layout used by the issue
// queue modules, and the records passed between them (entry write data, entry status for
// select, per-port issue control, broadcast records). No logic.
package wh_issue_pkg;

  import wh_core_pkg::*;

  // Positions on the effective broadcast bus: one per issue port, then the two wakeups
  // that come from outside the scheduler.
  localparam int unsigned NUM_WAKE = NUM_PORTS + 2;
  localparam int unsigned WAKE_POS_DIV = NUM_PORTS;
  localparam int unsigned WAKE_POS_LSU = NUM_PORTS + 1;

  // A load granted in S broadcasts in S+2 and is resolved by ld_resolve in S+5 (the LSU
  // decides hit or replay in S+4 and sends it from a register).
  localparam int unsigned LOAD_WAKE_DELAY = 2;
  localparam int unsigned LOAD_RESOLVE_DELAY = 5;
  // A CSR access granted in t broadcasts in t+2 (the CSR unit answers in t+3).
  localparam int unsigned CSR_WAKE_DELAY = 2;
  // Cycles after a divide grant in which the scheduler itself grants no divide.
  localparam int unsigned DIV_HOLD_CYCLES = 2;
  // Delay-line stages a broadcast record may need (multiplier up to 8 stages).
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
    WAKE_CSR      // CSR access: CSR_WAKE_DELAY cycles after the grant
  } wake_kind_e;

  // Kind of a pair's tail
  typedef enum logic [1:0] {
    TAIL_ALU,
    TAIL_BRANCH,
    TAIL_STORE
  } tail_kind_e;

  // State of one source of an entry; spec is empty while the source is not ready. An
  // invalid source is kept ready with an empty set.
  typedef struct packed {
    logic valid;
    logic ready;
    ld_spec_t spec;
    preg_t tag;
  } src_state_t;

  // Entry control written at DS
  typedef struct packed {
    logic pending;
    logic is_pair;
    port_e port;
    logic at_head_only;
    wake_kind_e wake_kind;
    logic is_div;
    logic is_csr;
    tail_kind_e tail_kind;
    src_state_t [IQ_SRCS-1:0] src;
    preg_t dst_tag;
    logic dst_valid;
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
    logic is_pair;
    logic tail_last;        // the tail's own source was the last to become ready
    ld_spec_t spec;         // speculative load set (union of the sources' sets)
    ld_spec_t head_spec;    // the same of sources 0 and 1 (the head's)
    logic has_wake;         // a destination the scheduler broadcasts
    wake_kind_e wake_kind;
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
    preg_t tag;
    ld_spec_t spec;   // the producer's speculative set
    ld_spec_t own;    // a load's own slot, added to the set at its broadcast
    br_mask_t mask;
    wake_delay_t delay;
  } wake_rec_t;

endpackage
