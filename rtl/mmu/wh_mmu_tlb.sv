// wh_mmu_tlb: one fully associative L1 TLB (ITLB or DTLB) with its response register.
//
// Function: ENTRIES entries in flops (wh_mmu_pkg::tlb_entry_t: 4 KiB, 2 MiB and 1 GiB
//   pages, ASID and G, negative entries). A lookup compares every entry (VPN at the
//   entry's size, ASID or G), selects the one matching entry and forms the response with
//   wh_mmu_check. A fill first finds the entries that overlap the new one: it rewrites the
//   first and invalidates the others, so at most one entry ever matches an address; with
//   no overlap it takes the first invalid entry, else the first entry whose NRU bit is
//   clear. sfence.vma invalidates by address and/or ASID (G entries only by address).
// Latency: a request in cycle c is answered in c+1 from the response register; the miss
//   record (VPN, access, non-speculative store) is registered with it. A fill or an invalidation in cycle c is
//   seen by lookups from c+1. A fill in the cycle of an sfence.vma is ignored.
// Handshakes: none: every request is answered.
module wh_mmu_tlb #(
  parameter int unsigned ENTRIES = 32
) (
  // Clock and synchronous reset
  input  logic                        clk,
  input  logic                        rst_n,
  // Lookup request (cycle c)
  input  logic                        req_valid,
  input  wh_core_pkg::vaddr_t         req_vaddr,
  input  wh_core_pkg::tlb_access_e    req_access,
  input  logic                        req_nonspec,
  // Translation context of the request
  input  logic                        translated,
  input  wh_isa_pkg::priv_e           priv,
  input  logic                        sum,
  input  logic                        mxr,
  input  wh_core_pkg::asid_t          asid,
  // Response (cycle c+1)
  output logic                        resp_valid,
  output logic                        resp_miss,
  output wh_core_pkg::paddr_t         resp_paddr,
  output logic                        resp_io,
  output logic                        resp_exc_valid,
  output wh_isa_pkg::exc_code_e       resp_exc_code,
  output logic                        resp_dirty_wait,
  // Miss record of the response (cycle c+1)
  output wh_mmu_pkg::vpn_t            miss_vpn,
  output wh_core_pkg::tlb_access_e    miss_access,
  output logic                        miss_nonspec,
  // Fill
  input  logic                        fill_valid,
  input  wh_mmu_pkg::tlb_entry_t      fill_entry,
  // sfence.vma
  input  logic                        sfence_valid,
  input  logic                        sfence_vaddr_valid,
  input  wh_mmu_pkg::vpn_t            sfence_vpn,
  input  logic                        sfence_asid_valid,
  input  wh_core_pkg::asid_t          sfence_asid
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_mmu_pkg::*;

  localparam int unsigned IDX_BITS = $clog2(ENTRIES);
  localparam int unsigned ENTRY_BITS = $bits(tlb_entry_t);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (ENTRIES < 2 || ENTRIES > 64) begin : g_check_entries
    $fatal(1, "wh_mmu_tlb: ENTRIES must be 2 to 64");
  end

  // ---------------------------------------------------------------------------
  // Entries and NRU bits
  // ---------------------------------------------------------------------------
  tlb_entry_t entry_q[ENTRIES];
  logic [ENTRIES-1:0] used_q;

  // ---------------------------------------------------------------------------
  // Lookup: CAM compare and AND-OR select of the (single) matching entry
  // ---------------------------------------------------------------------------
  vpn_t req_vpn;
  logic [ENTRIES-1:0] hit_vec;  // matching entries (at most one; checked)
  logic hit;
  logic [ENTRY_BITS-1:0] sel_bits;
  tlb_entry_t sel_entry;

  assign req_vpn = req_vaddr[SV39_VADDR_BITS-1:PAGE_OFFSET_BITS];

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      hit_vec[i] = entry_hit(entry_q[i].tag, req_vpn, asid);
    end
  end

  always_comb begin
    sel_bits = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      sel_bits = sel_bits | (ENTRY_BITS'(entry_q[i]) & {ENTRY_BITS{hit_vec[i]}});
    end
  end

  assign hit = |hit_vec;
  assign sel_entry = tlb_entry_t'(sel_bits);

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic resp_valid_d;
  logic resp_miss_d;
  paddr_t resp_paddr_d;
  logic resp_io_d;
  logic resp_exc_valid_d;
  exc_code_e resp_exc_code_d;
  logic resp_dirty_wait_d;

  wh_mmu_check u_check (
      .req_valid     (req_valid),
      .vaddr         (req_vaddr),
      .access        (req_access),
      .nonspec       (req_nonspec),
      .translated    (translated),
      .priv          (priv),
      .sum           (sum),
      .mxr           (mxr),
      .hit           (hit),
      .entry         (sel_entry),
      .resp_valid    (resp_valid_d),
      .resp_miss     (resp_miss_d),
      .resp_paddr    (resp_paddr_d),
      .resp_io       (resp_io_d),
      .resp_exc_valid(resp_exc_valid_d),
      .resp_exc_code (resp_exc_code_d),
      .resp_dirty_wait(resp_dirty_wait_d)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid <= 1'b0;
      resp_miss <= 1'b0;
      resp_exc_valid <= 1'b0;
      resp_dirty_wait <= 1'b0;
    end else begin
      resp_valid <= resp_valid_d;
      resp_miss <= resp_miss_d;
      resp_exc_valid <= resp_exc_valid_d;
      resp_dirty_wait <= resp_dirty_wait_d;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      resp_paddr <= resp_paddr_d;
      resp_io <= resp_io_d;
      resp_exc_code <= resp_exc_code_d;
      miss_vpn <= req_vpn;
      miss_access <= req_access;
      miss_nonspec <= req_nonspec;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill: overlap removal and victim choice
  // ---------------------------------------------------------------------------
  logic fill_go;
  logic [ENTRIES-1:0] overlap_vec;
  logic [ENTRIES-1:0] invalid_vec;
  logic [ENTRIES-1:0] unused_vec;
  logic overlap_any;
  logic invalid_any;
  logic unused_any;
  logic [IDX_BITS-1:0] overlap_idx;
  logic [IDX_BITS-1:0] invalid_idx;
  logic [IDX_BITS-1:0] unused_idx;
  logic [IDX_BITS-1:0] victim_idx;
  logic [ENTRIES-1:0] fill_onehot;

  assign fill_go = fill_valid && !sfence_valid;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      overlap_vec[i] = entry_overlap(entry_q[i].tag, fill_entry.tag);
      invalid_vec[i] = !entry_q[i].tag.valid;
      unused_vec[i] = !used_q[i];
    end
  end

  wh_prio_enc #(
      .N(ENTRIES)
  ) u_overlap_enc (
      .in    (overlap_vec),
      .valid (overlap_any),
      .index (overlap_idx),
      .onehot()
  );

  wh_prio_enc #(
      .N(ENTRIES)
  ) u_invalid_enc (
      .in    (invalid_vec),
      .valid (invalid_any),
      .index (invalid_idx),
      .onehot()
  );

  wh_prio_enc #(
      .N(ENTRIES)
  ) u_unused_enc (
      .in    (unused_vec),
      .valid (unused_any),
      .index (unused_idx),
      .onehot()
  );

  always_comb begin
    if (overlap_any) begin
      victim_idx = overlap_idx;
    end else if (invalid_any) begin
      victim_idx = invalid_idx;
    end else if (unused_any) begin
      victim_idx = unused_idx;
    end else begin
      victim_idx = '0;
    end
  end

  always_comb begin
    fill_onehot = '0;
    if (fill_go) fill_onehot[victim_idx] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Entry update: sfence.vma invalidation, fill, overlap invalidation
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] sfence_vec;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      sfence_vec[i] = sfence_valid && sfence_match(entry_q[i].tag, sfence_vaddr_valid, sfence_vpn,
                                                   sfence_asid_valid, sfence_asid);
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_q[i].tag.valid <= 1'b0;
      end else if (fill_onehot[i]) begin
        entry_q[i].tag.valid <= 1'b1;
      end else if (sfence_vec[i] || (fill_go && overlap_vec[i])) begin
        entry_q[i].tag.valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (fill_onehot[i]) begin
        entry_q[i].tag.vpn <= fill_entry.tag.vpn;
        entry_q[i].tag.size <= fill_entry.tag.size;
        entry_q[i].tag.asid <= fill_entry.tag.asid;
        entry_q[i].tag.g <= fill_entry.tag.g;
        entry_q[i].ppn <= fill_entry.ppn;
        entry_q[i].perm <= fill_entry.perm;
        entry_q[i].a <= fill_entry.a;
        entry_q[i].d <= fill_entry.d;
        entry_q[i].pf <= fill_entry.pf;
        entry_q[i].af <= fill_entry.af;
        entry_q[i].paddr_err <= fill_entry.paddr_err;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // NRU bits: set by hits and fills; when all would be set, only the new ones stay
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0] used_set;
  logic [ENTRIES-1:0] used_next;

  assign used_set = ((req_valid && translated) ? hit_vec : '0) | fill_onehot;
  assign used_next = used_q | used_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (&used_next) begin
      used_q <= used_set;
    end else begin
      used_q <= used_next;
    end
  end

endmodule
