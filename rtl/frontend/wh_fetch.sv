// wh_fetch: fetch stages IF0 and IF1 and the fetch block queue (FBQ) to the aligner.
//
// Function: IF0 requests the block of the FTQ entry at the fetch pointer from the I-cache
//   and the MOP pointer table (the entry BP1 writes in this cycle is taken through a
//   bypass); for an entry whose taken CFI straddles into the next block it then requests
//   that continuation block. IF1 pushes a hit or a fault, with the entry's prediction and
//   the MOP pointers, into the FBQ. A miss moves the fetch pointer back to the missed
//   request, kills the request behind it and waits for the cache's retry; a fault stops
//   fetch until the next redirect.
// Latency: IF0 in c, FBQ push in c+1, visible to the aligner in c+2.
// Handshakes: a request is made only when the FBQ has room for it and for the request in
//   IF1 (FBQ_DEPTH credits), so IF1 never waits. A redirect kills IF1, clears the FBQ and
//   reloads the fetch pointer; fence.i also holds IF0 until icache_inval_done.
module wh_fetch #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  // Derived widths, not to be overridden
  localparam int unsigned IDX_BITS = $clog2(CFG.ftq_entries),
  localparam int unsigned PTR_BITS = IDX_BITS + 1
) (
  // Clock and synchronous reset
  input  logic                                  clk,
  input  logic                                  rst_n,
  // L1 instruction cache and MOP pointer table
  wh_icache_if.fetch                            icache_o,
  wh_mpt_if.frontend                            mpt_o,
  // FTQ: tail, BP1 write (bypass) and the entry at the fetch pointer
  input  logic                   [PTR_BITS-1:0] ftq_tail_i,
  input  logic                                  ftq_wr_valid_i,
  input  wh_frontend_pkg::ftq_block_t           ftq_wr_block_i,
  output logic                   [PTR_BITS-1:0] fetch_ptr_o,
  input  wh_core_pkg::vaddr_t                   fetch_pc_i,
  input  wh_frontend_pkg::ftq_pred_t            fetch_pred_i,
  // Redirect and fence.i completion
  input  logic                                  redirect_i,
  input  logic                                  redirect_fence_i,
  input  logic                   [PTR_BITS-1:0] redirect_ptr_i,
  input  logic                                  inval_done_i,
  // Fetch block queue to the aligner
  output logic                                  fbq_valid_o,
  output wh_frontend_pkg::fbq_item_t            fbq_item_o,
  input  logic                                  fbq_ready_i,
  input  logic                                  fbq_flush_i
);

  import wh_core_pkg::*;
  import wh_frontend_pkg::*;

  localparam int unsigned FBQ_COUNT_BITS = $clog2(FBQ_DEPTH + 1);
  localparam int unsigned IDX_PAD = FTQ_IDX_BITS - IDX_BITS;

  // What IF1 holds about its request
  typedef struct packed {
    logic [PTR_BITS-1:0] ptr;      // FTQ pointer of the entry
    logic cont;
    block_base_t base;
    pos_t start_pos;
    logic taken;
    pos_t taken_pos;
    logic taken_len32;
  } if1_info_t;

  // IF0
  logic bypass;
  logic entry_avail;
  vaddr_t entry_pc;
  ftq_pred_t entry_pred;
  logic straddle;
  logic blocked;
  logic credit_ok;
  logic fire;
  if1_info_t if0_info;
  // IF1
  logic if1_valid_q;
  if1_info_t if1_info_q;
  logic kill_if1;
  logic live;
  logic got_miss;
  logic got_exc;
  logic push;
  fbq_item_t push_item;
  logic [FBQ_COUNT_BITS-1:0] fbq_count;
  logic fbq_push_ready;
  // Fetch pointer and wait states
  logic [PTR_BITS-1:0] fptr_q;
  logic [PTR_BITS-1:0] fptr_d;
  logic cont_q;
  logic cont_d;
  block_base_t cont_base_q;
  logic [PTR_BITS-1:0] cont_ptr_q;
  logic wait_retry_q;
  logic wait_inval_q;
  logic exc_stop_q;
  logic kill_next_q;

  function automatic ftq_idx_t to_ftq_idx(logic [IDX_BITS-1:0] idx);
    return ftq_idx_t'({{IDX_PAD{1'b0}}, idx});
  endfunction

  // ---------------------------------------------------------------------------
  // IF0: request of the entry at the fetch pointer, or of a continuation block
  // ---------------------------------------------------------------------------
  assign bypass = ftq_wr_valid_i && fptr_q == ftq_tail_i;
  assign entry_avail = fptr_q != ftq_tail_i || bypass;
  assign entry_pc = bypass ? ftq_wr_block_i.start_pc : fetch_pc_i;
  assign entry_pred = bypass ? ftq_wr_block_i.pred : fetch_pred_i;
  assign straddle = entry_pred.taken && entry_pred.pos == pos_t'(LAST_POS) && entry_pred.len32;

  assign blocked = redirect_i || (wait_retry_q && !icache_o.retry) ||
      (wait_inval_q && !inval_done_i) || exc_stop_q;
  assign credit_ok = fbq_count + {{(FBQ_COUNT_BITS - 1) {1'b0}}, if1_valid_q} <
      FBQ_COUNT_BITS'(FBQ_DEPTH);
  assign icache_o.req_valid = !blocked && credit_ok && (cont_q || entry_avail);
  assign icache_o.req_vaddr = cont_q ? {cont_base_q, BLOCK_OFFSET_BITS'(0)} : entry_pc;
  assign fire = icache_o.req_valid && icache_o.req_ready;

  assign mpt_o.rd_valid = fire && !cont_q;
  assign mpt_o.rd_vaddr = {entry_pc[63:BLOCK_OFFSET_BITS], BLOCK_OFFSET_BITS'(0)};

  always_comb begin : p_if0_info
    if0_info = '0;
    if (cont_q) begin
      if0_info.ptr = cont_ptr_q;
      if0_info.cont = 1'b1;
      if0_info.base = cont_base_q;
    end else begin
      if0_info.ptr = fptr_q;
      if0_info.base = entry_pc[63:BLOCK_OFFSET_BITS];
      if0_info.start_pos = entry_pc[BLOCK_OFFSET_BITS-1:1];
      if0_info.taken = entry_pred.taken;
      if0_info.taken_pos = entry_pred.pos;
      if0_info.taken_len32 = entry_pred.len32;
    end
  end

  // ---------------------------------------------------------------------------
  // IF1: response into the FBQ
  // ---------------------------------------------------------------------------
  assign kill_if1 = redirect_i || kill_next_q;
  assign icache_o.req_kill = if1_valid_q && kill_if1;
  assign live = if1_valid_q && !kill_if1;
  assign got_miss = live && icache_o.resp_miss;
  assign got_exc = live && icache_o.resp_exc_valid;
  // The credits keep room in the FBQ for every response; push_ready only guards it
  assign push = live && (icache_o.resp_valid || icache_o.resp_exc_valid) && fbq_push_ready;

  always_comb begin : p_push_item
    push_item = '0;
    push_item.data = icache_o.resp_data;
    push_item.exc_valid = icache_o.resp_exc_valid;
    push_item.exc_code = icache_o.resp_exc_code;
    push_item.ftq_idx = to_ftq_idx(if1_info_q.ptr[IDX_BITS-1:0]);
    push_item.base = if1_info_q.base;
    push_item.start_pos = if1_info_q.start_pos;
    push_item.cont = if1_info_q.cont;
    push_item.taken = if1_info_q.taken;
    push_item.taken_pos = if1_info_q.taken_pos;
    push_item.taken_len32 = if1_info_q.taken_len32;
    if (!if1_info_q.cont) begin
      push_item.mop = mpt_o.rd_ptr;
    end
  end

  wh_fifo_sync #(
      .WIDTH($bits(fbq_item_t)),
      .DEPTH(FBQ_DEPTH)
  ) u_fbq (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (redirect_i || fbq_flush_i),
      .push_valid(push),
      .push_ready(fbq_push_ready),
      .push_data (push_item),
      .pop_valid (fbq_valid_o),
      .pop_ready (fbq_ready_i),
      .pop_data  (fbq_item_o),
      .count     (fbq_count)
  );

  // ---------------------------------------------------------------------------
  // Fetch pointer: a redirect, else back to a missed request, else past the request
  // ---------------------------------------------------------------------------
  always_comb begin : p_fptr
    fptr_d = fptr_q;
    cont_d = cont_q;
    if (redirect_i) begin
      fptr_d = redirect_ptr_i;
      cont_d = 1'b0;
    end else if (got_miss) begin
      fptr_d = if1_info_q.cont ? if1_info_q.ptr + 1'b1 : if1_info_q.ptr;
      cont_d = if1_info_q.cont;
    end else if (fire) begin
      fptr_d = cont_q ? fptr_q : fptr_q + 1'b1;
      cont_d = !cont_q && straddle;
    end
  end

  assign fetch_ptr_o = fptr_q;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fptr_q <= '0;
      cont_q <= 1'b0;
      if1_valid_q <= 1'b0;
      wait_retry_q <= 1'b0;
      wait_inval_q <= 1'b0;
      exc_stop_q <= 1'b0;
      kill_next_q <= 1'b0;
    end else begin
      fptr_q <= fptr_d;
      cont_q <= cont_d;
      if1_valid_q <= fire;
      if (redirect_i) begin
        wait_retry_q <= 1'b0;
      end else if (got_miss) begin
        wait_retry_q <= 1'b1;
      end else if (icache_o.retry) begin
        wait_retry_q <= 1'b0;
      end
      if (redirect_i && redirect_fence_i) begin
        wait_inval_q <= 1'b1;
      end else if (inval_done_i) begin
        wait_inval_q <= 1'b0;
      end
      if (redirect_i) begin
        exc_stop_q <= 1'b0;
      end else if (got_exc) begin
        exc_stop_q <= 1'b1;
      end
      kill_next_q <= (got_miss || got_exc) && fire && !redirect_i;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      if1_info_q <= if0_info;
    end
    if (!redirect_i && got_miss && if1_info_q.cont) begin
      cont_base_q <= if1_info_q.base;
      cont_ptr_q  <= if1_info_q.ptr;
    end else if (fire && !cont_q && straddle) begin
      cont_base_q <= entry_pc[63:BLOCK_OFFSET_BITS] + 1'b1;
      cont_ptr_q  <= fptr_q;
    end
  end

endmodule
