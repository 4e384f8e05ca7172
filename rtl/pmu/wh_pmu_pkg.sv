// wh_pmu_pkg: event numbers of the performance monitor (mhpmevent3..10 EVENT field).
//
// The numbers are those of the registers chapter's event table, plus MOP pointers found
// stale by decode (19), ordering violations detected (37) and taken transfers found only
// at resolution (51), which that table does not list. A number without a source in
// wh_perf_if counts nothing. No logic.
package wh_pmu_pkg;

  typedef logic [7:0] event_num_t;
  typedef logic [2:0] event_count_t;  // largest count of one event in one cycle: 6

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
  localparam event_num_t EV_REPLAY_SQUASHED = 8'd24;  // no source yet
  localparam event_num_t EV_LOAD_WAIT_STORE = 8'd25;
  localparam event_num_t EV_ICACHE_MISS = 8'd28;
  localparam event_num_t EV_ICACHE_PREFETCH = 8'd29;
  localparam event_num_t EV_DCACHE_MISS = 8'd30;
  localparam event_num_t EV_DCACHE_SECONDARY_MISS = 8'd31;  // no source yet
  localparam event_num_t EV_DCACHE_WRITEBACK = 8'd32;
  localparam event_num_t EV_MSHR_FULL = 8'd33;
  localparam event_num_t EV_DCACHE_BANK_CONFLICT = 8'd34;
  localparam event_num_t EV_STORE_FORWARD = 8'd35;
  localparam event_num_t EV_IO_ACCESS = 8'd36;  // no source yet
  localparam event_num_t EV_ORDER_VIOLATION = 8'd37;
  localparam event_num_t EV_ITLB_MISS = 8'd40;
  localparam event_num_t EV_DTLB_MISS = 8'd41;
  localparam event_num_t EV_ITLB_WALK = 8'd42;
  localparam event_num_t EV_DTLB_WALK = 8'd43;
  localparam event_num_t EV_BR_RESOLVED = 8'd48;
  localparam event_num_t EV_BR_MISPREDICT = 8'd49;
  localparam event_num_t EV_IF2_REDIRECT = 8'd50;  // no source yet
  localparam event_num_t EV_BTB_MISS_TAKEN = 8'd51;
  localparam event_num_t EV_STALL_ROB = 8'd56;
  localparam event_num_t EV_STALL_IQ = 8'd57;
  localparam event_num_t EV_STALL_LQ = 8'd58;  // LQ or SQ (one field)
  localparam event_num_t EV_STALL_SQ = 8'd59;  // no separate source yet
  localparam event_num_t EV_STALL_PREG = 8'd60;
  localparam event_num_t EV_STALL_CHECKPOINT = 8'd61;
  localparam event_num_t EV_ORDER_FLUSH = 8'd64;
  localparam event_num_t EV_EXCEPTION = 8'd65;
  localparam event_num_t EV_INTERRUPT = 8'd66;
  localparam event_num_t EV_FLUSH = 8'd67;
  localparam event_num_t EV_LOADS_RETIRED = 8'd68;
  localparam event_num_t EV_STORES_RETIRED = 8'd69;

endpackage
