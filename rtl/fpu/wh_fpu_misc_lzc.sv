// wh_fpu_misc_lzc: leading-zero count of the FP units (significand normalization).
//
// Function: count is the number of zero bits above the most significant set bit of in
//   (WIDTH when in is zero). A binary tree: the input is left-aligned in a power-of-two
//   width padded with ones below it, each node of two halves takes the upper half's count
//   when the upper half has a set bit, else the lower half's count plus the half width.
// Latency: combinational.
// Handshakes: none.
module wh_fpu_misc_lzc #(
  parameter int unsigned WIDTH = 64,
  // Derived widths, not to be overridden
  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1,
  localparam int unsigned COUNT_BITS = LEVELS + 1
) (
  input  logic [     WIDTH-1:0] in,
  output logic [COUNT_BITS-1:0] count
);

  localparam int unsigned PAD_WIDTH = 1 << LEVELS;

  if (WIDTH < 2) begin : g_check_width
    $fatal(1, "wh_fpu_misc_lzc: WIDTH must be at least 2");
  end

  // Per tree level: whether the node's bits have a set bit, and the node's count
  logic [LEVELS:0][PAD_WIDTH-1:0] node_set;
  logic [LEVELS:0][PAD_WIDTH-1:0][LEVELS-1:0] node_count;
  logic [PAD_WIDTH-1:0] padded;
  // Count of a node whose upper half is zero: the half width plus the lower half's count,
  // an OR because the lower count is below the half width
  logic [LEVELS-1:0] half_width;

  always_comb begin : p_tree
    padded = '1;
    padded[PAD_WIDTH-1-:WIDTH] = in;
    node_set = '0;
    node_count = '0;
    half_width = '0;
    node_set[0] = padded;
    for (int unsigned l = 1; l <= LEVELS; l++) begin
      for (int unsigned i = 0; i < (PAD_WIDTH >> l); i++) begin
        node_set[l][i] = node_set[l-1][2*i+1] || node_set[l-1][2*i];
        if (node_set[l-1][2*i+1]) begin
          node_count[l][i] = node_count[l-1][2*i+1];
        end else begin
          half_width = '0;
          half_width[l-1] = 1'b1;
          node_count[l][i] = node_count[l-1][2*i] | half_width;
        end
      end
    end
    count = node_set[LEVELS][0] ? {1'b0, node_count[LEVELS][0]} : COUNT_BITS'(WIDTH);
  end

endmodule
