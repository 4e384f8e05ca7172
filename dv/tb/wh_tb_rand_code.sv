// wh_tb_rand_code: a code buffer for the random-stream generators: instructions
// (16- or 32-bit) and 64-bit data words, labels that name the position of an item, and
// fix-ups that fill a branch, jump or PC-relative immediate from a label's address once
// the buffer is laid out at a base address. Labels may be bound before or after their
// use, so loops (backward branches), forward skips, calls, jump tables and constant
// pools are all written the same way. layout() resolves every fix-up and reports an
// offset that its encoding cannot hold (a generator error, never silently truncated).
class wh_tb_rand_code;
  localparam int FIX_NONE = 0;
  localparam int FIX_BRANCH = 1;  // B-type, 13-bit offset to the label
  localparam int FIX_JAL = 2;  // J-type, 21-bit offset
  localparam int FIX_C_BZ = 3;  // c.beqz / c.bnez, 9-bit offset
  localparam int FIX_C_J = 4;  // c.j, 12-bit offset
  localparam int FIX_PCREL_HI = 5;  // auipc: upper 20 bits of label - own address
  localparam int FIX_PCREL_LO_I = 6;  // I-type: low 12 bits of label - anchor (the auipc)
  localparam int FIX_PCREL_LO_S = 7;  // S-type: the same for a store
  localparam int FIX_ABS64 = 8;  // 64-bit data word: the label's address

  bit [63:0]  bits[$];
  int         len[$];    // 2, 4 or 8 bytes
  int         fix[$];
  int         target[$]; // label
  int         anchor[$]; // item of the auipc for FIX_PCREL_LO_*
  int         label_item[$];  // item a label names, -1 while unbound
  bit [63:0]  addr[$];   // after layout()

  function void clear();
    bits.delete();
    len.delete();
    fix.delete();
    target.delete();
    anchor.delete();
    label_item.delete();
    addr.delete();
  endfunction

  function int size();
    return bits.size();
  endfunction

  function int new_label();
    label_item.push_back(-1);
    return label_item.size() - 1;
  endfunction

  // Binds label l to the next item emitted.
  function void place(int l);
    label_item[l] = bits.size();
  endfunction

  function int here();
    int l;
    l = new_label();
    place(l);
    return l;
  endfunction

  function int emit(bit [31:0] b, int n = 4, int f = FIX_NONE, int t = -1, int a = -1);
    bits.push_back(64'(b));
    len.push_back(n);
    fix.push_back(f);
    target.push_back(t);
    anchor.push_back(a);
    return bits.size() - 1;
  endfunction

  function int emit16(bit [15:0] b, int f = FIX_NONE, int t = -1);
    return emit({16'd0, b}, 2, f, t);
  endfunction

  function int emit64(bit [63:0] v, int f = FIX_NONE, int t = -1);
    bits.push_back(v);
    len.push_back(8);
    fix.push_back(f);
    target.push_back(t);
    anchor.push_back(-1);
    return bits.size() - 1;
  endfunction

  // Pads with 32-bit nops (addi x0, x0, 0) until the next item is aligned to `align`
  // bytes, given that the buffer will be laid out at an address with that alignment.
  function void align_to(int unsigned align);
    int unsigned n;
    n = 0;
    foreach (len[i]) n += len[i];
    if (n % 2 != 0) $fatal(1, "wh_tb_rand_code: odd length");
    if ((n & 2) != 0) begin
      void'(emit16(wh_tb_rv_asm::c_nop()));
      n += 2;
    end
    while ((n & (align - 1)) != 0) begin
      void'(emit(wh_tb_rv_asm::addi(5'd0, 5'd0, 12'd0)));
      n += 4;
    end
  endfunction

  function bit [63:0] label_addr(int l);
    return addr[label_item[l]];
  endfunction

  protected static function bit fits(longint v, int bits_n);
    longint lim;
    lim = longint'(1) <<< (bits_n - 1);
    return v >= -lim && v < lim;
  endfunction

  // Assigns addresses from base, resolves the fix-ups; returns the end address. An error
  // (unbound label, offset out of range) is returned in err.
  function bit [63:0] layout(bit [63:0] base, output string err);
    bit [63:0] a;
    bit [63:0] t;
    longint    off;
    bit [31:0] b;
    bit [63:0] rel;
    err = "";
    addr.delete();
    a = base;
    foreach (bits[i]) begin
      addr.push_back(a);
      a += 64'(len[i]);
    end
    foreach (bits[i]) begin
      if (fix[i] == FIX_NONE) continue;
      if (target[i] < 0 || label_item[target[i]] < 0 || label_item[target[i]] >= bits.size()) begin
        err = $sformatf("item %0d: label %0d is not bound", i, target[i]);
        return a;
      end
      t = addr[label_item[target[i]]];
      off = longint'(t - addr[i]);
      b = bits[i][31:0];
      case (fix[i])
        FIX_BRANCH: begin
          if (!fits(off, 13)) err = $sformatf("item %0d: branch offset %0d", i, off);
          bits[i] = 64'(wh_tb_rv_asm::b_type(b[14:12], b[19:15], b[24:20], 13'(off)));
        end
        FIX_JAL: begin
          if (!fits(off, 21)) err = $sformatf("item %0d: jal offset %0d", i, off);
          bits[i] = 64'(wh_tb_rv_asm::jal(b[11:7], 21'(off)));
        end
        FIX_C_BZ: begin
          if (!fits(off, 9)) err = $sformatf("item %0d: c.beqz/c.bnez offset %0d", i, off);
          bits[i] = 64'(wh_tb_rv_asm::c_bz(b[13], {2'b01, b[9:7]}, 9'(off)));
        end
        FIX_C_J: begin
          if (!fits(off, 12)) err = $sformatf("item %0d: c.j offset %0d", i, off);
          bits[i] = 64'(wh_tb_rv_asm::c_j(12'(off)));
        end
        FIX_PCREL_HI: begin
          rel = t - addr[i] + 64'h800;
          bits[i] = 64'({rel[31:12], b[11:0]});
        end
        FIX_PCREL_LO_I, FIX_PCREL_LO_S: begin
          if (anchor[i] < 0) begin
            err = $sformatf("item %0d: PC-relative low part without its auipc", i);
            return a;
          end
          rel = t - addr[anchor[i]];
          if (fix[i] == FIX_PCREL_LO_I) bits[i] = 64'({rel[11:0], b[19:0]});
          else bits[i] = 64'({rel[11:5], b[24:12], rel[4:0], b[6:0]});
        end
        default: bits[i] = t;  // FIX_ABS64
      endcase
      if (err != "") return a;
    end
    return a;
  endfunction

  // Writes the laid-out buffer into mem.
  function void write(wh_tb_mem mem);
    foreach (bits[i]) mem.write(addr[i], bits[i], len[i]);
  endfunction
endclass
