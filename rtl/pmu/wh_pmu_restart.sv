// wh_pmu_restart: measurement of misprediction restarts (registers chapter, "Misprediction
// restarts").
//
// Function: a branch kill begins a restart and records how many ROB entries, from the head
//   to the killed branch, are older than the correct path; that number drops by the
//   retirements of each cycle. The restart ends in the first cycle in which an issue port
//   presents an instruction whose distance from the ROB head is at least that number (an
//   instruction younger than the branch, so one dispatched after the kill). Its length is
//   the end cycle minus the kill cycle, held in a saturating counter. A restart during
//   which an I-cache demand miss or an ITLB miss is reported is a miss restart. A new kill
//   replaces a restart that has not ended; a flush at commit abandons it.
// Latency: inputs are the monitor's registered copies; done is registered (the cycle after
//   the end).
// Handshakes: none.
module wh_pmu_restart
  import wh_core_pkg::*;
  import wh_pmu_pkg::*;
#(
  parameter int unsigned N = 128,
  parameter int unsigned W = 4
) (
  input  logic                           clk,
  input  logic                           rst_n,
  // Kill, issue ports (RF stage), ROB head and retirements of one cycle
  input  logic                           kill_valid,
  input  rob_idx_t                       kill_idx,
  input  logic     [NUM_PORTS-1:0]       issue_valid,
  input  rob_idx_t [NUM_PORTS-1:0]       issue_idx,
  input  rob_idx_t                       head,
  input  logic     [2:0]                 nret,
  // Fetch misses of that cycle, flush at commit
  input  logic                           fetch_miss,
  input  logic                           flush,
  // A restart that ended
  output restart_t                       done
);

  typedef logic [ROB_IDX_BITS:0] dist_t;
  localparam dist_t ND = dist_t'(N);

  if (N < 2 || N > 2 ** ROB_IDX_BITS) begin : g_check_n
    $fatal(1, "wh_pmu_restart: N must fit the ROB index");
  end

  // Distance of a ROB index from the head, modulo N (N need not be a power of two)
  function automatic dist_t rob_dist(rob_idx_t from, rob_idx_t to);
    dist_t f;
    dist_t t;
    f = {1'b0, from};
    t = {1'b0, to};
    return (t >= f) ? t - f : t + ND - f;
  endfunction

  logic active_q;
  logic miss_q;
  dist_t older_q;  // entries older than the correct path still in the ROB
  event_count_t len_q;
  logic done_valid_q;
  logic done_miss_q;
  event_count_t done_cycles_q;

  dist_t older_now;
  dist_t kill_older;
  logic [NUM_PORTS-1:0] young;
  logic finish;

  assign older_now = active_q ? older_q : '0;
  assign kill_older = rob_dist(head, kill_idx) + dist_t'(1);

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      young[p] = issue_valid[p] && rob_dist(head, issue_idx[p]) >= older_now;
    end
  end

  // A kill begins a new restart in this cycle, so it never ends one; a flush of this
  // cycle abandons the restart (and begins none)
  assign finish = active_q && !kill_valid && !flush && young != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      miss_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_miss_q <= 1'b0;
    end else begin
      done_valid_q <= finish;
      done_miss_q <= miss_q || fetch_miss;
      if (flush) begin
        active_q <= 1'b0;
      end else if (kill_valid) begin
        active_q <= 1'b1;
        miss_q <= fetch_miss;
      end else if (finish) begin
        active_q <= 1'b0;
      end else if (active_q) begin
        miss_q <= miss_q || fetch_miss;
      end
    end
  end

  // Datapath registers, meaningful while active
  always_ff @(posedge clk) begin
    if (kill_valid) begin
      older_q <= kill_older - dist_t'(nret);
      len_q <= event_count_t'(1);
    end else if (active_q) begin
      older_q <= (older_q > dist_t'(nret)) ? older_q - dist_t'(nret) : '0;
      len_q <= (len_q == EVENT_COUNT_MAX) ? len_q : len_q + event_count_t'(1);
    end
    if (finish) begin
      done_cycles_q <= len_q;
    end
  end

  assign done.valid = done_valid_q;
  assign done.miss = done_miss_q;
  assign done.cycles = done_cycles_q;

  // Only the retire count matters here; W sizes nothing else
  if (W > 4) begin : g_check_w
    $fatal(1, "wh_pmu_restart: W must be at most 4 (3-bit retire count)");
  end

endmodule
