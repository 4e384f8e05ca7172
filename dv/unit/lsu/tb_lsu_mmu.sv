// tb_lsu_mmu: DTLB stand-in of the LSU bench (wh_tlb_if.mmu).
//
// Answers every request in the next cycle with the bench's page map (tb_lsu_pkg::translate):
// physical address, I/O mark, page fault on the faulting page. A random share of requests
// misses (resp_miss) and starts a walk that raises walk_done 3 to 15 cycles later; walk_done
// also pulses at random. A random share of the store requests without req_nonspec gets a
// dirty wait (as for a page with D clear), which the LSU retries at the ROB head. Rarely a
// request gets no answer (resp_valid = 0), a case the LSU handles by translating again.
// Fixed seed.
module tb_lsu_mmu #(
  parameter int unsigned SEED = 1
) (
  input logic clk,
  input logic rst_n,
  wh_tlb_if.mmu dtlb
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_lsu_pkg::*;

  int unsigned rng;
  int walk_timer[4];
  int unsigned n_dirty_wait;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  initial begin : p_mmu
    xlate_t x;
    bit any_done;
    rng = SEED * 32'h9E37_79B9 + 32'h1234_5677;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        dtlb.resp_valid <= 1'b0;
        dtlb.resp_miss <= 1'b0;
        dtlb.resp_exc_valid <= 1'b0;
        dtlb.walk_done <= 1'b0;
        dtlb.resp_dirty_wait <= 1'b0;
        for (int i = 0; i < 4; i++) walk_timer[i] = 0;
      end else begin
        any_done = 0;
        for (int i = 0; i < 4; i++) begin
          if (walk_timer[i] > 0) begin
            walk_timer[i]--;
            if (walk_timer[i] == 0) any_done = 1;
          end
        end
        if (rnd() % 200 == 0) any_done = 1;
        dtlb.walk_done <= any_done;
        dtlb.resp_valid <= dtlb.req_valid && (rnd() % 400 != 0);
        dtlb.resp_miss <= 1'b0;
        dtlb.resp_exc_valid <= 1'b0;
        dtlb.resp_dirty_wait <= 1'b0;
        dtlb.resp_exc_code <= EXC_LOAD_PAGE_FAULT;
        dtlb.resp_io <= 1'b0;
        dtlb.resp_paddr <= '0;
        if (dtlb.req_valid) begin
          x = translate(dtlb.req_vaddr);
          dtlb.resp_paddr <= paddr_t'(x.pa);
          dtlb.resp_io <= x.io;
          if (rnd() % 100 < 4) begin
            dtlb.resp_miss <= 1'b1;
            for (int i = 0; i < 4; i++) begin
              if (walk_timer[i] == 0) begin
                walk_timer[i] = 3 + int'(rnd() % 13);
                break;
              end
            end
          end else if (!x.fault && dtlb.req_access == TLB_STORE && !dtlb.req_nonspec &&
                       rnd() % 100 < 6) begin
            dtlb.resp_dirty_wait <= 1'b1;
            n_dirty_wait++;
          end else if (x.fault) begin
            dtlb.resp_exc_valid <= 1'b1;
            dtlb.resp_exc_code <= (dtlb.req_access == TLB_LOAD) ? EXC_LOAD_PAGE_FAULT :
              EXC_STORE_PAGE_FAULT;
          end
        end
      end
    end
  end


endmodule
