// wh_icache_tags: tag arrays, valid bits and pseudo-LRU state of the L1 instruction cache.
//
// Function: one wh_ram_1p of tags per way (read all ways in parallel), valid bits and a
//   binary-tree pseudo-LRU per set in flops. An install writes the tag of the victim way
//   (the lowest invalid way, else the pseudo-LRU way), makes it valid and most recently
//   used, and reports the way for the data write. A hit makes its way most recently used.
//   inval_all clears every valid bit (fence.i); it wins over an install of the same cycle.
// Latency: a tag read in cycle c (rd_en) gives rd_tag in c+1; valid bits are read
//   combinationally for the set given on valid_set. An install is done in its cycle.
// Handshakes: none. A tag read and an install are never in the same cycle.
module wh_icache_tags #(
  parameter int unsigned WAYS = 4,
  parameter int unsigned SETS = 128,
  parameter int unsigned TAG_BITS = 28,
  // Derived widths, not to be overridden
  localparam int unsigned SET_BITS = $clog2(SETS),
  localparam int unsigned WAY_BITS = $clog2(WAYS)
) (
  // Clock and synchronous reset
  input  logic                clk,
  input  logic                rst_n,
  // Tag read (IF0) and data (IF1)
  input  logic                rd_en,
  input  logic [SET_BITS-1:0] rd_set,
  output logic [TAG_BITS-1:0] rd_tag    [WAYS],
  // Valid bits of one set (combinational)
  input  logic [SET_BITS-1:0] valid_set,
  output logic [    WAYS-1:0] valid_row,
  // Hit: make the way most recently used
  input  logic                touch_en,
  input  logic [SET_BITS-1:0] touch_set,
  input  logic [WAY_BITS-1:0] touch_way,
  // Install of a line's tag into the victim way
  input  logic                install_en,
  input  logic [SET_BITS-1:0] install_set,
  input  logic [TAG_BITS-1:0] install_tag,
  output logic [WAY_BITS-1:0] install_way,
  // Invalidate all lines
  input  logic                inval_all
);

  localparam int unsigned PLRU_BITS = WAYS - 1;
  localparam int unsigned LEVELS = WAY_BITS;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (WAYS != 2 && WAYS != 4) begin : g_check_ways
    $fatal(1, "wh_icache_tags: WAYS must be 2 or 4");
  end
  if (SETS < 2 || SETS != (32'd1 << SET_BITS)) begin : g_check_sets
    $fatal(1, "wh_icache_tags: SETS must be a power of two of at least 2");
  end

  logic [WAYS-1:0] valid_q[SETS];
  // Tree bits of a set, heap order: node n (1-based) has children 2n and 2n+1; a bit
  // points to the child subtree that holds the next victim.
  logic [PLRU_BITS-1:0] plru_q[SETS];
  logic [WAYS-1:0] install_valid_row;
  logic [PLRU_BITS-1:0] install_plru;
  logic [WAY_BITS-1:0] plru_victim;
  logic [WAYS-1:0] invalid_ways;
  logic [WAY_BITS-1:0] invalid_way;
  logic any_invalid;
  logic [PLRU_BITS-1:0] plru_after_touch;
  logic [PLRU_BITS-1:0] plru_after_install;

  // Pseudo-LRU tree update: every node on way's path points away from it
  function automatic logic [PLRU_BITS-1:0] plru_touch(logic [PLRU_BITS-1:0] bits,
                                                      logic [WAY_BITS-1:0] way);
    logic [PLRU_BITS-1:0] updated;
    int unsigned node;
    updated = bits;
    node = 1;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      logic dir;
      dir = way[LEVELS-1-level];
      updated[node-1] = !dir;
      node = 2 * node + (dir ? 1 : 0);
    end
    return updated;
  endfunction

  // ---------------------------------------------------------------------------
  // Tag arrays
  // ---------------------------------------------------------------------------
  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic wr_this;
    assign wr_this = install_en && (install_way == WAY_BITS'(unsigned'(w)));
    wh_ram_1p #(
        .WIDTH(TAG_BITS),
        .DEPTH(SETS)
    ) u_tag (
        .clk  (clk),
        .req  (rd_en || wr_this),
        .we   (wr_this),
        .addr (wr_this ? install_set : rd_set),
        .wdata(install_tag),
        .rdata(rd_tag[w])
    );
  end

  // ---------------------------------------------------------------------------
  // Victim of an install: lowest invalid way, else the pseudo-LRU way
  // ---------------------------------------------------------------------------
  assign valid_row = valid_q[valid_set];
  assign install_valid_row = valid_q[install_set];
  assign install_plru = plru_q[install_set];
  assign invalid_ways = ~install_valid_row;

  always_comb begin : p_plru_victim
    int unsigned node;
    node = 1;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      node = 2 * node + (install_plru[node-1] ? 1 : 0);
    end
    plru_victim = WAY_BITS'(node - WAYS);
  end

  // Lowest invalid way
  always_comb begin : p_invalid_way
    invalid_way = '0;
    for (int unsigned w = WAYS; w > 0; w--) begin
      if (invalid_ways[w-1]) invalid_way = WAY_BITS'(w - 1);
    end
  end
  assign any_invalid = invalid_ways != '0;

  assign install_way = any_invalid ? invalid_way : plru_victim;
  assign plru_after_touch = plru_touch(plru_q[touch_set], touch_way);
  assign plru_after_install = plru_touch(install_plru, install_way);

  // ---------------------------------------------------------------------------
  // Registers: valid bits and replacement state (reset: all lines invalid)
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || inval_all) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        valid_q[s] <= '0;
      end
    end else if (install_en) begin
      valid_q[install_set][install_way] <= 1'b1;
    end
  end

  // An install and a hit of the same cycle in the same set: the install's update wins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        plru_q[s] <= '0;
      end
    end else begin
      if (touch_en && !(install_en && touch_set == install_set)) begin
        plru_q[touch_set] <= plru_after_touch;
      end
      if (install_en) begin
        plru_q[install_set] <= plru_after_install;
      end
    end
  end

endmodule
