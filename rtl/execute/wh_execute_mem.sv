// wh_execute_mem: ports P4 (load) and P5 (store, AMO) to the LSU, and the load write ports.
//
// Function: P4 RF reads the base register with the bypass; in EX (the load's AGU cycle, S+2)
//   the base value, the instruction, its residual speculative set and its slot go to the LSU
//   (ld_*). P5 RF reads base and data (the data from the FP file, with the FP bypass, for an
//   FP store: prs2_fp); in EX they go to the LSU as a store (st_*), or, in a cycle in which
//   lane 1 sends a store tail, the tail's computed address and data go instead
//   (st_addr_computed). ld_wb from the LSU is registered into R_LOAD (integer load write
//   port) or, with ld_wb.fp, into R_FLOAD (FP load write port) and written into its register
//   file from there. Kill and flush remove an instruction in RF and EX; a load replay
//   squashes it in RF or EX (nothing is sent to the LSU).
// Latency: granted in S: RF S+1, ld_valid / st_valid in S+2; ld_wb in x -> R_LOAD or
//   R_FLOAD in x+1.
// Handshakes: none (the LSU takes every request; the scheduler keeps P5 idle when a store tail
//   needs the store pipeline).
module wh_execute_mem #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Issue (RF stage): P4 and P5
  input logic ld_iss_valid,
  input wh_core_pkg::exe_uop_t ld_iss_uop,
  input wh_core_pkg::ld_spec_t ld_iss_spec,
  input logic [$clog2(wh_core_pkg::LD_SPEC_SLOTS)-1:0] ld_iss_slot,
  input logic st_iss_valid,
  input wh_core_pkg::exe_uop_t st_iss_uop,
  input wh_core_pkg::ld_spec_t st_iss_spec,
  // Kill, flush, mask bits cleared and load slots resolved or replayed in this cycle
  input wh_execute_pkg::exe_kill_t kill,
  input wh_core_pkg::br_mask_t cleared,
  input wh_core_pkg::ld_spec_t resolved,
  input wh_core_pkg::ld_spec_t replayed,
  // Register-file read ports: P4 base, P5 base and data
  output wh_core_pkg::preg_t ld_rf_addr,
  input wh_isa_pkg::xlen_t ld_rf_data,
  output wh_core_pkg::preg_t [1:0] st_rf_addr,
  input wh_isa_pkg::xlen_t [1:0] st_rf_data,
  // FP register-file read port: P5 data of an FP store
  output wh_core_pkg::preg_t st_frf_addr,
  input wh_isa_pkg::xlen_t st_frf_data,
  // Bypass networks of both files
  input wh_execute_pkg::wb_bus_t wb,
  input wh_execute_pkg::wb_bus_t wb_next,
  input wh_execute_pkg::fp_wb_bus_t fwb,
  input wh_execute_pkg::fp_wb_bus_t fwb_next,
  // Lane 1's store tail (EX)
  input wh_execute_pkg::st_req_t st_tail,
  // To the LSU (EX)
  output logic ld_valid_o,
  output wh_core_pkg::exe_uop_t ld_uop_o,
  output wh_isa_pkg::xlen_t ld_base_o,
  output logic [$clog2(wh_core_pkg::LD_SPEC_SLOTS)-1:0] ld_slot_o,
  output logic st_valid_o,
  output wh_core_pkg::exe_uop_t st_uop_o,
  output wh_isa_pkg::xlen_t st_base_o,
  output logic st_addr_computed_o,
  output logic st_data_valid_o,
  output wh_isa_pkg::xlen_t st_data_o,
  // Load result from the LSU and the load write ports of both files
  input wh_core_pkg::reg_write_t ld_wb_i,
  output wh_core_pkg::reg_write_t wb_next_o,
  output wh_core_pkg::reg_write_t wb_o,
  output wh_core_pkg::reg_write_t wr_o,
  output wh_core_pkg::reg_write_t fwb_next_o,
  output wh_core_pkg::reg_write_t fwb_o,
  output wh_core_pkg::reg_write_t fwr_o,
  // Status for the checker
  output logic st_port_valid_o,
  output logic [1:0] ex_valid_o,
  output wh_execute_pkg::wp_sel_t [2:0] ex_sel_o,
  output wh_execute_pkg::fwp_sel_t st_ex_fsel_o,
  // Performance: [0] the P4 EX instruction, [1] the P5 EX instruction, squashed by a replay
  output logic [1:0] replay_drop_o
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_execute_mem: unsupported configuration record");
  end

  // ---------------------------------------------------------------------------
  // P4: RF and EX
  // ---------------------------------------------------------------------------
  logic ld_ex_valid_q;
  exe_uop_t ld_ex_uop_q;
  ld_spec_t ld_ex_spec_q;
  opnd_t ld_ex_base_q;
  logic [$clog2(LD_SPEC_SLOTS)-1:0] ld_ex_slot_q;
  logic ld_rf_drop;
  opnd_t ld_rf_base;

  // The read address apart from p_ld_rf, which takes the register file's data for it (a
  // simulator orders whole blocks, so one block doing both is a loop through the file)
  assign ld_rf_addr = ld_iss_uop.prs1;

  always_comb begin : p_ld_rf
    ld_rf_drop = is_killed(ld_iss_uop.br_mask, kill) || is_squashed(ld_iss_spec, replayed);
    ld_rf_base = opnd_read(ld_iss_uop.prs1_valid, ld_iss_uop.prs1, ld_rf_data, wb, wb_next);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ld_ex_valid_q <= 1'b0;
    end else begin
      ld_ex_valid_q <= ld_iss_valid && !ld_rf_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (ld_iss_valid) begin
      ld_ex_uop_q <= ld_iss_uop;
      ld_ex_uop_q.br_mask <= ld_iss_uop.br_mask & ~cleared;
      ld_ex_spec_q <= ld_iss_spec & ~resolved;
      ld_ex_base_q <= ld_rf_base;
      ld_ex_slot_q <= ld_iss_slot;
    end
  end

  logic ld_ex_squash;

  always_comb begin : p_ld_ex
    ld_ex_squash = ld_ex_valid_q && is_squashed(ld_ex_spec_q, replayed);
    ld_valid_o = ld_ex_valid_q && !is_killed(ld_ex_uop_q.br_mask, kill) && !ld_ex_squash;
    ld_uop_o = ld_ex_uop_q;
    ld_base_o = opnd_value(ld_ex_base_q, wb);
    ld_slot_o = ld_ex_slot_q;
  end

  // ---------------------------------------------------------------------------
  // P5: RF and EX; lane 1's store tail takes the store issue in its EX cycle
  // ---------------------------------------------------------------------------
  logic st_ex_valid_q;
  exe_uop_t st_ex_uop_q;
  ld_spec_t st_ex_spec_q;
  opnd_t st_ex_base_q;
  xopnd_t st_ex_data_q;
  logic st_rf_drop;
  opnd_t st_rf_base;
  xopnd_t st_rf_data_opnd;
  logic st_port_live;
  logic st_ex_squash;

  // The read addresses have their own block, as for the load port
  always_comb begin : p_st_rf_addr
    st_rf_addr[0] = st_iss_uop.prs1;
    st_rf_addr[1] = st_iss_uop.prs2;
    st_frf_addr = st_iss_uop.prs2;
  end

  always_comb begin : p_st_rf
    st_rf_drop = is_killed(st_iss_uop.br_mask, kill) || is_squashed(st_iss_spec, replayed);
    st_rf_base = opnd_read(st_iss_uop.prs1_valid, st_iss_uop.prs1, st_rf_data[0], wb, wb_next);
    if (st_iss_uop.prs2_fp) begin
      st_rf_data_opnd =
          fopnd_read(st_iss_uop.prs2_valid, st_iss_uop.prs2, st_frf_data, fwb, fwb_next);
    end else begin
      st_rf_data_opnd =
          xopnd_int(opnd_read(st_iss_uop.prs2_valid, st_iss_uop.prs2, st_rf_data[1], wb, wb_next));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_ex_valid_q <= 1'b0;
    end else begin
      st_ex_valid_q <= st_iss_valid && !st_rf_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (st_iss_valid) begin
      st_ex_uop_q <= st_iss_uop;
      st_ex_uop_q.br_mask <= st_iss_uop.br_mask & ~cleared;
      st_ex_spec_q <= st_iss_spec & ~resolved;
      st_ex_base_q <= st_rf_base;
      st_ex_data_q <= st_rf_data_opnd;
    end
  end

  always_comb begin : p_st_ex
    st_ex_squash = st_ex_valid_q && is_squashed(st_ex_spec_q, replayed);
    st_port_live = st_ex_valid_q && !is_killed(st_ex_uop_q.br_mask, kill) && !st_ex_squash;
    if (st_tail.valid) begin
      st_valid_o = 1'b1;
      st_uop_o = st_tail.uop;
      st_base_o = st_tail.base;
      st_addr_computed_o = 1'b1;
      st_data_o = st_tail.data;
    end else begin
      st_valid_o = st_port_live;
      st_uop_o = st_ex_uop_q;
      st_base_o = opnd_value(st_ex_base_q, wb);
      st_addr_computed_o = 1'b0;
      st_data_o = xopnd_value(st_ex_data_q, wb, fwb);
    end
    st_data_valid_o = st_valid_o;
  end

  // ---------------------------------------------------------------------------
  // Load write ports: R_LOAD and R_FLOAD share the destination and data registers (one load
  // result a cycle)
  // ---------------------------------------------------------------------------
  logic wb_valid_q;
  logic fwb_valid_q;
  preg_t wb_pdst_q;
  xlen_t wb_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      fwb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= ld_wb_i.valid && !ld_wb_i.fp;
      fwb_valid_q <= ld_wb_i.valid && ld_wb_i.fp;
    end
  end

  always_ff @(posedge clk) begin
    if (ld_wb_i.valid) begin
      wb_pdst_q <= ld_wb_i.pdst;
      wb_data_q <= ld_wb_i.data;
    end
  end

  always_comb begin : p_wb_out
    wb_next_o = ld_wb_i;
    wb_next_o.valid = ld_wb_i.valid && !ld_wb_i.fp;
    wb_o.valid = wb_valid_q;
    wb_o.fp = 1'b0;
    wb_o.pdst = wb_pdst_q;
    wb_o.data = wb_data_q;
    wr_o = wb_o;
    fwb_next_o = ld_wb_i;
    fwb_next_o.valid = ld_wb_i.valid && ld_wb_i.fp;
    fwb_o.valid = fwb_valid_q;
    fwb_o.fp = 1'b1;
    fwb_o.pdst = wb_pdst_q;
    fwb_o.data = wb_data_q;
    fwr_o = fwb_o;
  end

  assign st_port_valid_o = st_port_live;
  assign ex_valid_o = {st_ex_valid_q, ld_ex_valid_q};
  assign replay_drop_o = {st_ex_squash, ld_ex_squash};
  assign ex_sel_o[0] = ld_ex_base_q.sel;
  assign ex_sel_o[1] = st_ex_base_q.sel;
  assign ex_sel_o[2] = st_ex_data_q.sel;
  assign st_ex_fsel_o = st_ex_data_q.fsel;

endmodule
