# Elaboration check of wh_core, run by `make elab` for each shipped configuration after
#   read_slang --keep-hierarchy -f rtl/cfg/<configuration>.f --top wh_core
# It fails (non-zero exit) on an unintended latch, a combinational loop, a multiply driven
# net or a signal with no driver. Each of these was made to fail on a small bad example.

hierarchy -check
proc

# Latches. The clock gate's enable latch (transparent while clk is low, so the enable
# cannot change while the gated clock is high) is the design's only intended latch;
# wh_clock_gate is its only module. The check runs before flatten, while cells still
# belong to their modules; read_slang --keep-hierarchy names the module of each instance
# wh_clock_gate$<instance path>.
log -header "Latches outside wh_clock_gate"
select -set latches t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u
select -set latches @latches t:$_DLATCH* t:$_DLATCHSR* t:$_SR_* %u %u %u
select -set latches @latches wh_clock_gate$* %d
select -list @latches
select -assert-none @latches

flatten

# Combinational loops (an always_comb that does not assign a variable on every path reads
# its own output and shows up here), conflicting drivers, and nets (wires) that are read
# but not driven.
check -assert

# Variables that nothing drives. read_slang drives every bit of a variable (logic) that no
# statement assigns with a constant X through a $buf cell, so `check` sees no undriven
# wire. Turning the X inputs of $buf cells into $anyseq cells exposes them. A continuous
# assignment of a constant X is caught the same way; an X in a procedural assignment
# becomes a multiplexer input and is not.
setundef -anyseq t:$buf
log -header "Variables without a driver"
select -list t:$anyseq %co3 w:* %i w:$auto* %d
select -assert-none t:$anyseq
log "elab: no latch outside wh_clock_gate, no loop, no undriven or multiply driven net"
