rtl/common/wh_ram_macro_pkg.sv
rtl/common/wh_sync_2ff.sv
rtl/common/wh_reset_sync.sv
rtl/common/wh_sync_handshake.sv
rtl/common/wh_fifo_sync.sv
rtl/common/wh_fifo_async.sv
rtl/common/wh_clock_gate.sv
rtl/common/wh_ram_1p.sv
rtl/common/wh_ram_1p_macro.sv
rtl/common/wh_ram_1r1w.sv
rtl/common/wh_ram_1r1w_macro.sv
rtl/common/wh_arb_fixed.sv
rtl/common/wh_arb_rr.sv
rtl/common/wh_age_matrix.sv
rtl/common/wh_prio_enc.sv
rtl/common/wh_prio_enc_multi.sv
rtl/common/wh_credit_counter.sv
rtl/common/wh_flop_array.sv
