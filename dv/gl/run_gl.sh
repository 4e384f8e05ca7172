#!/usr/bin/env bash
# Gate-level check of bringup-min (make gl): compiles the synthesized netlist of wh_core
# with the ASAP7 standard-cell models (read from the flow's platform folder at run time,
# never copied into the project), the project's RAM macro models (dv/macros) and the bench
# dv/gl/tb_gl.sv in Icarus Verilog, and runs one directed program on it from X.
# Usage: dv/gl/run_gl.sh <netlist.v> <program> [max core cycles]
# The program's ELF comes from make programs (build/programs/<program>/<program>.elf); its
# image is moved down to the bench memory's base. Passes when the bench's last line (vvp's
# own $finish note aside) is TEST PASSED: the X check held from reset and the program
# wrote the finisher's pass value; and the netlist's commit log begins with every line of
# the RTL bench's commit log of the same program (GL_RTL_LOG, the log of the top-level test
# top_bringup_min_<program>; the RTL log ends at the finisher's store, the netlist may
# retire a few more before that store reaches the bus). Work folder: build/gl/.
set -uo pipefail
netlist=${1:?usage: run_gl.sh <netlist.v> <program> [max cycles]}
prog=${2:?usage: run_gl.sh <netlist.v> <program> [max cycles]}
max_cycles=${3:-400000}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cells=$flow_home/platforms/asap7/verilog/stdcell
out=build/gl
elf=build/programs/$prog/$prog.elf
fail() {
  echo "TEST FAILED: $*"
  exit 1
}
command -v iverilog > /dev/null || fail "iverilog not on PATH"
[ -s "$netlist" ] || fail "netlist $netlist not found (make gl synthesizes it first)"
[ -f "$elf" ] || fail "$elf not found (make programs)"
rtl_log=${GL_RTL_LOG:-build/tests/top_bringup_min_$prog/core.commits}
[ -s "$rtl_log" ] || fail "RTL commit log $rtl_log not found (make test TESTS=top_bringup_min_$prog)"
models=()
for f in AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 SEQ_RVT_TT_220101 \
  SIMPLE_RVT_TT_201020; do
  [ -f "$cells/asap7sc7p5t_$f.v" ] || fail "$cells/asap7sc7p5t_$f.v not found"
  models+=("$cells/asap7sc7p5t_$f.v")
done
mkdir -p "$out"
riscv64-unknown-elf-objcopy -O verilog --change-addresses=-0x80000000 "$elf" "$out/$prog.hex" ||
  fail "objcopy of $elf"
macros=$(grep -v '^//' dv/macros/wh_macros.f)
# Icarus's compile of the whole bringup-min netlist (685,189 cells) peaks near 7 GB (and
# its run near 2.5 GB): on a shared machine with less free memory than GL_MIN_MEM_GB it is
# not started, and the check fails
min_gb=${GL_MIN_MEM_GB:-8}
avail_kb=$(sed -n 's/^MemAvailable: *\([0-9]*\) kB/\1/p' /proc/meminfo)
[ -n "$avail_kb" ] || fail "no MemAvailable in /proc/meminfo"
[ "$avail_kb" -ge $((min_gb * 1024 * 1024)) ] ||
  fail "$((avail_kb / 1024)) MB of memory available, the compile needs about $min_gb GB"
# Wall and user time and peak memory of each step, when GNU time is there
timed() {
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -f "gl: $1 %e s wall, %U s user, %M KB peak" "${@:2}"
  else
    "${@:2}"
  fi
}
echo "gl: compiling $netlist"
# "sorry: ifnone" notes are about the cells' timing paths, which the check does not use
timed compile iverilog -g2012 -o "$out/sim" -s tb_gl "${models[@]}" $macros "$netlist" \
  dv/gl/tb_gl.sv > "$out/compile.log" 2>&1 ||
  { tail -n 5 "$out/compile.log"; fail "iverilog failed"; }
grep '^gl: ' "$out/compile.log"
echo "gl: running $prog (at most $max_cycles core cycles)"
timed run vvp -n "$out/sim" +hex="$out/$prog.hex" +max_cycles="$max_cycles" \
  +commit_log="$out/$prog.commits" ${GL_PLUSARGS:-} > "$out/run.log" 2>&1
grep -v '^gl: ' "$out/run.log" | tail -n 3
grep '^gl: ' "$out/run.log"
# The last line of the bench, without the note vvp adds at $finish
[ "$(grep -v -E '\$finish called at|^gl: ' "$out/run.log" | tail -n 1)" = "TEST PASSED" ] ||
  fail "the netlist run did not pass"
n=$(wc -l < "$rtl_log")
[ "$(wc -l < "$out/$prog.commits")" -ge "$n" ] ||
  fail "the netlist retired fewer records than the RTL log's $n ($out/$prog.commits)"
head -n "$n" "$out/$prog.commits" | cmp -s - "$rtl_log" ||
  fail "the netlist's commit log differs from $rtl_log: $(head -n "$n" "$out/$prog.commits" |
    diff - "$rtl_log" | head -n 3 | tr '\n' ' ')"
echo "gl: commit log matches the RTL's $n records ($rtl_log)"
echo "TEST PASSED"

