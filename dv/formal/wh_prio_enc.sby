# wh_prio_enc: valid, one-hot lowest set bit and its index (wh_prio_enc_prop.sv), for N of
# 1, 2, 5, 8 and 16. The cell is combinational; a clocked check samples the cycle before
# its clock edge, so k-induction of length 2 proves each property for every input
# vector. Run from the repository root (the [files] paths are relative to it):
# make formal.
[tasks]
n1
n2
n5
n8
n16

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
n1: read_slang -G N=1 -f sources.f --top wh_prio_enc_prop
n2: read_slang -G N=2 -f sources.f --top wh_prio_enc_prop
n5: read_slang -G N=5 -f sources.f --top wh_prio_enc_prop
n8: read_slang -G N=8 -f sources.f --top wh_prio_enc_prop
n16: read_slang -G N=16 -f sources.f --top wh_prio_enc_prop
prep -top wh_prio_enc_prop
# A memory read out of range (a depth that is not a power of two) reads any value
memory_map
setundef -anyseq

[files]
dv/formal/wh_prio_enc_prop.sv
rtl/common/wh_prio_enc.sv

[file sources.f]
wh_prio_enc_prop.sv
wh_prio_enc.sv
