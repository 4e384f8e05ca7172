// wh_mmu_walker: one Sv39 page-table walker with the hardware A/D update.
//
// Function: started with a miss (VPN, port, access type, non-speculative store, and the
//   ASID, root PPN, effective privilege, SUM and MXR of that miss), it reads the PTEs from
//   level 2 down
//   through the D-cache port, checks each one (V, reserved encodings and bits 63:54, PTE
//   addresses in the memory region and within 40 bits, level-0 pointer, misaligned
//   superpage, leaf PPN width) and ends with a translation or a negative entry (page
//   fault or access fault for the region of the level where it stopped). When the access
//   is permitted and A is clear (or, for a non-speculative store, D is clear) it sets the
//   bits by a compare-and-set in the D-cache: the PTE is written only if it still equals
//   the value checked; if the old value returned differs, or the D-cache answers retry
//   (another bus master wrote it), nothing was written and the walk restarts from the
//   root. An sfence.vma marks a
//   walk under way: it completes its outstanding request, makes no further one and
//   installs nothing.
// Latency: one PTE request per level; the result is held in DONE until done_ack.
// Handshakes: req_valid/req_taken on the PTE port (payload registered, held until
//   taken); at most one request outstanding; resp_valid is this walker's response.
module wh_mmu_walker (
  // Clock and synchronous reset
  input  logic                        clk,
  input  logic                        rst_n,
  // Start (from the M1 stage); fields are sampled with start
  input  logic                        start,
  input  wh_mmu_pkg::vpn_t            start_vpn,
  input  wh_mmu_pkg::mmu_port_e       start_port,
  input  wh_core_pkg::tlb_access_e    start_access,
  input  logic                        start_nonspec,
  input  wh_core_pkg::asid_t          start_asid,
  input  logic [43:0]                 start_root_ppn,
  input  wh_isa_pkg::priv_e           start_priv,
  input  logic                        start_sum,
  input  logic                        start_mxr,
  input  wh_mmu_pkg::l2_way_t         start_l2_way,
  // sfence.vma: mark a walk under way
  input  logic                        sfence_valid,
  // PTE port (request)
  output logic                        req_valid,
  output wh_core_pkg::paddr_t         req_paddr,
  output logic                        req_cas,
  output wh_isa_pkg::xlen_t           req_cmp_data,
  output wh_isa_pkg::xlen_t           req_new_data,
  input  logic                        req_taken,
  // PTE port (this walker's response)
  input  logic                        resp_valid,
  input  wh_isa_pkg::xlen_t           resp_data,
  input  logic                        resp_err,
  input  logic                        resp_retry,   // the exclusive write was lost
  // Result
  output logic                        done,
  input  logic                        done_ack,
  output wh_mmu_pkg::tlb_entry_t      result,
  output logic                        install,
  output wh_mmu_pkg::l2_way_t         l2_way,
  // State of the walk (merging, allocation)
  output logic                        busy,
  output logic                        stale,
  output wh_mmu_pkg::vpn_t            walk_vpn,
  output wh_mmu_pkg::mmu_port_e       walk_port,
  output logic                        walk_sets_d,
  output wh_core_pkg::asid_t          walk_asid
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_mmu_pkg::*;

  typedef enum logic [2:0] {
    W_IDLE,
    W_PTE_REQ,
    W_PTE_WAIT,
    W_AD_REQ,
    W_AD_WAIT,
    W_DONE
  } walk_state_e;

  // PTE bit positions
  localparam int unsigned PTE_V_BIT = 0;
  localparam int unsigned PTE_R_BIT = 1;
  localparam int unsigned PTE_W_BIT = 2;
  localparam int unsigned PTE_X_BIT = 3;
  localparam int unsigned PTE_U_BIT = 4;
  localparam int unsigned PTE_G_BIT = 5;
  localparam int unsigned PTE_A_BIT = 6;
  localparam int unsigned PTE_D_BIT = 7;
  localparam int unsigned PTE_PPN_LSB = 10;
  localparam int unsigned PTE_PPN_MSB = 53;
  localparam int unsigned PTE_HIGH_LSB = 54;  // N, PBMT and reserved: must be zero

  walk_state_e state_q;
  walk_state_e state_d;
  logic stale_q;
  logic [1:0] level_q;
  paddr_t pte_addr_q;
  xlen_t pte_q;
  tlb_entry_t result_q;
  // Captured at start
  vpn_t vpn_q;
  mmu_port_e port_q;
  tlb_access_e access_q;
  logic sets_d_q;         // a non-speculative store walk: D is set
  asid_t asid_q;
  ppn_t root_ppn_q;
  priv_e priv_q;
  logic sum_q;
  logic mxr_q;
  l2_way_t l2_way_q;

  // ---------------------------------------------------------------------------
  // PTE addresses: {ppn, vpn[level], 3'b000}; valid only in the memory region
  // ---------------------------------------------------------------------------
  function automatic logic [8:0] vpn_field(vpn_t vpn, logic [1:0] level);
    case (level)
      2'd2:    return vpn[26:18];
      2'd1:    return vpn[17:9];
      default: return vpn[8:0];
    endcase
  endfunction

  function automatic paddr_t pte_address(ppn_t ppn, vpn_t vpn, logic [1:0] level);
    return {ppn, vpn_field(vpn, level), 3'b000};
  endfunction

  function automatic logic pte_address_bad(logic [43:0] ppn, vpn_t vpn, logic [1:0] level);
    return (ppn[43:PPN_BITS] != '0) || in_io_region(pte_address(ppn[PPN_BITS-1:0], vpn, level));
  endfunction

  // Negative entry for the region of `level`
  function automatic tlb_entry_t fault_entry(vpn_t vpn, asid_t asid, logic [1:0] level,
                                             logic is_access_fault);
    tlb_entry_t e;
    e = '0;
    e.tag.valid = 1'b1;
    e.tag.vpn = vpn;
    e.tag.size = page_size_e'(level);
    e.tag.asid = asid;
    e.pf = !is_access_fault;
    e.af = is_access_fault;
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode of the PTE in the response
  // ---------------------------------------------------------------------------
  logic pte_v;
  logic pte_r;
  logic pte_w;
  logic pte_x;
  logic pte_a;
  logic pte_d;
  logic [43:0] pte_ppn;
  logic pte_bad;
  logic pte_leaf;
  logic leaf_misaligned;
  logic next_bad;
  tlb_entry_t leaf_entry;
  logic leaf_permitted;
  logic leaf_needs_ad;
  xlen_t ad_mask;

  assign pte_v = resp_data[PTE_V_BIT];
  assign pte_r = resp_data[PTE_R_BIT];
  assign pte_w = resp_data[PTE_W_BIT];
  assign pte_x = resp_data[PTE_X_BIT];
  assign pte_a = resp_data[PTE_A_BIT];
  assign pte_d = resp_data[PTE_D_BIT];
  assign pte_ppn = resp_data[PTE_PPN_MSB:PTE_PPN_LSB];
  assign pte_bad = !pte_v || (!pte_r && pte_w) || (resp_data[63:PTE_HIGH_LSB] != '0);
  // The compare-and-set wrote the new value: the PTE was unchanged and no other master
  // defeated the exclusive write
  logic ad_written;

  assign ad_written = (resp_data == pte_q) && !resp_retry;
  assign pte_leaf = pte_r || pte_x;
  assign leaf_misaligned = (level_q == 2'd2 && pte_ppn[17:0] != '0) ||
      (level_q == 2'd1 && pte_ppn[8:0] != '0);
  assign next_bad = pte_address_bad(pte_ppn, vpn_q, level_q - 2'd1);

  always_comb begin
    leaf_entry = '0;
    leaf_entry.tag.valid = 1'b1;
    leaf_entry.tag.vpn = vpn_q;
    leaf_entry.tag.size = page_size_e'(level_q);
    leaf_entry.tag.asid = asid_q;
    leaf_entry.tag.g = resp_data[PTE_G_BIT];
    leaf_entry.ppn = pte_ppn[PPN_BITS-1:0];
    leaf_entry.perm = '{r: pte_r, w: pte_w, x: pte_x, u: resp_data[PTE_U_BIT]};
    leaf_entry.a = pte_a;
    leaf_entry.d = pte_d;
    leaf_entry.paddr_err = pte_ppn[43:PPN_BITS] != '0;
  end

  assign leaf_permitted = perm_ok(leaf_entry.perm, access_q, priv_q, sum_q, mxr_q);
  assign leaf_needs_ad = !pte_a || (sets_d_q && !pte_d);

  always_comb begin
    ad_mask = '0;
    ad_mask[PTE_A_BIT] = 1'b1;
    ad_mask[PTE_D_BIT] = sets_d_q;
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      W_IDLE: begin
        if (start) begin
          state_d = pte_address_bad(start_root_ppn, start_vpn, 2'd2) ? W_DONE : W_PTE_REQ;
        end
      end
      W_PTE_REQ: begin
        if (req_taken) state_d = W_PTE_WAIT;
      end
      W_PTE_WAIT: begin
        if (resp_valid) begin
          if (stale_q || sfence_valid || resp_err || pte_bad) begin
            state_d = W_DONE;
          end else if (!pte_leaf) begin
            state_d = (level_q == 2'd0 || next_bad) ? W_DONE : W_PTE_REQ;
          end else if (!leaf_misaligned && leaf_permitted && leaf_needs_ad) begin
            state_d = W_AD_REQ;
          end else begin
            state_d = W_DONE;
          end
        end
      end
      W_AD_REQ: begin
        if (req_taken) state_d = W_AD_WAIT;
      end
      W_AD_WAIT: begin
        if (resp_valid) begin
          if (resp_err || stale_q || sfence_valid || ad_written) begin
            state_d = W_DONE;
          end else begin
            state_d = W_PTE_REQ;
          end
        end
      end
      W_DONE: begin
        if (done_ack) state_d = W_IDLE;
      end
      default: state_d = W_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= W_IDLE;
      stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == W_IDLE) begin
        stale_q <= 1'b0;
      end else if (sfence_valid) begin
        stale_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk registers: captured at start, updated per level
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state_q == W_IDLE && start) begin
      vpn_q <= start_vpn;
      port_q <= start_port;
      access_q <= start_access;
      sets_d_q <= (start_access == TLB_STORE) && start_nonspec;
      asid_q <= start_asid;
      root_ppn_q <= start_root_ppn[PPN_BITS-1:0];
      priv_q <= start_priv;
      sum_q <= start_sum;
      mxr_q <= start_mxr;
      l2_way_q <= start_l2_way;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == W_IDLE && start) begin
      level_q <= 2'd2;
      pte_addr_q <= pte_address(start_root_ppn[PPN_BITS-1:0], start_vpn, 2'd2);
      result_q <= fault_entry(start_vpn, start_asid, 2'd2, 1'b1);
    end else if (state_q == W_PTE_WAIT && resp_valid) begin
      if (resp_err) begin
        result_q <= fault_entry(vpn_q, asid_q, level_q, 1'b1);
      end else if (pte_bad || (!pte_leaf && level_q == 2'd0) || (pte_leaf && leaf_misaligned)) begin
        result_q <= fault_entry(vpn_q, asid_q, level_q, 1'b0);
      end else if (!pte_leaf) begin
        result_q <= fault_entry(vpn_q, asid_q, level_q, 1'b1);
        level_q <= level_q - 2'd1;
        pte_addr_q <= pte_address(pte_ppn[PPN_BITS-1:0], vpn_q, level_q - 2'd1);
      end else begin
        result_q <= leaf_entry;
        pte_q <= resp_data;
      end
    end else if (state_q == W_AD_WAIT && resp_valid) begin
      if (resp_err) begin
        result_q <= fault_entry(vpn_q, asid_q, level_q, 1'b1);
      end else if (ad_written) begin
        result_q.a <= 1'b1;
        result_q.d <= result_q.d || sets_d_q;
      end else begin
        level_q <= 2'd2;
        pte_addr_q <= pte_address(root_ppn_q, vpn_q, 2'd2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign req_valid = (state_q == W_PTE_REQ) || (state_q == W_AD_REQ);
  assign req_paddr = pte_addr_q;
  assign req_cas = (state_q == W_AD_REQ);
  assign req_cmp_data = pte_q;
  assign req_new_data = pte_q | ad_mask;

  assign done = (state_q == W_DONE);
  assign result = result_q;
  assign install = !stale_q;
  assign l2_way = l2_way_q;

  assign busy = (state_q != W_IDLE);
  assign stale = stale_q;
  assign walk_vpn = vpn_q;
  assign walk_port = port_q;
  assign walk_sets_d = sets_d_q;
  assign walk_asid = asid_q;

endmodule
