// tb_mpt_model: cycle model of the MOP pointer table (decode chapter, "MOP pointer
// table"). Included in tb_mop_model_pkg.
class tb_mpt_model;
  int sets;
  int ways;
  int set_bits;
  bit valid[][];
  bit [TAG_BITS-1:0] tag[][];
  bit harm[][][POSITIONS];
  m_ptr_t ram[][][POSITIONS];
  int victim[];
  // IF0 result registered for IF1
  bit rd_q_valid;
  bit rd_q_hit;
  m_ptr_t rd_q_ptr[POSITIONS];
  bit rd_q_harm[POSITIONS];
  // Feedback register
  bit fb_q_valid;
  bit [63:4] fb_q_blk;
  int fb_q_pos;
  // Statistics
  int unsigned allocations;
  int unsigned evictions;
  int unsigned hit_writes;
  int unsigned marks;
  int unsigned read_hits;

  function new(int entries, int num_ways);
    ways = num_ways;
    sets = entries / num_ways;
    set_bits = $clog2(sets);
    valid = new[sets];
    tag = new[sets];
    harm = new[sets];
    ram = new[sets];
    victim = new[sets];
    foreach (valid[s]) begin
      valid[s] = new[ways];
      tag[s] = new[ways];
      harm[s] = new[ways];
      ram[s] = new[ways];
      victim[s] = 0;
    end
  endfunction

  function int index_of(bit [63:4] blk);
    return int'((64'(blk) >> 0) & ((64'd1 << set_bits) - 1));
  endfunction

  // Block address bits above the index folded into TAG_BITS by XOR
  function bit [TAG_BITS-1:0] tag_of(bit [63:4] blk);
    bit [TAG_BITS-1:0] t;
    bit [59:0] b;
    b = blk;
    t = '0;
    for (int i = set_bits; i < 60; i++) t[(i-set_bits)%TAG_BITS] ^= b[i];
    return t;
  endfunction

  function int hit_way(bit [63:4] blk);
    int s;
    s = index_of(blk);
    for (int wy = 0; wy < ways; wy++) if (valid[s][wy] && tag[s][wy] == tag_of(blk)) return wy;
    return -1;
  endfunction

  function void reset();
    foreach (valid[s]) begin
      victim[s] = 0;
      foreach (valid[s][wy]) valid[s][wy] = 0;
    end
    rd_q_valid = 0;
    fb_q_valid = 0;
  endfunction

  // One cycle. Returns the pointers shown on rd_ptr in this cycle.
  function void step(bit en, bit inval, bit rd_valid, bit [63:0] rd_vaddr, bit wr_valid, m_wr_t wr,
                     bit fb_valid, bit [63:4] fb_blk, int fb_pos,
                     output mop_ptr_t rd_ptr[POSITIONS]);
    int s;
    int hw;
    bit n_hit;
    int n_way;
    bit take;
    int ws;
    int wway;
    bit alloc;
    int ms;
    int mway;
    // IF1 output
    for (int p = 0; p < POSITIONS; p++) begin
      rd_ptr[p] = '0;
      if (rd_q_valid && rd_q_hit && en) begin
        rd_ptr[p].valid = rd_q_ptr[p].valid && !rd_q_harm[p];
        rd_ptr[p].offset = rd_q_ptr[p].offset;
        rd_ptr[p].ctrl = rd_q_ptr[p].ctrl;
        rd_ptr[p].harmful = rd_q_harm[p];
      end
    end
    // IF0 look-up on the state before this cycle's updates
    n_hit = 0;
    n_way = 0;
    if (rd_valid) begin
      hw = hit_way(rd_vaddr[63:4]);
      s = index_of(rd_vaddr[63:4]);
      n_hit = (hw >= 0);
      n_way = n_hit ? hw : 0;
      if (n_hit) read_hits++;
    end
    // Training write
    take = 0;
    alloc = 0;
    ws = index_of(wr.blk);
    wway = hit_way(wr.blk);
    if (wr_valid && en && !inval && (wway >= 0 || wr.any_valid)) begin
      take = 1;
      if (wway < 0) begin
        alloc = 1;
        for (int wy = 0; wy < ways; wy++) begin
          if (!valid[ws][wy]) begin
            wway = wy;
            break;
          end
        end
        if (wway < 0) begin
          wway = victim[ws];
          victim[ws] = (victim[ws] + 1) % ways;
          evictions++;
        end
        allocations++;
      end else begin
        hit_writes++;
      end
    end
    // Harmful mark from the feedback register
    mway = -1;
    ms = index_of(fb_q_blk);
    if (fb_q_valid && en && !inval) mway = hit_way(fb_q_blk);
    // Register the read (RAM content before this cycle's write)
    rd_q_valid = rd_valid;
    if (rd_valid) begin
      rd_q_hit = n_hit;
      for (int p = 0; p < POSITIONS; p++) begin
        rd_q_ptr[p] = ram[s][n_way][p];
        rd_q_harm[p] = harm[s][n_way][p];
      end
    end
    // Updates
    if (mway >= 0) begin
      harm[ms][mway][fb_q_pos] = 1;
      marks++;
    end
    if (take) begin
      for (int p = 0; p < POSITIONS; p++) ram[ws][wway][p] = wr.ptr[p];
      if (alloc) begin
        valid[ws][wway] = 1;
        tag[ws][wway] = tag_of(wr.blk);
        for (int p = 0; p < POSITIONS; p++) harm[ws][wway][p] = 0;
      end
    end
    if (inval) begin
      foreach (valid[i]) foreach (valid[i][j]) valid[i][j] = 0;
    end
    fb_q_valid = fb_valid && en && !inval;
    if (fb_valid) begin
      fb_q_blk = fb_blk;
      fb_q_pos = fb_pos;
    end
  endfunction
endclass
