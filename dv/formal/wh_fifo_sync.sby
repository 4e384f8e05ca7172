# wh_fifo_sync: no push when full, no pop when empty, count, flush, reset, payload held
# while a pop waits, and data order for a tracked beat (wh_fifo_sync_prop.sv), for DEPTH
# of 1, 2, 3, 4, 5 and 8 with WIDTH 2. Unbounded proof by property-directed reachability.
# Run from the repository root (the [files] paths are relative to it): make formal.
[tasks]
d1
d2
d3
d4
d5
d8

[options]
mode prove

[engines]
abc pdr

[script]
d1: read_slang -G WIDTH=2 -G DEPTH=1 -f sources.f --top wh_fifo_sync_prop
d2: read_slang -G WIDTH=2 -G DEPTH=2 -f sources.f --top wh_fifo_sync_prop
d3: read_slang -G WIDTH=2 -G DEPTH=3 -f sources.f --top wh_fifo_sync_prop
d4: read_slang -G WIDTH=2 -G DEPTH=4 -f sources.f --top wh_fifo_sync_prop
d5: read_slang -G WIDTH=2 -G DEPTH=5 -f sources.f --top wh_fifo_sync_prop
d8: read_slang -G WIDTH=2 -G DEPTH=8 -f sources.f --top wh_fifo_sync_prop
prep -top wh_fifo_sync_prop
# A memory read out of range (a depth that is not a power of two) reads any value
memory_map
setundef -anyseq

[files]
dv/formal/wh_fifo_sync_prop.sv
rtl/common/wh_fifo_sync.sv

[file sources.f]
wh_fifo_sync_prop.sv
wh_fifo_sync.sv
