# wh_age_matrix: one-hot grant, grant only to a requester, grant when requested, and the
# grant to the oldest requester (wh_age_matrix_prop.sv), for (N, ALLOC_W, NUM_SEL) of
# (2, 1, 1), (3, 3, 1), (4, 2, 2), (5, 1, 1) and (8, 4, 1). Unbounded proof by
# property-directed reachability. Run from the repository root (the [files] paths are
# relative to it): make formal.
[tasks]
n2_a1_s1
n3_a3_s1
n4_a2_s2
n5_a1_s1
n8_a4_s1

[options]
mode prove

[engines]
abc pdr

[script]
n2_a1_s1: read_slang -G N=2 -G ALLOC_W=1 -G NUM_SEL=1 -f sources.f
n3_a3_s1: read_slang -G N=3 -G ALLOC_W=3 -G NUM_SEL=1 -f sources.f
n4_a2_s2: read_slang -G N=4 -G ALLOC_W=2 -G NUM_SEL=2 -f sources.f
n5_a1_s1: read_slang -G N=5 -G ALLOC_W=1 -G NUM_SEL=1 -f sources.f
n8_a4_s1: read_slang -G N=8 -G ALLOC_W=4 -G NUM_SEL=1 -f sources.f
prep -top wh_age_matrix_prop
# A memory read out of range (a depth that is not a power of two) reads any value
memory_map
setundef -anyseq

[files]
dv/formal/wh_age_matrix_prop.sv
rtl/common/wh_age_matrix.sv

[file sources.f]
--top wh_age_matrix_prop
wh_age_matrix_prop.sv
wh_age_matrix.sv
