# wh_arb_rr: one-hot grant, grant only to a requester, grant when requested, fairness
# bound (wh_arb_rr_prop.sv). Unbounded proof by property-directed reachability, for N of
# 1, 3, 4 and 5 (a power of two and others, the one-requester edge). Run from the
# repository root (the [files] paths are relative to it): make formal.
[tasks]
n1
n3
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n1: read_slang -G N=1 -f sources.f --top wh_arb_rr_prop
n3: read_slang -G N=3 -f sources.f --top wh_arb_rr_prop
n4: read_slang -G N=4 -f sources.f --top wh_arb_rr_prop
n5: read_slang -G N=5 -f sources.f --top wh_arb_rr_prop
prep -top wh_arb_rr_prop
# A memory read out of range (a depth that is not a power of two) reads any value
memory_map
setundef -anyseq

[files]
dv/formal/wh_arb_rr_prop.sv
rtl/common/wh_arb_rr.sv
rtl/common/wh_arb_fixed.sv

[file sources.f]
wh_arb_rr_prop.sv
wh_arb_rr.sv
wh_arb_fixed.sv
