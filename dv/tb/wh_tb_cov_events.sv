// wh_tb_cov_events: covergroups over the core's own performance-event records (the
// records the performance monitor counts), which show what the trace cannot: pairs
// formed, split by the deadlock breaker and reported harmful, MOP pointers rejected or
// stale, scheduler replays by cause, ordering violations and their flushes,
// store-to-load forwards, store-set waits, TLB misses and walks, mispredicts. One
// coincidence is counted: a replay in a cycle in which pairs are formed. wh_tb_events
// calls sample() every cycle with the records' bits, one bit per event (a record wider
// than one bit is sampled as "not zero"). The class keeps its own counts, since
// get_coverage() is not usable in Verilator.
class wh_tb_cov_events;
  localparam int NUM_EV = 18;
  localparam string EV_NAME[NUM_EV] = '{
      "pair formed",
      "two or more pairs formed",
      "pair split",
      "pair harmful",
      "pointer rejected",
      "pointer stale",
      "replay miss",
      "replay bank conflict",
      "replay DTLB miss",
      "replay forward",
      "ordering violation",
      "ordering-violation flush",
      "store forward",
      "store-set wait",
      "ITLB walk",
      "DTLB walk",
      "mispredict",
      "pair tail committed"
  };

  bit [NUM_EV-1:0] ev;
  bit              replay_with_pair;
  longint unsigned hits[NUM_EV];
  longint unsigned replay_with_pair_hits;

  covergroup cg_pairing;
    cp_formed: coverpoint ev[0];
    cp_two: coverpoint ev[1];
    cp_split: coverpoint ev[2];
    cp_harmful: coverpoint ev[3];
    cp_rejected: coverpoint ev[4];
    cp_stale: coverpoint ev[5];
    cp_tail_committed: coverpoint ev[17];
  endgroup

  covergroup cg_replay;
    cp_miss: coverpoint ev[6];
    cp_bank: coverpoint ev[7];
    cp_dtlb: coverpoint ev[8];
    cp_forward: coverpoint ev[9];
    cp_with_pair: coverpoint replay_with_pair;
  endgroup

  covergroup cg_order;
    cp_violation: coverpoint ev[10];
    cp_flush: coverpoint ev[11];
    cp_forward: coverpoint ev[12];
    cp_wait: coverpoint ev[13];
  endgroup

  covergroup cg_mmu;
    cp_itlb_walk: coverpoint ev[14];
    cp_dtlb_walk: coverpoint ev[15];
    cp_mispredict: coverpoint ev[16];
  endgroup

  function new();
    cg_pairing = new();
    cg_replay = new();
    cg_order = new();
    cg_mmu = new();
    foreach (hits[i]) hits[i] = 0;
    replay_with_pair_hits = 0;
  endfunction

  // ev_in: this cycle's events, in the order of EV_NAME (wh_tb_events composes it).
  function void sample (bit [NUM_EV-1:0] ev_in);
    ev = ev_in;
    replay_with_pair = ev[0] && (ev[6] || ev[7] || ev[8] || ev[9]);
    if (ev == '0) return;
    foreach (hits[i]) if (ev[i]) hits[i]++;
    if (replay_with_pair) replay_with_pair_hits++;
    cg_pairing.sample();
    cg_replay.sample();
    cg_order.sample();
    cg_mmu.sample();
  endfunction

  function void report();
    string s;
    s = "";
    foreach (hits[i]) s = {s, $sformatf(" [%s]:%0d", EV_NAME[i], hits[i])};
    $display("tb: coverage: core events (cycles):%s", s);
    $display("tb: coverage: replay in a cycle with pairs formed: %0d", replay_with_pair_hits);
  endfunction
endclass
