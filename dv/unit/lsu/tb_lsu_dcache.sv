// tb_lsu_dcache: D-cache stand-in of the LSU bench, behind wh_dcache_ld_if, wh_dcache_st_if
// and wh_dcache_head_if.
//
// Load port: a request in S+3 is answered in S+4 with a random hit (the doubleword of its
// physical page read from the memory in S+3), miss (an MSHR is taken, or merged by line;
// refill_valid 4 to 25 cycles later), bank-conflict replay, no-free-MSHR replay (also when
// every MSHR is busy), or no response; the bus-error page answers resp_err. s4_kill drops
// the access (a miss then allocates nothing); s4_paddr is checked against the page map.
// Store port: random req_ready; each store taken writes the memory when its done pulses,
// in order, 1 to 5 cycles later. Head port: random req_ready, one access at a time, the
// response 1 to 12 cycles later: uncached load/store, LR, SC, AMOs on the memory; accesses
// to the bus-error pages answer resp_err and change nothing. Data on all three ports is in
// the byte lanes of the addressed doubleword. Fixed seed.
module tb_lsu_dcache #(
  parameter int unsigned SEED = 1,
  parameter int unsigned NMSHR = 2
) (
  input logic clk,
  input logic rst_n,
  wh_dcache_ld_if.dcache ld,
  wh_dcache_st_if.dcache st,
  wh_dcache_head_if.dcache hd
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_lsu_pkg::*;

  tb_lsu_mem mem;
  int unsigned rng;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  // ---------------------------------------------------------------------------
  // Load port
  // ---------------------------------------------------------------------------
  typedef enum int {
    R_NONE,
    R_HIT,
    R_MISS,
    R_BANK,
    R_FULL,
    R_ERR,
    R_SILENT
  } resp_kind_e;

  bit mshr_busy[NMSHR];
  longint unsigned mshr_line[NMSHR];
  int mshr_timer[NMSHR];
  bit mshr_new[NMSHR];
  resp_kind_e plan;
  int plan_mshr;
  longint unsigned plan_pa;

  // Store port
  typedef struct {
    longint unsigned pa;
    longint unsigned data;
    byte unsigned mask;
    int delay;
  } st_item_t;
  st_item_t st_q[$];

  // Head port
  bit hd_busy;
  int hd_timer;
  mem_op_e hd_op;
  mem_size_e hd_size;
  longint unsigned hd_pa;
  longint unsigned hd_wdata;

  initial begin : p_dcache
    xlate_t x;
    int r;
    int m;
    longint unsigned old_dw;
    longint unsigned oldv;
    longint unsigned newv;
    rng = SEED * 32'h85EB_CA6B + 32'h0C0F_FEE1;
    mem = new();
    plan = R_NONE;
    hd_busy = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        // Stores already taken reach the memory; everything in flight is dropped
        foreach (st_q[i]) mem.write_dw(st_q[i].pa, st_q[i].data, st_q[i].mask);
        st_q.delete();
        for (int i = 0; i < int'(NMSHR); i++) mshr_busy[i] = 0;
        plan = R_NONE;
        hd_busy = 0;
        ld.resp_valid <= 1'b0;
        ld.resp_hit <= 1'b0;
        ld.resp_miss <= 1'b0;
        ld.resp_replay <= 1'b0;
        ld.resp_err <= 1'b0;
        ld.refill_valid <= 1'b0;
        st.req_ready <= 1'b0;
        st.done <= 1'b0;
        hd.req_ready <= 1'b0;
        hd.resp_valid <= 1'b0;
      end else begin
        // --- the S+4 cycle that just ended: s4_kill, address check
        if (plan != R_NONE) begin
          if (!ld.s4_kill) begin
            if (longint'(ld.s4_paddr) != plan_pa) begin
              $display("TEST FAILED: tb_lsu_dcache: s4_paddr %h, page map gives %h at %t",
                       ld.s4_paddr, plan_pa, $time);
              $fatal(1);
            end
          end else if (plan == R_MISS && mshr_new[plan_mshr]) begin
            mshr_busy[plan_mshr] = 0;
          end
        end
        // --- store port: done in order, memory written with it
        st.done <= 1'b0;
        if (st.req_valid && st.req_ready) begin
          st_q.push_back('{pa: longint'(st.req_paddr), data: st.req_data, mask: st.req_mask,
                         delay: 1 + int'(rnd() % 5)});
        end
        foreach (st_q[i]) if (st_q[i].delay > 0) st_q[i].delay--;
        if (st_q.size() > 0 && st_q[0].delay == 0) begin
          mem.write_dw(st_q[0].pa, st_q[0].data, st_q[0].mask);
          st_q.pop_front();
          st.done <= 1'b1;
        end
        st.req_ready <= (rnd() % 100 < 75);
        // --- refills
        ld.refill_valid <= 1'b0;
        for (int i = 0; i < int'(NMSHR); i++) begin
          if (mshr_busy[i] && mshr_timer[i] > 0) mshr_timer[i]--;
        end
        begin
          bit sent;
          sent = 0;
          for (int i = 0; i < int'(NMSHR); i++) begin
            if (!sent && mshr_busy[i] && mshr_timer[i] == 0) begin
              ld.refill_valid <= 1'b1;
              ld.refill_mshr <= mshr_idx_t'(i);
              mshr_busy[i] = 0;
              sent = 1;
            end
          end
          if (!sent && rnd() % 300 == 0) begin
            ld.refill_valid <= 1'b1;
            ld.refill_mshr <= mshr_idx_t'(rnd() % NMSHR);
          end
        end
        // --- load port: plan the S+4 answer of this cycle's S+3 request
        plan = R_NONE;
        ld.resp_valid <= 1'b0;
        ld.resp_hit <= 1'b0;
        ld.resp_miss <= 1'b0;
        ld.resp_replay <= 1'b0;
        ld.resp_err <= 1'b0;
        if (ld.req_valid) begin
          x = translate(ld.req_vaddr);
          plan_pa = x.pa;
          r = int'(rnd() % 100);
          if (r < 1) plan = R_SILENT;
          else if (r < 6) plan = R_BANK;
          else if (is_err_pa(x.pa)) plan = R_ERR;
          else if (r < 8) plan = R_FULL;
          else if (r < 18) plan = R_MISS;
          else plan = R_HIT;
          if (plan == R_MISS) begin
            m = -1;
            for (int i = 0; i < int'(NMSHR); i++) begin
              mshr_new[i] = 0;
              if (mshr_busy[i] && mshr_line[i] == (x.pa >> 6)) m = i;
            end
            if (m < 0) begin
              for (int i = 0; i < int'(NMSHR); i++) begin
                if (m < 0 && !mshr_busy[i]) m = i;
              end
              if (m >= 0) begin
                mshr_busy[m] = 1;
                mshr_new[m] = 1;
                mshr_line[m] = x.pa >> 6;
                mshr_timer[m] = 4 + int'(rnd() % 22);
              end
            end
            if (m < 0) plan = R_FULL;
            else plan_mshr = m;
          end
          ld.resp_valid <= (plan != R_SILENT);
          ld.resp_data <= mem.read_dw(x.pa);
          ld.resp_mshr <= mshr_idx_t'(plan_mshr);
          ld.resp_cause <= (plan == R_BANK) ? REPLAY_BANK_CONFLICT : REPLAY_DCACHE_MISS;
          case (plan)
            R_HIT:  ld.resp_hit <= 1'b1;
            R_MISS: ld.resp_miss <= 1'b1;
            R_BANK: ld.resp_replay <= 1'b1;
            R_FULL: ld.resp_replay <= 1'b1;
            R_ERR:  ld.resp_err <= 1'b1;
            default: ;
          endcase
        end
        // --- head port
        hd.resp_valid <= 1'b0;
        if (hd.req_valid && hd.req_ready) begin
          if (hd_busy) begin
            $display("TEST FAILED: tb_lsu_dcache: head request while one is outstanding at %t",
                     $time);
            $fatal(1);
          end
          hd_busy = 1;
          hd_timer = 1 + int'(rnd() % 12);
          hd_op = hd.req_op;
          hd_size = hd.req_size;
          hd_pa = longint'(hd.req_paddr);
          hd_wdata = hd.req_wdata;
          if (hd.req_io != (hd.req_paddr < 40'h00_8000_0000)) begin
            $display("TEST FAILED: tb_lsu_dcache: req_io %0d for %h at %t", hd.req_io,
                     hd.req_paddr, $time);
            $fatal(1);
          end
        end else if (hd_busy) begin
          hd_timer--;
          if (hd_timer == 0) begin
            hd_busy = 0;
            hd.resp_valid <= 1'b1;
            hd.resp_err <= is_err_pa(hd_pa);
            old_dw = mem.read_dw(hd_pa);
            // An SC answers 0: this model keeps every line (no eviction notice)
            hd.resp_rdata <= (hd_op == MEM_SC) ? 64'd0 : old_dw;
            if (!is_err_pa(hd_pa)) begin
              case (hd_op)
                MEM_STORE, MEM_SC: mem.write_dw(hd_pa, hd_wdata, size_mask(hd_pa, hd_size));
                MEM_LOAD, MEM_LR: ;
                default: begin
                  oldv = extract(old_dw, hd_pa, hd_size, 1'b1);
                  newv = amo_new(hd_op, hd_size, oldv, extract(hd_wdata, hd_pa, hd_size, 1'b1));
                  mem.write_dw(hd_pa, newv << (8 * (hd_pa & 7)), size_mask(hd_pa, hd_size));
                end
              endcase
            end
          end
        end
        hd.req_ready <= (rnd() % 100 < 60);
      end
    end
  end

  // Outstanding work (the bench waits for none before the final memory compare)
  function automatic bit idle();
    return (st_q.size() == 0) && !hd_busy;
  endfunction

  // No line leaves this model's memory image: no eviction notice
  assign hd.evict_valid = 1'b0;
  assign hd.evict_line = '0;

endmodule
