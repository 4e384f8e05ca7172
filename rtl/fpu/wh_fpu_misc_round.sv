// wh_fpu_misc_round: rounding decision of the divide/square-root and conversion units.
//
// Function: given the sign of the value, the least significant kept bit, the guard bit (the
//   first bit below it) and the sticky bit (OR of all bits below the guard), increment says
//   whether the kept magnitude is rounded up by one unit in the last place under rm: RNE to
//   nearest, ties to even; RTZ never; RDN for a negative value with a discarded part; RUP
//   for a positive one; RMM to nearest, ties away from zero. inexact is guard or sticky.
// Latency: combinational.
// Handshakes: none.
module wh_fpu_misc_round (
  input  wh_fpu_pkg::fp_rm_e rm,
  input  logic               sign,
  input  logic               lsb,
  input  logic               guard,
  input  logic               sticky,
  output logic               increment,
  output logic               inexact
);

  import wh_fpu_pkg::*;

  always_comb begin : p_round
    inexact = guard || sticky;
    case (rm)
      RM_RNE: increment = guard && (sticky || lsb);
      RM_RTZ: increment = 1'b0;
      RM_RDN: increment = sign && inexact;
      RM_RUP: increment = !sign && inexact;
      RM_RMM: increment = guard;
      RM_DYN: increment = 1'b0;
      default: increment = 1'b0;
    endcase
  end

endmodule
