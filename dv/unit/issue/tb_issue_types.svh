// Types shared by the scheduler bench: the DUT's inputs and outputs of one cycle as plain
// records, the bench's own encodings of the scheduling rules (independent of the RTL's
// package) and a splitmix64 random generator with a caller-owned state.

localparam int unsigned TB_MAX_W = 4;
localparam int unsigned TB_PORTS = 8;
localparam int unsigned TB_SLOTS = 4;  // speculative load slots
localparam int unsigned TB_P0 = 0;
localparam int unsigned TB_P1 = 1;
localparam int unsigned TB_P2 = 2;
localparam int unsigned TB_P3 = 3;
localparam int unsigned TB_P4 = 4;
localparam int unsigned TB_P5 = 5;
localparam int unsigned TB_P6 = 6;  // FP port 0
localparam int unsigned TB_P7 = 7;  // FP port 1

// Inputs of wh_issue in one cycle
typedef struct {
  logic [TB_MAX_W-1:0] disp_valid;
  wh_core_pkg::iq_entry_t disp_entry[TB_MAX_W];
  logic pend_tail_valid;
  wh_core_pkg::iq_tail_t pend_tail;
  logic pend_release;
  logic div_ready;
  logic fdiv_ready;
  wh_core_pkg::wakeup_t div_wakeup;
  wh_core_pkg::wakeup_t fdiv_wakeup;
  wh_core_pkg::wakeup_t lsu_wakeup;
  wh_core_pkg::ld_resolve_t ld_resolve;
  wh_core_pkg::br_resolve_t resolve[2];
  wh_core_pkg::br_kill_t kill;
  logic flush;
  wh_core_pkg::rob_ptr_t head;
  logic head_valid;
  logic load_spec_en;
  wh_core_pkg::stset_hold_t stset_hold[TB_MAX_W];
  wh_core_pkg::st_addr_t st_addr;
} tb_in_t;

// Outputs of wh_issue in one cycle
typedef struct {
  logic [TB_PORTS-1:0] valid;
  wh_core_pkg::exe_uop_t uop[TB_PORTS];
  wh_core_pkg::ld_spec_t ld_spec[TB_PORTS];
  logic [1:0] is_pair;
  wh_core_pkg::exe_uop_t tail[2];
  wh_core_pkg::tail_link_t tail_link[2];
  logic [1:0] fp_is_pair;  // P6, P7
  wh_core_pkg::exe_uop_t fp_tail[2];
  wh_core_pkg::tail_link_t fp_tail_link[2];
  logic [1:0] ld_slot;
  logic [wh_core_pkg::IQ_IDX_BITS:0] free_count;
  logic fb_valid;
  wh_core_pkg::ftq_idx_t fb_ftq_idx;
  wh_core_pkg::ftq_offset_t fb_ftq_offset;
  wh_core_pkg::perf_issue_t perf;
} tb_out_t;

// How an entry's destination is broadcast (the specification's wake kinds)
typedef enum int {
  TBW_NONE,
  TBW_FIXED1,
  TBW_MUL,
  TBW_LOAD,
  TBW_CSR,
  TBW_FMA
} tb_wake_e;

// Result-register use on P6 and P7 (the specification's result kinds)
typedef enum int {
  TBR_NONE,
  TBR_SHORT,
  TBR_FMA,
  TBR_FDIV
} tb_res_e;

typedef enum int {
  TBT_ALU,
  TBT_BRANCH,
  TBT_STORE,
  TBT_FMA
} tb_tail_e;

// One broadcast as the specification defines it: a tag is a class and a register number
typedef struct {
  bit fp;
  int unsigned tag;
  logic [TB_SLOTS-1:0] spec;
} tb_bcast_t;

// Random numbers: splitmix64 over a caller-owned state
function automatic longint unsigned tb_rng_next(ref longint unsigned state);
  longint unsigned z;
  state = state + 64'h9E37_79B9_7F4A_7C15;
  z = state;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

function automatic int unsigned tb_rng_range(ref longint unsigned state, input int unsigned lo,
                                             input int unsigned hi);
  return lo + int'(tb_rng_next(state) % (64'(hi) - 64'(lo) + 64'd1));
endfunction

function automatic bit tb_rng_chance(ref longint unsigned state, input int unsigned pct);
  return (tb_rng_next(state) % 100) < 64'(pct);
endfunction
