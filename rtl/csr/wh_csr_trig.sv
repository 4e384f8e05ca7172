// wh_csr_trig: debug trigger registers of the trap and CSR unit (Sdtrig: tselect, tdata1,
// tdata2, tdata3, tinfo; four mcontrol6 address-match triggers).
//
// Function: holds tselect and, per trigger, the legalized mcontrol6 fields and tdata2
//   (registers chapter, "Triggers"). The read port decodes 0x7A0 to 0x7A4 for the selected
//   trigger. The write port (a checked CSR write) legalizes tdata1 (type 6 or 15, dmode
//   only in debug mode, action 1 only with dmode, chain on triggers 0 and 2, match 0 to
//   3) and ignores a write to tdata1 or tdata2 of a dmode trigger outside debug mode. The
//   configuration out (trig) qualifies each trigger by the privilege mode, debug mode and,
//   for an M-mode breakpoint, mstatus.MIE; the NAPOT mask is formed when tdata2 is
//   written, so no carry chain is on the matching path of the units.
// Latency: reads combinational; writes take effect at the end of the cycle; trig is
//   combinational from registers.
// Handshakes: none.
module wh_csr_trig
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  // Privilege state
  input  priv_e                             priv,
  input  logic                              debug_mode,
  input  logic                              mstatus_mie,
  // Read port
  input  csr_addr_t                         rd_addr,
  output logic                              rd_hit,
  output xlen_t                             rd_value,
  // Write port (CSR instruction, already checked)
  input  logic                              wr_en,
  input  csr_addr_t                         wr_addr,
  input  xlen_t                             wr_data,
  // Trigger configuration to decode and the LSU
  output trig_cfg_t [NUM_TRIGGERS-1:0]      trig
);

  localparam int unsigned SEL_BITS = $clog2(NUM_TRIGGERS);
  localparam logic [3:0] TYPE_MCONTROL6 = 4'd6;
  localparam logic [3:0] TYPE_DISABLED = 4'd15;
  localparam logic [3:0] ACTION_DEBUG = 4'd1;
  localparam xlen_t TINFO_VALUE = 64'h0000_0000_0100_8040;  // version 1, types 6 and 15

  // mcontrol6 fields that are stored
  typedef struct packed {
    logic enabled;        // type 6 (else 15)
    logic dmode;
    logic action_debug;
    logic chain;
    trig_match_e match;
    logic m;
    logic s;
    logic u;
    logic exec;
    logic store;
    logic load;
  } trig_ctl_t;

  logic [SEL_BITS-1:0] sel_q;
  trig_ctl_t ctl_q[NUM_TRIGGERS];
  xlen_t tdata2_q[NUM_TRIGGERS];
  xlen_t napot_mask_q[NUM_TRIGGERS];

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  function automatic xlen_t tdata1_value(trig_ctl_t c);
    xlen_t v;
    v = '0;
    v[59] = c.dmode;
    if (c.enabled) begin
      v[63:60] = TYPE_MCONTROL6;
      v[15:12] = c.action_debug ? ACTION_DEBUG : 4'd0;
      v[11] = c.chain;
      v[10:7] = {2'b00, c.match};
      v[6] = c.m;
      v[4] = c.s;
      v[3] = c.u;
      v[2] = c.exec;
      v[1] = c.store;
      v[0] = c.load;
    end else begin
      v[63:60] = TYPE_DISABLED;
    end
    return v;
  endfunction

  always_comb begin
    rd_hit = 1'b1;
    rd_value = '0;
    case (rd_addr)
      CSR_TSELECT: rd_value = xlen_t'(sel_q);
      CSR_TDATA1: rd_value = tdata1_value(ctl_q[sel_q]);
      CSR_TDATA2: rd_value = tdata2_q[sel_q];
      CSR_TDATA3: rd_value = '0;
      CSR_TINFO: rd_value = TINFO_VALUE;
      default: rd_hit = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Writes: a trigger with dmode = 1 is written only in debug mode
  // ---------------------------------------------------------------------------
  logic writable;
  trig_ctl_t ctl_new;

  assign writable = debug_mode || !ctl_q[sel_q].dmode;


  always_comb begin
    logic dmode;
    dmode = debug_mode && wr_data[59];
    ctl_new = '0;
    ctl_new.dmode = dmode;
    if (wr_data[63:60] == TYPE_MCONTROL6) begin
      ctl_new.enabled = 1'b1;
      ctl_new.action_debug = dmode && wr_data[15:12] == ACTION_DEBUG;
      // Chains are the pairs (0, 1) and (2, 3)
      ctl_new.chain = !sel_q[0] && wr_data[11];
      ctl_new.match = (wr_data[10:9] == 2'b00) ? trig_match_e'(wr_data[8:7]) : TRIG_MATCH_EQ;
      ctl_new.m = wr_data[6];
      ctl_new.s = wr_data[4];
      ctl_new.u = wr_data[3];
      ctl_new.exec = wr_data[2];
      ctl_new.store = wr_data[1];
      ctl_new.load = wr_data[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_q <= '0;
      for (int unsigned i = 0; i < NUM_TRIGGERS; i++) begin
        ctl_q[i] <= '0;
        tdata2_q[i] <= '0;
        napot_mask_q[i] <= '0;
      end
    end else if (wr_en) begin
      // tselect: a value that names no trigger leaves it unchanged
      if (wr_addr == CSR_TSELECT && wr_data < xlen_t'(NUM_TRIGGERS)) begin
        sel_q <= wr_data[SEL_BITS-1:0];
      end
      if (wr_addr == CSR_TDATA1 && writable) begin
        ctl_q[sel_q] <= ctl_new;
      end
      if (wr_addr == CSR_TDATA2 && writable) begin
        tdata2_q[sel_q] <= wr_data;
        // NAPOT: the bits above the lowest 0 bit are compared
        napot_mask_q[sel_q] <= ~(wr_data ^ (wr_data + xlen_t'(1)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration for matching: enabled in the current mode, never in debug mode; an
  // M-mode trigger with the breakpoint action only while mstatus.MIE = 1
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRIGGERS; i++) begin
      logic mode_ok;
      if (priv == PRIV_M) begin
        mode_ok = ctl_q[i].m && (ctl_q[i].action_debug || mstatus_mie);
      end else if (priv == PRIV_S) begin
        mode_ok = ctl_q[i].s;
      end else begin
        mode_ok = ctl_q[i].u;
      end
      mode_ok = mode_ok && ctl_q[i].enabled && !debug_mode;
      trig[i].exec = mode_ok && ctl_q[i].exec;
      trig[i].load = mode_ok && ctl_q[i].load;
      trig[i].store = mode_ok && ctl_q[i].store;
      trig[i].match = ctl_q[i].match;
      trig[i].chain = ctl_q[i].chain;
      trig[i].action_debug = ctl_q[i].action_debug;
      trig[i].tdata2 = tdata2_q[i];
      trig[i].mask = (ctl_q[i].match == TRIG_MATCH_NAPOT) ? napot_mask_q[i] : '1;
    end
  end

endmodule
