// bringup-min, the smallest configuration: wh_core with CONFIG = 1 (wh_cfg_pkg::CFG_BRINGUP_MIN).
-f rtl/wh_core.f
-GCONFIG=1
