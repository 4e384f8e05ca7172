// wh_tb_rand_region: one level of the random-stream generator's nesting (the main
// stream, a loop body, a function body). A region is a number of slots; a nested
// segment (a loop, a jump table) takes one slot of its outer region, so a forward
// branch of the outer region lands at the start of a slot and never inside a nested
// segment (which would skip a loop counter's initialisation). Forward labels wait in
// `pending` for the slot they name; `short_until` is the last slot named by a
// conditional branch still pending, before which only single instructions are
// generated, so that every conditional branch stays within its encoding's reach.
// `mult` is the number of times one slot runs (the product of the trip counts of the
// enclosing loops), for the generator's cost estimate.
class wh_tb_rand_region;
  int slot;
  int n;
  int short_until;
  longint mult;
  int pending[int][$];  // slot -> labels to bind at its start

  function new(int n_arg, longint mult_arg = 1);
    slot = 0;
    n = n_arg;
    short_until = -1;
    mult = mult_arg;
  endfunction

  // A label for slot `at` (at most n: the end of the region).
  function void add(int at, int label);
    pending[at].push_back(label);
  endfunction
endclass
