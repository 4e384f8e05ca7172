rtl/biu/wh_axi_wr_track.sv
rtl/biu/wh_biu.sv
rtl/biu/wh_axi_async_bridge.sv
