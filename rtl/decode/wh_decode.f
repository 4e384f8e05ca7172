// Design sources of the decode unit (wh_decode), relative to the repository root, in
// compile order. The packages of rtl/pkg, the interfaces of rtl/if and the common cells
// (wh_ram_1r1w) come from rtl/wh_core.f before this list.
rtl/decode/wh_decode_pkg.sv
rtl/decode/wh_decode_rvc.sv
rtl/decode/wh_decode_insn.sv
rtl/decode/wh_decode_slot.sv
rtl/decode/wh_decode_mop_detect.sv
rtl/decode/wh_decode_mop_train.sv
rtl/decode/wh_mpt.sv
rtl/decode/wh_decode.sv
