// wh_execute_pkg: constants, records and helper functions of the execute unit (rtl/execute).
//
// Port numbering of the integer and the FP register files, the multiplier latency that the
// scheduler is built with, the operand records of the bypass networks (value and registered
// EX-stage selects), the kill and flush record applied in every stage, and small pure
// functions (sign extension, the RF-stage operand reads with bypass, the EX-stage bypass
// multiplexers). No state.
package wh_execute_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // Multiplier stages (EX, M2, M3): a multiply granted in t writes R_MDU in t + 2 + 3. The top
  // passes this value to wh_issue as its MUL_LATENCY.
  localparam int unsigned MUL_LATENCY = 3;

  // Integer register-file write ports; each has one result register (WB stage) and is one
  // bypass source. WP_FP0 takes the integer results of FP port P6 (compares, FCLASS, FMV.X,
  // FCVT to integer).
  localparam int unsigned NUM_WR_PORTS = 6;
  localparam int unsigned WP_ALU0 = 0;
  localparam int unsigned WP_ALU1 = 1;
  localparam int unsigned WP_BRU = 2;
  localparam int unsigned WP_MDU = 3;
  localparam int unsigned WP_LOAD = 4;
  localparam int unsigned WP_FP0 = 5;

  // Integer register-file read ports of the issue ports (the trace ports follow them);
  // RP_FP1_X is P7's integer operand (FMV.W.X, FMV.D.X, FCVT from integer).
  localparam int unsigned NUM_RD_PORTS = 12;
  localparam int unsigned RP_ALU0_A = 0;
  localparam int unsigned RP_ALU0_B = 1;
  localparam int unsigned RP_ALU1_A = 2;
  localparam int unsigned RP_ALU1_B = 3;
  localparam int unsigned RP_BRU_A = 4;
  localparam int unsigned RP_BRU_B = 5;
  localparam int unsigned RP_MDU_A = 6;
  localparam int unsigned RP_MDU_B = 7;
  localparam int unsigned RP_LOAD_A = 8;
  localparam int unsigned RP_STORE_A = 9;
  localparam int unsigned RP_STORE_B = 10;
  localparam int unsigned RP_FP1_X = 11;

  // FP register-file write ports, each with one result register that is a source of the FP
  // bypass: P6 (FMA pipe 0, FMISC, FCVT), P7 (FMA pipe 1, FCVT from integer, FMV.W.X and
  // FMV.D.X), the divide and square-root unit, and FP loads (ld_wb with fp set).
  localparam int unsigned NUM_FP_WR_PORTS = 4;
  localparam int unsigned FWP_FP0 = 0;
  localparam int unsigned FWP_FP1 = 1;
  localparam int unsigned FWP_FDIV = 2;
  localparam int unsigned FWP_LOAD = 3;

  // FP register-file read ports of the issue ports (the trace ports follow them): operands a,
  // b, c of P6 and P7 (c: the R4 addend, or a pair tail's own operand), P5's store data.
  localparam int unsigned NUM_FP_RD_PORTS = 7;
  localparam int unsigned FRP_FP0_A = 0;
  localparam int unsigned FRP_FP0_C = 2;
  localparam int unsigned FRP_FP1_A = 3;
  localparam int unsigned FRP_FP1_C = 5;
  localparam int unsigned FRP_STORE = 6;

  // FTQ read ports (wh_ftq_read_if N = 3)
  localparam int unsigned NUM_FTQ_PORTS = 3;
  localparam int unsigned FP_ALU0 = 0;
  localparam int unsigned FP_ALU1 = 1;
  localparam int unsigned FP_BRU = 2;

  typedef logic [NUM_WR_PORTS-1:0] wp_sel_t;
  typedef reg_write_t [NUM_WR_PORTS-1:0] wb_bus_t;
  typedef logic [NUM_FP_WR_PORTS-1:0] fwp_sel_t;
  typedef reg_write_t [NUM_FP_WR_PORTS-1:0] fp_wb_bus_t;

  // Operand register of the EX stage: the value read in RF (register file, RF-stage bypass,
  // PC, immediate or zero) and the one-hot select of a result register written at the end of
  // RF, which replaces the value in EX (EX-stage bypass, and the local forwarding of a tail).
  typedef struct packed {
    xlen_t value;
    wp_sel_t sel;
  } opnd_t;

  // Operand register of an EX stage that may take a value of either file (FP lanes, store
  // data): the RF-stage value and the one-hot EX-stage selects of an integer (sel) or an FP
  // (fsel) result register; at most one bit of both is set.
  typedef struct packed {
    xlen_t value;
    wp_sel_t sel;
    fwp_sel_t fsel;
  } xopnd_t;

  // Kill and flush of the current cycle, applied to every stage.
  typedef struct packed {
    logic kill_valid;
    br_tag_t kill_tag;
    logic flush;
  } exe_kill_t;

  // Completion record of a WB stage (the register write is in the result register).
  typedef struct packed {
    logic valid;
    rob_idx_t rob_idx;
    br_mask_t br_mask;
    logic exc_valid;
  } wb_cpl_t;

  // CSR access request of lane 0 (wh_csr_access_if request side) and its response.
  typedef struct packed {
    logic valid;
    csr_op_e op;
    csr_addr_t addr;
    xlen_t wdata;
    logic write;
    logic sfence_vaddr_valid;
    logic sfence_asid_valid;
    xlen_t sfence_asid;
  } csr_req_t;

  typedef struct packed {
    logic valid;
    xlen_t rdata;
    logic illegal;
  } csr_resp_t;

  // Store sent to the LSU (P5, or lane 1's store tail with the computed address in base).
  typedef struct packed {
    logic valid;
    exe_uop_t uop;
    xlen_t base;
    xlen_t data;
  } st_req_t;

  // The instruction with mask `mask` is removed in this cycle.
  function automatic logic is_killed(br_mask_t mask, exe_kill_t k);
    return k.flush || (k.kill_valid && mask[k.kill_tag]);
  endfunction

  // The set has a slot that is replayed in this cycle.
  function automatic logic is_squashed(ld_spec_t spec, ld_spec_t replayed);
    return (spec & replayed) != '0;
  endfunction

  function automatic xlen_t sext32(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  function automatic xlen_t sext_imm(logic [31:0] imm);
    return {{32{imm[31]}}, imm};
  endfunction

  // RF stage: the value of a source register, zero when it is not valid (x0), else the
  // RF-stage bypass `byp` on a hit of a result register, else the register-file read.
  function automatic xlen_t rf_value(logic valid, logic hit, xlen_t byp, xlen_t rf_data);
    if (!valid) begin
      return '0;
    end else if (hit) begin
      return byp;
    end
    return rf_data;
  endfunction

  // RF stage: value of register `prs` (zero when not valid) from the register-file read
  // `rf_data` or the result registers `wb` (RF-stage bypass), and the EX-stage select of the
  // write port whose next record `wb_next` writes `prs` at the end of this cycle.
  function automatic opnd_t opnd_read(logic valid, preg_t prs, xlen_t rf_data, wb_bus_t wb,
                                      wb_bus_t wb_next);
    opnd_t o;
    logic [NUM_WR_PORTS-1:0] hit;
    xlen_t byp;
    byp = '0;
    for (int unsigned k = 0; k < NUM_WR_PORTS; k++) begin
      hit[k] = wb[k].valid && (wb[k].pdst == prs);
      byp |= wb[k].data & {64{hit[k]}};
      o.sel[k] = valid && wb_next[k].valid && (wb_next[k].pdst == prs);
    end
    o.value = rf_value(valid, hit != '0, byp, rf_data);
    return o;
  endfunction

  // RF stage, FP file: as opnd_read, over the FP result registers `fwb` and their next
  // records `fwb_next`.
  function automatic xopnd_t fopnd_read(logic valid, preg_t prs, xlen_t rf_data, fp_wb_bus_t fwb,
                                        fp_wb_bus_t fwb_next);
    xopnd_t o;
    logic [NUM_FP_WR_PORTS-1:0] hit;
    xlen_t byp;
    byp = '0;
    for (int unsigned k = 0; k < NUM_FP_WR_PORTS; k++) begin
      hit[k] = fwb[k].valid && (fwb[k].pdst == prs);
      byp |= fwb[k].data & {64{hit[k]}};
      o.fsel[k] = valid && fwb_next[k].valid && (fwb_next[k].pdst == prs);
    end
    o.sel = '0;
    o.value = rf_value(valid, hit != '0, byp, rf_data);
    return o;
  endfunction

  // An integer operand in an operand register of either file.
  function automatic xopnd_t xopnd_int(opnd_t i);
    xopnd_t o;
    o.value = i.value;
    o.sel = i.sel;
    o.fsel = '0;
    return o;
  endfunction

  // EX stage: the value of an operand of either file after the EX-stage bypass.
  function automatic xlen_t xopnd_value(xopnd_t o, wb_bus_t wb, fp_wb_bus_t fwb);
    xlen_t v;
    v = (o.sel == '0 && o.fsel == '0) ? o.value : '0;
    for (int unsigned k = 0; k < NUM_WR_PORTS; k++) begin
      v |= wb[k].data & {64{o.sel[k]}};
    end
    for (int unsigned k = 0; k < NUM_FP_WR_PORTS; k++) begin
      v |= fwb[k].data & {64{o.fsel[k]}};
    end
    return v;
  endfunction

  // Operand held in the operand register (PC, immediate, zero): no EX-stage select.
  function automatic opnd_t opnd_const(xlen_t value);
    opnd_t o;
    o.value = value;
    o.sel = '0;
    return o;
  endfunction

  // Operand taken from write port `k` in EX (a tail's link to its head's result).
  function automatic opnd_t opnd_link(int unsigned k);
    opnd_t o;
    o.value = '0;
    o.sel = wp_sel_t'(1) << k;
    return o;
  endfunction

  // EX stage: the operand value after the EX-stage bypass.
  function automatic xlen_t opnd_value(opnd_t o, wb_bus_t wb);
    xlen_t v;
    v = (o.sel == '0) ? o.value : '0;
    for (int unsigned k = 0; k < NUM_WR_PORTS; k++) begin
      v |= wb[k].data & {64{o.sel[k]}};
    end
    return v;
  endfunction

  // Instruction PC from the FTQ block base (bits 63:4; it is 16-byte aligned) and the parcel
  // offset.
  function automatic vaddr_t insn_pc(logic [63:4] block_base, ftq_offset_t offset);
    return {block_base, offset, 1'b0};
  endfunction

endpackage
