# wh_arb_fixed: one-hot grant, grant only to a requester, grant when requested, lowest
# index first (wh_arb_fixed_prop.sv), for N of 1, 5, 8 and 16. The cell is
# combinational; a clocked check samples the cycle before its clock edge, so k-induction
# of length 2 proves each property for every input vector. Run from the repository root
# (the [files] paths are relative to it): make formal.
[tasks]
n1
n5
n8
n16

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
n1: read_slang -G N=1 -f sources.f --top wh_arb_fixed_prop
n5: read_slang -G N=5 -f sources.f --top wh_arb_fixed_prop
n8: read_slang -G N=8 -f sources.f --top wh_arb_fixed_prop
n16: read_slang -G N=16 -f sources.f --top wh_arb_fixed_prop
prep -top wh_arb_fixed_prop
# A memory read out of range (a depth that is not a power of two) reads any value
memory_map
setundef -anyseq

[files]
dv/formal/wh_arb_fixed_prop.sv
rtl/common/wh_arb_fixed.sv

[file sources.f]
wh_arb_fixed_prop.sv
wh_arb_fixed.sv
