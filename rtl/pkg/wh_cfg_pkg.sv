// wh_cfg_pkg: configuration records of the wh_core.
//
// Every size of the core is a field of cfg_t. The top-level parameter CONFIG selects
// one of the two shipped records (vision-host, bringup-min) through cfg_select().
// Index types in wh_core_pkg are sized for the largest record; cfg_check() verifies
// at elaboration that a record fits those types and that each size is one the units
// support. Units receive the record as parameter CFG and call cfg_check() in their
// parameter-check block.
package wh_cfg_pkg;

  // Selector values of the top-level CONFIG parameter.
  localparam int unsigned CFG_VISION_HOST = 0;
  localparam int unsigned CFG_BRINGUP_MIN = 1;

  typedef struct packed {
    // Pipeline widths
    int unsigned decode_width;      // decode, rename, dispatch and commit width
    // Back end sizes
    int unsigned phys_regs;         // physical integer registers
    int unsigned fp_phys_regs;      // physical FP registers
    int unsigned rob_entries;
    int unsigned iq_entries;        // issue-queue entries; a pair is one entry
    int unsigned lq_entries;
    int unsigned sq_entries;
    int unsigned br_checkpoints;    // branch checkpoints (branch mask width in use)
    // Front end
    int unsigned ftq_entries;
    int unsigned ibuf_entries;      // instruction buffer, in instructions
    int unsigned btb_entries;
    int unsigned btb_ways;
    int unsigned bht_entries;       // 2-bit counters of the direction predictor
    int unsigned ras_entries;
    int unsigned mpt_entries;       // MOP pointer table entries (one per fetch block)
    int unsigned mpt_ways;
    // Caches
    int unsigned icache_bytes;
    int unsigned icache_ways;
    int unsigned dcache_bytes;
    int unsigned dcache_ways;
    int unsigned dcache_mshrs;
    int unsigned dcache_wb_entries; // write-back buffer entries
    // MMU
    int unsigned itlb_entries;
    int unsigned dtlb_entries;
    int unsigned l2tlb_entries;
    int unsigned l2tlb_ways;
    int unsigned page_walkers;
    // Store-set predictor
    int unsigned ssit_entries;      // store-set identifier table
    int unsigned lfst_entries;      // last fetched store table
  } cfg_t;

  localparam cfg_t VISION_HOST = '{
      decode_width: 4,
      phys_regs: 128,
      fp_phys_regs: 96,
      rob_entries: 128,
      iq_entries: 48,
      lq_entries: 32,
      sq_entries: 24,
      br_checkpoints: 16,
      ftq_entries: 32,
      ibuf_entries: 16,
      btb_entries: 512,
      btb_ways: 4,
      bht_entries: 4096,
      ras_entries: 16,
      mpt_entries: 256,
      mpt_ways: 2,
      icache_bytes: 32768,
      icache_ways: 4,
      dcache_bytes: 32768,
      dcache_ways: 8,
      dcache_mshrs: 8,
      dcache_wb_entries: 4,
      itlb_entries: 32,
      dtlb_entries: 32,
      l2tlb_entries: 1024,
      l2tlb_ways: 4,
      page_walkers: 2,
      ssit_entries: 1024,
      lfst_entries: 16
  };

  localparam cfg_t BRINGUP_MIN = '{
      decode_width: 2,
      phys_regs: 48,
      fp_phys_regs: 48,
      rob_entries: 24,
      iq_entries: 8,
      lq_entries: 4,
      sq_entries: 4,
      br_checkpoints: 4,
      ftq_entries: 8,
      ibuf_entries: 8,
      btb_entries: 64,
      btb_ways: 2,
      bht_entries: 512,
      ras_entries: 8,
      mpt_entries: 32,
      mpt_ways: 2,
      icache_bytes: 4096,
      icache_ways: 2,
      dcache_bytes: 4096,
      dcache_ways: 2,
      dcache_mshrs: 2,
      dcache_wb_entries: 2,
      itlb_entries: 8,
      dtlb_entries: 8,
      l2tlb_entries: 32,
      l2tlb_ways: 2,
      page_walkers: 1,
      ssit_entries: 64,
      lfst_entries: 4
  };

  function automatic cfg_t cfg_select(int unsigned config_id);
    case (config_id)
      CFG_BRINGUP_MIN: return BRINGUP_MIN;
      default:         return VISION_HOST;
    endcase
  endfunction

  function automatic bit is_pow2(int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  // Upper bounds of the index types in wh_core_pkg.
  localparam int unsigned MAX_DECODE_WIDTH = 4;
  localparam int unsigned MAX_PHYS_REGS = 128;
  localparam int unsigned MAX_ROB_ENTRIES = 128;
  localparam int unsigned MAX_IQ_ENTRIES = 64;
  localparam int unsigned MAX_LQ_ENTRIES = 32;
  localparam int unsigned MAX_SQ_ENTRIES = 32;
  localparam int unsigned MAX_BR_CHECKPOINTS = 16;
  localparam int unsigned MAX_FTQ_ENTRIES = 32;
  localparam int unsigned MAX_MSHRS = 8;
  localparam int unsigned MAX_PAGE_WALKERS = 2;

  // Configuration rule violated by a record; CFG_OK when the record is supported.
  typedef enum int unsigned {
    CFG_OK,
    CFG_BAD_DECODE_WIDTH,
    CFG_BAD_PHYS_REGS,
    CFG_BAD_ROB_ENTRIES,
    CFG_BAD_IQ_ENTRIES,
    CFG_BAD_LSQ_ENTRIES,
    CFG_BAD_BR_CHECKPOINTS,
    CFG_BAD_FTQ_ENTRIES,
    CFG_BAD_MSHRS,
    CFG_BAD_PAGE_WALKERS,
    CFG_BAD_CACHE_GEOMETRY,
    CFG_BAD_PREDICTOR_SIZE,
    CFG_BAD_TABLE_SIZE
  } cfg_error_e;

  // Checked by every unit at elaboration as:
  //   if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) $fatal(1, ...);
  function automatic cfg_error_e cfg_check(cfg_t cfg);
    int unsigned dcache_way_bytes;
    dcache_way_bytes = cfg.dcache_bytes / cfg.dcache_ways;
    if (cfg.decode_width != 2 && cfg.decode_width != 4) return CFG_BAD_DECODE_WIDTH;
    if (cfg.phys_regs > MAX_PHYS_REGS) return CFG_BAD_PHYS_REGS;
    if (cfg.phys_regs < 32 + 2 * cfg.decode_width) return CFG_BAD_PHYS_REGS;
    if (cfg.fp_phys_regs > MAX_PHYS_REGS) return CFG_BAD_PHYS_REGS;
    if (cfg.fp_phys_regs < 32 + 2 * cfg.decode_width) return CFG_BAD_PHYS_REGS;
    if (cfg.rob_entries > MAX_ROB_ENTRIES) return CFG_BAD_ROB_ENTRIES;
    if (cfg.rob_entries < 2 * cfg.decode_width) return CFG_BAD_ROB_ENTRIES;
    if (cfg.iq_entries > MAX_IQ_ENTRIES) return CFG_BAD_IQ_ENTRIES;
    if (cfg.iq_entries < cfg.decode_width) return CFG_BAD_IQ_ENTRIES;
    if (cfg.lq_entries > MAX_LQ_ENTRIES) return CFG_BAD_LSQ_ENTRIES;
    if (cfg.sq_entries > MAX_SQ_ENTRIES) return CFG_BAD_LSQ_ENTRIES;
    if (cfg.lq_entries < 2 || cfg.sq_entries < 2) return CFG_BAD_LSQ_ENTRIES;
    if (cfg.br_checkpoints > MAX_BR_CHECKPOINTS) return CFG_BAD_BR_CHECKPOINTS;
    if (cfg.br_checkpoints < 2) return CFG_BAD_BR_CHECKPOINTS;
    if (cfg.ftq_entries > MAX_FTQ_ENTRIES) return CFG_BAD_FTQ_ENTRIES;
    if (!is_pow2(cfg.ftq_entries)) return CFG_BAD_FTQ_ENTRIES;
    if (cfg.dcache_mshrs > MAX_MSHRS || cfg.dcache_mshrs < 1) return CFG_BAD_MSHRS;
    if (cfg.page_walkers > MAX_PAGE_WALKERS) return CFG_BAD_PAGE_WALKERS;
    if (cfg.page_walkers < 1) return CFG_BAD_PAGE_WALKERS;
    if (!is_pow2(cfg.icache_ways) || !is_pow2(cfg.dcache_ways)) return CFG_BAD_CACHE_GEOMETRY;
    if (!is_pow2(cfg.icache_bytes) || !is_pow2(cfg.dcache_bytes)) return CFG_BAD_CACHE_GEOMETRY;
    // The D-cache is virtually indexed and physically tagged without synonyms: a way fits
    // in a 4 KiB page. The I-cache may index with virtual bits above the page offset
    // (8 KiB ways in vision-host): a line can then sit at two indices, which is harmless
    // for a read-only cache that fence.i invalidates as a whole.
    if (dcache_way_bytes > 4096) return CFG_BAD_CACHE_GEOMETRY;
    if (!is_pow2(cfg.btb_entries) || !is_pow2(cfg.bht_entries)) return CFG_BAD_PREDICTOR_SIZE;
    if (!is_pow2(cfg.btb_ways) || cfg.ras_entries < 2) return CFG_BAD_PREDICTOR_SIZE;
    if (!is_pow2(cfg.mpt_entries) || !is_pow2(cfg.l2tlb_entries)) return CFG_BAD_TABLE_SIZE;
    if (!is_pow2(cfg.ssit_entries) || !is_pow2(cfg.mpt_ways)) return CFG_BAD_TABLE_SIZE;
    if (!is_pow2(cfg.l2tlb_ways)) return CFG_BAD_TABLE_SIZE;
    return CFG_OK;
  endfunction

endpackage
