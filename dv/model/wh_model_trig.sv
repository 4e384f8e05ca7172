// wh_model_trig: the four address-match triggers of the reference model (the debug
// specification's Sdtrig, type 6 mcontrol6, with the choices of the registers chapter,
// section Triggers): tselect, tdata1 to tdata3 and tinfo, their write rules (dmode
// written only in debug mode, action 1 kept only with dmode, chain on triggers 0 and 2,
// match 0 to 3), and the matching of an execute address (the PC) or of a load or store
// virtual address, with chains (0, 1) and (2, 3) of any two kinds. fire() answers the
// action to take.
class wh_model_trig;
  localparam int NUM_TRIG = 4;
  localparam bit [63:0] TDATA1_RESET = 64'hF000_0000_0000_0000;
  localparam bit [63:0] TINFO_VALUE = 64'h0000_0000_0100_8040;
  localparam bit [3:0] TYPE_MCONTROL6 = 4'd6;
  localparam bit [3:0] TYPE_DISABLED = 4'd15;
  localparam int T_DMODE = 59;
  localparam int T_CHAIN = 11;
  localparam int T_M = 6;
  localparam int T_S = 4;
  localparam int T_U = 3;
  localparam int T_EXECUTE = 2;
  localparam int T_STORE = 1;
  localparam int T_LOAD = 0;
  // Kinds of a check
  localparam int K_EXECUTE = 0;
  localparam int K_LOAD = 1;
  localparam int K_STORE = 2;
  localparam int K_AMO = 3;  // load and store
  // Results of fire()
  localparam int FIRE_NONE = 0;
  localparam int FIRE_BREAKPOINT = 1;
  localparam int FIRE_DEBUG = 2;

  bit [1:0]  tselect;
  bit [63:0] tdata1[NUM_TRIG];
  bit [63:0] tdata2[NUM_TRIG];
  int unsigned n_fired;

  function new();
    reset();
  endfunction

  function void reset();
    tselect = '0;
    foreach (tdata1[i]) begin
      tdata1[i] = TDATA1_RESET;
      tdata2[i] = '0;
    end
    n_fired = 0;
  endfunction

  function bit [63:0] read(bit [11:0] a);
    case (a)
      CSR_TSELECT: return 64'(tselect);
      CSR_TDATA1: return tdata1[tselect];
      CSR_TDATA2: return tdata2[tselect];
      CSR_TINFO: return TINFO_VALUE;
      default: return 64'd0;  // tdata3
    endcase
  endfunction

  function void write(bit [11:0] a, bit [63:0] v, bit debug_mode);
    bit [63:0] n;
    bit        dmode;
    // A trigger owned by debug mode ignores writes from M-mode.
    if ((a == CSR_TDATA1 || a == CSR_TDATA2) && tdata1[tselect][T_DMODE] && !debug_mode) return;
    case (a)
      CSR_TSELECT: if (v < 64'(NUM_TRIG)) tselect = 2'(v);
      CSR_TDATA1: begin
        dmode = debug_mode && v[T_DMODE];
        n = '0;
        n[T_DMODE] = dmode;
        if (v[63:60] != TYPE_MCONTROL6) begin
          n[63:60] = TYPE_DISABLED;
        end else begin
          n[63:60] = TYPE_MCONTROL6;
          n[15:12] = (v[15:12] == 4'd1 && dmode) ? 4'd1 : 4'd0;
          n[T_CHAIN] = !tselect[0] && v[T_CHAIN];
          n[10:7] = v[10:7] <= 4'd3 ? v[10:7] : 4'd0;
          n[T_M] = v[T_M];
          n[T_S] = v[T_S];
          n[T_U] = v[T_U];
          n[T_EXECUTE] = v[T_EXECUTE];
          n[T_STORE] = v[T_STORE];
          n[T_LOAD] = v[T_LOAD];
        end
        tdata1[tselect] = n;
      end
      CSR_TDATA2: tdata2[tselect] = v;
      default: ;  // tdata3, tinfo: writes ignored
    endcase
  endfunction

  protected static function bit compare(bit [63:0] a, bit [63:0] t, bit [3:0] match);
    bit [63:0] mask;
    int        i;
    case (match)
      4'd0: return a == t;
      4'd1: begin
        // NAPOT: i is the lowest 0 bit of t; bits 63..i+1 agree.
        i = 0;
        while (i < 63 && t[i]) i++;
        mask = ~((64'd1 << (i + 1)) - 64'd1);
        if (i >= 63) mask = '0;
        return (a & mask) == (t & mask);
      end
      4'd2: return a >= t;
      default: return a < t;
    endcase
  endfunction

  // Whether trigger i matches a check of kind k at address addr in mode priv.
  protected function bit trig_match(int i, int k, bit [63:0] addr, bit [1:0] priv, bit mie);
    bit [63:0] d;
    bit        kind_ok;
    d = tdata1[i];
    if (d[63:60] != TYPE_MCONTROL6) return 1'b0;
    case (priv)
      PRV_M: if (!d[T_M] || (d[15:12] == 4'd0 && !mie)) return 1'b0;
      PRV_S: if (!d[T_S]) return 1'b0;
      default: if (!d[T_U]) return 1'b0;
    endcase
    case (k)
      K_EXECUTE: kind_ok = d[T_EXECUTE];
      K_LOAD: kind_ok = d[T_LOAD];
      K_STORE: kind_ok = d[T_STORE];
      default: kind_ok = d[T_LOAD] || d[T_STORE];
    endcase
    return kind_ok && compare(addr, tdata2[i], d[10:7]);
  endfunction

  // The action for a check of kind k (not called in debug mode): a debug-mode entry
  // is taken before a breakpoint exception when several triggers fire. A load or store
  // check (has_pc = 1) also gives the PC of its instruction: a chain fires when both of
  // its triggers match the same instruction, by its PC or by this access, so a chain of an
  // execute trigger and a load or store trigger fires at the access (registers chapter,
  // "Triggers", firing); a chain whose two matches are both execute matches has fired at
  // the execute check already.
  function int fire(int k, bit [63:0] addr, bit [1:0] priv, bit mie, bit [63:0] pc = '0,
                    bit has_pc = 1'b0);
    bit m[NUM_TRIG];
    bit x[NUM_TRIG];
    bit dbg;
    bit bp;
    foreach (m[i]) begin
      m[i] = trig_match(i, k, addr, priv, mie);
      x[i] = (k != K_EXECUTE) && has_pc && trig_match(i, K_EXECUTE, pc, priv, mie);
    end
    dbg = 1'b0;
    bp  = 1'b0;
    for (int i = 0; i < NUM_TRIG; i++) begin
      // A chained trigger (0 or 2) fires only through the next one.
      if (tdata1[i][T_CHAIN] && i % 2 == 0) continue;
      if (i % 2 == 1 && tdata1[i-1][T_CHAIN]) begin
        if (!(m[i] || x[i]) || !(m[i-1] || x[i-1]) || !(m[i] || m[i-1])) continue;
      end else if (!m[i]) begin
        continue;
      end
      if (tdata1[i][15:12] == 4'd1) dbg = 1'b1;
      else bp = 1'b1;
    end
    if (dbg || bp) n_fired++;
    if (dbg) return FIRE_DEBUG;
    if (bp) return FIRE_BREAKPOINT;
    return FIRE_NONE;
  endfunction
endclass
