// wh_pmu_pkg: event numbers of the performance monitor (mhpmevent3..10 EVENT field).
//
// The numbers are those of the registers chapter's event table; 80 to 93 are computed in
// the monitor (top-down slots, misprediction restarts). A number that the table does not
// list counts nothing. Also the mhpmevent fields of Sscofpmf. No logic.
package wh_pmu_pkg;

  typedef logic [7:0] event_num_t;
  // Count of one event in one cycle: up to N + W (bad-speculation slots of a flush) or the
  // length of a misprediction restart (16 bits, saturating) added when it ends
  localparam int unsigned EVENT_COUNT_BITS = 16;
  typedef logic [EVENT_COUNT_BITS-1:0] event_count_t;
  localparam event_count_t EVENT_COUNT_MAX = '1;

  // mhpmevent fields (Sscofpmf): OF, MINH, SINH, UINH and EVENT; VSINH and VUINH read 0
  localparam int unsigned MHPMEVENT_OF = 63;
  localparam int unsigned MHPMEVENT_MINH = 62;
  localparam int unsigned MHPMEVENT_SINH = 61;
  localparam int unsigned MHPMEVENT_UINH = 60;

  typedef struct packed {
    logic of;
    logic minh;
    logic sinh;
    logic uinh;
    event_num_t num;
  } hpm_event_t;

  // A misprediction restart longer than this is counted in the "over" events
  localparam int unsigned RESTART_TARGET = 14;

  localparam int unsigned NUM_EVENTS = 256;
  localparam int unsigned NUM_HPM = 8;  // mhpmcounter3 .. mhpmcounter10

  localparam event_num_t EV_NONE = 8'd0;
  localparam event_num_t EV_CYCLES = 8'd1;
  localparam event_num_t EV_INSN_RETIRED = 8'd2;
  localparam event_num_t EV_INSN_ISSUED = 8'd3;
  localparam event_num_t EV_FETCH_BUBBLE = 8'd4;
  localparam event_num_t EV_PAIRS_FORMED = 8'd8;
  localparam event_num_t EV_PAIRS_RETIRED = 8'd9;
  localparam event_num_t EV_REFUSE_CYCLE = 8'd10;
  localparam event_num_t EV_REFUSE_STORE_LOAD = 8'd11;
  localparam event_num_t EV_REFUSE_SERIALIZING = 8'd12;
  localparam event_num_t EV_REFUSE_INDIRECT = 8'd13;
  localparam event_num_t EV_REFUSE_TWO_TAKEN = 8'd14;
  localparam event_num_t EV_REFUSE_HARMFUL = 8'd15;
  localparam event_num_t EV_POINTER_REJECTED = 8'd16;
  localparam event_num_t EV_PAIR_SPLIT = 8'd17;
  localparam event_num_t EV_PAIR_HARMFUL_FEEDBACK = 8'd18;
  localparam event_num_t EV_MPT_POINTER_STALE = 8'd19;
  localparam event_num_t EV_REPLAY_DCACHE_MISS = 8'd20;
  localparam event_num_t EV_REPLAY_BANK_CONFLICT = 8'd21;
  localparam event_num_t EV_REPLAY_DTLB_MISS = 8'd22;
  localparam event_num_t EV_REPLAY_FORWARD_FAIL = 8'd23;
  localparam event_num_t EV_REPLAY_SQUASHED = 8'd24;
  localparam event_num_t EV_LOAD_WAIT_STORE = 8'd25;
  localparam event_num_t EV_ICACHE_MISS = 8'd28;
  localparam event_num_t EV_ICACHE_PREFETCH = 8'd29;
  localparam event_num_t EV_DCACHE_MISS = 8'd30;
  localparam event_num_t EV_DCACHE_SECONDARY_MISS = 8'd31;
  localparam event_num_t EV_DCACHE_WRITEBACK = 8'd32;
  localparam event_num_t EV_MSHR_FULL = 8'd33;
  localparam event_num_t EV_DCACHE_BANK_CONFLICT = 8'd34;
  localparam event_num_t EV_STORE_FORWARD = 8'd35;
  localparam event_num_t EV_IO_ACCESS = 8'd36;
  localparam event_num_t EV_ORDER_VIOLATION = 8'd37;
  localparam event_num_t EV_ITLB_MISS = 8'd40;
  localparam event_num_t EV_DTLB_MISS = 8'd41;
  localparam event_num_t EV_ITLB_WALK = 8'd42;
  localparam event_num_t EV_DTLB_WALK = 8'd43;
  localparam event_num_t EV_BR_RESOLVED = 8'd48;
  localparam event_num_t EV_BR_MISPREDICT = 8'd49;
  localparam event_num_t EV_IF2_REDIRECT = 8'd50;
  localparam event_num_t EV_BTB_MISS_TAKEN = 8'd51;
  localparam event_num_t EV_STALL_ROB = 8'd56;
  localparam event_num_t EV_STALL_IQ = 8'd57;
  localparam event_num_t EV_STALL_LQ = 8'd58;
  localparam event_num_t EV_STALL_SQ = 8'd59;
  localparam event_num_t EV_STALL_PREG = 8'd60;
  localparam event_num_t EV_STALL_CHECKPOINT = 8'd61;
  localparam event_num_t EV_ORDER_FLUSH = 8'd64;
  localparam event_num_t EV_EXCEPTION = 8'd65;
  localparam event_num_t EV_INTERRUPT = 8'd66;
  localparam event_num_t EV_FLUSH = 8'd67;
  localparam event_num_t EV_LOADS_RETIRED = 8'd68;
  localparam event_num_t EV_STORES_RETIRED = 8'd69;
  // Top-down slots
  localparam event_num_t EV_TD_SLOTS = 8'd80;
  localparam event_num_t EV_TD_RETIRING = 8'd81;
  localparam event_num_t EV_TD_BAD_SPEC = 8'd82;
  localparam event_num_t EV_TD_FRONTEND = 8'd83;
  localparam event_num_t EV_TD_BACKEND_MEM = 8'd84;
  localparam event_num_t EV_TD_BACKEND_CORE = 8'd85;
  // Misprediction restarts (correct-path fetch hit / missed in the I-cache or ITLB)
  localparam event_num_t EV_RESTART_HIT = 8'd88;
  localparam event_num_t EV_RESTART_HIT_CYCLES = 8'd89;
  localparam event_num_t EV_RESTART_HIT_OVER = 8'd90;
  localparam event_num_t EV_RESTART_MISS = 8'd91;
  localparam event_num_t EV_RESTART_MISS_CYCLES = 8'd92;
  localparam event_num_t EV_RESTART_MISS_OVER = 8'd93;
  // F and D
  localparam event_num_t EV_FP_ISSUED = 8'd94;
  localparam event_num_t EV_FP_PAIRS_FORMED = 8'd95;
  localparam event_num_t EV_REFUSE_FP_SOURCES = 8'd96;
  localparam event_num_t EV_STALL_FP_PREG = 8'd97;
  localparam event_num_t EV_FP_RETIRED = 8'd98;

  // Top-down slot counts of one cycle
  typedef struct packed {
    event_count_t slots;
    event_count_t retiring;
    event_count_t bad_spec;
    event_count_t frontend;
    event_count_t backend_mem;
    event_count_t backend_core;
  } topdown_t;

  // A misprediction restart that ended this cycle
  typedef struct packed {
    logic valid;
    logic miss;             // an I-cache demand miss or ITLB miss was reported during it
    event_count_t cycles;   // resolution to the first correct-path issue (saturating)
  } restart_t;

endpackage
