// wh_tb_qemu_log: reads a commit log in the project's text format (the QEMU log that
// qemu_log_to_commits.py writes, or any other such log) one record at a time and
// compares each with the core's record, with the rules of compare_commits.py: record
// kind, privilege, pc, instruction bits, destination register (its class, x1..x31 or
// f0..f31, and number) and its data, trap cause, epc and tval; a field written as '?' and the data of counter-CSR reads (cycle, time,
// instret, hpmcounterN and the machine forms, CSR 0xB00..0xB1F and 0xC00..0xC1F) are not
// compared. The trap record of the format carries no privilege, so the entered
// privilege is not compared here (the reference model checks it).
class wh_tb_qemu_log;
  string           path;
  protected int    fd;
  int unsigned     lineno;
  longint unsigned n_compared;
  longint unsigned n_skipped;
  // Last record read
  bit              is_trap;
  bit              priv_known;
  bit [1:0]        priv;
  bit [63:0]       pc;
  bit [31:0]       insn;
  bit [4:0]        rd;
  bit              has_rd;  // the record names a destination (rd, rd_fp)
  bit              rd_fp;   // an FP destination (f<rd>)
  bit              data_known;
  bit [63:0]       data;
  bit [63:0]       cause;
  bit [63:0]       epc;
  bit [63:0]       tval;
  string           line;

  // Opens the log; returns an error message, empty on success.
  function string open(string p);
    path = p;
    lineno = 0;
    n_compared = 0;
    n_skipped = 0;
    fd = $fopen(p, "r");
    if (fd == 0) return $sformatf("cannot open commit log '%s'", p);
    return "";
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

  static function bit is_counter_read(bit [31:0] i);
    bit [11:0] c;
    c = i[31:20];
    if (i[6:0] != 7'h73 || i[13:12] == 2'd0) return 1'b0;
    return (c >= 12'hC00 && c <= 12'hC1F) || (c >= 12'hB00 && c <= 12'hB1F);
  endfunction

  // Splits at blanks.
  protected static function void split(string s, ref string tok[$]);
    int start;
    tok.delete();
    start = -1;
    for (int i = 0; i <= s.len(); i++) begin
      if (i == s.len() || s.getc(
              i
          ) == " " || s.getc(
              i
          ) == "\n" || s.getc(
              i
          ) == "\r" || s.getc(
              i
          ) == "\t") begin
        if (start >= 0) tok.push_back(s.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  // "0x" followed by hex digits (all '?' gives known = 0).
  protected static function bit hex_field(string s, int digits, output bit [63:0] v,
                                          output bit known);
    byte c;
    v = '0;
    known = 1'b1;
    if (s.len() != digits + 2 || s.substr(0, 1) != "0x") return 1'b0;
    if (s.getc(2) == "?") begin
      known = 1'b0;
      for (int i = 2; i < s.len(); i++) if (s.getc(i) != "?") return 1'b0;
      return 1'b1;
    end
    for (int i = 2; i < s.len(); i++) begin
      c = s.getc(i);
      if (c >= "0" && c <= "9") v = (v << 4) | 64'(int'(c) - 48);
      else if (c >= "a" && c <= "f") v = (v << 4) | 64'(int'(c) - 87);
      else return 1'b0;
    end
    return 1'b1;
  endfunction

  // Reads the next record. Returns 1 on a record, 0 at the end of the file; a line that
  // does not parse sets error.
  function bit next(output string error);
    string     tok[$];
    bit [63:0] v;
    bit        known;
    int        k;
    int        rdn;
    byte       cls;
    error = "";
    if (fd == 0 || $fgets(line, fd) == 0) return 1'b0;
    lineno++;
    while (line.len() > 0 && (line.getc(
        line.len() - 1
    ) == "\n" || line.getc(
        line.len() - 1
    ) == "\r")) begin
      line = line.substr(0, line.len() - 2);
    end
    split(line, tok);
    if (tok.size() < 3 || tok[0] != "core" || tok[1].len() < 2) begin
      error = $sformatf("%s:%0d: unparsable line: %s", path, lineno, line);
      return 1'b0;
    end
    if (tok[2] == "trap") begin
      is_trap = 1'b1;
      if (tok.size() != 9 || tok[3] != "cause" || tok[5] != "epc" || tok[7] != "tval" || !hex_field(
              tok[4], 16, cause, known
          ) || !known || !hex_field(
              tok[6], 16, epc, known
          ) || !known || !hex_field(
              tok[8], 16, tval, known
          ) || !known) begin
        error = $sformatf("%s:%0d: unparsable trap line: %s", path, lineno, line);
        return 1'b0;
      end
      return 1'b1;
    end
    is_trap = 1'b0;
    priv_known = tok[2] != "?";
    priv = 2'(tok[2].atoi());
    if (tok.size() < 5 || !(tok[2] inside {"0", "1", "3", "?"}) || !hex_field(
            tok[3], 16, pc, known
        ) || !known || tok[4].len() != 12 || tok[4].getc(
            0
        ) != "(" || tok[4].getc(
            11
        ) != ")" || !hex_field(
            tok[4].substr(1, 10), 8, v, known
        ) || !known) begin
      error = $sformatf("%s:%0d: unparsable line: %s", path, lineno, line);
      return 1'b0;
    end
    if (v[63:32] != 32'd0) begin
      error = $sformatf("%s:%0d: instruction wider than 32 bits: %s", path, lineno, line);
      return 1'b0;
    end
    insn = v[31:0];
    rd = 5'd0;
    has_rd = 1'b0;
    rd_fp = 1'b0;
    data_known = 1'b1;
    data = '0;
    k = 5;
    if (tok.size() == k) return 1'b1;
    // " x 5 0x..", " x12 0x..", " f 0 0x.." or " f12 0x.."
    cls = tok[k].getc(0);
    rd_fp = cls == "f";
    if ((tok[k] == "x" || tok[k] == "f") && tok.size() == k + 3) begin
      rdn = tok[k+1].atoi();
      k = k + 2;
    end else if (tok[k].len() >= 2 && (cls == "x" || cls == "f") && tok.size() == k + 2) begin
      rdn = tok[k].substr(1, tok[k].len() - 1).atoi();
      k = k + 1;
    end else begin
      error = $sformatf("%s:%0d: unparsable line: %s", path, lineno, line);
      return 1'b0;
    end
    if (rdn < (rd_fp ? 0 : 1) || rdn > 31 || !hex_field(tok[k], 16, data, data_known)) begin
      error = $sformatf("%s:%0d: unparsable register write: %s", path, lineno, line);
      return 1'b0;
    end
    rd = 5'(rdn);
    has_rd = 1'b1;
    return 1'b1;
  endfunction

  // Compares the next record of the log with a retired instruction of the core.
  function string compare_insn(wh_commit_rec r);
    string err;
    if (!next(err))
      return err != "" ? err : $sformatf("%s ends, the core retires [%s]", path, r.to_log_line());
    n_compared++;
    if (is_trap) return $sformatf("record kind differs: %s:%0d is a trap", path, lineno);
    if (r.pc != pc) return $sformatf("pc differs (%s:%0d)", path, lineno);
    if (r.insn != insn) return $sformatf("instruction differs (%s:%0d)", path, lineno);
    if (!priv_known) n_skipped++;
    else if (r.priv != priv) return $sformatf("privilege mode differs (%s:%0d)", path, lineno);
    if (r.rd_valid != has_rd || (has_rd && (r.rd != rd || r.rd_fp != rd_fp))) begin
      return $sformatf("destination register differs (%s:%0d)", path, lineno);
    end
    if (has_rd) begin
      if (!data_known || is_counter_read(insn)) n_skipped++;
      else if (r.rd_data != data) return $sformatf("write data differs (%s:%0d)", path, lineno);
    end
    return "";
  endfunction

  function string compare_trap(wh_trap_rec t);
    string err;
    if (!next(err)) return err != "" ? err : $sformatf("%s ends, the core takes a trap", path);
    n_compared++;
    if (!is_trap) return $sformatf("record kind differs: %s:%0d is an instruction", path, lineno);
    if (t.cause != cause) return $sformatf("trap cause differs (%s:%0d)", path, lineno);
    if (t.epc != epc) return $sformatf("trap epc differs (%s:%0d)", path, lineno);
    if (t.tval != tval) return $sformatf("trap tval differs (%s:%0d)", path, lineno);
    return "";
  endfunction

  // At the end of the core's run: the log must hold no further record.
  function string check_end();
    string err;
    if (next(err))
      return $sformatf(
          "%s continues after the core's last record: %s:%0d: %s", path, path, lineno, line
      );
    return err;
  endfunction
endclass
