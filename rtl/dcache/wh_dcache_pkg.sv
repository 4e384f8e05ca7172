// wh_dcache_pkg: constants, states and helper functions of the L1 data cache.
//
// Data banks are word-skewed: word w of the line in way v is held by bank (w + v) mod 8 at
// address {set, v}, so a load reads its word in every way in one cycle and a line is read
// or written whole in one cycle (see the D-cache chapter). The functions here are the bank
// rotation, the tree pseudo-LRU, byte masks and merges, and the AMO ALU. No logic.
package wh_dcache_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // Geometry common to every configuration
  localparam int unsigned BANKS = LINE_BYTES / 8;  // one 8-byte word of a line per bank
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  localparam int unsigned LINE_OFFSET_BITS = $clog2(LINE_BYTES);
  localparam int unsigned MAX_WAYS = BANKS;
  localparam int unsigned PLRU_BITS = MAX_WAYS - 1;  // tree bits of the widest set

  // Store buffer entries between ST1 and RD
  localparam int unsigned STB_DEPTH = 2;
  // RD yields to the load pipeline at most this many cycles in a row
  localparam int unsigned STORE_YIELD_MAX = 3;
  // The auxiliary engine waits this many cycles for a free P3 slot, then bumps a load
  localparam int unsigned AUX_WAIT_MAX = 2;
  // Cycles an LR hit keeps its line from being chosen as a victim (the LR/SC forward-
  // progress window; see the D-cache chapter, "Reservation")
  localparam int unsigned RESV_HOLD_CYCLES = 128;
  // A compare-and-set whose exclusive write another bus master defeated (OKAY after an
  // EXOKAY read) answers a retry; after this many in a row it answers an error instead, so
  // that an interconnect whose monitor never lets an exclusive write through cannot keep a
  // walk restarting for ever
  localparam int unsigned EXCL_LOST_MAX = 16;
  // An MSHR whose refill failed keeps its error record unallocatable for this many cycles,
  // so that the accesses its notification woke find the record (and take their fault)
  // before another miss reuses the MSHR
  localparam int unsigned ERR_HOLD_CYCLES = 16;
  // Bus id of the uncached read and write (MSHRs use read ids 0..NM-1, the write-back
  // buffer write ids 0..NWB-1)
  localparam int unsigned UNC_ID = 8;
  // Beats of a line on the bus
  localparam int unsigned BEAT_BITS = $clog2(LINE_BEATS);
  // AXI size of a line beat (16 bytes)
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(BUS_DATA_BITS / 8));

  typedef logic [BANKS-1:0][63:0] bank_words_t;  // one word per bank, or a line by word
  typedef logic [BANK_BITS-1:0] word_idx_t;  // word of a line (address bits 5:3)
  typedef logic [PLRU_BITS-1:0] plru_t;

  // MSHR states
  typedef enum logic [2:0] {
    M_IDLE,
    M_WAIT_WB,   // waits for write responses of write-back entries of the same line
    M_REQ,       // line read request presented
    M_FILL,      // beats arriving
    M_READY,     // line complete (or failed), waits for the sequencer
    M_INSTALL,   // taken by the sequencer (S_WAIT, S_R1); stores still merge
    M_WRITE,     // the line is written into the array this cycle (S_R2), refill_valid
    M_NOTIFY     // failed refill: refill_valid this cycle, then free
  } mshr_state_e;

  // Array sequencer states
  typedef enum logic [1:0] {
    S_IDLE,
    S_WAIT,      // operation chosen, start conditions not met yet
    S_R1,        // store tag copy read; all banks read for a dirty victim or an eviction
    S_R2         // victim captured into the write-back buffer; install write
  } seq_state_e;

  // Write-back buffer entry states
  typedef enum logic [1:0] {
    W_FREE,
    W_AW,        // captured, write request not accepted yet
    W_BUSY       // request accepted, data in order, waiting for the write response
  } wbb_state_e;

  // Auxiliary engine (page walkers, LR/SC/AMO) states
  typedef enum logic [3:0] {
    A_IDLE,
    A_ISSUE,       // asks for the P3 slot
    A_P4,          // in P4 this cycle
    A_WRITE,       // P5: atomic write of the new doubleword
    A_WAIT_REFILL, // waits for refill_valid of its MSHR
    A_WAIT_FREE,   // waits until an MSHR is free
    A_FLUSH,       // compare-and-set: its line is written back (if dirty) and invalidated
    A_WB_WAIT,     // compare-and-set: waits until no write-back of its line is outstanding
    A_MEM_REQ,     // compare-and-set: handed to the uncached engine (exclusive pair)
    A_MEM_WAIT,    // compare-and-set: waits for the uncached engine's answer
    A_RESP         // response registered this cycle
  } aux_state_e;

  // Uncached engine states
  typedef enum logic [2:0] {
    I_IDLE,
    I_RD_REQ,
    I_RD_WAIT,
    I_WR_REQ,
    I_WR_WAIT,
    I_RESP
  } io_state_e;

  // Bank of word w of way v
  function automatic logic [BANK_BITS-1:0] bank_of(word_idx_t word, logic [BANK_BITS-1:0] way);
    return word + way;
  endfunction

  // A line (by word) to the bank write data of way v: bank b gets word (b - v) mod 8
  function automatic bank_words_t line_to_banks(bank_words_t line, logic [BANK_BITS-1:0] way);
    bank_words_t banks;
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [BANK_BITS-1:0] w;
      w = BANK_BITS'(b) - way;
      banks[b] = line[w];
    end
    return banks;
  endfunction

  // The bank read data of way v to the line (by word): word w is in bank (w + v) mod 8
  function automatic bank_words_t banks_to_line(bank_words_t banks, logic [BANK_BITS-1:0] way);
    bank_words_t line;
    for (int unsigned w = 0; w < BANKS; w++) begin
      logic [BANK_BITS-1:0] b;
      b = BANK_BITS'(w) + way;
      line[w] = banks[b];
    end
    return line;
  endfunction

  // Tree pseudo-LRU over `ways` (a power of two up to MAX_WAYS): node n (1-based heap
  // order) is bit n-1; a bit of 0 points the victim search to the lower half.
  function automatic logic [BANK_BITS-1:0] plru_victim(plru_t bits, int unsigned ways);
    int unsigned node;
    node = 1;
    for (int unsigned l = 0; l < BANK_BITS; l++) begin
      if ((1 << l) < ways) begin
        node = 2 * node + (bits[node-1] ? 1 : 0);
      end
    end
    return BANK_BITS'(node - ways);
  endfunction

  // Make `way` most recently used: every node on its path points away from it
  function automatic plru_t plru_touch(plru_t bits, logic [BANK_BITS-1:0] way, int unsigned ways);
    plru_t next;
    int unsigned node;
    int unsigned levels;
    logic dir;
    next = bits;
    node = 1;
    levels = $clog2(ways);
    for (int unsigned l = 0; l < BANK_BITS; l++) begin
      if (l < levels) begin
        dir = way[levels-1-l];
        next[node-1] = !dir;
        node = 2 * node + (dir ? 1 : 0);
      end
    end
    return next;
  endfunction

  // Byte mask of an access of `size` at byte offset `offset` of the doubleword
  function automatic logic [7:0] size_mask(mem_size_e size, logic [2:0] offset);
    logic [7:0] base;
    case (size)
      MEM_SIZE_B: base = 8'h01;
      MEM_SIZE_H: base = 8'h03;
      MEM_SIZE_W: base = 8'h0F;
      MEM_SIZE_D: base = 8'hFF;
      default:    base = 8'hFF;
    endcase
    return base << offset;
  endfunction

  // Bytes of `new_data` under `mask` over `old_data`
  function automatic xlen_t merge_bytes(xlen_t old_data, xlen_t new_data, logic [7:0] mask);
    xlen_t result;
    for (int unsigned i = 0; i < 8; i++) begin
      result[8*i+:8] = mask[i] ? new_data[8*i+:8] : old_data[8*i+:8];
    end
    return result;
  endfunction

  // AMO ALU on 32 bits (the word at hi_word) or 64 bits; operand and result in the lanes
  // of the doubleword. The bytes outside the access are those of `old_data`.
  function automatic xlen_t amo_result(mem_op_e op, logic is_word, logic hi_word, xlen_t old_data,
                                       xlen_t operand);
    xlen_t a;
    xlen_t b;
    xlen_t r;
    logic lt_signed;
    logic lt_unsigned;
    if (is_word) begin
      a = hi_word ? {{32{old_data[63]}}, old_data[63:32]} : {{32{old_data[31]}}, old_data[31:0]};
      b = hi_word ? {{32{operand[63]}}, operand[63:32]} : {{32{operand[31]}}, operand[31:0]};
    end else begin
      a = old_data;
      b = operand;
    end
    lt_signed = $signed(a) < $signed(b);
    if (is_word) begin
      lt_unsigned = a[31:0] < b[31:0];
    end else begin
      lt_unsigned = a < b;
    end
    case (op)
      MEM_AMO_SWAP: r = b;
      MEM_AMO_ADD:  r = a + b;
      MEM_AMO_XOR:  r = a ^ b;
      MEM_AMO_AND:  r = a & b;
      MEM_AMO_OR:   r = a | b;
      MEM_AMO_MIN:  r = lt_signed ? a : b;
      MEM_AMO_MAX:  r = lt_signed ? b : a;
      MEM_AMO_MINU: r = lt_unsigned ? a : b;
      MEM_AMO_MAXU: r = lt_unsigned ? b : a;
      // SC: the store operand (the other operations do not reach the ALU)
      MEM_SC, MEM_LOAD, MEM_STORE, MEM_LR: r = b;
      default:      r = b;
    endcase
    if (is_word) begin
      return hi_word ? {r[31:0], old_data[31:0]} : {old_data[63:32], r[31:0]};
    end
    return r;
  endfunction

endpackage
