// tb_axi_mem_pkg: storage, error map and settings of the benches' AXI4 slave memory
// (tb_axi_mem), shared by the bus interface and D-cache unit benches.
//
// Memory: 16-byte beats keyed by beat address; a beat never written holds a hash of its
// address (init_beat), so every address reads a known value without preloading. Error
// map: when err_permille is not zero, a line is an error line with that probability
// (hash of its address): SLVERR on every beat, DECERR on every beat, or SLVERR on one
// beat only; the window [DECERR_BASE, DECERR_LIMIT] answers DECERR everywhere (an
// unmapped hole). A write to a line with any error answers its error and changes
// nothing. Two more windows, set by a bench: [rd_err_base, rd_err_limit] holds error lines
// of the three kinds above (chosen by hash) whatever err_permille is, and
// [wr_err_base, wr_err_limit] lines that read without error but answer SLVERR to every
// write (a failed write-back). The settings (latency, ready rates, interleaving) are read
// by the slave every cycle, so a bench can change them between phases. aw_hold (when not
// 0) replaces the random AWREADY: it is raised only once AWVALID has been high for aw_hold
// cycles, so that with WREADY high a W burst is taken while its AW waits (AXI4 lets a
// slave raise WREADY before AWREADY).
package tb_axi_mem_pkg;
  import wh_core_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam paddr_t DECERR_BASE = 40'h00_4000_0000;
  localparam paddr_t DECERR_LIMIT = 40'h00_4000_FFFF;

  typedef enum int unsigned {
    ERR_NONE,
    ERR_SLV_ALL,
    ERR_DEC_ALL,
    ERR_SLV_BEAT
  } err_kind_e;

  // Settings of the slave
  int unsigned err_permille = 0;
  int unsigned lat_min = 0;  // slave cycles from the AR/last-W handshake to R/B
  int unsigned lat_max = 20;
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned aw_hold = 0;  // cycles of AWVALID before AWREADY; 0: aw_ready_pct
  int unsigned r_gap_pct = 20;  // a cycle with no R beat although one could be sent
  int unsigned b_gap_pct = 20;
  int unsigned r_switch_pct = 40;  // interleave: take another ready burst between beats
  paddr_t rd_err_base = '1;  // empty windows by default
  paddr_t rd_err_limit = '0;
  paddr_t wr_err_base = '1;
  paddr_t wr_err_limit = '0;

  // AXI protocol violations on purpose (viol_on): with viol_pct a cycle in which the
  // channel is free, an extra R beat for a read ID with nothing outstanding, an extra B
  // for such a write ID, or an extra B for the oldest write whose data is incomplete
  // (WREADY low until it is taken); every line read in [brk_base, brk_limit] breaks
  // RLAST, early (on its second beat) or missing (a fifth beat ends the burst), by hash.
  // Each injection counts under its mwhbuserr cause (viol_injected) with its ID.
  // More kinds (viol_ext_on): an extra R beat or B with an ID outside the pool (8 to 15,
  // causes 2 and 5), and the two forms after which the slave answers nothing more for the
  // transaction: every line read in [hang_base, hang_limit] ends after its fourth beat
  // without RLAST and no beat follows (cause 4), and viol_b_hang_pct percent of the early
  // responses are the write's only response (cause 6; the write is performed when its
  // data arrives, and no B follows). force_kind makes the slave inject one extra beat or
  // response of an INJ_* kind at the next free cycle of its channel, whatever viol_on is;
  // the slave clears it then, with force_busy the transactions it had outstanding.
  localparam int unsigned CAUSE_R_NO_TXN = 2;
  localparam int unsigned CAUSE_RLAST_EARLY = 3;
  localparam int unsigned CAUSE_RLAST_MISSING = 4;
  localparam int unsigned CAUSE_B_NO_TXN = 5;
  localparam int unsigned CAUSE_B_EARLY = 6;
  bit viol_on = 1'b0;
  bit viol_trace = 1'b0;
  int unsigned viol_pct = 1;
  paddr_t brk_base = '1;
  paddr_t brk_limit = '0;
  longint unsigned viol_injected[8];
  bit viol_ids[8][16];
  bit viol_ext_on = 1'b0;
  paddr_t hang_base = '1;
  paddr_t hang_limit = '0;
  int unsigned viol_b_hang_pct = 0;
  localparam int unsigned INJ_NONE = 0;
  localparam int unsigned INJ_R_IDLE = 1;  // R for an idle ID of the pool
  localparam int unsigned INJ_R_POOL = 2;  // R for an ID outside the pool
  localparam int unsigned INJ_B_IDLE = 3;
  localparam int unsigned INJ_B_POOL = 4;
  localparam int unsigned INJ_B_EARLY = 5;  // B before the data; the write's own B follows
  localparam int unsigned INJ_B_HANG = 6;  // B before the data, the write's only response
  int unsigned force_kind = INJ_NONE;
  int unsigned force_busy = 0;
  longint unsigned hang_injected = 0;  // line reads ended without RLAST, early-only responses

  function automatic void viol_clear();
    foreach (viol_injected[i]) viol_injected[i] = 0;
    foreach (viol_ids[i, j]) viol_ids[i][j] = 1'b0;
    hang_injected = 0;
  endfunction

  function automatic void viol_note(int unsigned cause, logic [3:0] id);
    viol_injected[cause]++;
    viol_ids[cause][id] = 1'b1;
  endfunction

  bus_data_t mem[longint unsigned];

  function automatic longint unsigned mix64(longint unsigned x);
    longint unsigned z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic bus_data_t init_beat(paddr_t addr);
    longint unsigned a;
    a = 64'(addr >> 4);
    return {mix64(a ^ 64'h0123_4567_0000_0000), mix64(a ^ 64'h89AB_CDEF_0000_0000)};
  endfunction

  function automatic bus_data_t read_beat(paddr_t addr);
    longint unsigned k;
    k = 64'(addr >> 4);
    if (mem.exists(k)) return mem[k];
    return init_beat(addr);
  endfunction

  function automatic void write_beat(paddr_t addr, bus_data_t data, bus_strb_t strb);
    longint unsigned k;
    bus_data_t v;
    k = 64'(addr >> 4);
    v = read_beat(addr);
    for (int i = 0; i < BUS_STRB_BITS; i++) begin
      if (strb[i]) v[i*8+:8] = data[i*8+:8];
    end
    mem[k] = v;
  endfunction

  function automatic err_kind_e line_err(paddr_t addr);
    longint unsigned h;
    if (addr >= DECERR_BASE && addr <= DECERR_LIMIT) return ERR_DEC_ALL;
    h = mix64(64'(addr >> 6) ^ 64'h5EED_E770_0000_0000);
    if (!(addr >= rd_err_base && addr <= rd_err_limit)) begin
      if (err_permille == 0 || (h % 1000) >= 64'(err_permille)) return ERR_NONE;
    end
    case ((h >> 20) % 3)
      0: return ERR_SLV_ALL;
      1: return ERR_DEC_ALL;
      default: return ERR_SLV_BEAT;
    endcase
  endfunction

  // How a line read at addr in [brk_base, brk_limit] breaks RLAST (by hash): its cause
  function automatic int unsigned brk_kind(paddr_t addr);
    return (mix64(64'(addr >> 6) ^ 64'hB2EA_0000_0000_0000) & 64'd1) != 0 ? CAUSE_RLAST_MISSING :
        CAUSE_RLAST_EARLY;
  endfunction

  // A line read at addr ends after its fourth beat without RLAST, and nothing follows
  function automatic bit line_hang(paddr_t addr);
    return viol_ext_on && addr >= hang_base && addr <= hang_limit;
  endfunction

  // RLAST violation of a line read at addr: 0 none, else its mwhbuserr cause
  function automatic int unsigned line_break(paddr_t addr);
    if (line_hang(addr)) return CAUSE_RLAST_MISSING;
    if (!viol_on || !(addr >= brk_base && addr <= brk_limit)) return 0;
    return brk_kind(addr);
  endfunction

  // Index of the beat that carries RLAST in a read of len + 1 beats at addr
  function automatic int unsigned rlast_beat(paddr_t addr, int unsigned len);
    if (len != 3) return len;
    case (line_break(
        addr
    ))
      CAUSE_RLAST_EARLY: return 1;
      CAUSE_RLAST_MISSING: return len + 1;
      default: return len;
    endcase
  endfunction

  // Beats the slave sends for a read of len + 1 beats at addr (RLAST on the last unless
  // the read hangs)
  function automatic int unsigned sent_beats(paddr_t addr, int unsigned len);
    if (len == 3 && line_hang(addr)) return 4;
    return rlast_beat(addr, len) + 1;
  endfunction

  // The failing beat of an ERR_SLV_BEAT line
  function automatic int unsigned err_beat(paddr_t addr);
    return int'((mix64(64'(addr >> 6) ^ 64'h0BEA_7000_0000_0000) >> 8) % 64'(LINE_BEATS));
  endfunction

  // Response of the read beat at addr
  function automatic logic [1:0] beat_resp(paddr_t addr);
    case (line_err(
        addr
    ))
      ERR_SLV_ALL: return RESP_SLVERR;
      ERR_DEC_ALL: return RESP_DECERR;
      ERR_SLV_BEAT: return (int'(addr[5:4]) == err_beat(addr)) ? RESP_SLVERR : RESP_OKAY;
      default: return RESP_OKAY;
    endcase
  endfunction

  // Response of a write transaction at addr
  function automatic logic [1:0] write_resp(paddr_t addr);
    if (addr >= wr_err_base && addr <= wr_err_limit) return RESP_SLVERR;
    case (line_err(
        addr
    ))
      ERR_NONE: return RESP_OKAY;
      ERR_DEC_ALL: return RESP_DECERR;
      default: return RESP_SLVERR;
    endcase
  endfunction

endpackage
