// wh_branch_if: branch resolution from execute to every unit that holds speculative state.
//
// resolve[0] is the branch unit, resolve[1] lane 0's branch tail (EX stage, cycle r). The
// scheduler keeps the branch unit idle in the cycle a branch tail resolves, so at most one
// is valid in a cycle; receivers nevertheless accept both. A correctly predicted branch
// frees its checkpoint: every queue clears bit br_tag of its branch masks. When any
// resolution mispredicts, kill is valid in cycle r+1 for the oldest mispredict of the
// cycle (kill_resolve is its record): every queue removes the instructions whose br_mask
// has kill.br_tag set, rename restores checkpoint br_tag, the ROB moves its tail to the
// entry after kill.rob_idx, and the front end redirects to kill_resolve.target (taken) or
// the fall-through (not taken) and repairs history and the return stack from the FTQ
// entry. Resolutions of the same cycle that are younger than the kill are discarded by
// their receivers.
interface wh_branch_if;
  import wh_core_pkg::*;

  br_resolve_t [1:0] resolve;
  br_kill_t kill;
  br_resolve_t kill_resolve;

  modport exe(output resolve, kill, kill_resolve);
  modport sink(input resolve, kill, kill_resolve);
endinterface
