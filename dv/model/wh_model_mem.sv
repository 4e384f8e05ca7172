// wh_model_mem: sparse byte-addressed memory of the reference model, stored as
// 64-bit little-endian words in an associative array indexed by address / 8.
// Unwritten locations read as zero. Accesses of 1, 2, 4 or 8 bytes must be
// naturally aligned (the model raises misaligned exceptions before calling).
// load_hex() reads the byte-addressed Verilog hex format written by
// "riscv64-unknown-elf-objcopy -O verilog": "@<hex address>" lines set the
// address, other lines hold whitespace-separated two-digit hex bytes.
class wh_model_mem;
  protected bit [63:0] words[bit [63:0]];

  function void clear();
    words.delete();
  endfunction

  // True when the doubleword holding addr has been written or loaded.
  function bit is_written(bit [63:0] addr);
    return words.exists(addr >> 3);
  endfunction

  function bit [63:0] read(bit [63:0] addr, int unsigned size);
    bit [63:0] w;
    bit [63:0] idx;
    idx = addr >> 3;
    w = words.exists(idx) ? words[idx] : 64'd0;
    w = w >> {addr[2:0], 3'b000};
    case (size)
      1: return {56'd0, w[7:0]};
      2: return {48'd0, w[15:0]};
      4: return {32'd0, w[31:0]};
      default: return w;
    endcase
  endfunction

  function bit [15:0] read16(bit [63:0] addr);
    return 16'(read(addr, 2));
  endfunction

  function void write(bit [63:0] addr, bit [63:0] data, int unsigned size);
    bit [63:0] w;
    bit [63:0] idx;
    bit [63:0] mask;
    idx = addr >> 3;
    w = words.exists(idx) ? words[idx] : 64'd0;
    case (size)
      1: mask = 64'hFF;
      2: mask = 64'hFFFF;
      4: mask = 64'hFFFF_FFFF;
      default: mask = '1;
    endcase
    mask = mask << {addr[2:0], 3'b000};
    w = (w & ~mask) | ((data << {addr[2:0], 3'b000}) & mask);
    words[idx] = w;
  endfunction

  function void write_byte(bit [63:0] addr, bit [7:0] data);
    write(addr, {56'd0, data}, 1);
  endfunction

  protected static function int hex_digit(byte c);
    int v;
    v = int'(c);
    if (c >= "0" && c <= "9") return v - int'("0");
    if (c >= "a" && c <= "f") return v - int'("a") + 10;
    if (c >= "A" && c <= "F") return v - int'("A") + 10;
    return -1;
  endfunction

  // Loads a hex file. Returns the number of bytes loaded, or -1 with error set when
  // the file cannot be opened or a line cannot be parsed.
  function int load_hex(string path, output string error);
    int          fd;
    int          n;
    int          line_no;
    int          bytes;
    string       line;
    bit [63:0]   addr;
    bit [63:0]   tok;
    int          tok_len;
    bit          is_addr;
    byte         c;
    int          d;
    error = "";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error = $sformatf("cannot open hex file '%s'", path);
      return -1;
    end
    addr = '0;
    bytes = 0;
    line_no = 0;
    while (!$feof(
        fd
    )) begin
      n = $fgets(line, fd);
      if (n == 0) break;
      line_no++;
      tok = '0;
      tok_len = 0;
      is_addr = 1'b0;
      // One extra iteration with a blank character flushes the last token.
      for (int i = 0; i <= line.len(); i++) begin
        c = (i < line.len()) ? line.getc(i) : byte'(" ");
        if (c == " " || c == "\t" || c == "\n" || c == 8'h0D) begin
          if (tok_len > 0) begin
            if (is_addr) begin
              addr = tok;
            end else if (tok_len == 2) begin
              write_byte(addr, tok[7:0]);
              addr++;
              bytes++;
            end else begin
              error = $sformatf("%s:%0d: data token of %0d digits (two expected)", path, line_no,
                                tok_len);
              $fclose(fd);
              return -1;
            end
          end else if (is_addr) begin
            error = $sformatf("%s:%0d: '@' without an address", path, line_no);
            $fclose(fd);
            return -1;
          end
          tok = '0;
          tok_len = 0;
          is_addr = 1'b0;
        end else if (c == "@" && tok_len == 0 && !is_addr) begin
          is_addr = 1'b1;
        end else begin
          d = hex_digit(c);
          if (d < 0 || tok_len >= 16) begin
            error = $sformatf("%s:%0d: cannot parse character '%c' at column %0d", path, line_no, c,
                              i + 1);
            $fclose(fd);
            return -1;
          end
          tok = (tok << 4) | 64'(unsigned'(d));
          tok_len++;
        end
      end
    end
    $fclose(fd);
    return bytes;
  endfunction
endclass
