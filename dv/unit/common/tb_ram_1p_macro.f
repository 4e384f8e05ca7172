-f dv/unit/common/tb_ram_1p.f
-f dv/macros/wh_macros.f
