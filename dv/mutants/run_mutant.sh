#!/usr/bin/env bash
# Runs one mutant of dv/mutants/mutants.list (make mutants): copies rtl/ and dv/ to
# build/mutants/<id>/, replaces the mutant's old text by its new text there (rtl/ is never
# changed), and runs the mutant's test in the copy with dv/run_tests.sh. Usage:
#   dv/mutants/run_mutant.sh <id>
# Verdict, printed as the last line and kept in build/mutants/<id>/verdict:
#   KILLED    the test failed: a check of the bench (a mismatch, an assertion, the
#             bench's cycle watchdog) reported the fault
#   SURVIVED  the test passed on the mutant
#   NO KILL   the test did not run to a verdict: a build error or a wall-clock time-out
#   ERROR     the mutant could not be applied (old text not found, unknown id or test)
# When the table names an equivalence proof for a mutant (a ninth column "eqy <file>"),
# a survivor is then checked with eqy (gold: the original line, gate: the mutant);
# PROVED EQUIVALENT is its verdict when eqy passes. A survivor whose ninth column is
# "waived <reason>" is WAIVED (at most two in the table). Exit status 0 for KILLED and
# PROVED EQUIVALENT, 3 for WAIVED, 1 otherwise.
set -uo pipefail

id=${1:?usage: run_mutant.sh <id>}
table=dv/mutants/mutants.list
work=build/mutants/$id
mkdir -p "$work"
verdict() {
  echo "$1" > "$work/verdict"
  echo "$1"
  case $1 in KILLED* | PROVED*) exit 0 ;; WAIVED*) exit 3 ;; *) exit 1 ;; esac
}

row=$(grep -E "^$id \| " "$table" || true)
[ -n "$row" ] || verdict "ERROR $id is not in $table"
# Fields: id | class | file | line drawn | line now | configuration | test | old text |
# new text [| proof]
IFS=$'\037' read -r _ _ file line _ _ test old new proof <<< "$(sed 's/ | /\x1f/g' <<< "$row")"
[ -f "$file" ] || verdict "ERROR $file not found"

# The occurrence of the old text (the whole line without indentation) nearest the drawn
# line: others change the RTL, so the line may have moved.
at=$(awk -v old="$old" -v want="$line" '
  { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t)
    if (t == old) { d = NR - want; if (d < 0) d = -d; if (best == "" || d < bd) { best = NR; bd = d } } }
  END { print best }' "$file")
[ -n "$at" ] || verdict "ERROR old text of $id not found in $file (line to be drawn again)"

rm -rf "$work/tree"
mkdir -p "$work/tree"
cp -r rtl dv "$work/tree/"
awk -v at="$at" -v new="$new" '
  NR == at { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) new; next } { print }' \
  "$file" > "$work/tree/$file"
diff "$file" "$work/tree/$file" > "$work/diff" && verdict "ERROR $id changes nothing"
echo "$id: $file:$at (drawn at line $line)" > "$work/applied"
cat "$work/diff" >> "$work/applied"

(cd "$work/tree" && dv/run_tests.sh "$test") > "$work/test.log" 2>&1
result=$(cat "$work/tree/build/tests/$test/result" 2> /dev/null || echo "FAIL no result")
# The simulation builds are large; only the logs are kept.
find "$work/tree/build/tests" -mindepth 1 -maxdepth 1 -name 'build-*' -exec \
  sh -c 'cp "$1/build.log" "$1.build.log" 2> /dev/null; rm -rf "$1"' _ {} \;

# The first error line of the mutant's build, so that the verdict says why a build failed
build_error=$(cat "$work"/tree/build/tests/build-*.build.log 2> /dev/null |
  grep -m 1 -E 'error|Error|Killed|No space|Cannot allocate' | cut -c1-200)

case $result in
  PASS) ;;
  "FAIL build"* | "FAIL file list"*)
    verdict "NO KILL (build did not complete: ${result#FAIL }; first error: ${build_error:-none})" ;;
  "FAIL timed out"*) verdict "NO KILL (wall-clock time-out: ${result#FAIL })" ;;
  FAIL*) verdict "KILLED by $test: ${result#FAIL } (in $work/tree)" ;;
esac

if [[ $proof == eqy\ * ]]; then
  cfg=${proof#eqy }
  eqdir=$work/eqy
  rm -rf "$eqdir"
  mkdir -p "$eqdir"
  sed -e "s|@GOLD@|$PWD/$file|g" -e "s|@GATE@|$PWD/$work/tree/$file|g" -e "s|@ROOT@|$PWD|g" \
    "$cfg" > "$eqdir/run.eqy"
  if (cd "$eqdir" && eqy -f run.eqy) > "$work/eqy.log" 2>&1 && grep -q 'DONE (PASS' "$work/eqy.log"; then
    verdict "PROVED EQUIVALENT by eqy ($cfg); $test passed on it"
  fi
  verdict "SURVIVED $test, and eqy did not prove it equivalent ($work/eqy.log)"
fi
if [[ $proof == waived\ * ]]; then
  verdict "WAIVED (survived $test; ${proof#waived })"
fi
verdict "SURVIVED $test"
