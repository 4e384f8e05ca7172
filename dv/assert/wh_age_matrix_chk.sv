// wh_age_matrix_chk: assertions for wh_age_matrix (bound, black-box: cell ports only).
//
// Checks: allocation indices below N and distinct within a cycle; per selector, at most
//   one grant, grants only to requesters, a grant whenever a request is present, requests
//   only from entries allocated in an earlier cycle, and the grant going to the oldest
//   requester. Age comes from an independent model: each allocation gets a sequence
//   number (a cycle counter times ALLOC_W plus the slot), and the oldest requester is the
//   one with the smallest number.
// Bind:
//   bind wh_age_matrix wh_age_matrix_chk #(
//       .N(N), .ALLOC_W(ALLOC_W), .NUM_SEL(NUM_SEL)) u_chk (
//       .clk(clk), .rst_n(rst_n), .alloc_valid(alloc_valid), .alloc_index(alloc_index),
//       .req(req), .grant_onehot(grant_onehot));
module wh_age_matrix_chk #(
  parameter int unsigned N = 8,
  parameter int unsigned ALLOC_W = 1,
  parameter int unsigned NUM_SEL = 1,
  localparam int unsigned INDEX_BITS = $clog2(N)
) (
  // Clock and synchronous reset
  input logic                  clk,
  input logic                  rst_n,
  // Cell ports
  input logic                  alloc_valid [ALLOC_W],
  input logic [INDEX_BITS-1:0] alloc_index [ALLOC_W],
  input logic [         N-1:0] req         [NUM_SEL],
  input logic [         N-1:0] grant_onehot[NUM_SEL]
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  typedef logic [63:0] seq_t;

  seq_t         cycle_q;  // cycles since reset
  seq_t         seq_q    [N];  // sequence number of the last allocation of each entry
  logic [N-1:0] allocated_q;  // entries allocated at least once since reset
  logic [N-1:0] oldest   [NUM_SEL];  // expected grant of each selector

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q     <= '0;
      allocated_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      for (int unsigned a = 0; a < ALLOC_W; a++) begin
        if (alloc_valid[a] && 32'(alloc_index[a]) < N) begin
          allocated_q[alloc_index[a]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned a = 0; a < ALLOC_W; a++) begin
      if (alloc_valid[a] && 32'(alloc_index[a]) < N) begin
        seq_q[alloc_index[a]] <= cycle_q * ALLOC_W + seq_t'(a);
      end
    end
  end

  always_comb begin : p_oldest
    for (int unsigned s = 0; s < NUM_SEL; s++) begin
      logic found;
      seq_t best;
      found = 1'b0;
      best = '0;
      oldest[s] = '0;
      for (int unsigned i = 0; i < N; i++) begin
        if (req[s][i] && (!found || seq_q[i] < best)) begin
          found = 1'b1;
          best = seq_q[i];
          oldest[s] = N'(1'b1) << i;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  for (genvar a = 0; a < ALLOC_W; a++) begin : g_alloc
    a_alloc_range :
    assert property (@(posedge clk) disable iff (!chk_en)
        alloc_valid[a] |-> 32'(alloc_index[a]) < N)
    else $error("wh_age_matrix_chk: allocation index %0d not below N", alloc_index[a]);

    for (genvar b = a + 1; b < ALLOC_W; b++) begin : g_pair
      a_alloc_distinct :
      assert property (@(posedge clk) disable iff (!chk_en)
          alloc_valid[a] && alloc_valid[b] |-> alloc_index[a] != alloc_index[b])
      else $error("wh_age_matrix_chk: slots %0d and %0d allocate the same entry", a, b);
    end
  end

  // ---------------------------------------------------------------------------
  // Selectors
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SEL; s++) begin : g_sel
    a_onehot :
    assert property (@(posedge clk) disable iff (!chk_en) $onehot0(grant_onehot[s]))
    else $error("wh_age_matrix_chk: selector %0d has more than one grant", s);

    a_grant_requester :
    assert property (@(posedge clk) disable iff (!chk_en) (grant_onehot[s] & ~req[s]) == '0)
    else $error("wh_age_matrix_chk: selector %0d grants a non-requester", s);

    a_grant_present :
    assert property (@(posedge clk) disable iff (!chk_en) req[s] != '0 |-> grant_onehot[s] != '0)
    else $error("wh_age_matrix_chk: selector %0d has requests but no grant", s);

    a_req_allocated :
    assert property (@(posedge clk) disable iff (!chk_en) (req[s] & ~allocated_q) == '0)
    else $error("wh_age_matrix_chk: selector %0d request from an entry never allocated", s);

    a_oldest :
    assert property (@(posedge clk) disable iff (!chk_en)
        (req[s] & ~allocated_q) == '0 |-> grant_onehot[s] == oldest[s])
    else $error("wh_age_matrix_chk: selector %0d did not grant the oldest requester", s);
  end

endmodule
