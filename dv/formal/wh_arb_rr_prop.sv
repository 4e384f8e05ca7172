// wh_arb_rr_prop: formal properties of wh_arb_rr (SymbiYosys, wh_arb_rr.sby).
//
// Instantiates the cell with free inputs. Reset is asserted in the first cycle and is free
// afterwards (reset under traffic). Each property is one clocked expression, the form the
// formal flow takes; the same property is a concurrent assertion of wh_arb_rr_chk, under
// the same name:
//   a_onehot          grant_onehot has at most one bit set
//   a_grant_requester a grant goes only to a requester
//   a_grant_present   a grant is given whenever a request is present
//   a_fair            a requester that keeps requesting sees at most N-1 served grants
//                     (advance with a grant) to other requesters before its own
// The fairness counters are those of the checker: one per requester, cleared when it is
// served or stops requesting, counting the served grants to others meanwhile.
module wh_arb_rr_prop #(
  parameter int unsigned N = 4
) (
  // Clock and synchronous reset
  input logic         clk,
  input logic         rst_n,
  // Free inputs of the cell
  input logic [N-1:0] req,
  input logic         advance
);

  localparam int unsigned WAIT_BITS = $clog2(N + 1);
  localparam logic [WAIT_BITS-1:0] WAIT_LIMIT = WAIT_BITS'(N - 1);

  logic [N-1:0] grant_onehot;
  logic         served;
  // The formal harness needs one initial value to put reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  logic         first_q = 1'b1;  // first cycle of the proof
  /* verilator lint_on PROCASSINIT */

  wh_arb_rr #(
      .N(N)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (req),
      .grant_onehot(grant_onehot),
      .advance     (advance)
  );

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !first_q || !rst_n);

  assign served = advance && (grant_onehot != '0);

  a_onehot :
  assert property (@(posedge clk) !rst_n || (grant_onehot & (grant_onehot - 1'b1)) == '0);

  a_grant_requester :
  assert property (@(posedge clk) !rst_n || (grant_onehot & ~req) == '0);

  a_grant_present :
  assert property (@(posedge clk) !rst_n || req == '0 || grant_onehot != '0);

  for (genvar i = 0; i < N; i++) begin : g_fair
    logic [WAIT_BITS-1:0] waited_q;  // served grants to others while i requests

    always_ff @(posedge clk) begin
      if (!rst_n || !req[i] || (served && grant_onehot[i])) begin
        waited_q <= '0;
      end else if (served && waited_q <= WAIT_LIMIT) begin
        waited_q <= waited_q + 1'b1;
      end
    end

    a_fair :
    assert property (@(posedge clk) !rst_n || waited_q <= WAIT_LIMIT);
  end

endmodule
