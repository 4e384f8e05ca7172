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
// Kinds 2, 5, 6 and 6 silent take turns, one every EVERY_CORE_CYCLES at the earliest;
// kind 6 waits for a write whose address has been taken and whose data has not (the slave
// takes no data before the address). The turn of 6 silent arms it: from then on the
// first such write that is a line write takes it, in its turn or in a later one, so that
// a stream whose write-backs all come at one time still gets one (at vision-host the flat
// stream's lines all fit in the D-cache, so it writes back only at a fence.i, and without
// fences in its mix only at its epilogue's). Its turn passes when it is taken or after
// EVERY_CORE_CYCLES; taken in its turn, it counts as the turn's injection (the next kind
// follows EVERY_CORE_CYCLES later), in a later turn it changes nothing of that turn's. A
// write answered early by one form is not answered early again.
// The core must record each in mwhbuserr and raise local interrupt 16; the random test's
// handler reads and clears mwhbuserr with csrrw, so its value is in the commit trace.
// Checks at the end of the test: every kind was injected, every kind was reported at
// least once, every report names a kind and an AXI ID that were injected, and both silent
// forms were injected.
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
  protected bit              silent_armed;  // 6 silent waits for the next line write
  longint unsigned n_injected[NUM_CAUSES];
  longint unsigned n_reported[NUM_CAUSES];
  protected bit    injected_id[NUM_CAUSES][16];
  longint unsigned n_silent_reads;   // line reads ended without RLAST, nothing after
  longint unsigned n_silent_writes;  // writes answered only by an early response
  longint unsigned n_silent_late;    // of them, taken outside a turn of 6 silent
  longint unsigned first_silent_write;  // core cycles of the first and the last of them
  longint unsigned last_silent_write;
  protected longint unsigned n_missing;  // line reads with RLAST missing so far
  longint unsigned n_reads;      // mwhbuserr reads seen in the trace
  longint unsigned n_bad;        // reports of a kind or ID never injected
  string           first_bad;

  function new(bit enabled_arg);
    enabled = enabled_arg;
    next_cycle = EVERY_CORE_CYCLES;
    turn = 0;
    silent_armed = 1'b0;
    n_reads = 0;
    n_silent_reads = 0;
    n_silent_writes = 0;
    n_silent_late = 0;
    first_silent_write = 0;
    last_silent_write = 0;
    n_missing = 0;
    n_bad = 0;
    first_bad = "";
    foreach (n_injected[i]) n_injected[i] = 0;
    foreach (n_reported[i]) n_reported[i] = 0;
    foreach (injected_id[i, j]) injected_id[i][j] = 1'b0;
  endfunction

  // The kind of extra response due now in the rotation (2, 5 or 6), or 0 (none, or the
  // turn of 6 silent, which silent_ok() decides)
  function bit [2:0] due(longint unsigned core_cycle);
    if (!enabled || core_cycle < next_cycle) return 3'd0;
    case (turn % 4)
      0: return C_R_NO_TXN;
      1: return C_B_NO_TXN;
      2: return C_B_EARLY;
      default: return 3'd0;
    endcase
  endfunction

  protected function bit silent_turn();
    return turn % 4 == 3;
  endfunction

  // Once a system edge, before the injection: the turn of 6 silent arms it, and passes
  // after EVERY_CORE_CYCLES without a line write (the form stays armed)
  function void advance(longint unsigned core_cycle);
    if (!enabled || core_cycle < next_cycle || !silent_turn()) return;
    silent_armed = 1'b1;
    if (core_cycle >= next_cycle + EVERY_CORE_CYCLES) turn++;
  endfunction

  // Whether the early response of the rotation's kind 6 may go to write t (the oldest
  // whose data is incomplete): any write not answered early yet
  function bit early_ok(wh_tb_axi_txn t);
    return !t.early;
  endfunction

  // The early response of the rotation's kind 6 goes to write t; its own response follows
  function void early_sent(wh_tb_axi_txn t);
    t.early = 1'b1;
  endfunction

  // Whether the silent early response may go to write t (the oldest whose data is
  // incomplete) now: 6 silent is armed and t is a line write not answered early yet
  function bit silent_ok(wh_tb_axi_txn t);
    return enabled && silent_armed && t.len == 8'd3 && !t.early;
  endfunction

  // The silent early response goes to write t: its only response. In the turn of 6
  // silent it is that turn's injection.
  function void silent_sent(wh_tb_axi_txn t, longint unsigned core_cycle);
    t.early = 1'b1;
    t.silent = 1'b1;
    silent_armed = 1'b0;
    if (n_silent_writes == 0) first_silent_write = core_cycle;
    last_silent_write = core_cycle;
    n_silent_writes++;
    n_injected[C_B_EARLY]++;
    injected_id[C_B_EARLY][t.id] = 1'b1;
    if (silent_turn() && core_cycle >= next_cycle) begin
      turn++;
      next_cycle = core_cycle + EVERY_CORE_CYCLES;
    end else begin
      n_silent_late++;
    end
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

  // Skips a kind of the rotation that cannot be injected now (no free ID)
  function void skip();
    turn++;
  endfunction

  // An injection of kind 2 to 6 (6 silent: silent_sent()); the rotation's kinds 2, 5
  // and 6 end their turn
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
    if (n_silent_writes != 0) begin
      $display("tb: AXI: write-backs answered early only at core cycles %0d..%0d, %0d %s",
               first_silent_write, last_silent_write, n_silent_late,
               "of them outside a turn of their own");
    end
  endfunction
endclass
