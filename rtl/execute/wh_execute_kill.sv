// wh_execute_kill: branch kill and mask clearing from the resolutions of the cycle.
//
// Function: cleared = the br_tag bits of the valid resolutions that did not mispredict (their
//   checkpoints are freed; every mask drops the bit). The oldest mispredicting resolution of
//   cycle r (age = distance of rob_idx from the ROB head) is registered and drives kill and
//   kill_resolve in r+1. A flush in r drops it. Also the execute performance events.
// Latency: resolution in r -> kill in r+1 (registered); cleared combinational in r.
// Handshakes: none.
module wh_execute_kill #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Resolutions of this cycle: [0] branch unit, [1] lane 0's branch tail
  input wh_core_pkg::br_resolve_t [1:0] resolve,
  // Oldest ROB entry and flush
  input wh_core_pkg::rob_ptr_t head,
  input logic flush,
  // Instructions dropped in RF by a load replay this cycle (performance event)
  input logic [3:0] replay_squashed,
  // Mask bits freed in this cycle
  output wh_core_pkg::br_mask_t cleared,
  // Kill of this cycle (the oldest mispredict of the previous cycle)
  output wh_core_pkg::br_kill_t kill,
  output wh_core_pkg::br_resolve_t kill_resolve,
  // Performance events
  output wh_core_pkg::perf_execute_t perf
);

  import wh_core_pkg::*;

  localparam int unsigned ROB_N = CFG.rob_entries;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_execute_kill: unsupported configuration record");
  end

  // Distance of a ROB index from the head, modulo the ROB size (not a power of two in
  // bringup-min).
  function automatic logic [ROB_IDX_BITS:0] rob_age(rob_idx_t idx, rob_idx_t head_idx);
    logic [ROB_IDX_BITS:0] i;
    logic [ROB_IDX_BITS:0] h;
    i = {1'b0, idx};
    h = {1'b0, head_idx};
    return (i >= h) ? i - h : i + (ROB_IDX_BITS + 1)'(ROB_N) - h;
  endfunction

  logic [1:0] mis;
  logic pick1;
  br_resolve_t oldest;
  logic kill_valid_q;
  br_resolve_t kill_res_q;
  perf_execute_t perf_q;

  always_comb begin : p_cleared
    cleared = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (resolve[i].valid && !resolve[i].mispredict) begin
        cleared[resolve[i].br_tag] = 1'b1;
      end
    end
  end

  always_comb begin : p_oldest
    for (int unsigned i = 0; i < 2; i++) begin
      mis[i] = resolve[i].valid && resolve[i].mispredict;
    end
    pick1 = mis[1] && (!mis[0] || (rob_age(resolve[1].rob_idx, head[ROB_IDX_BITS-1:0]) <
        rob_age(resolve[0].rob_idx, head[ROB_IDX_BITS-1:0])));
    oldest = pick1 ? resolve[1] : resolve[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_q <= 1'b0;
      perf_q <= '0;
    end else begin
      kill_valid_q <= (mis != '0) && !flush;
      perf_q.br_resolved <= resolve[0].valid || resolve[1].valid;
      perf_q.br_mispredict <= (mis != '0) && !flush;
      perf_q.replay_squashed <= replay_squashed;
    end
  end

  always_ff @(posedge clk) begin
    if (mis != '0) begin
      kill_res_q <= oldest;
    end
  end

  always_comb begin : p_kill_out
    kill.valid = kill_valid_q;
    kill.br_tag = kill_res_q.br_tag;
    kill.rob_idx = kill_res_q.rob_idx;
    kill_resolve = kill_res_q;
    kill_resolve.valid = kill_valid_q;
  end

  assign perf = perf_q;

  // The wrap bit of the head pointer: the age is taken modulo the ROB size.
  (* unused *) logic unused_head_wrap;
  assign unused_head_wrap = head[ROB_IDX_BITS];

endmodule
