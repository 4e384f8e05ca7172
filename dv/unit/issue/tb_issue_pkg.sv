// tb_issue_pkg: classes of the scheduler unit test (dv/unit/issue): the bench's records,
// the cycle-exact reference model written from the scheduler chapter, and the model of
// the core around the scheduler with its scoreboard.
package tb_issue_pkg;

  `include "tb_issue_types.svh"
  `include "tb_issue_mentry.svh"
  `include "tb_issue_model.svh"
  `include "tb_issue_insn.svh"
  `include "tb_issue_env.svh"

endpackage
