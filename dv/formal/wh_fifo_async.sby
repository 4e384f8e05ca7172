# wh_fifo_async: Gray pointers changing one bit a cycle, no overflow, no underflow,
# wr_ready and rd_valid within the crossing delay, read payload held while waiting, and
# data order for a tracked beat (wh_fifo_async_prop.sv), for (ADDR_BITS, SYNC_STAGES) of
# (1, 2), (2, 2), (2, 3) and (3, 2) with WIDTH 2. Multi-clock: both clocks are free
# inputs. Unbounded proof by property-directed reachability. Run from the repository
# root (the [files] paths are relative to it): make formal.
[tasks]
a1_s2
a2_s2
a2_s3
a3_s2

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
a1_s2: read_slang -G WIDTH=2 -G ADDR_BITS=1 -G SYNC_STAGES=2 -f sources.f
a2_s2: read_slang -G WIDTH=2 -G ADDR_BITS=2 -G SYNC_STAGES=2 -f sources.f
a2_s3: read_slang -G WIDTH=2 -G ADDR_BITS=2 -G SYNC_STAGES=3 -f sources.f
a3_s2: read_slang -G WIDTH=2 -G ADDR_BITS=3 -G SYNC_STAGES=2 -f sources.f
prep -top wh_fifo_async_prop
# A memory read out of range (a depth that is not a power of two) reads any value
memory_map
setundef -anyseq

[files]
dv/formal/wh_fifo_async_prop.sv
rtl/common/wh_fifo_async.sv
rtl/common/wh_sync_2ff.sv

[file sources.f]
--top wh_fifo_async_prop
wh_fifo_async_prop.sv
wh_fifo_async.sv
wh_sync_2ff.sv
