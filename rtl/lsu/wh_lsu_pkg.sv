// wh_lsu_pkg: types and helper functions of the load-store unit (rtl/lsu).
//
// Queue pointers with a wrap bit, LQ states and wait causes, the op record carried through
// the TR and WB stages, the update records from WB to the queues and the head engine, and
// the byte-mask, misalignment, lane and load-extraction functions. No logic.
package wh_lsu_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // ---------------------------------------------------------------------------
  // Queue pointers (index and wrap bit; indices wrap at the queue size N)
  // ---------------------------------------------------------------------------
  localparam int unsigned QIDX_BITS = 5;
  typedef logic [QIDX_BITS-1:0] qidx_t;
  typedef struct packed {
    logic wrap;
    qidx_t idx;
  } qptr_t;

  typedef logic [PADDR_BITS-1:PAGE_OFFSET_BITS] ppn_t;  // physical page number
  typedef logic [PAGE_OFFSET_BITS-1:3] dw_off_t;  // doubleword index in the page

  // Speculative load slot
  localparam int unsigned SLOT_BITS = $clog2(LD_SPEC_SLOTS);
  typedef logic [SLOT_BITS-1:0] ld_slot_t;

  // Cycles a queue-side request waits before it takes the S+3 slot from a new load
  localparam int unsigned STARVE_LIMIT = 4;

  // ---------------------------------------------------------------------------
  // Load-queue entry state and wait causes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LQ_ISSUE,  // waiting for the scheduler's issue, or in TR / WB
    LQ_WAIT,   // replayed, waiting for its cause
    LQ_READY,  // requests the S+3 slot for a re-execution
    LQ_DONE,   // data written or fault reported
    LQ_HEAD    // uncached load taken by the head engine
  } lq_state_e;

  typedef enum logic [2:0] {
    WAIT_REFILL,  // refill of MSHR wait_idx
    WAIT_MSHR,    // any refill (no MSHR was free)
    WAIT_WALK,    // a page walk
    WAIT_STSET,   // address of the older store named by the store-set predictor (wait_idx)
    WAIT_SQFREE,  // SQ entry wait_idx leaves the queue
    WAIT_IOHEAD   // I/O load: the ROB head
  } lq_wait_e;

  // ---------------------------------------------------------------------------
  // Op in TR and WB
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OP_LOAD,
    OP_STORE,   // stores, LR, SC, AMOs: translation and SQ address write
    OP_HEADWB   // register write-back of a head access
  } lsu_op_e;

  typedef struct packed {
    lsu_op_e kind;
    logic addr_from_ram;  // the address is at the LQ or SQ VA RAM output in TR
    vaddr_t vaddr;
    logic spec;           // load woken speculatively by the scheduler (has ld_resolve)
    ld_slot_t slot;
    qidx_t lq_idx;
    qidx_t sq_idx;
    qptr_t sq_ptr;        // load: first SQ position younger than the load
    rob_idx_t rob_idx;
    br_mask_t br_mask;
    mem_size_e size;
    logic is_unsigned;
    mem_op_e mem_op;      // store ops: MEM_STORE, MEM_LR, MEM_SC, MEM_AMO_*
    preg_t pdst;
    logic pdst_valid;
    logic fp;             // load: pdst is an FP register (FLW, FLD; FLW data NaN-boxed)
    logic head_pass;      // store: translation requested by the head engine;
                          // head write-back: the access was an uncached load
    logic pred_valid;     // load: the store-set predictor names an older store
    qidx_t pred_idx;      // load: that store's SQ index
    wh_core_pkg::trig_hit_t trig_exec;  // execute trigger matches of the instruction's PC
  } lsu_op_t;

  // Forwarding search result (TR, registered into WB)
  typedef struct packed {
    logic stset_wait;     // the older store named by the predictor has no known address
    logic sel;            // an older store overlaps at the same page offset
    logic covers;         // it is a plain store with data covering every byte of the load
    qidx_t idx;
    ppn_t ppn;
    xlen_t data;
  } sq_fwd_t;

  typedef struct packed {
    lsu_op_t op;
    logic misaligned;
    wh_core_pkg::trig_action_e trig;  // triggers fired on the access (registered from TR)
    logic dc_req;         // a D-cache request was made in TR
    sq_fwd_t fwd;
  } wb_op_t;

  // ---------------------------------------------------------------------------
  // WB updates
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic valid;
    qidx_t idx;
    lq_state_e state;
    lq_wait_e cause;
    qidx_t wait_idx;
    // Ordering-check record of a load that produced data (state LQ_DONE, no fault)
    logic has_data;
    logic fwd;            // the data came from SQ position fwd_ptr (else from the cache)
    qptr_t fwd_ptr;
    ppn_t ppn;
    dw_off_t off;
    logic [7:0] mask;
  } lq_upd_t;

  // A store address written into the SQ (WB), the key of the ordering check
  typedef struct packed {
    logic valid;
    qptr_t ptr;
    ppn_t ppn;
    dw_off_t off;
    logic [7:0] mask;
  } st_key_t;

  // Store-set predictor: widths of the largest tables (the configuration record gives the
  // sizes, checked at elaboration)
  localparam int unsigned SSIT_IDX_BITS = 10;
  localparam int unsigned SSID_BITS = 4;
  typedef logic [SSIT_IDX_BITS-1:0] ssit_idx_t;
  typedef logic [SSID_BITS-1:0] ssid_t;

  typedef enum logic [2:0] {
    SQ_UPD_ADDR,   // physical address known (ppn, io)
    SQ_UPD_FAULT,  // misaligned or translation fault
    SQ_UPD_WALK,   // DTLB miss: wait for a walk
    SQ_UPD_RETRY,  // no DTLB response: translate again
    SQ_UPD_DWAIT   // D clear and the store speculative: translate again at the ROB head
  } sq_upd_e;

  typedef struct packed {
    logic valid;
    qidx_t idx;
    sq_upd_e kind;
    ppn_t ppn;
    logic io;
  } sq_upd_t;

  typedef enum logic [2:0] {
    HK_IO_LOAD,
    HK_IO_STORE,
    HK_LR,
    HK_SC,
    HK_AMO
  } head_kind_e;

  typedef struct packed {
    logic valid;
    head_kind_e kind;
    paddr_t paddr;
    vaddr_t vaddr;
    mem_size_e size;
    logic is_unsigned;
    mem_op_e mem_op;
    preg_t pdst;
    logic pdst_valid;
    logic fp;             // uncached FP load: FP destination, FLW data NaN-boxed
    rob_idx_t rob_idx;
    qidx_t lq_idx;
    qidx_t sq_idx;
  } head_cap_t;

  // ---------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------
  // p + k for a queue of n entries (k < n)
  function automatic qptr_t qptr_add(qptr_t p, logic [2:0] k, logic [QIDX_BITS:0] n);
    logic [QIDX_BITS:0] sum;
    qptr_t r;
    sum = {1'b0, p.idx} + (QIDX_BITS + 1)'(k);
    r = p;
    if (sum >= n) begin
      r.idx = QIDX_BITS'(sum - n);
      r.wrap = ~p.wrap;
    end else begin
      r.idx = sum[QIDX_BITS-1:0];
    end
    return r;
  endfunction

  // a strictly before b, for two positions less than n apart
  function automatic logic qptr_lt(qptr_t a, qptr_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx > b.idx);
  endfunction

  // a strictly before b, where b - a lies in [1 - n, n] (b may be n positions after a: a
  // store at the head of a full SQ is older than a load whose first younger store is the
  // tail)
  function automatic logic qptr_lt_n(qptr_t a, qptr_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx >= b.idx);
  endfunction

  // Position p lies in [head, head + n), for p in [head - n, head + n)
  function automatic logic qptr_in_queue(qptr_t p, qptr_t head);
    return (p.wrap == head.wrap) ? (p.idx >= head.idx) : (p.idx < head.idx);
  endfunction

  // Entries from head up to tail (0..n)
  function automatic logic [QIDX_BITS:0] qptr_count(qptr_t tail, qptr_t head,
                                                    logic [QIDX_BITS:0] n);
    logic [QIDX_BITS:0] t;
    logic [QIDX_BITS:0] h;
    t = {1'b0, tail.idx};
    h = {1'b0, head.idx};
    return (tail.wrap == head.wrap) ? (t - h) : (n - h + t);
  endfunction

  // Entry index e lies in [lo, hi) (positions within n of each other)
  function automatic logic qidx_in_range(qidx_t e, qptr_t lo, qptr_t hi);
    if (lo.wrap == hi.wrap) return (e >= lo.idx) && (e < hi.idx);
    return (e >= lo.idx) || (e < hi.idx);
  endfunction

  // Pointer of entry index e, given the queue head (e at or after the head)
  function automatic qptr_t qptr_of(qidx_t e, qptr_t head);
    qptr_t r;
    r.idx = e;
    r.wrap = (e >= head.idx) ? head.wrap : ~head.wrap;
    return r;
  endfunction

  function automatic logic [7:0] byte_mask(mem_size_e size, logic [2:0] off);
    logic [7:0] base;
    base = 8'hFF;
    case (size)
      MEM_SIZE_B: base = 8'h01;
      MEM_SIZE_H: base = 8'h03;
      MEM_SIZE_W: base = 8'h0F;
      MEM_SIZE_D: base = 8'hFF;
      default:    base = 8'hFF;
    endcase
    return base << off;
  endfunction

  function automatic logic is_misaligned(mem_size_e size, logic [2:0] off);
    logic mis;
    mis = 1'b0;
    case (size)
      MEM_SIZE_B: mis = 1'b0;
      MEM_SIZE_H: mis = off[0];
      MEM_SIZE_W: mis = (off[1:0] != 2'b00);
      MEM_SIZE_D: mis = (off != 3'b000);
      default:    mis = 1'b0;
    endcase
    return mis;
  endfunction

  // Data of an access placed in the byte lanes of its doubleword
  function automatic xlen_t to_lanes(xlen_t data, logic [2:0] off);
    return data << {off, 3'b000};
  endfunction

  // Bytes of an access taken from the lanes of its doubleword, sign- or zero-extended; a
  // word with nan_box set (FLW) gets all ones in bits 63:32 instead (NaN-boxing), whatever
  // is_unsigned says. The box takes the place of the sign bits, so it adds no logic level.
  function automatic xlen_t load_extract(xlen_t dw, logic [2:0] off, mem_size_e size,
                                         logic is_unsigned, logic nan_box);
    xlen_t s;
    xlen_t r;
    s = dw >> {off, 3'b000};
    r = s;
    case (size)
      MEM_SIZE_B: r = {{56{~is_unsigned & s[7]}}, s[7:0]};
      MEM_SIZE_H: r = {{48{~is_unsigned & s[15]}}, s[15:0]};
      MEM_SIZE_W: r = {{32{nan_box | (~is_unsigned & s[31])}}, s[31:0]};
      MEM_SIZE_D: r = s;
      default:    r = s;
    endcase
    return r;
  endfunction

  // Index of a one-hot vector of up to 32 entries (an OR encode)
  function automatic qidx_t onehot_index(logic [31:0] onehot);
    qidx_t idx;
    idx = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      idx |= onehot[i] ? QIDX_BITS'(i) : '0;
    end
    return idx;
  endfunction

  // SSIT index of a load or store: its PC bits [SSP_PC_BITS:1] folded by XOR into bits
  // index bits (PC bit 1 + i goes to index bit i mod bits)
  function automatic ssit_idx_t ssit_hash(ssp_pc_t pc, int unsigned bits);
    ssit_idx_t h;
    int unsigned j;
    h   = '0;
    j   = 0;
    for (int unsigned i = 0; i < SSP_PC_BITS; i++) begin
      h[j] = h[j] ^ pc[i];
      j    = (j + 1 == bits) ? 0 : j + 1;
    end
    return h;
  endfunction

  function automatic logic is_amo_op(mem_op_e op);
    return (op != MEM_LOAD) && (op != MEM_STORE);
  endfunction

endpackage
