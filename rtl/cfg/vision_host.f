// vision-host, the main configuration: wh_core with CONFIG = 0 (wh_cfg_pkg::CFG_VISION_HOST).
-f rtl/wh_core.f
-GCONFIG=0
