// wh_mmu_l2tlb: shared L2 TLB: set-associative 4 KiB entries in RAM, superpages in flops.
//
// Function: 4 KiB translations in WAYS one-port RAMs (wh_ram_1p, one per way, SETS words
//   indexed by vpn[SET_BITS-1:0]); 2 MiB and 1 GiB translations in a fully associative
//   array of SP_ENTRIES flop entries. Only translations with A set and no fault are
//   kept. A lookup reads the set in cycle t (M0) and compares tags, ASIDs and the
//   superpage array in t+1 (M1), giving the first matching way (else the superpage hit),
//   the matching way and a victim way (first invalid way of the set, else a free-running
//   way counter). A write stores a 4 KiB entry in the given way of its set, or a
//   superpage in the array (the first overlapping entry, the others invalidated, else the
//   first invalid entry, else round-robin). sfence.vma invalidates the superpage array by
//   address and/or ASID in its cycle s; the RAMs are written with invalid words from s+1:
//   the set of the address (all ways) in one cycle, or, without an address, every set,
//   one a cycle (a sweep); reset starts the same sweep. busy is high while the RAMs are
//   being invalidated.
// Latency: lookup result in the cycle after lk_valid; a write is seen by lookups issued
//   from the next cycle.
// Handshakes: none. The user makes no lookup and no write while busy, and no lookup in a
//   cycle with a write (a write wins and the lookup reads nothing).
module wh_mmu_l2tlb #(
  parameter int unsigned SETS = 256,
  parameter int unsigned WAYS = 4,
  parameter int unsigned SP_ENTRIES = 16
) (
  // Clock and synchronous reset
  input  logic                        clk,
  input  logic                        rst_n,
  // Lookup: RAM read in cycle t
  input  logic                        lk_valid,
  input  wh_mmu_pkg::vpn_t            lk_vpn,
  input  wh_core_pkg::asid_t          lk_asid,
  // Lookup result in cycle t+1
  output logic                        lk_hit,
  output wh_mmu_pkg::tlb_entry_t      lk_entry,
  output logic                        lk_hit_ram,
  output wh_mmu_pkg::l2_way_t         lk_hit_way,
  output wh_mmu_pkg::l2_way_t         lk_victim_way,
  // Write
  input  logic                        wr_valid,
  input  wh_mmu_pkg::tlb_entry_t      wr_entry,
  input  wh_mmu_pkg::l2_way_t         wr_way,
  // sfence.vma
  input  logic                        sfence_valid,
  input  logic                        sfence_vaddr_valid,
  input  wh_mmu_pkg::vpn_t            sfence_vpn,
  input  logic                        sfence_asid_valid,
  input  wh_core_pkg::asid_t          sfence_asid,
  output logic                        busy
);
  import wh_core_pkg::*;
  import wh_mmu_pkg::*;

  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned TAG_BITS = VPN_BITS - SET_BITS;
  localparam int unsigned WAY_IDX_BITS = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned SP_IDX_BITS = $clog2(SP_ENTRIES);

  // One 4 KiB entry as stored in a way's RAM word (A is always set)
  typedef struct packed {
    logic valid;
    logic [TAG_BITS-1:0] tag;
    asid_t asid;
    logic g;
    ppn_t ppn;
    tlb_perm_t perm;
    logic d;
  } l2_word_t;

  localparam int unsigned WORD_BITS = $bits(l2_word_t);

  // The fields of a matching word that form the translation
  typedef struct packed {
    asid_t asid;
    logic g;
    ppn_t ppn;
    tlb_perm_t perm;
    logic d;
  } l2_data_t;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (SETS < 2 || !wh_cfg_pkg::is_pow2(SETS)) begin : g_check_sets
    $fatal(1, "wh_mmu_l2tlb: SETS must be a power of two, at least 2");
  end
  if (WAYS < 1 || WAYS > MAX_L2_WAYS) begin : g_check_ways
    $fatal(1, "wh_mmu_l2tlb: WAYS must be 1 to MAX_L2_WAYS");
  end
  if (SP_ENTRIES < 2 || !wh_cfg_pkg::is_pow2(SP_ENTRIES)) begin : g_check_sp
    $fatal(1, "wh_mmu_l2tlb: SP_ENTRIES must be a power of two, at least 2");
  end

  // ---------------------------------------------------------------------------
  // Invalidation: one set (sfence.vma with an address) or a sweep of every set
  // ---------------------------------------------------------------------------
  logic inv_active_q;
  logic inv_sweep_q;
  logic [SET_BITS-1:0] inv_set_q;
  logic inv_last;

  assign inv_last = !inv_sweep_q || (inv_set_q == SET_BITS'(SETS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv_active_q <= 1'b1;
      inv_sweep_q <= 1'b1;
      inv_set_q <= '0;
    end else if (sfence_valid) begin
      inv_active_q <= 1'b1;
      inv_sweep_q <= !sfence_vaddr_valid;
      inv_set_q <= sfence_vaddr_valid ? sfence_vpn[SET_BITS-1:0] : '0;
    end else if (inv_active_q) begin
      inv_active_q <= !inv_last;
      inv_set_q <= inv_set_q + 1'b1;
    end
  end

  assign busy = inv_active_q;

  // ---------------------------------------------------------------------------
  // RAM access: invalidation, else write, else lookup read
  // ---------------------------------------------------------------------------
  logic wr_ram;
  logic wr_sp;
  logic rd_ram;
  logic [SET_BITS-1:0] ram_addr;
  l2_word_t wr_word;
  logic [WAYS-1:0] way_req;
  logic way_we;
  logic [WORD_BITS-1:0] way_wdata;
  logic [WORD_BITS-1:0] way_rdata[WAYS];

  assign wr_ram = wr_valid && !inv_active_q && wr_entry.tag.size == PAGE_4K;
  assign wr_sp = wr_valid && wr_entry.tag.size != PAGE_4K && !sfence_valid;
  assign rd_ram = lk_valid && !inv_active_q && !wr_ram;

  always_comb begin
    wr_word.valid = 1'b1;
    wr_word.tag = wr_entry.tag.vpn[VPN_BITS-1:SET_BITS];
    wr_word.asid = wr_entry.tag.asid;
    wr_word.g = wr_entry.tag.g;
    wr_word.ppn = wr_entry.ppn;
    wr_word.perm = wr_entry.perm;
    wr_word.d = wr_entry.d;
  end

  always_comb begin
    if (inv_active_q) begin
      ram_addr = inv_set_q;
    end else if (wr_ram) begin
      ram_addr = wr_entry.tag.vpn[SET_BITS-1:0];
    end else begin
      ram_addr = lk_vpn[SET_BITS-1:0];
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      way_req[w] = inv_active_q || rd_ram || (wr_ram && wr_way == L2_WAY_BITS'(w));
    end
  end

  assign way_we = inv_active_q || wr_ram;
  assign way_wdata = inv_active_q ? '0 : WORD_BITS'(wr_word);

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    wh_ram_1p #(
        .WIDTH(WORD_BITS),
        .DEPTH(SETS)
    ) u_ram (
        .clk  (clk),
        .req  (way_req[w]),
        .we   (way_we),
        .addr (ram_addr),
        .wdata(way_wdata),
        .rdata(way_rdata[w])
    );
  end

  // ---------------------------------------------------------------------------
  // M1: compare the ways of the set read in M0
  // ---------------------------------------------------------------------------
  vpn_t lk_vpn_q;
  asid_t lk_asid_q;

  always_ff @(posedge clk) begin
    if (lk_valid) begin
      lk_vpn_q <= lk_vpn;
      lk_asid_q <= lk_asid;
    end
  end

  l2_word_t way_word[WAYS];
  l2_data_t way_data[WAYS];
  logic [WAYS-1:0] way_hit;
  logic [WAYS-1:0] way_invalid;
  logic way_hit_any;
  logic way_invalid_any;
  logic [WAY_IDX_BITS-1:0] way_hit_idx;
  logic [WAY_IDX_BITS-1:0] way_invalid_idx;
  l2_data_t hit_data;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      way_word[w] = l2_word_t'(way_rdata[w]);
      way_data[w] = '{
          asid: way_word[w].asid,
          g: way_word[w].g,
          ppn: way_word[w].ppn,
          perm: way_word[w].perm,
          d: way_word[w].d
      };
      way_hit[w] = way_word[w].valid && way_word[w].tag == lk_vpn_q[VPN_BITS-1:SET_BITS] &&
          (way_word[w].g || way_word[w].asid == lk_asid_q);
      way_invalid[w] = !way_word[w].valid;
    end
  end

  if (WAYS > 1) begin : g_way_enc
    wh_prio_enc #(
        .N(WAYS)
    ) u_hit_enc (
        .in    (way_hit),
        .valid (way_hit_any),
        .index (way_hit_idx),
        .onehot()
    );

    wh_prio_enc #(
        .N(WAYS)
    ) u_invalid_enc (
        .in    (way_invalid),
        .valid (way_invalid_any),
        .index (way_invalid_idx),
        .onehot()
    );
  end else begin : g_way_one
    assign way_hit_any = way_hit[0];
    assign way_invalid_any = way_invalid[0];
    assign way_hit_idx = '0;
    assign way_invalid_idx = '0;
  end

  assign hit_data = way_data[way_hit_idx];

  // Free-running victim counter, advanced by every 4 KiB write
  logic [WAY_IDX_BITS-1:0] victim_ctr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_ctr_q <= '0;
    end else if (wr_ram) begin
      victim_ctr_q <= (victim_ctr_q == WAY_IDX_BITS'(WAYS - 1)) ? '0 : victim_ctr_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Superpage array
  // ---------------------------------------------------------------------------
  tlb_entry_t sp_q[SP_ENTRIES];
  logic [SP_ENTRIES-1:0] sp_hit_vec;  // matching superpage entries (at most one; checked)
  logic [SP_ENTRIES-1:0] sp_overlap;
  logic [SP_ENTRIES-1:0] sp_invalid;
  logic [SP_ENTRIES-1:0] sp_sfence;
  logic sp_overlap_any;
  logic sp_invalid_any;
  logic [SP_IDX_BITS-1:0] sp_overlap_idx;
  logic [SP_IDX_BITS-1:0] sp_invalid_idx;
  logic [SP_IDX_BITS-1:0] sp_rr_q;
  logic [SP_IDX_BITS-1:0] sp_victim;
  logic [SP_ENTRIES-1:0] sp_write;
  logic [$bits(tlb_entry_t)-1:0] sp_sel_bits;
  tlb_entry_t sp_sel;

  always_comb begin
    for (int unsigned i = 0; i < SP_ENTRIES; i++) begin
      sp_hit_vec[i] = entry_hit(sp_q[i].tag, lk_vpn_q, lk_asid_q);
      sp_overlap[i] = entry_overlap(sp_q[i].tag, wr_entry.tag);
      sp_invalid[i] = !sp_q[i].tag.valid;
      sp_sfence[i] = sfence_valid && sfence_match(sp_q[i].tag, sfence_vaddr_valid, sfence_vpn,
                                                  sfence_asid_valid, sfence_asid);
    end
  end

  always_comb begin
    sp_sel_bits = '0;
    for (int unsigned i = 0; i < SP_ENTRIES; i++) begin
      sp_sel_bits = sp_sel_bits |
          ($bits(tlb_entry_t)'(sp_q[i]) & {$bits(tlb_entry_t) {sp_hit_vec[i]}});
    end
  end

  assign sp_sel = tlb_entry_t'(sp_sel_bits);

  wh_prio_enc #(
      .N(SP_ENTRIES)
  ) u_sp_overlap_enc (
      .in    (sp_overlap),
      .valid (sp_overlap_any),
      .index (sp_overlap_idx),
      .onehot()
  );

  wh_prio_enc #(
      .N(SP_ENTRIES)
  ) u_sp_invalid_enc (
      .in    (sp_invalid),
      .valid (sp_invalid_any),
      .index (sp_invalid_idx),
      .onehot()
  );

  always_comb begin
    if (sp_overlap_any) begin
      sp_victim = sp_overlap_idx;
    end else if (sp_invalid_any) begin
      sp_victim = sp_invalid_idx;
    end else begin
      sp_victim = sp_rr_q;
    end
  end

  always_comb begin
    sp_write = '0;
    if (wr_sp) sp_write[sp_victim] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sp_rr_q <= '0;
    end else if (wr_sp && !sp_overlap_any && !sp_invalid_any) begin
      sp_rr_q <= sp_rr_q + 1'b1;
    end
  end

  for (genvar i = 0; i < SP_ENTRIES; i++) begin : g_sp
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sp_q[i].tag.valid <= 1'b0;
      end else if (sp_write[i]) begin
        sp_q[i].tag.valid <= 1'b1;
      end else if (sp_sfence[i] || (wr_sp && sp_overlap[i])) begin
        sp_q[i].tag.valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (sp_write[i]) begin
        sp_q[i].tag.vpn <= wr_entry.tag.vpn;
        sp_q[i].tag.size <= wr_entry.tag.size;
        sp_q[i].tag.asid <= wr_entry.tag.asid;
        sp_q[i].tag.g <= wr_entry.tag.g;
        sp_q[i].ppn <= wr_entry.ppn;
        sp_q[i].perm <= wr_entry.perm;
        sp_q[i].a <= wr_entry.a;
        sp_q[i].d <= wr_entry.d;
        sp_q[i].pf <= wr_entry.pf;
        sp_q[i].af <= wr_entry.af;
        sp_q[i].paddr_err <= wr_entry.paddr_err;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup result: a matching way first, else the superpage array
  // ---------------------------------------------------------------------------
  always_comb begin
    lk_entry = '0;
    lk_entry.tag.valid = 1'b1;
    lk_entry.tag.vpn = lk_vpn_q;
    lk_entry.a = 1'b1;
    if (way_hit_any) begin
      lk_entry.tag.size = PAGE_4K;
      lk_entry.tag.asid = hit_data.asid;
      lk_entry.tag.g = hit_data.g;
      lk_entry.ppn = hit_data.ppn;
      lk_entry.perm = hit_data.perm;
      lk_entry.d = hit_data.d;
    end else begin
      lk_entry = sp_sel;
    end
  end

  assign lk_hit = way_hit_any || (|sp_hit_vec);
  assign lk_hit_ram = way_hit_any;
  assign lk_hit_way = L2_WAY_BITS'(way_hit_idx);
  assign lk_victim_way = way_invalid_any ? L2_WAY_BITS'(way_invalid_idx) :
      L2_WAY_BITS'(victim_ctr_q);

endmodule
