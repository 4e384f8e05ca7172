// wh_age_matrix: age-matrix selector, oldest requester per selector.
//
// Function: an N x N older-than matrix (older_q[i][j] set: entry j is older than entry
//   i; the diagonal is held at zero, so no flop is kept for it) orders N entries. Up to
//   ALLOC_W entries are allocated a cycle; slot 0 is the oldest of the cycle. An
//   allocated entry gets a row saying that every entry is older except those allocated
//   in higher slots of the same cycle, and its column is cleared in every other row (it
//   is younger than all of them). A freed entry needs no action: it does not request, and
//   its row and column are rewritten when it is allocated again. Each of NUM_SEL
//   selectors grants the requester that has no older requester.
// Latency: grant_onehot is combinational from req and the registered matrix; an entry
//   allocated in cycle t is ordered from cycle t+1.
// Handshakes: none. alloc_index values of one cycle are distinct and below N; a requester
//   must have been allocated.
module wh_age_matrix #(
  parameter int unsigned N = 8,
  parameter int unsigned ALLOC_W = 1,
  parameter int unsigned NUM_SEL = 1,
  // Derived widths, not to be overridden
  localparam int unsigned INDEX_BITS = $clog2(N)
) (
  // Clock and synchronous reset
  input  logic                  clk,
  input  logic                  rst_n,
  // Allocation, slot 0 oldest
  input  logic                  alloc_valid [ALLOC_W],
  input  logic [INDEX_BITS-1:0] alloc_index [ALLOC_W],
  // Selectors
  input  logic [         N-1:0] req         [NUM_SEL],
  output logic [         N-1:0] grant_onehot[NUM_SEL]
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (N < 2) begin : g_check_n
    $fatal(1, "wh_age_matrix: N must be at least 2");
  end
  if (ALLOC_W < 1 || ALLOC_W > N) begin : g_check_alloc_w
    $fatal(1, "wh_age_matrix: ALLOC_W must be between 1 and N");
  end
  if (NUM_SEL < 1) begin : g_check_num_sel
    $fatal(1, "wh_age_matrix: NUM_SEL must be at least 1");
  end

  logic [N-1:0] older_q       [N];  // row i: entries older than entry i
  logic [N-1:0] older_d       [N];
  logic [N-1:0] alloc_onehot  [ALLOC_W];  // entry allocated in each slot
  logic [N-1:0] alloc_lower   [ALLOC_W];  // entries allocated in lower slots
  logic [N-1:0] alloc_any;  // entries allocated this cycle
  logic [N-1:0] new_row       [N];  // row of an entry allocated this cycle

  // ---------------------------------------------------------------------------
  // Allocation decode
  // ---------------------------------------------------------------------------
  always_comb begin : p_alloc_decode
    alloc_any = '0;
    for (int unsigned a = 0; a < ALLOC_W; a++) begin
      alloc_onehot[a] = alloc_valid[a] ? (N'(1'b1) << alloc_index[a]) : '0;
      alloc_lower[a]  = alloc_any;
      alloc_any |= alloc_onehot[a];
    end
  end

  // An entry allocated in slot a is younger than every entry not allocated this cycle
  // and than the entries of lower slots
  always_comb begin : p_new_row
    for (int unsigned i = 0; i < N; i++) begin
      new_row[i] = '0;
      for (int unsigned a = 0; a < ALLOC_W; a++) begin
        new_row[i] |= alloc_onehot[a][i] ? (~alloc_any | alloc_lower[a]) : '0;
      end
    end
  end

  always_comb begin : p_matrix
    for (int unsigned i = 0; i < N; i++) begin
      older_d[i] = alloc_any[i] ? new_row[i] : (older_q[i] & ~alloc_any);
      older_d[i][i] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < N; i++) begin
        older_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        older_q[i] <= older_d[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Select: a requester wins when no requester is older than it
  // ---------------------------------------------------------------------------
  always_comb begin : p_select
    for (int unsigned s = 0; s < NUM_SEL; s++) begin
      for (int unsigned i = 0; i < N; i++) begin
        grant_onehot[s][i] = req[s][i] && ((req[s] & older_q[i]) == '0);
      end
    end
  end

endmodule
