// wh_tb_mem: sparse byte-addressed memory of the AXI slave agent, stored as 16-byte
// beats in an associative array (unwritten bytes read 0). load_hex() parses the output
// of `objcopy -O verilog` (@address lines, two-digit hex bytes) itself, since $readmemh
// cannot fill a sparse array; an unreadable file or token is an error. The random
// instruction-stream generator writes its program image here directly.
class wh_tb_mem;
  protected bit [127:0] beats[bit [63:0]];

  function void clear();
    beats.delete();
  endfunction

  // Makes this memory a copy of other.
  function void copy_from(wh_tb_mem other);
    bit [63:0] addrs[$];
    beats.delete();
    other.beat_addresses(addrs);
    foreach (addrs[i]) beats[addrs[i]>>4] = other.read_beat(addrs[i]);
  endfunction

  function bit [127:0] read_beat(bit [63:0] addr);
    bit [63:0] key;
    key = addr >> 4;
    if (beats.exists(key)) return beats[key];
    return '0;
  endfunction

  // Writes the bytes of a beat whose strobe bit is set.
  function void write_beat(bit [63:0] addr, bit [127:0] data, bit [15:0] strb);
    bit [63:0]  key;
    bit [127:0] old;
    key = addr >> 4;
    old = beats.exists(key) ? beats[key] : '0;
    for (int b = 0; b < 16; b++) begin
      if (strb[b]) old[8*b+:8] = data[8*b+:8];
    end
    beats[key] = old;
  endfunction

  function bit [7:0] read_byte(bit [63:0] addr);
    bit [127:0] beat;
    beat = read_beat(addr);
    return beat[8*addr[3:0]+:8];
  endfunction

  function void write_byte(bit [63:0] addr, bit [7:0] data);
    write_beat(addr, {120'd0, data} << (8 * addr[3:0]), 16'd1 << addr[3:0]);
  endfunction

  // Little-endian value of size bytes (1..8) at addr.
  function bit [63:0] read(bit [63:0] addr, int unsigned size);
    bit [63:0] v;
    v = '0;
    for (int unsigned i = 0; i < size; i++) v[8*i+:8] = read_byte(addr + 64'(i));
    return v;
  endfunction

  function void write(bit [63:0] addr, bit [63:0] data, int unsigned size);
    for (int unsigned i = 0; i < size; i++) write_byte(addr + 64'(i), data[8*i+:8]);
  endfunction

  // Addresses (16-byte aligned) of every beat written, in increasing order.
  function void beat_addresses(ref bit [63:0] addrs[$]);
    bit [63:0] key;
    addrs.delete();
    if (beats.first(key) != 0) begin
      do addrs.push_back(key << 4); while (beats.next(key) != 0);
    end
  endfunction

  // Loads an objcopy -O verilog image. Returns the number of bytes, or -1 with error set.
  function int load_hex(string path, output string error);
    int        fd;
    int        n;
    int        lineno;
    string     line;
    string     tok;
    bit [63:0] addr;
    bit [63:0] v;
    int        pos;
    error = "";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error = $sformatf("cannot open hex file '%s'", path);
      return -1;
    end
    n = 0;
    lineno = 0;
    addr = '0;
    while ($fgets(
        line, fd
    ) != 0) begin
      lineno++;
      pos = 0;
      while (next_token(
          line, pos, tok
      )) begin
        if (tok.getc(0) == "@") begin
          if (!parse_hex(tok.substr(1, tok.len() - 1), v)) begin
            error = $sformatf("%s:%0d: bad address '%s'", path, lineno, tok);
            $fclose(fd);
            return -1;
          end
          addr = v;
        end else if (tok.len() == 2 && parse_hex(tok, v)) begin
          write_byte(addr, v[7:0]);
          addr++;
          n++;
        end else begin
          error = $sformatf("%s:%0d: bad token '%s'", path, lineno, tok);
          $fclose(fd);
          return -1;
        end
      end
    end
    $fclose(fd);
    return n;
  endfunction

  // Writes every beat as an objcopy -O verilog image (for running a generated program
  // elsewhere, e.g. on the model's standalone harness).
  function bit write_hex(string path);
    int        fd;
    bit [63:0] addrs[$];
    bit [63:0] last;
    bit [127:0] beat;
    string     s;
    fd = $fopen(path, "w");
    if (fd == 0) return 1'b0;
    beat_addresses(addrs);
    last = '1;
    foreach (addrs[i]) begin
      if (addrs[i] != last + 64'd16) $fdisplay(fd, "@%08h", addrs[i]);
      beat = read_beat(addrs[i]);
      s = "";
      for (int b = 0; b < 16; b++) s = {s, $sformatf("%02h%s", beat[8*b+:8], b == 15 ? "" : " ")};
      $fdisplay(fd, "%s", s);
      last = addrs[i];
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  protected static function bit is_space(byte c);
    return c == " " || c == "\t" || c == "\n" || c == "\r";
  endfunction

  protected static function bit next_token(string line, inout int pos, output string tok);
    int start;
    while (pos < line.len() && is_space(line.getc(pos))) pos++;
    if (pos >= line.len()) begin
      tok = "";
      return 1'b0;
    end
    start = pos;
    while (pos < line.len() && !is_space(line.getc(pos))) pos++;
    tok = line.substr(start, pos - 1);
    return 1'b1;
  endfunction

  protected static function bit parse_hex(string s, output bit [63:0] v);
    byte c;
    v = '0;
    if (s.len() == 0 || s.len() > 16) return 1'b0;
    for (int i = 0; i < s.len(); i++) begin
      c = s.getc(i);
      if (c >= "0" && c <= "9") v = (v << 4) | 64'(int'(c) - 48);
      else if (c >= "a" && c <= "f") v = (v << 4) | 64'(int'(c) - 87);
      else if (c >= "A" && c <= "F") v = (v << 4) | 64'(int'(c) - 55);
      else return 1'b0;
    end
    return 1'b1;
  endfunction
endclass
