// wh_tb_elf: finds the value of a symbol in an ELF64 little-endian file (section
// headers, SHT_SYMTAB and its linked string table), for the address of the program's
// wh_perf region. Reads the whole file with $fgetc.
class wh_tb_elf;
  protected byte unsigned data[$];
  string                  path;

  // Returns an error message, empty on success.
  function string load(string p);
    int fd;
    int c;
    path = p;
    data.delete();
    fd = $fopen(p, "rb");
    if (fd == 0) return $sformatf("cannot open ELF file '%s'", p);
    c = $fgetc(fd);
    while (c != -1) begin
      data.push_back(byte'(c));
      c = $fgetc(fd);
    end
    $fclose(fd);
    if (data.size() < 64 || data[0] != 8'h7F || data[1] != "E" || data[2] != "L" ||
        data[3] != "F" || data[4] != 8'd2 || data[5] != 8'd1) begin
      return $sformatf("'%s' is not a little-endian ELF64 file", p);
    end
    return "";
  endfunction

  protected function longint unsigned get(longint unsigned off, int bytes);
    longint unsigned v;
    int              base;
    v = 0;
    if (off + 64'(bytes) > 64'(data.size())) return 0;
    base = int'(off);
    for (int i = bytes - 1; i >= 0; i--) v = (v << 8) | 64'(data[base+i]);
    return v;
  endfunction

  protected function string str(longint unsigned off);
    string s;
    int i;
    s = "";
    if (off >= 64'(data.size())) return s;
    i = int'(off);
    while (i < data.size() && data[i] != 0) begin
      s = {s, string'(data[i])};
      i++;
    end
    return s;
  endfunction

  // Value of symbol name; found = 0 if the file has no such symbol.
  function longint unsigned symbol(string name, output bit found);
    longint unsigned shoff;
    longint unsigned shentsize;
    longint unsigned shnum;
    longint unsigned sh;
    longint unsigned symoff;
    longint unsigned symsize;
    longint unsigned strsh;
    longint unsigned stroff;
    longint unsigned ent;
    found = 1'b0;
    shoff = get(64'h28, 8);
    shentsize = get(64'h3A, 2);
    shnum = get(64'h3C, 2);
    for (longint unsigned i = 0; i < shnum; i++) begin
      sh = shoff + i * shentsize;
      if (get(sh + 4, 4) != 2) continue;  // SHT_SYMTAB
      symoff = get(sh + 64'h18, 8);
      symsize = get(sh + 64'h20, 8);
      strsh = shoff + get(sh + 64'h28, 4) * shentsize;
      stroff = get(strsh + 64'h18, 8);
      for (longint unsigned e = 0; e + 24 <= symsize; e += 24) begin
        ent = symoff + e;
        if (str(stroff + get(ent, 4)) == name) begin
          found = 1'b1;
          return get(ent + 8, 8);
        end
      end
    end
    return 0;
  endfunction
endclass
