-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_fetch_if.sv
-f rtl/common/wh_common.f
rtl/frontend/wh_frontend_pkg.sv
rtl/frontend/wh_aligner.sv
rtl/frontend/wh_ibuf.sv
dv/assert/wh_frontend_align_chk.sv
dv/assert/wh_frontend_ibuf_chk.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/frontend/tb_aligner.sv
