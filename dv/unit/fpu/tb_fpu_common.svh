// Common part of the FPU unit benches, included in each bench module: clock, synchronous
// reset, cycle counter and watchdog, kill / flush / mask-clear stimulus, and the scoreboard
// of the operations in flight.
//
// Timing: the bench drives every input after the falling edge and reads the outputs of the
// cycle 1 time unit later. The kill rule is the FPU ports' rule: an operation is removed by
// the kill or flush of any cycle from its request cycle up to the cycle before its result
// cycle; the mask clears of the same cycles are applied to its mask. The result record is
// registered: the kill and clear of the result cycle itself do not change it (the receiver
// applies them, as the execute chapter's write ports do for their result registers).
// Each expected result has its cycle; a result in another cycle, a second result, a
// result of a removed operation, or a field that differs from the reference is an error.
// The bench's module declares `fp_res_t res` (the unit's res_o) and WATCHDOG_CYCLES.

logic clk;
logic rst_n;
int unsigned cycle;
int unsigned errors;
exe_kill_t kill;
br_mask_t cleared;
// Cycles the watchdog adds for a longer random phase (+random_n).
int unsigned watchdog_extra = 0;
// Cycles whose outputs follow a clock edge with reset asserted (no result may be valid).
logic in_reset_q;

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

always @(posedge clk) begin
  cycle <= cycle + 1;
  in_reset_q <= !rst_n;
  if (cycle > WATCHDOG_CYCLES + watchdog_extra) begin
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $fatal(1);
  end
end

function automatic void fail(string msg);
  errors++;
  if (errors <= 20) $display("ERROR (cycle %0d): %s", cycle, msg);
endfunction

function automatic logic killed_now(br_mask_t mask);
  return kill.flush || (kill.kill_valid && mask[kill.kill_tag]);
endfunction

// Kill of one branch tag (pct percent of the cycles), flush (per mille) and a mask clear
// (clear_pct percent) for the current cycle.
task automatic drive_kill(int unsigned kill_pct, int unsigned flush_permille,
                          int unsigned clear_pct);
  kill.kill_valid = ($urandom_range(0, 99) < kill_pct);
  kill.kill_tag = br_tag_t'($urandom_range(0, $bits(br_mask_t) - 1));
  kill.flush = ($urandom_range(0, 999) < flush_permille);
  cleared = '0;
  if ($urandom_range(0, 99) < clear_pct) begin
    cleared = br_mask_t'(1) << $urandom_range(0, $bits(br_mask_t) - 1);
    if ($urandom_range(0, 3) == 0) cleared |= br_mask_t'(1) << $urandom_range(0, 15);
  end
endtask

task automatic no_kill();
  kill = '0;
  cleared = '0;
endtask

// A random tag; the mask has a few bits set (masks with one bit or none are frequent).
function automatic fp_tag_t rand_tag();
  fp_tag_t t;
  t.pdst = preg_t'($urandom());
  t.rob_idx = rob_idx_t'($urandom());
  case ($urandom_range(
      0, 3
  ))
    0: t.br_mask = '0;
    1: t.br_mask = br_mask_t'(1) << $urandom_range(0, $bits(br_mask_t) - 1);
    default: t.br_mask = br_mask_t'($urandom()) & br_mask_t'($urandom()) & br_mask_t'($urandom());
  endcase
  return t;
endfunction

// ---------------------------------------------------------------------------------------
// Scoreboard of the operations in flight
// ---------------------------------------------------------------------------------------
typedef struct {
  int unsigned due;  // result cycle, or 0 when the unit decides it (divider)
  fp_res_t exp;      // expected result record (mask as updated so far)
  string desc;       // operation and operands, for messages
  string cov;        // coverage prefix of the result's flags
  string corner;     // corner-case bin of the result ("" for none)
} pend_t;

pend_t pend[$];
int unsigned checked;
int unsigned removed;

function automatic string res_str(fp_res_t r);
  return $sformatf(
      "v%0d int%0d %h [%s] pdst %0d rob %0d mask %h",
      r.valid,
      r.to_int,
      r.data,
      flags_str(
          r.flags
      ),
      r.tag.pdst,
      r.tag.rob_idx,
      r.tag.br_mask
  );
endfunction

// Compares the unit's result with an expected record.
function automatic void compare_res(fp_res_t got, fp_res_t exp, string desc);
  if (got.valid !== 1'b1 || got.to_int !== exp.to_int || got.data !== exp.data ||
      got.flags !== exp.flags || got.tag !== exp.tag) begin
    fail($sformatf("%s: got %s, expected %s", desc, res_str(got), res_str(exp)));
  end
endfunction

// Kill and mask clear of this cycle, applied to every operation still in flight.
function automatic void apply_kill();
  for (int i = pend.size() - 1; i >= 0; i--) begin
    if (killed_now(pend[i].exp.tag.br_mask)) begin
      pend.delete(i);
      removed++;
    end else begin
      pend[i].exp.tag.br_mask &= ~cleared;
    end
  end
endfunction

// Results of fixed-latency operations due in this cycle, then this cycle's kill and clear.
// Returns the expected record checked in this cycle (valid 0 when none).
function automatic fp_res_t check_due(fpu_cov cov, fpu_cov cov_corner = null);
  fp_res_t none;
  int found;
  none = '0;
  found = -1;
  if ($isunknown(res.valid)) fail("res_o.valid unknown");
  foreach (pend[i]) begin
    if (pend[i].due == cycle) begin
      if (found >= 0) fail($sformatf("bench: two results due in cycle %0d", cycle));
      found = i;
    end
  end
  if (!rst_n && !in_reset_q) begin
    // First reset cycle: the record registered before it may still carry an operation.
    if (found >= 0) pend.delete(found);
  end else if (in_reset_q) begin
    if (res.valid) fail($sformatf("result after a reset edge: %s", res_str(res)));
  end else if (found < 0) begin
    if (res.valid) fail($sformatf("unexpected result: %s", res_str(res)));
  end else begin
    compare_res(res, pend[found].exp, pend[found].desc);
    checked++;
    if (cov != null) cov.hit_flags(pend[found].cov, pend[found].exp.flags);
    if (cov_corner != null && pend[found].corner != "") cov_corner.hit(pend[found].corner);
    none = pend[found].exp;
    pend.delete(found);
  end
  apply_kill();
  return none;
endfunction

// Reset under traffic: the bench holds rst_n low for a few cycles, presents no request,
// and calls drop_all() in each reset cycle after check_due().
function automatic void drop_all();
  pend.delete();
endfunction
