// Rename, macro-op formation and dispatch (rtl/rename), relative to the repository root.
// Needs the packages, the interfaces and the common cells of rtl/wh_core.f before it.
rtl/rename/wh_rename_pkg.sv
rtl/rename/wh_rename_form.sv
rtl/rename/wh_rename_rn1.sv
rtl/rename/wh_rename_map.sv
rtl/rename/wh_rename_freelist.sv
rtl/rename/wh_rename_ckpt.sv
rtl/rename/wh_rename_ptab.sv
rtl/rename/wh_rename_src.sv
rtl/rename/wh_rename_rn2.sv
rtl/rename/wh_rename_ds.sv
rtl/rename/wh_rename.sv
