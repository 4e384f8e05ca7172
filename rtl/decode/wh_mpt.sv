// wh_mpt: MOP pointer table.
//
// Function: CFG.mpt_entries entries in CFG.mpt_ways ways, indexed by block address bits
//   above the 16-byte offset and tagged by the remaining bits folded into MPT_TAG_BITS.
//   An entry holds one pointer per parcel position (valid, offset, ctrl) in a
//   wh_ram_1r1w per way, and a valid bit, the tag and a harmful bit per position in
//   flops. Training writes rewrite a whole entry (allocating on a miss only when the
//   write holds a valid pointer: lowest invalid way, else round-robin victim).
//   Last-arriving-operand reports mark a position harmful: its pointer reads invalid.
//   fence.i flash-clears the valid bits; with grouping disabled the table returns no
//   pointer and takes no write or mark.
// Latency: read requested in IF0 (rd_valid, rd_vaddr), pointers in IF1 (registered RAM
//   read). A training write is visible to a read one cycle later. A feedback report is
//   applied one cycle after it arrives (block address read from the FTQ in its cycle).
// Handshakes: none; one read, one training write and one mark a cycle.
module wh_mpt #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and reset
  input  logic                              clk,
  input  logic                              rst_n,
  // mwhctl.mop_group_en, and the fence.i flush (flush.valid && flush.fence_i)
  input  logic                              group_en_i,
  input  logic                              inval_i,
  // Read with the fetch block (front end)
  wh_mpt_if.mpt                             mpt_i,
  // Last-arriving-operand feedback and the FTQ read port for its block address
  wh_mop_feedback_if.decode                 feedback_i,
  wh_ftq_read_if.reader                     ftq_o,
  // Training write (every cycle accepted)
  input  logic                              wr_valid_i,
  input  wh_decode_pkg::mpt_wr_t            wr_i
);
  import wh_core_pkg::*;
  import wh_decode_pkg::*;

  localparam int unsigned WAYS = CFG.mpt_ways;
  localparam int unsigned SETS = CFG.mpt_entries / CFG.mpt_ways;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned WAY_BITS = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned RAM_BITS = BLOCK_POS * MPT_PTR_BITS;
  localparam int unsigned BLK_BITS = $bits(blk_addr_t);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_mpt: configuration record fails cfg_check");
  end
  if ((CFG.mpt_ways < 1) || (CFG.mpt_entries < 2 * CFG.mpt_ways)) begin : g_check_geometry
    $fatal(1, "wh_mpt: mpt_entries / mpt_ways must be at least 2 and mpt_ways at least 1");
  end

  typedef logic [MPT_TAG_BITS-1:0] tag_t;
  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [BLOCK_POS-1:0] harm_t;

  // Bits above the index folded by XOR into MPT_TAG_BITS
  function automatic tag_t tag_of(blk_addr_t blk);
    tag_t t;
    logic [BLK_BITS-1:0] b;
    b = blk;
    t = '0;
    for (int unsigned i = SET_BITS; i < BLK_BITS; i++) begin
      t[(i-SET_BITS)%MPT_TAG_BITS] = t[(i-SET_BITS)%MPT_TAG_BITS] ^ b[i];
    end
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // State: valid bits and victim pointers (control), tags and harmful bits (flops)
  // ---------------------------------------------------------------------------
  logic [SETS-1:0][WAYS-1:0] valid_q;
  logic [SETS-1:0][WAYS-1:0] valid_d;
  way_t [SETS-1:0] victim_q;
  way_t [SETS-1:0] victim_d;
  tag_t [SETS-1:0][WAYS-1:0] tag_q;
  harm_t [SETS-1:0][WAYS-1:0] harm_q;
  harm_t [SETS-1:0][WAYS-1:0] harm_d;

  // Way of set s holding tag t, if any (at most one: allocation only on a miss)
  function automatic logic [WAYS-1:0] hit_ways(set_t s, tag_t t, logic [SETS-1:0][WAYS-1:0] vld,
                                               tag_t [SETS-1:0][WAYS-1:0] tags);
    logic [WAYS-1:0] h;
    for (int unsigned w = 0; w < WAYS; w++) begin
      h[w] = vld[s][w] && (tags[s][w] == t);
    end
    return h;
  endfunction

  function automatic way_t way_index(logic [WAYS-1:0] onehot);
    way_t r;
    r = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (onehot[w]) begin
        r = way_t'(w);
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Pointer RAMs, one per way
  // ---------------------------------------------------------------------------
  set_t rd_set;
  logic [WAYS-1:0] ram_we;
  set_t wr_set;
  logic [RAM_BITS-1:0] wr_word;
  logic [WAYS-1:0][RAM_BITS-1:0] ram_rdata;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    wh_ram_1r1w #(
        .WIDTH(RAM_BITS),
        .DEPTH(SETS)
    ) u_ptr_ram (
        .clk    (clk),
        .rd_en  (mpt_i.rd_valid),
        .rd_addr(rd_set),
        .rd_data(ram_rdata[w]),
        .wr_en  (ram_we[w]),
        .wr_addr(wr_set),
        .wr_data(wr_word)
    );
  end

  // ---------------------------------------------------------------------------
  // Read: tag compare in IF0, pointers in IF1
  // ---------------------------------------------------------------------------
  blk_addr_t rd_blk;
  logic [WAYS-1:0] rd_hit;
  logic rd_valid_q;
  logic rd_hit_q;
  way_t rd_way_q;
  harm_t rd_harm_q;

  assign rd_blk = mpt_i.rd_vaddr[63:4];
  assign rd_set = rd_blk[4+:SET_BITS];
  assign rd_hit = hit_ways(rd_set, tag_of(rd_blk), valid_q, tag_q);

  always_ff @(posedge clk) begin : p_read_ctrl
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= mpt_i.rd_valid;
    end
  end

  always_ff @(posedge clk) begin : p_read_info
    if (mpt_i.rd_valid) begin
      rd_hit_q <= |rd_hit;
      rd_way_q <= way_index(rd_hit);
      rd_harm_q <= harm_q[rd_set][way_index(rd_hit)];
    end
  end

  always_comb begin : p_read_out
    mpt_ptr_t p;
    for (int unsigned i = 0; i < BLOCK_POS; i++) begin
      p = ram_rdata[rd_way_q][i*MPT_PTR_BITS+:MPT_PTR_BITS];
      mpt_i.rd_ptr[i] = '0;
      if (rd_valid_q && rd_hit_q && group_en_i) begin
        mpt_i.rd_ptr[i].valid = p.valid && !rd_harm_q[i];
        mpt_i.rd_ptr[i].offset = p.offset;
        mpt_i.rd_ptr[i].ctrl = p.ctrl;
        mpt_i.rd_ptr[i].harmful = rd_harm_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Training write: look up, then update the hit way or allocate
  // ---------------------------------------------------------------------------
  tag_t wr_tag;
  logic [WAYS-1:0] wr_hit;
  logic [WAYS-1:0] wr_invalid;
  logic wr_take;  // the write is performed
  logic wr_alloc;  // ... into a newly allocated way
  logic wr_use_victim;
  way_t wr_way;

  always_comb begin : p_write_lookup
    logic found;
    wr_set = wr_i.blk[4+:SET_BITS];
    wr_tag = tag_of(wr_i.blk);
    wr_hit = hit_ways(wr_set, wr_tag, valid_q, tag_q);
    wr_invalid = ~valid_q[wr_set];
    wr_take = wr_valid_i && group_en_i && !inval_i && ((wr_hit != '0) || wr_i.any_valid);
    wr_alloc = wr_take && (wr_hit == '0);
    wr_use_victim = (wr_invalid == '0);
    wr_way = victim_q[wr_set];
    found = 1'b0;
    if (wr_hit != '0) begin
      wr_way = way_index(wr_hit);
    end else begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (wr_invalid[w] && !found) begin
          wr_way = way_t'(w);
          found = 1'b1;
        end
      end
    end
    for (int unsigned w = 0; w < WAYS; w++) begin
      ram_we[w] = wr_take && (wr_way == way_t'(w));
    end
    for (int unsigned i = 0; i < BLOCK_POS; i++) begin
      wr_word[i*MPT_PTR_BITS+:MPT_PTR_BITS] = wr_i.ptr[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Harmful marks: FTQ read in the report's cycle, look-up and mark one cycle later
  // ---------------------------------------------------------------------------
  logic fb_valid_q;
  blk_addr_t fb_blk_q;
  ftq_offset_t fb_pos_q;
  set_t fb_set;
  logic [WAYS-1:0] fb_hit;
  logic fb_take;

  assign ftq_o.rd_idx[0] = feedback_i.ftq_idx;

  always_ff @(posedge clk) begin : p_feedback_valid
    if (!rst_n) begin
      fb_valid_q <= 1'b0;
    end else begin
      fb_valid_q <= feedback_i.valid && group_en_i && !inval_i;
    end
  end

  always_ff @(posedge clk) begin : p_feedback
    if (feedback_i.valid) begin
      fb_blk_q <= ftq_o.rd_block_pc[0][63:4];
      fb_pos_q <= feedback_i.ftq_offset;
    end
  end

  assign fb_set = fb_blk_q[4+:SET_BITS];
  assign fb_hit = hit_ways(fb_set, tag_of(fb_blk_q), valid_q, tag_q);
  assign fb_take = fb_valid_q && group_en_i && !inval_i && (fb_hit != '0);

  // ---------------------------------------------------------------------------
  // Next state of the flops
  // ---------------------------------------------------------------------------
  always_comb begin : p_valid_next
    valid_d = valid_q;
    victim_d = victim_q;
    if (inval_i) begin
      valid_d = '0;
    end else if (wr_alloc) begin
      valid_d[wr_set][wr_way] = 1'b1;
      if (wr_use_victim && (WAYS > 1)) begin
        victim_d[wr_set] = victim_q[wr_set] + way_t'(1);
      end
    end
  end

  always_comb begin : p_harm_next
    harm_d = harm_q;
    if (fb_take) begin
      harm_d[fb_set][way_index(fb_hit)][fb_pos_q] = 1'b1;
    end
    // An allocation replaces the entry and wins over a mark of the same cycle
    if (wr_alloc) begin
      harm_d[wr_set][wr_way] = '0;
    end
  end

  always_ff @(posedge clk) begin : p_valid_regs
    if (!rst_n) begin
      valid_q <= '0;
      victim_q <= '0;
    end else begin
      valid_q <= valid_d;
      victim_q <= victim_d;
    end
  end

  always_ff @(posedge clk) begin : p_tags
    if (wr_alloc) begin
      tag_q[wr_set][wr_way] <= wr_tag;
    end
  end

  always_ff @(posedge clk) begin : p_harm
    harm_q <= harm_d;
  end

endmodule
