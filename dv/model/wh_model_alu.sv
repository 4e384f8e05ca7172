// wh_model_alu: arithmetic helpers of the reference model (static functions):
// sign and zero extension, RV64M division and remainder with the results the
// unprivileged specification defines for a zero divisor and for signed overflow,
// and the AMO operations.
class wh_model_alu;
  static function bit [63:0] sext32(bit [31:0] v);
    return {{32{v[31]}}, v};
  endfunction

  static function bit [63:0] extend(bit [63:0] v, int unsigned size, bit sign);
    case (size)
      1: return sign ? {{56{v[7]}}, v[7:0]} : {56'd0, v[7:0]};
      2: return sign ? {{48{v[15]}}, v[15:0]} : {48'd0, v[15:0]};
      4: return sign ? {{32{v[31]}}, v[31:0]} : {32'd0, v[31:0]};
      default: return v;
    endcase
  endfunction

  // Signed division with the RISC-V results for a zero divisor and for overflow.
  static function bit [63:0] div_s64(bit [63:0] a, bit [63:0] b);
    longint sa;
    longint sb;
    if (b == 64'd0) return '1;
    if (a == 64'h8000_0000_0000_0000 && b == '1) return a;
    sa = a;
    sb = b;
    return sa / sb;
  endfunction

  static function bit [63:0] rem_s64(bit [63:0] a, bit [63:0] b);
    longint sa;
    longint sb;
    if (b == 64'd0) return a;
    if (a == 64'h8000_0000_0000_0000 && b == '1) return 64'd0;
    sa = a;
    sb = b;
    return sa % sb;
  endfunction

  static function bit [31:0] div_s32(bit [31:0] a, bit [31:0] b);
    int sa;
    int sb;
    if (b == 32'd0) return '1;
    if (a == 32'h8000_0000 && b == '1) return a;
    sa = a;
    sb = b;
    return sa / sb;
  endfunction

  static function bit [31:0] rem_s32(bit [31:0] a, bit [31:0] b);
    int sa;
    int sb;
    if (b == 32'd0) return a;
    if (a == 32'h8000_0000 && b == '1) return 32'd0;
    sa = a;
    sb = b;
    return sa % sb;
  endfunction

  static function bit [63:0] amo_op(bit [4:0] f5, bit [63:0] old, bit [63:0] b, int unsigned size);
    bit [63:0] sa;
    bit [63:0] sb;
    bit [63:0] r;
    // Compare as 64-bit values; 32-bit operands are sign- or zero-extended first.
    sa = extend(old, size, 1'b1);
    sb = extend(b, size, 1'b1);
    case (f5)
      5'b00001: r = b;
      5'b00000: r = old + b;
      5'b00100: r = old ^ b;
      5'b01100: r = old & b;
      5'b01000: r = old | b;
      5'b10000: r = ($signed(sa) < $signed(sb)) ? old : b;
      5'b10100: r = ($signed(sa) > $signed(sb)) ? old : b;
      5'b11000: r = (extend(old, size, 1'b0) < extend(b, size, 1'b0)) ? old : b;
      default: r = (extend(old, size, 1'b0) > extend(b, size, 1'b0)) ? old : b;
    endcase
    return extend(r, size, 1'b0);
  endfunction
endclass
