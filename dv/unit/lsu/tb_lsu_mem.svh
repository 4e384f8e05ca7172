// tb_lsu_mem: sparse byte-addressed physical memory of the LSU bench.
//
// Bytes never written read as a fixed function of their address, so the bench's
// program-order model and the D-cache stand-in start from the same content. Accesses are
// aligned (the bench never performs a misaligned access on memory).
class tb_lsu_mem;
  byte unsigned bytes[longint unsigned];

  static function byte unsigned init_byte(longint unsigned pa);
    return byte'(pa ^ (pa >> 8) ^ (pa >> 16) ^ 64'h5A);
  endfunction

  function byte unsigned get(longint unsigned pa);
    if (bytes.exists(pa)) return bytes[pa];
    return init_byte(pa);
  endfunction

  function void put(longint unsigned pa, byte unsigned b);
    bytes[pa] = b;
  endfunction

  // Doubleword at pa & ~7, bytes in their lanes
  function longint unsigned read_dw(longint unsigned pa);
    longint unsigned v;
    longint unsigned base;
    base = pa & ~64'h7;
    v = 0;
    for (int i = 7; i >= 0; i--) v = (v << 8) | longint'(get(base + longint'(i)));
    return v;
  endfunction

  // Write the bytes of mask from a doubleword in lanes
  function void write_dw(longint unsigned pa, longint unsigned data, byte unsigned mask);
    longint unsigned base;
    base = pa & ~64'h7;
    for (int i = 0; i < 8; i++) begin
      if (mask[i]) put(base + longint'(i), byte'(data >> (8 * i)));
    end
  endfunction

  // Every address held by either memory is compared; returns the number of differences
  function int compare(tb_lsu_mem other, int max_print);
    int diffs;
    diffs = 0;
    foreach (bytes[a]) begin
      if (get(a) != other.get(a)) begin
        if (diffs < max_print) begin
          $display("  memory %h: %h, expected %h", a, other.get(a), get(a));
        end
        diffs++;
      end
    end
    foreach (other.bytes[a]) begin
      if (!bytes.exists(a) && get(a) != other.get(a)) begin
        if (diffs < max_print) begin
          $display("  memory %h: %h, expected %h", a, other.get(a), get(a));
        end
        diffs++;
      end
    end
    return diffs;
  endfunction
endclass
