#!/bin/sh
# Run one test program on QEMU's virt machine and convert its execution log
# into OUTDIR/qemu.commits (commit-log text format). Also writes
# OUTDIR/qemu.uart (UART output), OUTDIR/qemu.exit (QEMU's exit status: 0 when
# the program wrote the finisher pass value, the fail code's low byte
# otherwise) and OUTDIR/qemu.stderr, OUTDIR/convert.log.
# The QEMU CPU is configured as the core's ISA: RV64IMAFDC, Zicsr, Zifencei, the
# counters, M/S/U and Sv39; nothing else. PMP is off (the core has no PMP
# entries; present but unconfigured, QEMU refuses S- and U-mode accesses) and
# -icount shift=0 makes the counter and time values of a run repeatable. The
# log is streamed into the converter, never stored (a CPU dump per instruction
# is about 2.5 KB, 3.5 KB with the FP registers). With QEMU_FP=1 (the F and D
# programs) -d fpu adds fcsr and f0..f31 to each CPU dump, so that the converter
# gives the write data of FP destinations; the other programs leave FS Off and run
# without it (a third less log to convert).
# Exit status 1 on a time-out, a QEMU crash or any end without the PASS/FAIL
# line of wh_exit on the UART, or a conversion error.
# usage: [QEMU_FP=1] run_qemu.sh ELF OUTDIR [TIMEOUT_SECONDS]
set -u
elf=$1
out=$2
limit=${3:-120}
qemu=${QEMU:-qemu-system-riscv64}
nm=${NM:-riscv64-unknown-elf-nm}
here=$(dirname "$0")
dlog=exec,cpu,nochain,in_asm,int
fpconv=
if [ "${QEMU_FP:-0}" = 1 ]; then
  dlog=$dlog,fpu
  fpconv=--fp
fi
cpu=rv64i,m=true,a=true,f=true,d=true,c=true,zicsr=true,zifencei=true,zicntr=true,zihpm=true,s=true,u=true
cpu=$cpu,pmp=false,sv39=true,mmu=true

stop=$("$nm" "$elf" | awk '$3 == "wh_finish_store" { print "0x" $1 }')
if [ -z "$stop" ]; then
  echo "run_qemu: FAIL: no wh_finish_store symbol in $elf" >&2
  exit 1
fi
mkdir -p "$out"
rm -f "$out/qemu.commits" "$out/qemu.exit" "$out/qemu.uart"

{
  timeout "$limit" "$qemu" -nodefaults -machine virt -cpu "$cpu" -smp 1 -m 128M \
    -bios none -kernel "$elf" -display none -monitor none \
    -serial "file:$out/qemu.uart" \
    -icount shift=0 -accel tcg,one-insn-per-tb=on -d $dlog \
    -D /dev/stdout \
    2>"$out/qemu.stderr"
  echo $? >"$out/qemu.exit"
} | python3 "$here/qemu_log_to_commits.py" --stop "$stop" $fpconv -o "$out/qemu.commits.tmp" - \
  2>"$out/convert.log"
conv=$?
status=$(cat "$out/qemu.exit" 2>/dev/null || echo missing)
verdict=$(tail -n 1 "$out/qemu.uart" 2>/dev/null)

# The program reached wh_exit if the UART ends in its verdict; only then is
# the exit status a finisher code (which may be any value, 124 included).
case "$verdict" in
  PASS | "FAIL "*) ;;
  *)
    if [ "$status" = 124 ]; then
      echo "run_qemu: FAIL: $elf timed out after $limit s" >&2
    else
      echo "run_qemu: FAIL: $elf: QEMU ended without a verdict (status $status)" >&2
      cat "$out/qemu.stderr" >&2
    fi
    exit 1
    ;;
esac
if [ "$conv" -ne 0 ]; then
  echo "run_qemu: FAIL: $elf: log conversion failed" >&2
  cat "$out/convert.log" >&2
  exit 1
fi
mv "$out/qemu.commits.tmp" "$out/qemu.commits"
echo "run_qemu: $elf: QEMU exit status $status, $(wc -l <"$out/qemu.commits") records"
