// wh_fpu_fma_lzc: position of the most significant set bit of a vector (leading-one
//   detector of the FMA pipe's normalization).
//
// Function: a binary tree over the input padded to 2**POS_W bits: each node of level k
//   covers 2**k bits and gives whether any is set and, if so, the k low bits of the
//   highest one's position, taken from its upper child when that has a set bit. pos_o is
//   zero when no bit is set (valid_o clear).
// Latency: combinational (POS_W levels of 2:1 multiplexers).
// Handshakes: none.
module wh_fpu_fma_lzc #(
  parameter int unsigned WIDTH = 2,
  parameter int unsigned POS_W = 1
) (
  input  logic [WIDTH-1:0] in_i,
  output logic             valid_o,
  output logic [POS_W-1:0] pos_o
);

  localparam int unsigned PAD_W = 1 << POS_W;

  if (WIDTH < 2 || WIDTH > PAD_W) begin : g_check
    $fatal(1, "wh_fpu_fma_lzc: WIDTH must lie in 2 .. 2**POS_W");
  end

  // Level k has PAD_W >> k nodes; node n's position field holds k bits (the upper POS_W - k
  // bits of each field are unused and tied to zero). Each level reads the one below it, so
  // the arrays are split into their levels for simulation (split_var): kept whole, each
  // would be one signal that feeds itself, a combinational loop to the simulator.
  logic [PAD_W-1:0] node_valid[POS_W+1]  /* verilator split_var */;
  logic [PAD_W-1:0][POS_W-1:0] node_pos[POS_W+1]  /* verilator split_var */;

  assign node_valid[0] = PAD_W'(in_i);
  assign node_pos[0] = '0;

  for (genvar k = 0; k < POS_W; k++) begin : g_level
    localparam int unsigned NODES = PAD_W >> (k + 1);
    localparam logic [POS_W-1:0] LEVEL_BIT = {{(POS_W - 1) {1'b0}}, 1'b1} << k;
    for (genvar n = 0; n < NODES; n++) begin : g_node
      logic hi_valid;
      assign hi_valid = node_valid[k][2*n+1];
      assign node_valid[k+1][n] = hi_valid || node_valid[k][2*n];
      assign node_pos[k+1][n] = hi_valid ? (node_pos[k][2*n+1] | LEVEL_BIT) :
          node_pos[k][2*n];
    end
    for (genvar n = NODES; n < PAD_W; n++) begin : g_unused
      assign node_valid[k+1][n] = 1'b0;
      assign node_pos[k+1][n] = '0;
    end
  end

  assign valid_o = node_valid[POS_W][0];
  assign pos_o = node_pos[POS_W][0];

endmodule
