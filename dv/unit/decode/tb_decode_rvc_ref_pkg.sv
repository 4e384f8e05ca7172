// tb_decode_rvc_ref_pkg: the reference model's RVC expander (dv/model/wh_model_rvc.sv,
// written by the verification engineers), compiled alone so that the decode bench can
// compare its own RVC table with an independent implementation.
package tb_decode_rvc_ref_pkg;
  `include "wh_model_rvc.sv"
endpackage
