#!/usr/bin/env bash
# Code coverage and cover points of make coverage, from the runs of
# `COVERAGE=1 dv/run_tests.sh` (build/tests/<name>/coverage.dat and result).
#
# Code coverage: line and branch points of the RTL (rtl/), as Verilator's --coverage-line
# counts them. Every test's data file is read; the hierarchy of each point is dropped
# (verilator_coverage then adds up the instances of one source point, so a point is hit
# when any instance in any test hit it); points outside rtl/ (bench, checkers, model) are
# dropped; the exclusions of dv/coverage/exclusions.list are dropped, each rule with its
# reason and the number of points it removed printed. verilator_coverage merges the data
# and gives the figures; annotated sources go to build/coverage/annotate-{line,branch}/.
# An RTL file with no point left must be named by a whole-file rule with its reason: "*"
# removes the file's points, "none" removes nothing and only states why the file has
# no point.
# The check fails when line or branch coverage is below COVERAGE_MIN (90, the
# requirements' figure), a test of the list has no result, a passing test has no data,
# or a file is missing. Each figure and each cover point is one check of the closing
# line "N passed, N failed"; every other failure counts as one more failed check.
#
# Cover points: dv/coverage/cover_points.list names each point of the test plan with the
# test that requires it (the test fails when its point is not hit). Each must have passed
# in these runs with the point's "tb: cover: <point> <count>" line, count above zero. A
# point whose test is a known failure (dv/known_failures.list) and is not met is reported
# KNOWN and counted neither as passed nor as failed, as make test treats that test.
set -uo pipefail

out=build/coverage
min=${COVERAGE_MIN:-90}
list=dv/tests.list
excl=dv/coverage/exclusions.list
points=dv/coverage/cover_points.list
fail=0
npass=0
nfail=0
err() {
  echo "FAIL  $*"
  fail=1
  nfail=$((nfail + 1))
}
ok() {
  echo "PASS  $*"
  npass=$((npass + 1))
}

for f in "$list" "$excl" "$points"; do
  [ -f "$f" ] || { err "$f: missing"; }
done
command -v verilator_coverage > /dev/null || err "verilator_coverage not on PATH"
[ $fail -eq 0 ] || { echo "coverage: cannot run"; echo "0 passed, $nfail failed"; exit 1; }

rm -rf "$out"
mkdir -p "$out/norm"

# Tests of the list and their data
n_data=0
while read -r name _; do
  res=$(cat "build/tests/$name/result" 2> /dev/null || echo none)
  dat=build/tests/$name/coverage.dat
  if [ "$res" = none ]; then
    err "$name: no result (run COVERAGE=1 dv/run_tests.sh first)"
  elif [ -s "$dat" ]; then
    # Hierarchy dropped, and the parameter suffix of the module in the page name
    sed -E -e "s/\x01h\x02[^']*'/'/" \
      -e 's/(\x01page\x02v_[a-z]+\/[a-z0-9_]*[a-z0-9])__[^\x01]*/\1/' \
      -e '/^C /{/\x01f\x02rtl\//!d}' "$dat" > "$out/norm/$name.dat"
    n_data=$((n_data + 1))
  elif grep -q "^$name " dv/coverage/plain_builds.list 2> /dev/null; then
    echo "note  $name: built without coverage (dv/coverage/plain_builds.list): not counted"
  elif [ "$res" = PASS ]; then
    err "$name: passed without coverage data ($dat; was it built with COVERAGE=1?)"
  else
    echo "note  $name: ${res%% (*} and no coverage data: not counted"
  fi
done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$list")
[ $n_data -gt 0 ] || err "no coverage data"

if [ $n_data -gt 0 ]; then
  verilator_coverage --write "$out/merged_all.dat" "$out"/norm/*.dat > "$out/merge.log" 2>&1 ||
    err "verilator_coverage --write failed ($out/merge.log)"
fi

# Exclusions: "<file regex> | <source regex, * for the whole file, or none> | <reason>"
if [ -s "$out/merged_all.dat" ]; then
  : > "$out/exclusions.txt"
  awk -v excl="$excl" -v report="$out/exclusions.txt" '
    BEGIN {
      FS = "\n"
      while ((getline r < excl) > 0) {
        if (r ~ /^[[:space:]]*(#|$)/) continue
        n = split(r, p, / \| /)
        if (n != 3) { print "bad exclusion line: " r > "/dev/stderr"; bad = 1; continue }
        nr++; rf[nr] = p[1]; rs[nr] = p[2]; rr[nr] = p[3]; hits[nr] = 0
      }
    }
    /^C / {
      f = $0; sub(/.*\001f\002/, "", f); sub(/\001.*/, "", f)
      l = $0; sub(/.*\001l\002/, "", l); sub(/\001.*/, "", l)
      for (i = 1; i <= nr; i++) {
        if (f !~ rf[i]) continue
        if (rs[i] == "none") continue
        if (rs[i] != "*") {
          if (!(f in loaded)) {
            loaded[f] = 1; k = 0
            while ((getline s < f) > 0) { k++; src[f, k] = s }
            close(f)
          }
          if (src[f, l] !~ rs[i]) continue
        }
        hits[i]++; next
      }
    }
    { print }
    END {
      for (i = 1; i <= nr; i++)
        printf "%6d points  %s | %s | %s\n", hits[i], rf[i], rs[i], rr[i] > report
      exit bad
    }' "$out/merged_all.dat" > "$out/merged.dat" || err "unparsed line in $excl"
  echo "exclusions ($excl: points removed, file, source pattern, reason):"
  sed 's/^/  /' "$out/exclusions.txt"

  # RTL files without a point: each must be excluded whole, with a reason
  grep -a -o $'\x01f\x02rtl/[^\x01]*' "$out/merged.dat" | cut -c4- | sort -u > "$out/files_hit"
  while read -r f; do
    grep -qxF "$f" "$out/files_hit" && continue
    awk -v f="$f" -F ' [|] ' '!/^[[:space:]]*(#|$)/ && ($2 == "*" || $2 == "none") && f ~ $1 { found = 1 }
      END { exit !found }' "$excl" ||
      err "$f: no coverage point in any test, and no whole-file exclusion with a reason"
  done < <(find rtl -name '*.sv' | sort)

  for t in line branch; do
    verilator_coverage --filter-type "$t" --annotate "$out/annotate-$t" "$out/merged.dat" \
      > "$out/$t.txt" 2>&1 || err "verilator_coverage --annotate ($t) failed ($out/$t.txt)"
    fig=$(sed -n -E "s/^ *$t *: *([0-9.]+)% *\( *([0-9]+)\/ *([0-9]+)\).*/\1 \2 \3/p" "$out/$t.txt")
    if [ -z "$fig" ]; then
      err "$t coverage: no figure in $out/$t.txt"
      continue
    fi
    read -r pct hit all <<< "$fig"
    if awk -v p="$pct" -v m="$min" 'BEGIN { exit !(p >= m) }' && [ "$all" -gt 0 ]; then
      ok "$t coverage of rtl/: $pct% ($hit of $all points; at least $min%)"
    else
      err "$t coverage of rtl/: $pct% ($hit of $all points), below $min% (known miss)"
    fi
  done
  echo "  from $n_data tests; annotated sources: $out/annotate-line, $out/annotate-branch"
fi

# Cover points of the test plan: "<point> | <test> | <test-plan rows>"
while IFS= read -r r; do
  [[ $r =~ ^[[:space:]]*(#|$) ]] && continue
  IFS=$'\037' read -r point test rows <<< "$(sed 's/ | /\x1f/g' <<< "$r")"
  res=$(cat "build/tests/$test/result" 2> /dev/null || echo "no result")
  cnt=$(sed -n "s/^tb: cover: $point \([0-9][0-9]*\)\$/\1/p" "build/tests/$test/run.log" \
    2> /dev/null | tail -n 1)
  if [ "$res" = PASS ] && [ -n "$cnt" ] && [ "$cnt" -gt 0 ]; then
    ok "cover point $point ($rows): hit $cnt times in $test"
  elif grep -q "^$test " dv/known_failures.list 2> /dev/null; then
    echo "KNOWN cover point $point ($rows): $test ${res%% (*}, count ${cnt:-not printed}" \
      "(the test is a known failure)"
  else
    err "cover point $point ($rows): $test ${res%% (*}, count ${cnt:-not printed}"
  fi
done < "$points"

# Each figure and each cover point is one check; every other failure counts as one more.
echo "$npass passed, $nfail failed"
exit $fail
