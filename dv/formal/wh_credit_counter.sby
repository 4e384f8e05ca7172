# wh_credit_counter: never above MAX_CREDITS, never below zero (credits follow take and
# give without wrapping), full, reset value (wh_credit_counter_prop.sv), for (MAX_CREDITS,
# MAX_TAKE, MAX_GIVE) of (1, 1, 1), (5, 2, 2), (7, 3, 1) and (8, 4, 8). Unbounded proof by
# property-directed reachability. Run from the repository root (the [files] paths are
# relative to it): make formal.
[tasks]
c1_t1_g1
c5_t2_g2
c7_t3_g1
c8_t4_g8

[options]
mode prove

[engines]
abc pdr

[script]
c1_t1_g1: read_slang -G MAX_CREDITS=1 -G MAX_TAKE=1 -G MAX_GIVE=1 -f sources.f
c5_t2_g2: read_slang -G MAX_CREDITS=5 -G MAX_TAKE=2 -G MAX_GIVE=2 -f sources.f
c7_t3_g1: read_slang -G MAX_CREDITS=7 -G MAX_TAKE=3 -G MAX_GIVE=1 -f sources.f
c8_t4_g8: read_slang -G MAX_CREDITS=8 -G MAX_TAKE=4 -G MAX_GIVE=8 -f sources.f
prep -top wh_credit_counter_prop
# A memory read out of range (a depth that is not a power of two) reads any value
memory_map
setundef -anyseq

[files]
dv/formal/wh_credit_counter_prop.sv
rtl/common/wh_credit_counter.sv

[file sources.f]
--top wh_credit_counter_prop
wh_credit_counter_prop.sv
wh_credit_counter.sv
