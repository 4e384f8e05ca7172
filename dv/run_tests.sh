#!/usr/bin/env bash
# Builds and runs the tests of dv/tests.list (make test). Arguments: test names to run
# (default: every test of the list).
#
# dv/tests.list: one test a line, `<name> <file list> [extra verilator arguments]
# [-- run-time arguments]`; `#` starts a comment; arguments are split at blanks (no
# quoting). The words after a `--` word are passed to the simulation (plusargs such as
# +hex=<file>), after the fixed seed and reset arguments. The top module is tb_<name>
# unless the extra arguments give --top-module.
# dv/known_failures.list: `<name> <reason>` a line for tests that are known to fail.
#
# Each test is built with verilator --binary into build/tests/build-<key> (tests with the
# same file list and Verilator arguments share one build) and run from the repository
# root, its log in build/tests/<name>, with a fixed seed and random initial values. It
# passes only when the run exits 0, the last line the test prints is `TEST PASSED` (the
# lines the Verilator runtime adds after $finish are not the test's) and no line of the log
# is a Verilator error report (`%Error`, `%Fatal`: a failed assertion or $error, also one
# that a raised +verilator+error+limit let the run go past). A build error, a crash, an
# error report, another last line or a time-out is a failure. A known failure is run and
# reported but does not fail the target; a known failure that passes is reported. JOBS
# slots: a build or a run takes one, a large build as many as its compile processes (see
# below); every build is started first, the largest first, and each test starts once its
# build has ended, the longest first. Each build's
# and run's wall, user and system seconds are kept in its folder's file time.
# TESTS_LIST and KNOWN_LIST replace the two lists (make regress uses a generated list).
# CHECK_RESULTS names result files (pass or fail) of checks made before the tests, such
# as make test's program build; they count in the closing line.
# COVERAGE=1 builds every test with line and branch coverage (verilator --coverage-line;
# the builds are kept apart from the plain ones) and each run writes
# build/tests/<name>/coverage.dat, which make coverage merges; the tests of
# dv/coverage/plain_builds.list (`<name> <reason>` a line) are built without coverage.
# The coverage builds read dv/coverage/wh_cov_scope.vlt first: only the RTL (rtl/) gets
# coverage points, not the benches, checkers and model under dv/.
set -uo pipefail
TIMEFORMAT='%R %U %S'

list=${TESTS_LIST:-dv/tests.list}
known_list=${KNOWN_LIST:-dv/known_failures.list}
out=build/tests
jobs=${JOBS:-2}
# Wall-clock limits of one build and one run, a guard only: a hang or livelock of the core
# ends at the bench's cycle watchdog. A build with coverage of the top-level bench took more
# than 1200 s on a loaded machine; the longest random streams (random_deep_s17,
# random_fp_s32) take 400 to 650 s of CPU time in a plain build, more with coverage.
build_timeout=${BUILD_TIMEOUT:-3600}
run_timeout=${RUN_TIMEOUT:-1500}
verilator=${VERILATOR:-verilator}
# Compile processes of one build: a large build (LARGE_FILES source files or more: the
# top-level benches, some 580 C++ files of up to 0.6 GB a compile process) compiles with
# BUILD_JOBS processes (default half of JOBS) and counts as that many of the JOBS slots; any
# other build and every run takes one process and one slot.
build_jobs=${BUILD_JOBS:-$(((jobs + 1) / 2))}
[ "$build_jobs" -gt "$jobs" ] && build_jobs=$jobs
large_files=${LARGE_FILES:-100}
# The generated C++ is compiled at -O1 (Verilator's default -Os takes about 1.5 times the
# CPU time to build the top-level bench, and its runs are no faster: verification chapter,
# "Compile level"); a test's own -MAKEFLAGS OPT_FAST=... in dv/tests.list comes later and
# wins.
vflags=(--binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique
  -MAKEFLAGS OPT_FAST=-O1)
plusargs=(+verilator+seed+1 +verilator+rand+reset+2)
coverage=${COVERAGE:-0}
plain_list=dv/coverage/plain_builds.list
cov_scope=dv/coverage/wh_cov_scope.vlt
# Lines of the Verilator runtime, not of the test.
runtime_lines='^- (S i m u l a t i o n   R e p o r t: |Verilator: |[^ ]+:[0-9]+: Verilog \$finish$)'

# The C++ runtime library is the same for every test: ccache builds it once.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

errors=()
names=()
declare -A flist extra known plain covrun
for f in "$list" "$known_list"; do
  [ -f "$f" ] || errors+=("$f: missing")
done

n=0
while IFS= read -r line || [ -n "$line" ]; do
  n=$((n + 1))
  read -r -a w <<< "${line%%#*}"
  [ ${#w[@]} -eq 0 ] && continue
  if [ ${#w[@]} -lt 2 ]; then
    errors+=("$list:$n: no file list")
  elif ! [[ ${w[0]} =~ ^[A-Za-z0-9_]+$ ]]; then
    errors+=("$list:$n: test name ${w[0]} is not a word of letters, digits and _")
  elif [ -n "${flist[${w[0]}]+x}" ]; then
    errors+=("$list:$n: test ${w[0]} listed twice")
  else
    names+=("${w[0]}")
    flist[${w[0]}]=${w[1]}
    extra[${w[0]}]=${w[*]:2}
  fi
done < <(cat "$list" 2> /dev/null)

n=0
while IFS= read -r line || [ -n "$line" ]; do
  n=$((n + 1))
  read -r name reason <<< "${line%%#*}"
  [ -z "$name" ] && continue
  if [ -z "$reason" ]; then
    errors+=("$known_list:$n: $name has no reason")
  elif [ -z "${flist[$name]+x}" ]; then
    errors+=("$known_list:$n: $name is not in $list")
  else
    known[$name]=$reason
  fi
done < <(cat "$known_list" 2> /dev/null)

if [ "$coverage" = 1 ]; then
  [ -f "$plain_list" ] || errors+=("$plain_list: missing")
  [ -f "$cov_scope" ] || errors+=("$cov_scope: missing")
  while read -r name reason; do
    [ -z "$name" ] && continue
    if [ -z "$reason" ]; then
      errors+=("$plain_list: $name has no reason")
    else
      plain[$name]=$reason
    fi
  done < <(sed 's/#.*//' "$plain_list" 2> /dev/null)
fi

selected=("$@")
[ $# -eq 0 ] && selected=("${names[@]}")
for name in "${selected[@]}"; do
  [ -n "${flist[$name]+x}" ] || errors+=("$name: not in $list")
done
[ ${#names[@]} -eq 0 ] && errors+=("$list: no test listed")

# Tests with the same file list, top module and Verilator arguments share one build (the
# top-level tests differ only in their run-time arguments): build_key NAME sets, for that
# test, its build directory, its top-module arguments, its build arguments and its
# run-time arguments.
declare -A bdir bflist bargs rargs
build_key() {
  local name=$1 i key
  local -a args run=() top=(--top-module "tb_$1")
  read -r -a args <<< "${extra[$name]}"
  for i in "${!args[@]}"; do
    if [ "${args[$i]}" = "--" ]; then
      run=("${args[@]:$((i + 1))}")
      args=("${args[@]:0:$i}")
      break
    fi
  done
  [[ " ${args[*]} " == *" --top-module "* || " ${args[*]} " == *" --top "* ]] && top=()
  if [ "$coverage" = 1 ] && [ -z "${plain[$name]+x}" ]; then
    args=("$cov_scope" --coverage-line "${args[@]}")
    covrun[$name]=1
  fi
  key=$(md5sum <<< "${flist[$name]} ${top[*]} ${args[*]}" | cut -c1-12)
  [ -n "${covrun[$name]+x}" ] && key=cov-$key
  bdir[$name]=$out/build-$key
  bflist[$key]=${flist[$name]}
  bargs[$key]="${top[*]} ${args[*]}"
  rargs[$name]="${run[*]}"
}

# build_one KEY: builds one simulation into build/tests/build-KEY/sim; writes its status
# (OK, or FAIL and the reason) into build/tests/build-KEY/status.
build_one() {
  local key=$1 dir=$out/build-$1 rc last status
  local -a args
  read -r -a args <<< "${bargs[$key]}"
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ ! -f "${bflist[$key]}" ]; then
    status="FAIL file list ${bflist[$key]} not found"
  else
    { time timeout -k 10 "$build_timeout" "$verilator" "${vflags[@]}" \
      --build-jobs "${bweight[$key]}" --Mdir "$dir" -o sim \
      -f "${bflist[$key]}" "${args[@]}" > "$dir/build.log" 2>&1; } 2> "$dir/time"
    rc=$?
    if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
      status="FAIL build timed out after ${build_timeout} s ($dir/build.log)"
    elif [ $rc -ne 0 ] || [ ! -x "$dir/sim" ]; then
      last=$(grep -m 1 -E '^%Error' "$dir/build.log")
      status="FAIL build error: ${last:0:120} ($dir/build.log)"
    else
      status=OK
    fi
  fi
  echo "$status" > "$dir/status"
}

# run_one NAME: runs one test in its shared build; writes build/tests/NAME/result (PASS or
# FAIL and the reason) and prints its line.
run_one() {
  local name=$1 dir=$out/$1 rc last result status
  local -a run_args
  read -r -a run_args <<< "${rargs[$name]}"
  rm -rf "$dir"
  mkdir -p "$dir"
  status=$(cat "${bdir[$name]}/status" 2> /dev/null || echo "FAIL build did not run")
  if [ "$status" != OK ]; then
    result=$status
  else
    [ -n "${covrun[$name]+x}" ] && run_args+=("+verilator+coverage+file+$dir/coverage.dat")
    { time timeout -k 10 "$run_timeout" "${bdir[$name]}/sim" "${plusargs[@]}" "${run_args[@]}" \
      > "$dir/run.log" 2>&1; } 2> "$dir/time"
    rc=$?
    last=$(grep -v -E "$runtime_lines" "$dir/run.log" | tail -n 1)
    if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
      result="FAIL timed out after ${run_timeout} s ($dir/run.log)"
    elif [ $rc -ne 0 ]; then
      last=$(grep -m 1 -E '%(Error|Fatal)|TEST FAILED' "$dir/run.log" || echo "$last")
      result="FAIL exit status $rc: ${last:0:120} ($dir/run.log)"
    elif grep -q -E '%(Error|Fatal)' "$dir/run.log"; then
      last=$(grep -m 1 -E '%(Error|Fatal)' "$dir/run.log")
      result="FAIL error report: ${last:0:120} ($dir/run.log)"
    elif [ "$last" != "TEST PASSED" ]; then
      result="FAIL last line: ${last:0:120} ($dir/run.log)"
    else
      result=PASS
    fi
  fi
  echo "$result" > "$dir/result"
  if [ -n "${known[$name]+x}" ]; then
    if [ "$result" = PASS ]; then
      echo "PASS  $name  (listed in $known_list, now passes: remove it from the list)"
    else
      echo "KNOWN $name  ${result#FAIL } (known failure: ${known[$name]})"
    fi
  elif [ "$result" = PASS ]; then
    echo "PASS  $name"
  else
    echo "FAIL  $name: ${result#FAIL }"
  fi
}

for err in "${errors[@]}"; do
  echo "FAIL  $err"
done
for name in "${selected[@]}"; do
  [ -n "${flist[$name]+x}" ] || continue
  build_key "$name"
done
# Order of the work, for the shortest total time on few processors: the builds with the
# most source files first (the top-level benches, whose builds take longest), then the
# runs, each as soon as its build is done and the longest first. A run's length is
# estimated from its arguments: the instructions of its programs (their QEMU commit logs,
# made by make programs) or of a random stream; other tests count as short.
nfiles() {
  local f=$1 l
  [ -f "$f" ] || { echo 0; return; }
  while read -r l; do
    if [[ $l == -f* ]]; then nfiles "${l#-f}"; else echo 1; fi
  done < <(sed -e 's|//.*||' -e 's/^[[:space:]]*//' -e 's/^-f[[:space:]]*/-f/' -e '/^$/d' \
    -e '/^[-+]/{/^-f/!d}' "$f")
}
run_weight() {
  local a w=0 p n
  for a in ${rargs[$1]}; do
    case $a in
      +program=* | +program_list=*)
        for p in $(tr , ' ' <<< "${a#*=}"); do
          n=0
          # Programs run without QEMU have no QEMU log: weight 0
          [ -f "build/programs/$p/qemu.commits" ] && n=$(wc -l < "build/programs/$p/qemu.commits")
          w=$((w + n))
        done
        ;;
      +test=random) [ $w -eq 0 ] && w=200000 ;;
      +rand_insns=*) w=$((${a#*=} * 50)) ;;
    esac
  done
  echo "$w"
}
declare -A bweight
mapfile -t build_order < <(for key in "${!bflist[@]}"; do
  echo "$(nfiles "${bflist[$key]}" | wc -l) $key"
done | sort -k1,1nr -k2 | tr ' ' ,)
for i in "${!build_order[@]}"; do
  key=${build_order[$i]#*,}
  bweight[$key]=1
  [ "${build_order[$i]%%,*}" -ge "$large_files" ] && bweight[$key]=$build_jobs
  build_order[$i]=$key
done
# Slots in use: the running jobs, each counted with its weight (a large build's processes).
declare -A job_weight
slots_used() {
  local pid used=0
  for pid in $(jobs -rp); do
    used=$((used + ${job_weight[$pid]:-1}))
  done
  echo "$used"
}
mapfile -t run_order < <(i=0; for name in "${selected[@]}"; do
  i=$((i + 1))
  [ -n "${flist[$name]+x}" ] && echo "$(run_weight "$name") $i $name"
done | sort -k1,1nr -k2,2n | cut -d' ' -f3)
for key in "${build_order[@]}"; do
  rm -f "$out/build-$key/status"
done
next_build=0
pending=("${run_order[@]}")
while [ $next_build -lt ${#build_order[@]} ] || [ ${#pending[@]} -gt 0 ]; do
  need=1
  [ $next_build -lt ${#build_order[@]} ] && need=${bweight[${build_order[$next_build]}]}
  while [ "$(jobs -rp | wc -l)" -gt 0 ] && [ $(($(slots_used) + need)) -gt "$jobs" ]; do
    wait -n
  done
  if [ $next_build -lt ${#build_order[@]} ]; then
    build_one "${build_order[$next_build]}" &
    job_weight[$!]=$need
    next_build=$((next_build + 1))
    continue
  fi
  # The first pending run whose build has ended; with nothing running, the first one
  # (its run reports the build that did not end)
  pick=
  for i in "${!pending[@]}"; do
    if [ -f "${bdir[${pending[$i]}]}/status" ]; then
      pick=$i
      break
    fi
  done
  if [ -z "$pick" ]; then
    if [ "$(jobs -rp | wc -l)" -gt 0 ]; then
      wait -n
      continue
    fi
    pick=0
  fi
  run_one "${pending[$pick]}" &
  unset "pending[$pick]"
  pending=("${pending[@]}")
done
wait

passed=0
failed=${#errors[@]}
known_failed=0
for f in ${CHECK_RESULTS:-}; do
  if [ "$(cat "$f" 2> /dev/null)" = pass ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
for name in "${selected[@]}"; do
  [ -n "${flist[$name]+x}" ] || continue
  result=$(cat "$out/$name/result" 2> /dev/null || echo "FAIL no result")
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
  elif [ -n "${known[$name]+x}" ]; then
    known_failed=$((known_failed + 1))
  else
    [ -f "$out/$name/result" ] || echo "FAIL  $name: no result"
    failed=$((failed + 1))
  fi
done
echo "$known_failed known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
