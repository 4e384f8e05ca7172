#!/usr/bin/env bash
# Part of make formal: every asserted property of a proof wrapper (dv/formal/<cell>_prop.sv,
# labels a_*) has a concurrent assertion of the same label in the cell's bound checker
# (dv/assert/<cell>_chk.sv), and a test of dv/tests.list builds that checker (its file list
# names it, directly or through a listed .f file), so that make test runs it in Verilator.
set -uo pipefail
bad=0
for prop in dv/formal/*_prop.sv; do
  cell=$(basename "$prop" _prop.sv)
  chk=dv/assert/${cell}_chk.sv
  if [ ! -f "$chk" ]; then
    echo "$cell: no checker $chk"
    bad=1
    continue
  fi
  labels() { sed -n 's/^[[:space:]]*\(a_[A-Za-z0-9_]*\)[[:space:]]*:.*/\1/p' "$1" | sort -u; }
  missing=$(comm -23 <(labels "$prop") <(labels "$chk"))
  n=$(labels "$prop" | wc -l)
  [ "$n" -gt 0 ] || { echo "$cell: no a_* property in $prop"; bad=1; }
  for m in $missing; do
    echo "$cell: $m of $prop has no assertion of that name in $chk"
    bad=1
  done
  tests=""
  while read -r name flist _; do
    [ -f "$flist" ] || continue
    # The file list and the lists it includes with -f
    if cat "$flist" $(sed -n 's/^-f[[:space:]]*//p' "$flist") 2> /dev/null | grep -xF "$chk" > /dev/null; then
      tests="$tests $name"
    fi
  done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/tests.list)
  if [ -z "$tests" ]; then
    echo "$cell: no test of dv/tests.list builds $chk"
    bad=1
  else
    echo "$cell: $n properties, each in $chk; run by$tests"
  fi
done
exit $bad
