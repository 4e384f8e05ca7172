// wh_pmu_chk: bound checker of wh_pmu (performance monitor).
//
// Checks: rd_hit for every address of the monitor (mcycle, minstret, mhpmcounter3..31,
// their user aliases except time, mcountinhibit, mhpmevent3..31, scountovf) and for no
// other; a write to a counter, an event selector or mcountinhibit is read back in the next
// cycle (masked as the registers chapter says; the OF bit of an event selector is not
// compared, since an overflow in the cycle of the write sets it). Bind:
//   bind wh_pmu wh_pmu_chk u_chk (.clk(clk), .rst_n(rst_n), .rd_addr(csr.rd_addr),
//       .rd_hit(csr.rd_hit), .wr_valid(csr.wr_valid), .wr_addr(csr.wr_addr),
//       .wr_data(csr.wr_data), .rd_data(csr.rd_data));
module wh_pmu_chk
  import wh_isa_pkg::*;
(
  input logic      clk,
  input logic      rst_n,
  input csr_addr_t rd_addr,
  input logic      rd_hit,
  input logic      wr_valid,
  input csr_addr_t wr_addr,
  input xlen_t     wr_data,
  input xlen_t     rd_data
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  function automatic logic is_pmu(csr_addr_t a);
    return a == 12'hB00 || (a >= 12'hB02 && a <= 12'hB1F) || a == 12'hC00 ||
        (a >= 12'hC02 && a <= 12'hC1F) || a == 12'h320 || (a >= 12'h323 && a <= 12'h33F) ||
        a == 12'hDA0;
  endfunction

  function automatic xlen_t readback(csr_addr_t a, xlen_t v);
    if (a == 12'h320) return v & 64'h7FD;
    if (a >= 12'h323 && a <= 12'h32A) return v & 64'h7000_0000_0000_00FF;
    if ((a >= 12'hB0B && a <= 12'hB1F) || (a >= 12'h32B && a <= 12'h33F)) return '0;
    return v;
  endfunction

  // Bits not compared after a write: the overflow flag of an event selector
  function automatic xlen_t readmask(csr_addr_t a);
    if (a >= 12'h323 && a <= 12'h32A) return 64'h8000_0000_0000_0000;
    return '0;
  endfunction

  a_rd_hit :
  assert property (@(posedge clk) disable iff (!chk_en) rd_hit == is_pmu(rd_addr))
  else $error("wh_pmu_chk: rd_hit differs from the monitor's address map");

  a_write_readback :
  assert property (@(posedge clk) disable iff (!chk_en) (wr_valid && is_pmu(
      wr_addr
  ) && wr_addr[11:8] != 4'hC) ##1 (rd_addr == $past(
      wr_addr
  )) |-> (rd_data & ~readmask(
      $past(wr_addr)
  )) == readback(
      $past(wr_addr), $past(wr_data)
  ))
  else $error("wh_pmu_chk: a written value is not read back in the next cycle");

endmodule

// Bound into every instance of wh_pmu (unit and top-level benches).
bind wh_pmu wh_pmu_chk u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .rd_addr (csr.rd_addr),
    .rd_hit  (csr.rd_hit),
    .wr_valid(csr.wr_valid),
    .wr_addr (csr.wr_addr),
    .wr_data (csr.wr_data),
    .rd_data (csr.rd_data)
);
