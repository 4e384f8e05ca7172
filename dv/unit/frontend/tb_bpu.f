-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_ftq_read_if.sv
-f rtl/common/wh_common.f
rtl/frontend/wh_frontend_pkg.sv
rtl/frontend/wh_btb.sv
rtl/frontend/wh_btb_l0.sv
rtl/frontend/wh_bht.sv
rtl/frontend/wh_ras.sv
rtl/frontend/wh_bp_train.sv
rtl/frontend/wh_bpu.sv
rtl/frontend/wh_ftq.sv
dv/assert/wh_frontend_ftq_chk.sv
dv/assert/wh_ram_1p_chk.sv
dv/assert/wh_ram_1r1w_chk.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/frontend/tb_bpu.sv
