// wh_age_matrix_prop: formal properties of wh_age_matrix (SymbiYosys, wh_age_matrix.sby).
//
// Instantiates the cell with free allocations and requests, constrained to the cell's
// rules, which wh_age_matrix_chk asserts as a_alloc_range, a_alloc_distinct and
// a_req_allocated and which are assumptions here (m_* under the same names). Reset is
// asserted in the first cycle and is free afterwards. Each property is one clocked
// expression, the form the formal flow takes; the same property is a concurrent
// assertion of wh_age_matrix_chk, under the same name, for each selector:
//   a_onehot          at most one grant
//   a_grant_requester a grant goes only to a requester
//   a_grant_present   a grant is given whenever a request is present
//   a_oldest          the grant goes to the oldest requester
// Age comes from a model independent of the matrix: for every pair of entries i < j one
// bit says whether the last allocation of i came before the last allocation of j (an
// earlier cycle, or a lower slot of the same cycle). For each pair that both request,
// a_oldest forbids the grant to the younger one; with a_grant_present and a_onehot that
// leaves exactly the oldest requester. The checker's a_oldest compares the grant with
// the smallest allocation sequence number, which is the same order.
module wh_age_matrix_prop #(
  parameter int unsigned N = 4,
  parameter int unsigned ALLOC_W = 2,
  parameter int unsigned NUM_SEL = 2,
  localparam int unsigned INDEX_BITS = $clog2(N)
) (
  // Clock and synchronous reset
  input logic                          clk,
  input logic                          rst_n,
  // Free inputs of the cell, packed: slot a in bits [a*INDEX_BITS +: INDEX_BITS]
  input logic [           ALLOC_W-1:0] alloc_valid_in,
  input logic [ALLOC_W*INDEX_BITS-1:0] alloc_index_in,
  // Requests, packed: selector s in bits [s*N +: N]
  input logic [         NUM_SEL*N-1:0] req_in
);

  logic                  alloc_valid [ALLOC_W];
  logic [INDEX_BITS-1:0] alloc_index [ALLOC_W];
  logic [         N-1:0] req         [NUM_SEL];
  logic [         N-1:0] grant_onehot[NUM_SEL];
  // The formal harness needs one initial value to put reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  logic                  first_q = 1'b1;  // first cycle of the proof
  /* verilator lint_on PROCASSINIT */

  for (genvar a = 0; a < ALLOC_W; a++) begin : g_alloc_in
    assign alloc_valid[a] = alloc_valid_in[a];
    assign alloc_index[a] = alloc_index_in[a*INDEX_BITS+:INDEX_BITS];
  end
  for (genvar s = 0; s < NUM_SEL; s++) begin : g_req_in
    assign req[s] = req_in[s*N+:N];
  end

  wh_age_matrix #(
      .N      (N),
      .ALLOC_W(ALLOC_W),
      .NUM_SEL(NUM_SEL)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc_valid),
      .alloc_index (alloc_index),
      .req         (req),
      .grant_onehot(grant_onehot)
  );

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !first_q || !rst_n);

  // ---------------------------------------------------------------------------
  // Age model: entries allocated since reset, and the order of each pair
  // ---------------------------------------------------------------------------
  logic [N-1:0] alloc_now;  // entries allocated this cycle
  logic [N-1:0] allocated_q;  // entries allocated at least once since reset
  int unsigned  alloc_slot[N];  // slot of this cycle's allocation of each entry

  always_comb begin : p_alloc_now
    alloc_now = '0;
    for (int unsigned i = 0; i < N; i++) begin
      alloc_slot[i] = 0;
    end
    for (int unsigned a = 0; a < ALLOC_W; a++) begin
      if (alloc_valid[a] && 32'(alloc_index[a]) < N) begin
        alloc_now[alloc_index[a]]  = 1'b1;
        alloc_slot[alloc_index[a]] = a;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      allocated_q <= allocated_q | alloc_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Rules of the users, assumed
  // ---------------------------------------------------------------------------
  for (genvar a = 0; a < ALLOC_W; a++) begin : g_alloc
    m_alloc_range :
    assume property (@(posedge clk) !rst_n || !alloc_valid[a] || 32'(alloc_index[a]) < N);

    for (genvar b = a + 1; b < ALLOC_W; b++) begin : g_pair
      m_alloc_distinct :
      assume property (@(posedge clk)
          !rst_n || !alloc_valid[a] || !alloc_valid[b] || alloc_index[a] != alloc_index[b]);
    end
  end

  for (genvar s = 0; s < NUM_SEL; s++) begin : g_sel
    m_req_allocated :
    assume property (@(posedge clk) !rst_n || (req[s] & ~allocated_q) == '0);

    a_onehot :
    assert property (@(posedge clk) !rst_n || (grant_onehot[s] & (grant_onehot[s] - 1'b1)) == '0);

    a_grant_requester :
    assert property (@(posedge clk) !rst_n || (grant_onehot[s] & ~req[s]) == '0);

    a_grant_present :
    assert property (@(posedge clk) !rst_n || req[s] == '0 || grant_onehot[s] != '0);
  end

  for (genvar i = 0; i < N; i++) begin : g_i
    for (genvar j = i + 1; j < N; j++) begin : g_j
      logic i_older_q;  // the last allocation of i came before that of j

      always_ff @(posedge clk) begin
        if (alloc_now[i] && alloc_now[j]) begin
          i_older_q <= alloc_slot[i] < alloc_slot[j];
        end else if (alloc_now[i]) begin
          i_older_q <= 1'b0;
        end else if (alloc_now[j]) begin
          i_older_q <= 1'b1;
        end
      end

      for (genvar s = 0; s < NUM_SEL; s++) begin : g_pair_sel
        a_oldest :
        assert property (@(posedge clk)
            !rst_n || !req[s][i] || !req[s][j] ||
            (i_older_q ? !grant_onehot[s][j] : !grant_onehot[s][i]));
      end
    end
  end

endmodule
