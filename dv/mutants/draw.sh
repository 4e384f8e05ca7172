#!/usr/bin/env bash
# Draws the lines of the mutant table (dv/mutants/mutants.list) once, with shuf and a fixed
# seed. Not part of make mutants: the table holds the drawn lines, and this script only
# shows how they were drawn. Usage: dv/mutants/draw.sh [SEED] (default 20261219).
# Pool: the statement lines of the units' RTL (rtl/<unit>/*.sv, every folder but pkg, if,
# cfg and top, which hold definitions and wiring): lines that assign (= or <=) or test (if,
# case item, ?:), without comments, declarations, parameters, loop headers or the
# elaboration checks of parameters. A line is control logic when it tests a condition
# (if, ?:, case item, a logical operator), assigns a one-bit constant, or assigns a valid,
# ready, state, kill, flush, stall, grant, request, busy, full, empty, count, pointer,
# credit, free, ok, want, halt, wait, take, enable, select, hit, miss, pending or done
# signal; otherwise datapath. 15 lines are drawn from each class.
set -euo pipefail
seed=${1:-20261219}
units=(biu common csr dcache decode execute frontend icache issue lsu mmu pmu rename rob)
ctrl='(\bif \(|\?|&&|\|\||!|^ *[a-z_0-9]+: |<= *1.b[01]|= *1.b[01]|(valid|ready|state|kill|flush|stall|grant|req|busy|full|empty|count|cnt|ptr|credit|free|ok|want|halt|wait|take|_en|enable|sel|hit|miss|pending|done)[a-z_0-9]*(\[[^]]*\])* *(<=|=))'
# A byte stream fixed by the seed (AES-CTR of zeros), the usual seeded source for shuf.
rand_bytes() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}
pool() {
  for u in "${units[@]}"; do
    grep -n -H -E '(<=|[^=!<>]=[^=]|\bif \()' rtl/"$u"/*.sv |
      grep -v -E '^[^:]+:[0-9]+: *(//|\*|localparam|parameter|logic|input|output|typedef|import|module|`)' |
      grep -v -E '^[^:]+:[0-9]+:.*(\b(for|genvar) *\(|cfg_check|\$(error|fatal))' || true
  done
}
pool > /tmp/wh_mutant_pool.$$
grep -E "^[^:]+:[0-9]+:.*$ctrl" /tmp/wh_mutant_pool.$$ > /tmp/wh_mutant_ctrl.$$ || true
grep -v -E "^[^:]+:[0-9]+:.*$ctrl" /tmp/wh_mutant_pool.$$ > /tmp/wh_mutant_data.$$ || true
echo "# seed $seed; pool: $(wc -l < /tmp/wh_mutant_ctrl.$$) control, $(wc -l < /tmp/wh_mutant_data.$$) datapath lines"
echo "# control"
shuf -n 15 --random-source=<(rand_bytes) /tmp/wh_mutant_ctrl.$$
echo "# datapath"
shuf -n 15 --random-source=<(rand_bytes) /tmp/wh_mutant_data.$$
rm -f /tmp/wh_mutant_pool.$$ /tmp/wh_mutant_ctrl.$$ /tmp/wh_mutant_data.$$
