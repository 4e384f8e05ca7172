// Front end: package and modules (after rtl/pkg, rtl/if and rtl/common).
rtl/frontend/wh_frontend_pkg.sv
rtl/frontend/wh_btb.sv
rtl/frontend/wh_btb_l0.sv
rtl/frontend/wh_bht.sv
rtl/frontend/wh_ras.sv
rtl/frontend/wh_bp_train.sv
rtl/frontend/wh_bpu.sv
rtl/frontend/wh_ftq.sv
rtl/frontend/wh_fetch.sv
rtl/frontend/wh_aligner.sv
rtl/frontend/wh_ibuf.sv
rtl/frontend/wh_frontend.sv
