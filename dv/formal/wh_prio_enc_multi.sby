# wh_prio_enc_multi: the K lowest set bits in increasing order, with valid and index
# (wh_prio_enc_multi_prop.sv), for (N, K) of (1, 1), (6, 6), (8, 3) and (16, 4). The cell
# is combinational; a clocked check samples the cycle before its clock edge, so
# k-induction of length 2 proves each property for every input vector. Run from the
# repository root (the [files] paths are relative to it): make formal.
[tasks]
n1_k1
n6_k6
n8_k3
n16_k4

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
n1_k1: read_slang -G N=1 -G K=1 -f sources.f --top wh_prio_enc_multi_prop
n6_k6: read_slang -G N=6 -G K=6 -f sources.f --top wh_prio_enc_multi_prop
n8_k3: read_slang -G N=8 -G K=3 -f sources.f --top wh_prio_enc_multi_prop
n16_k4: read_slang -G N=16 -G K=4 -f sources.f --top wh_prio_enc_multi_prop
prep -top wh_prio_enc_multi_prop
# A memory read out of range (a depth that is not a power of two) reads any value
memory_map
setundef -anyseq

[files]
dv/formal/wh_prio_enc_multi_prop.sv
rtl/common/wh_prio_enc_multi.sv

[file sources.f]
wh_prio_enc_multi_prop.sv
wh_prio_enc_multi.sv
