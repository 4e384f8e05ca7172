-f dv/unit/common/tb_ram_1r1w.f
-f dv/macros/wh_macros.f
