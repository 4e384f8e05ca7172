// wh_tb_axi_violation: AXI protocol violations that the slave agent injects on purpose
// (+axi_violations=1), and the check of the core's reports of them.
// Kinds, with the mwhbuserr CAUSE the registers chapter gives each:
//   2 read data with an ID that has no read outstanding (an extra beat),
//   3 RLAST before the last beat, 4 the last beat without RLAST (then one beat more with
//     RLAST): on every line read of a violation region, an error region of the test
//     (SLVERR on every beat, so the loads there fault whatever beat they wait for),
//   5 a write response with an ID that has no write outstanding (an extra response),
//   6 a write response before the write's data (an extra response for the oldest write
//     whose data is incomplete; WREADY stays low until it is taken, so the data cannot
//     complete first; the write's own response follows later).
// Two forms after which the slave answers nothing more for the transaction (silent):
//   4 silent: every second line read of a violation region with RLAST missing ends after
//     its fourth beat, none with RLAST, and no beat follows;
//   6 silent: the early response is the write's only one (the write is performed when its
//     data arrives; no B follows); only a line write (a write-back) takes it, whose
//     failure the core records in mwhbuserr (cause 0), not an uncached store's, which
//     would be a precise access fault the program does not expect.
// The bus interface chapter's violation timeout returns the ID (and completes the write
// as a bus error) 1,025 to 2,048 core cycles later, so the program still ends.
// Kinds 2, 5, 6 and 6 silent are injected in turn, one every EVERY_CORE_CYCLES at the
// earliest; kind 6 waits for a write whose address has been taken and whose data has not
// (the slave takes no data before the address), 6 silent for such a line write for up
// to EVERY_CORE_CYCLES, then its turn passes.
// The core must record each in mwhbuserr and raise local interrupt 16; the random test's
// handler reads and clears mwhbuserr with csrrw, so its value is in the commit trace.
// Checks at the end of the test: every kind was injected, every kind was reported at
// least once, and every report names a kind and an AXI ID that were injected.
class wh_tb_axi_violation;
  localparam longint unsigned EVERY_CORE_CYCLES = 2500;
  localparam int unsigned NUM_CAUSES = 8;
  localparam bit [2:0] C_R_NO_TXN = 3'd2;
  localparam bit [2:0] C_RLAST_EARLY = 3'd3;
  localparam bit [2:0] C_RLAST_MISSING = 3'd4;
  localparam bit [2:0] C_B_NO_TXN = 3'd5;
  localparam bit [2:0] C_B_EARLY = 3'd6;

  bit              enabled;
  protected longint unsigned next_cycle;
  protected int unsigned     turn;
  longint unsigned n_injected[NUM_CAUSES];
  longint unsigned n_reported[NUM_CAUSES];
  protected bit    injected_id[NUM_CAUSES][16];
  longint unsigned n_silent_reads;   // line reads ended without RLAST, nothing after
  longint unsigned n_silent_writes;  // writes answered only by an early response
  protected longint unsigned n_missing;  // line reads with RLAST missing so far
  longint unsigned n_reads;      // mwhbuserr reads seen in the trace
  longint unsigned n_bad;        // reports of a kind or ID never injected
  string           first_bad;

  function new(bit enabled_arg);
    enabled = enabled_arg;
    next_cycle = EVERY_CORE_CYCLES;
    turn = 0;
    n_reads = 0;
    n_silent_reads = 0;
    n_silent_writes = 0;
    n_missing = 0;
    n_bad = 0;
    first_bad = "";
    foreach (n_injected[i]) n_injected[i] = 0;
    foreach (n_reported[i]) n_reported[i] = 0;
    foreach (injected_id[i, j]) injected_id[i][j] = 1'b0;
  endfunction

  // The kind of extra response due now (2, 5 or 6), or 0
  function bit [2:0] due(longint unsigned core_cycle);
    if (!enabled || core_cycle < next_cycle) return 3'd0;
    case (turn % 4)
      0: return C_R_NO_TXN;
      1: return C_B_NO_TXN;
      default: return C_B_EARLY;
    endcase
  endfunction

  protected function bit silent_turn();
    return turn % 4 == 3;
  endfunction

  // Whether the early response due now may go to write t (the oldest whose data is
  // incomplete): the silent form only to a line write not answered early yet; after
  // EVERY_CORE_CYCLES without one its turn passes
  function bit early_ok(wh_tb_axi_txn t, longint unsigned core_cycle);
    if (!silent_turn()) return 1'b1;
    if (t.len == 8'd3 && !t.silent) return 1'b1;
    if (core_cycle >= next_cycle + EVERY_CORE_CYCLES) skip();
    return 1'b0;
  endfunction

  // The early response due now goes to write t: in the silent turn it is t's only one
  function void early_sent(wh_tb_axi_txn t);
    if (!silent_turn()) return;
    t.silent = 1'b1;
    n_silent_writes++;
  endfunction

  // A line read t whose RLAST is missing: every second one is silent
  function void missing_read(wh_tb_axi_txn t);
    if (!enabled) return;
    n_missing++;
    if (n_missing % 2 == 0) begin
      t.silent = 1'b1;
      n_silent_reads++;
    end
  endfunction

  // Skips a kind that cannot be injected now (no free ID, no write waiting for data)
  function void skip();
    turn++;
  endfunction

  function void injected(bit [2:0] cause, bit [3:0] id, longint unsigned core_cycle);
    n_injected[cause]++;
    injected_id[cause][id] = 1'b1;
    if (cause == C_R_NO_TXN || cause == C_B_NO_TXN || cause == C_B_EARLY) begin
      turn++;
      next_cycle = core_cycle + EVERY_CORE_CYCLES;
    end
  endfunction

  // A retired csrrw/csrrs/csrrc of mwhbuserr with a destination: the value read
  function void observe(bit [31:0] insn, bit rd_valid, bit [63:0] rd_data);
    bit [2:0] cause;
    bit [3:0] id;
    if (!enabled || insn[6:0] != 7'h73 || insn[13:12] == 2'b00) return;
    if (insn[31:20] != 12'h7C1) return;
    if (!rd_valid || !rd_data[0]) return;
    n_reads++;
    cause = rd_data[4:2];
    id = rd_data[9:6];
    if (cause < C_R_NO_TXN || cause > C_B_EARLY) return;  // an error response, not ours
    n_reported[cause]++;
    if (!injected_id[cause][id]) begin
      n_bad++;
      if (first_bad == "") begin
        first_bad =
            $sformatf("mwhbuserr 0x%016h: cause %0d ID %0d was not injected", rd_data, cause, id);
      end
    end
  endfunction

  // Empty when the injections and the reports agree
  function string check();
    if (!enabled) return "";
    if (n_bad != 0) return first_bad;
    for (int c = C_R_NO_TXN; c <= C_B_EARLY; c++) begin
      if (n_injected[c] == 0) return $sformatf("no violation of cause %0d was injected", c);
      if (n_reported[c] == 0) begin
        return $sformatf("cause %0d injected %0d times, never reported in mwhbuserr", c,
                         n_injected[c]);
      end
    end
    if (n_silent_reads == 0) return "no line read without RLAST and silent after was injected";
    if (n_silent_writes == 0) return "no write answered only by an early response was injected";
    return "";
  endfunction

  function void report();
    if (!enabled) return;
    $display("tb: AXI violations injected (cause 2..6): %0d %0d %0d %0d %0d", n_injected[2],
             n_injected[3], n_injected[4], n_injected[5], n_injected[6]);
    $display("tb: AXI violations reported: %0d %0d %0d %0d %0d (%0d mwhbuserr reads)",
             n_reported[2], n_reported[3], n_reported[4], n_reported[5], n_reported[6], n_reads);
    $display("tb: AXI violations after which the slave is silent: %0d reads, %0d writes",
             n_silent_reads, n_silent_writes);
  endfunction
endclass
