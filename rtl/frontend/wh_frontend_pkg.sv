// wh_frontend_pkg: types and constants of the front end (BPU, FTQ, fetch, aligner).
//
// Sizes that depend on the configuration record are module parameters; the types here
// are sized for the largest supported record and the smaller one uses their low bits.
// Field meanings follow the front-end chapter of the microarchitecture document. No logic.
package wh_frontend_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // Global history: one bit per predicted block, newest in bit 0
  localparam int unsigned GHIST_BITS = 32;
  // BTB entry fields
  localparam int unsigned BTB_TAG_BITS = 12;
  localparam int unsigned BTB_TARGET_LSB = 1;
  localparam int unsigned BTB_TARGET_MSB = 39;  // target bits 63:40 come from the block pc
  localparam int unsigned BTB_TARGET_BITS = BTB_TARGET_MSB - BTB_TARGET_LSB + 1;
  localparam int unsigned MAX_BTB_WAYS = 4;
  localparam int unsigned MAX_RAS_ENTRIES = 16;
  // Parcel position inside a fetch block, and the 2-bit direction counters
  localparam int unsigned POS_BITS = FTQ_OFFSET_BITS;
  localparam int unsigned LAST_POS = FETCH_PARCELS - 1;
  localparam int unsigned CTR_BITS = 2;
  // Block address: vaddr[63:4]
  localparam int unsigned BLOCK_OFFSET_BITS = $clog2(FETCH_BYTES);
  localparam int unsigned BASE_BITS = 64 - BLOCK_OFFSET_BITS;
  // Fixed queue depths
  localparam int unsigned FBQ_DEPTH = 3;  // IF1 to IF2 fetch block queue
  localparam int unsigned TRAIN_QUEUE_DEPTH = 4;

  typedef logic [GHIST_BITS-1:0] ghist_t;
  typedef logic [$clog2(MAX_RAS_ENTRIES)-1:0] ras_ptr_t;
  typedef logic [$clog2(MAX_BTB_WAYS)-1:0] btb_way_t;
  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [CTR_BITS-1:0] ctr_t;
  typedef logic [BASE_BITS-1:0] block_base_t;
  // Direction counters of one row: counter p belongs to parcel position p
  typedef ctr_t [FETCH_PARCELS-1:0] bht_row_t;

  // One BTB way: a control transfer whose first parcel is at pos
  typedef struct packed {
    logic [BTB_TAG_BITS-1:0] tag;
    pos_t pos;
    logic len32;
    cfi_type_e cfi;
    logic [BTB_TARGET_BITS-1:0] target;
  } btb_entry_t;

  // Prediction state kept with an FTQ entry
  typedef struct packed {
    logic taken;                             // the block ends in a predicted-taken CFI
    pos_t pos;                               // its first parcel
    logic len32;
    cfi_type_e cfi;
    btb_way_t btb_way;                       // way that predicted it
    ghist_t hist;                            // history used for the block's lookup
    ras_ptr_t ras_ptr;                       // return-stack pointer before the block
    vaddr_t ras_top;                         // return-stack top entry before the block
    bht_row_t bht_ctr;                       // counters read for the block
    logic [MAX_BTB_WAYS-1:0] btb_match;      // valid way with a matching tag
    pos_t [MAX_BTB_WAYS-1:0] btb_pos;        // position held by each way
  } ftq_pred_t;

  // A predicted block written by BP1
  typedef struct packed {
    vaddr_t start_pc;
    vaddr_t next_pc;
    ftq_pred_t pred;
  } ftq_block_t;

  // Restart of the BPU (flush, kill, IF2 redirect)
  typedef struct packed {
    logic valid;
    vaddr_t pc;
    vaddr_t next_block;                      // base of the block after pc's block
    logic keep_state;                        // keep the BPU's history and return stack
    ghist_t hist;
    ras_ptr_t ras_ptr;                       // pointer after the repair
    ras_ptr_t ras_ckpt_ptr;                  // checkpointed pointer: its entry is
    vaddr_t ras_ckpt_top;                    // rewritten with the checkpointed top
    logic ras_push;                          // write ras_push_addr at ras_ptr
    vaddr_t ras_push_addr;
  } bp_redirect_t;

  // Kind of an IF2 redirect
  typedef enum logic [1:0] {
    IF2_FALL,                                // the predicted CFI is not there: fall through
    IF2_JUMP,                                // a direct jump or call missed by the BTB
    IF2_RET                                  // a return missed by the BTB
  } if2_kind_e;

  // Immediate of a direct jump (JAL: 21 bits with bit 0; C.J fits)
  localparam int unsigned JUMP_IMM_BITS = 21;

  // IF2 redirect (registered by the aligner, applied by the FTQ in the next cycle)
  typedef struct packed {
    logic valid;
    ftq_idx_t ftq_idx;
    if2_kind_e kind;
    logic btb_inv;                           // invalidate the way that predicted the block
    pos_t pos;                               // the jump's first parcel
    logic len32;
    cfi_type_e cfi;                          // CFI_JAL, CFI_CALL or CFI_RET
    logic [JUMP_IMM_BITS-1:0] imm;           // jump offset from the jump's pc
  } if2_redirect_t;

  // One training operation (a BTB write and/or a direction-counter update)
  typedef struct packed {
    logic btb_write;
    logic btb_alloc;                         // choose a victim way; else btb_way
    logic [7:0] btb_set;                     // low bits used
    btb_way_t btb_way;
    btb_entry_t btb_entry;
    logic bht_update;
    logic [11:0] bht_row;                    // low bits used
    pos_t bht_pos;
    logic bht_taken;
  } bp_train_op_t;

  // A fetch block from IF1 to the aligner
  typedef struct packed {
    fetch_block_t data;
    logic exc_valid;
    exc_code_e exc_code;
    ftq_idx_t ftq_idx;
    block_base_t base;
    pos_t start_pos;
    logic cont;                              // continuation: second parcel of a taken
                                             // straddling CFI of entry ftq_idx
    logic taken;
    pos_t taken_pos;
    logic taken_len32;
    mop_ptr_t [FETCH_PARCELS-1:0] mop;
  } fbq_item_t;

  // Redirect of the fetch stages
  typedef struct packed {
    logic valid;
    logic clear_all;                         // flush or kill: drop the aligner's pending
                                             // parcel and the instruction buffer
    logic fence_i;                           // wait for icache_inval_done
  } fetch_redirect_t;

  // History bits folded into the direction-counter row index of ROW_BITS bits: four
  // times the index, at most GHIST_BITS, for a table of 512 rows or more (a loop of two
  // blocks a pass needs twice its trip count in history bits to see its exit); twice the
  // index for a smaller table, where longer histories alias more than they separate
  localparam int unsigned HIST_WIDE_ROW_BITS = 9;
  function automatic int unsigned hist_len(int unsigned row_bits);
    if (row_bits < HIST_WIDE_ROW_BITS) return 2 * row_bits;
    return (4 * row_bits < GHIST_BITS) ? 4 * row_bits : GHIST_BITS;
  endfunction

  // Saturating step of a 2-bit counter towards the outcome
  function automatic ctr_t ctr_step(ctr_t ctr, logic taken);
    if (taken) begin
      return (ctr == '1) ? ctr : ctr + 1'b1;
    end
    return (ctr == '0) ? ctr : ctr - 1'b1;
  endfunction

  // ra or t0: the link registers of the return-address hints of the ISA manual
  function automatic logic is_link_reg(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  // Instruction starting with this parcel is a control transfer (RV64C and RV64I)
  function automatic logic parcel_is_cfi(logic [15:0] parcel);
    logic [1:0] quadrant;
    logic [2:0] funct3;
    quadrant = parcel[1:0];
    funct3 = parcel[15:13];
    case (quadrant)
      2'b11:
      return parcel[6:0] == 7'b1101111 || parcel[6:0] == 7'b1100111 ||
          parcel[6:0] == 7'b1100011;
      2'b01: return funct3 == 3'b101 || funct3 == 3'b110 || funct3 == 3'b111;
      // C.JR (bit 12 clear) and C.JALR (bit 12 set): rs2 = 0, rs1 != 0
      2'b10: return parcel[15:12] inside {4'b1000, 4'b1001} && parcel[6:2] == 5'd0 &&
          parcel[11:7] != 5'd0;
      default: return 1'b0;
    endcase
  endfunction

endpackage
