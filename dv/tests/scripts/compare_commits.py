#!/usr/bin/env python3
"""Compare two commit logs record by record and report the first mismatch.

Both logs use the project's commit-log text format:
  core   0: <priv> 0x<pc> (0x<insn>)[ x<rd> 0x<data>| f<rd> 0x<data>]
  core   0: trap cause 0x<cause> epc 0x<epc> tval 0x<tval>
x<rd> is an integer destination (x1..x31), f<rd> an FP one (f0..f31, its 64 bits:
a binary32 value NaN-boxed); the number is right-aligned in two characters.
A field one log does not know is written '?' (priv) or sixteen '?' (data) and
is not compared. The write data of reads of the counter CSRs (cycle, time,
instret, hpmcounterN and their machine forms) differs between any two
implementations and is not compared either; everything else is: record kind,
priv, pc, instruction bits, whether and which register is written (class x or f
and number), its data, and trap cause, epc and tval. Exit status 0 only if both
logs parse, are not empty and match in every record and in length; 1 otherwise.
"""

import argparse
import re
import sys

INSN_RE = re.compile(
    r"^core\s+\d+: ([0-3?]) 0x([0-9a-f]{16}) \(0x([0-9a-f]{8})\)"
    r"(?: ([xf])([ \d]\d) 0x([0-9a-f]{16}|\?{16}))?$"
)
TRAP_RE = re.compile(
    r"^core\s+\d+: trap cause 0x([0-9a-f]{16}) epc 0x([0-9a-f]{16}) tval 0x([0-9a-f]{16})$"
)


def parse(path, stop):
    records = []
    with open(path, encoding="ascii", errors="replace") as handle:
        for lineno, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            m = INSN_RE.match(line)
            if m:
                # rd: None for no destination, ("x", n) or ("f", n)
                rd = (m.group(4), int(m.group(5))) if m.group(4) else None
                if rd and not (1 <= rd[1] <= 31 if rd[0] == "x" else rd[1] <= 31):
                    raise ValueError("%s:%d: bad register number" % (path, lineno))
                rec = ("insn", m.group(1), int(m.group(2), 16), int(m.group(3), 16), rd,
                       m.group(6))
                records.append((lineno, line, rec))
                if stop is not None and rec[2] == stop:
                    break
                continue
            m = TRAP_RE.match(line)
            if m:
                rec = ("trap", int(m.group(1), 16), int(m.group(2), 16), int(m.group(3), 16))
                records.append((lineno, line, rec))
                continue
            raise ValueError("%s:%d: unparsable line: %r" % (path, lineno, line))
    if not records:
        raise ValueError("%s: empty commit log" % path)
    return records


def is_counter_read(insn):
    if insn & 0x7F != 0x73 or (insn >> 12) & 3 == 0:
        return False
    csr = insn >> 20
    return 0xC00 <= csr <= 0xC1F or 0xB00 <= csr <= 0xB1F


def compare(rec_a, rec_b):
    """Return (mismatch description or None, number of fields skipped)."""
    if rec_a[0] != rec_b[0]:
        return "record kind differs", 0
    if rec_a[0] == "trap":
        names = ("cause", "epc", "tval")
        for name, val_a, val_b in zip(names, rec_a[1:], rec_b[1:]):
            if val_a != val_b:
                return "trap %s differs" % name, 0
        return None, 0
    _, priv_a, pc_a, insn_a, rd_a, data_a = rec_a
    _, priv_b, pc_b, insn_b, rd_b, data_b = rec_b
    skipped = 0
    if pc_a != pc_b:
        return "pc differs", 0
    if insn_a != insn_b:
        return "instruction differs", 0
    if "?" in (priv_a, priv_b):
        skipped += 1
    elif priv_a != priv_b:
        return "privilege mode differs", 0
    if rd_a != rd_b:
        return "destination register differs", 0
    if rd_a is not None:
        if "?" in data_a + data_b or is_counter_read(insn_a):
            skipped += 1
        elif data_a != data_b:
            return "write data differs", 0
    return None, skipped


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("expected", help="reference commit log (e.g. from QEMU)")
    parser.add_argument("actual", help="commit log under test (e.g. from the trace port)")
    parser.add_argument("--stop", default=None,
                        help="ignore records after the first instruction at this pc")
    args = parser.parse_args()
    stop = None if args.stop is None else int(args.stop, 0)
    try:
        log_a = parse(args.expected, stop)
        log_b = parse(args.actual, stop)
    except (OSError, ValueError) as err:
        print("compare_commits: FAIL: %s" % err)
        return 1
    skipped = 0
    for index, (ent_a, ent_b) in enumerate(zip(log_a, log_b)):
        reason, skip = compare(ent_a[2], ent_b[2])
        skipped += skip
        if reason:
            print("compare_commits: FAIL: record %d: %s" % (index + 1, reason))
            print("  %s:%d: %s" % (args.expected, ent_a[0], ent_a[1]))
            print("  %s:%d: %s" % (args.actual, ent_b[0], ent_b[1]))
            return 1
    if len(log_a) != len(log_b):
        shorter, longer = (args.expected, args.actual) if len(log_a) < len(log_b) else (
            args.actual, args.expected)
        extra = log_b[len(log_a)] if len(log_a) < len(log_b) else log_a[len(log_b)]
        print("compare_commits: FAIL: %s ends after %d records; %s continues:"
              % (shorter, min(len(log_a), len(log_b)), longer))
        print("  %s:%d: %s" % (longer, extra[0], extra[1]))
        return 1
    print("compare_commits: PASS: %d records match (%d fields not compared: unknown "
          "or counter reads)" % (len(log_a), skipped))
    return 0


if __name__ == "__main__":
    sys.exit(main())
