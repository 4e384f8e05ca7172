#!/usr/bin/env python3
"""Convert a QEMU RISC-V execution log into the project's commit-log text format.

QEMU must run with one instruction per translation block and with
    -d exec,cpu,nochain,in_asm,int -accel tcg,one-insn-per-tb=on
(and fpu in the -d list with --fp) so that the log holds, per executed
instruction, a "Trace" line (pc and the translation-block flags) followed by a
dump of the CPU state before it runs (CSR lines, x0..x31, and with --fp fcsr
and f0..f31); the "IN:" disassembly (pc and instruction bits) when a block is
translated; and a "riscv_cpu_do_interrupt" line (cause, epc, tval) for every
trap. Without --fp the dump must hold no FP registers and an instruction that
writes an FP register is an error (its data is not in the log).

What each field of the output comes from:
  pc          the Trace line.
  insn        the IN: line that last translated that pc (QEMU translates a
              block again after its code is written, so patched code is seen).
  priv        bits 23:22 of the translation-block flags (layout of QEMU 10.0,
              checked: the first instruction at the start address must be M).
  rd          decoded here from the instruction bits (which opcodes write rd,
              and whether it is an integer register x1..x31 or an FP register
              f0..f31).
  rd data     x[rd] or f[rd] in the CPU dump printed before the next
              instruction (an FP register as its 64 bits: a binary32 value
              NaN-boxed). Every change of any other register (x1..x31,
              f0..f31 with --fp) between two dumps is an error; fcsr is not compared
              (FP instructions accrue flags into it without naming it).
  trap        cause (bit 63 added for an interrupt, as in mcause), epc and
              tval of the interrupt line. A synchronous trap
              whose epc is the pc of the last instruction replaces it (the
              trapping instruction does not retire).
An instruction record is "core   0: <priv> 0x<pc> (0x<insn>)", followed by
" x<rd> 0x<data>" or " f<rd> 0x<data>" (register number right-aligned in two
characters, as Spike's --log-commits) when it writes a register.
The last instruction of the log has no following dump: if it writes a
register its data is printed as sixteen '?' (unknown), which the comparison
skips. Records before the first instruction at --start (the virt machine's
reset ROM at 0x1000) are dropped, and so are records after the first one at
--stop (the finisher store: QEMU shuts down a few instructions later). A
"Stopped execution of TB chain" line means the block just logged did not run:
its record is dropped. Any line the converter does not recognise, a CPU dump
with or without the FP registers against --fp, an instruction never seen
translated, or an empty result is an error (exit 1).
"""

import argparse
import re
import sys

TRACE_RE = re.compile(r"^Trace \d+: 0x[0-9a-f]+ \[[0-9a-f]+/([0-9a-f]+)/([0-9a-f]+)/[0-9a-f]+\]")
IN_ASM_RE = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]{8}|[0-9a-f]{4})\s")
INT_RE = re.compile(
    r"^riscv_cpu_do_interrupt: hart:\d+, async:(\d), cause:([0-9a-f]+), "
    r"epc:0x([0-9a-f]+), tval:0x([0-9a-f]+), desc=\S+$"
)
STOPPED_RE = re.compile(r"^Stopped execution of TB chain before 0x[0-9a-f]+ \[([0-9a-f]+)\]")
PRIV_SHIFT = 22
UNKNOWN_DATA = "?" * 16
# The dump prints x0..x31 four to a line after the CSR lines, then fcsr and f0..f31
# four to a line (-d fpu); FP_BASE is the index of f0 in the list of both.
FP_BASE = 32

# OP-FP (0x53) funct7 values whose rd is an integer register: FEQ/FLT/FLE,
# FCLASS and FMV.X.W/FMV.X.D, FCVT.W/WU/L/LU from S and D.
OP_FP_INT_RD = (0x50, 0x51, 0x70, 0x71, 0x60, 0x61)


def dest_reg(insn):
    """Register written by an RV64IMAFDC+Zicsr instruction: 1..31 for x1..x31,
    FP_BASE + n for fn, 0 for none."""
    if insn & 3 == 3:
        opcode = insn & 0x7F
        rd = (insn >> 7) & 0x1F
        funct3 = (insn >> 12) & 7
        if opcode in (0x37, 0x17, 0x6F, 0x67, 0x03, 0x13, 0x1B, 0x33, 0x3B, 0x2F):
            return rd
        if opcode == 0x73 and funct3 != 0:
            return rd
        # FLW/FLD and the four fused multiply-add forms write an FP register.
        if opcode in (0x07, 0x43, 0x47, 0x4B, 0x4F):
            return FP_BASE + rd
        if opcode == 0x53:
            return rd if (insn >> 25) in OP_FP_INT_RD else FP_BASE + rd
        return 0
    quadrant = insn & 3
    funct3 = (insn >> 13) & 7
    rd_full = (insn >> 7) & 0x1F
    if quadrant == 0:
        # c.addi4spn, c.lw, c.ld; c.fld (funct3 1) writes f8..f15; the rest are stores.
        if insn == 0:
            return 0
        if funct3 in (0, 2, 3):
            return ((insn >> 2) & 7) + 8
        if funct3 == 1:
            return FP_BASE + ((insn >> 2) & 7) + 8
        return 0
    if quadrant == 1:
        if funct3 in (0, 1, 2, 3):
            # c.addi/c.nop, c.addiw, c.li, c.addi16sp/c.lui
            return rd_full
        if funct3 == 4:
            # c.srli, c.srai, c.andi, c.sub, c.xor, c.or, c.and, c.subw, c.addw
            return ((insn >> 7) & 7) + 8
        return 0
    rs2 = (insn >> 2) & 0x1F
    if funct3 in (0, 2, 3):
        # c.slli, c.lwsp, c.ldsp
        return rd_full
    if funct3 == 1:
        return FP_BASE + rd_full  # c.fldsp
    if funct3 == 4:
        if (insn >> 12) & 1 == 0:
            return rd_full if rs2 != 0 else 0  # c.mv / c.jr
        if rs2 == 0:
            return 1 if rd_full != 0 else 0  # c.jalr / c.ebreak
        return rd_full  # c.add
    return 0


def reg_field(rd, data):
    """The " x<rd> 0x<data>" or " f<rd> 0x<data>" field of a record."""
    if rd >= FP_BASE:
        return " f%2d 0x%s" % (rd - FP_BASE, data)
    return " x%2d 0x%s" % (rd, data)


class Converter:
    def __init__(self, start, stop, out, fp):
        self.fp = fp
        self.start = start
        self.stop = stop
        self.out = out
        self.started = False
        self.stopped = False
        self.insn_at = {}
        self.regs = None  # register values (hex strings) of the last dump
        self.current = None  # [priv, pc, insn, rd] of the Trace line being dumped
        self.pending = None  # the previous instruction, awaiting its result
        self.checking = False
        self.queued = []  # trap lines to print after the pending instruction
        self.records = 0
        self.unknown = 0

    def emit(self, line):
        self.out.write(line + "\n")
        self.records += 1

    def flush_pending(self, regs):
        if self.pending is not None:
            priv, pc, insn, rd = self.pending
            line = "core   0: %d 0x%016x (0x%08x)" % (priv, pc, insn)
            if rd >= FP_BASE and not self.fp:
                raise ValueError("pc 0x%x retires with an FP destination, whose data the "
                                 "log has only with --fp (QEMU -d fpu)" % pc)
            if rd != 0:
                if regs is None:
                    self.unknown += 1
                line += reg_field(rd, UNKNOWN_DATA if regs is None else regs[rd])
            self.emit(line)
            self.pending = None
            if pc == self.stop:
                self.stopped = True
                self.queued = []
        for line in self.queued:
            self.emit(line)
        self.queued = []

    def end_dump(self, regs, lineno):
        if self.checking and not self.stopped:
            allowed = self.pending[3] if self.pending is not None else 0
            old = self.regs
            if regs != old:
                for i in range(1, len(regs)):
                    if regs[i] != old[i] and i != allowed:
                        name = "x%d" % i if i < FP_BASE else "f%d" % (i - FP_BASE)
                        raise ValueError(
                            "line %d: %s changed but the last instruction does not "
                            "write it" % (lineno, name)
                        )
        self.flush_pending(regs)
        if self.stopped:
            self.current = None
        if self.current is not None:
            self.pending = self.current
            self.current = None
            self.checking = True
        self.regs = regs

    def trace(self, pc, flags, lineno):
        if self.stopped:
            return
        if not self.started:
            if pc != self.start:
                return
            self.started = True
            if (flags >> PRIV_SHIFT) & 3 != 3:
                raise ValueError(
                    "line %d: first instruction not in M mode: translation-block "
                    "flag layout is not the one this converter reads" % lineno
                )
        if pc not in self.insn_at:
            raise ValueError("line %d: pc 0x%x executed but never translated" % (lineno, pc))
        insn = self.insn_at[pc]
        self.current = [(flags >> PRIV_SHIFT) & 3, pc, insn, dest_reg(insn)]

    def not_executed(self, pc, lineno):
        # QEMU logs a block, then finds an exit request (interrupt, shutdown)
        # before running it: the logged instruction did not execute.
        if not self.started or self.stopped:
            return
        if self.pending is None or self.pending[1] != pc or self.queued:
            raise ValueError("line %d: block at 0x%x stopped but not the last one logged"
                             % (lineno, pc))
        self.pending = None

    def interrupt(self, is_async, cause, epc, tval):
        if not self.started or self.stopped:
            return
        # QEMU prints the exception code; mcause has bit 63 set for interrupts.
        if is_async:
            cause |= 1 << 63
        line = "core   0: trap cause 0x%016x epc 0x%016x tval 0x%016x" % (cause, epc, tval)
        if not is_async and self.pending is not None and self.pending[1] == epc:
            self.pending = None
            self.emit(line)
        elif self.pending is not None:
            self.queued.append(line)
        else:
            self.emit(line)

    def read_dump(self, lines, lineno):
        """Read the CPU dump after a Trace line; return (x0..x31 and f0..f31 as hex,
        lineno)."""
        regs = []
        fcsr_seen = False
        for line in lines:
            lineno += 1
            fields = line.split()
            if line.startswith(" x") and not fcsr_seen:
                # " x0/zero  <16 hex> x1/ra    <16 hex> ..." four registers a line
                if len(fields) != 8 or not fields[0].startswith("x%d/" % len(regs)):
                    raise ValueError("line %d: unparsable register line" % lineno)
                regs.extend(fields[1::2])
                if len(regs) == FP_BASE and not self.fp:
                    return regs, lineno
            elif line.startswith(" fcsr") and len(regs) == FP_BASE and not fcsr_seen:
                if not self.fp:
                    raise ValueError("line %d: FP registers in the dump without --fp"
                                     % lineno)
                if len(fields) != 2 or len(fields[1]) != 16:
                    raise ValueError("line %d: unparsable fcsr line" % lineno)
                fcsr_seen = True
            elif line.startswith(" f") and fcsr_seen:
                # " f0/ft0   <16 hex> f1/ft1   <16 hex> ..." four registers a line
                if len(fields) != 8 or not fields[0].startswith("f%d/" % (len(regs) - FP_BASE)):
                    raise ValueError("line %d: unparsable FP register line" % lineno)
                regs.extend(fields[1::2])
                if len(regs) == 2 * FP_BASE:
                    return regs, lineno
            elif not (line.startswith(" ") and len(fields) == 2 and len(fields[1]) == 16
                      and len(regs) == 0):
                if len(regs) == FP_BASE and not fcsr_seen:
                    raise ValueError("line %d: CPU dump without the FP registers (QEMU "
                                     "needs -d fpu and a CPU with F)" % lineno)
                raise ValueError("line %d: unexpected line in CPU dump: %r" % (lineno, line))
        raise ValueError("log ends inside a CPU dump")

    def run(self, lines):
        lineno = 0
        lines = iter(lines)
        for line in lines:
            lineno += 1
            if line.startswith("Trace "):
                m = TRACE_RE.match(line)
                if not m:
                    raise ValueError("line %d: unparsable Trace line" % lineno)
                self.trace(int(m.group(1), 16), int(m.group(2), 16), lineno)
                regs, lineno = self.read_dump(lines, lineno)
                self.end_dump(regs, lineno)
                continue
            m = IN_ASM_RE.match(line)
            if m:
                self.insn_at[int(m.group(1), 16)] = int(m.group(2), 16)
                continue
            m = STOPPED_RE.match(line)
            if m:
                self.not_executed(int(m.group(1), 16), lineno)
                continue
            m = INT_RE.match(line)
            if m:
                self.interrupt(m.group(1) == "1", int(m.group(2), 16), int(m.group(3), 16),
                               int(m.group(4), 16))
                continue
            # Block separators and "IN: <symbol>" headers carry no data.
            if line.strip() == "" or line.startswith("IN:") or line.startswith("-" * 16):
                continue
            raise ValueError("line %d: unrecognised log line: %r" % (lineno, line.rstrip()))
        self.flush_pending(None)
        if self.records == 0:
            raise ValueError("no instruction at or after the start address 0x%x" % self.start)
        if self.stop is not None and not self.stopped:
            raise ValueError("the stop pc 0x%x was never executed" % self.stop)


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("log", help="QEMU log file, or - for standard input")
    parser.add_argument("-o", "--output", default="-", help="commit log (default stdout)")
    parser.add_argument("--start", default="0x80000000",
                        help="pc of the first instruction to keep (default 0x80000000)")
    parser.add_argument("--stop", default=None,
                        help="pc of the last instruction to keep (the finisher store)")
    parser.add_argument("--fp", action="store_true",
                        help="the dumps hold fcsr and f0..f31 (QEMU -d fpu)")
    args = parser.parse_args()
    src = sys.stdin if args.log == "-" else open(args.log, encoding="ascii", errors="replace")
    dst = sys.stdout if args.output == "-" else open(args.output, "w", encoding="ascii")
    stop = None if args.stop is None else int(args.stop, 0)
    conv = Converter(int(args.start, 0), stop, dst, args.fp)
    try:
        conv.run(src)
    except ValueError as err:
        sys.stderr.write("qemu_log_to_commits: error: %s\n" % err)
        return 1
    if conv.unknown:
        sys.stderr.write(
            "qemu_log_to_commits: %d record(s) with unknown write data (last "
            "instruction of the log)\n" % conv.unknown
        )
    sys.stderr.write("qemu_log_to_commits: %d records\n" % conv.records)
    return 0


if __name__ == "__main__":
    sys.exit(main())
