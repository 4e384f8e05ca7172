// wh_fpu_fma_csa_tree: carry-save reduction of window rows by levels of 3:2 compressors.
//
// Function: LEVELS levels; each level compresses its rows in groups of three (a sum and a
//   shifted carry row each) and passes the one or two rows left over. The sum of the output
//   rows equals the sum of the input rows modulo 2**FMA_WIN_W. NOUT = fma_tree_rows(NIN,
//   LEVELS) is the caller's to declare. Used by the product tree in stage 1 and in stage 2.
// Latency: combinational (LEVELS compressor delays, two XOR gates each).
// Handshakes: none.
module wh_fpu_fma_csa_tree #(
  parameter int unsigned NIN = 3,
  parameter int unsigned LEVELS = 1,
  localparam int unsigned NOUT = wh_fpu_pkg::fma_tree_rows(NIN, LEVELS)
) (
  input  wh_fpu_pkg::fma_win_t rows_i[NIN],
  output wh_fpu_pkg::fma_win_t rows_o[NOUT]
);

  import wh_fpu_pkg::*;

  if (NIN < 2 || NOUT < 2) begin : g_check
    $fatal(1, "wh_fpu_fma_csa_tree: reduces to no fewer than two rows");
  end

  // Rows of each level; level l uses its first fma_tree_rows(NIN, l) rows, the others are
  // tied to zero
  fma_win_t lvl[LEVELS+1][NIN]  /* verilator split_var */;

  for (genvar r = 0; r < NIN; r++) begin : g_in
    assign lvl[0][r] = rows_i[r];
  end

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned N = fma_tree_rows(NIN, l);
    localparam int unsigned GROUPS = N / 3;
    localparam int unsigned PASS = N - 3 * GROUPS;
    localparam int unsigned NNEXT = 2 * GROUPS + PASS;
    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      fma_csa_t sc;
      assign sc = fma_csa(lvl[l][3*g], lvl[l][3*g+1], lvl[l][3*g+2]);
      assign lvl[l+1][2*g] = sc[1];
      assign lvl[l+1][2*g+1] = sc[0];
    end
    for (genvar p = 0; p < PASS; p++) begin : g_pass
      assign lvl[l+1][2*GROUPS+p] = lvl[l][3*GROUPS+p];
    end
    for (genvar z = NNEXT; z < NIN; z++) begin : g_zero
      assign lvl[l+1][z] = '0;
    end
  end

  for (genvar r = 0; r < NOUT; r++) begin : g_out
    assign rows_o[r] = lvl[LEVELS][r];
  end

endmodule
