// Reference model package. The DPI-C FP reference is compiled without contraction or
// constant folding of FP expressions (its header says why).
-CFLAGS -ffp-contract=off
-CFLAGS -frounding-math
-CFLAGS -fno-fast-math
+incdir+dv/model
dv/model/wh_model_pkg.sv
dv/unit/fpu/tb_fpu_ref.c
