/*
 * wh_core_regs.h: what software sees of the wh_core application core, for C and for
 * assembly (the C-only parts are under #ifndef __ASSEMBLER__). Hand-written from the
 * registers chapter of the wh_core specification; each group below names the section
 * it comes from. It holds the CSR numbers of the custom CSRs and of the counter,
 * Sscofpmf and trigger CSRs the core implements, the fields of mwhctl and mwhbuserr and
 * the bus-error causes, every performance event number, the top-down slot classes, the
 * Sscofpmf fields and the Sdtrig trigger (mcontrol6) fields. Standard CSRs that the
 * assembler knows by name (mstatus, mtvec, ...) and their fields are not repeated here.
 */
#ifndef WH_CORE_REGS_H
#define WH_CORE_REGS_H

/* A 64-bit constant: unsigned long in C (LP64), a plain number for the assembler, which
 * evaluates expressions in 64 bits. */
#ifdef __ASSEMBLER__
#define WH_U64(x) x
#else
#define WH_U64(x) x##UL
#endif

/* ---- CSR numbers (registers chapter, "Summary") ---------------------------------- */
/* Custom CSRs ("Custom registers") */
#define WH_CSR_MWHCTL 0x7C0
#define WH_CSR_MWHBUSERR 0x7C1
/* Counters ("Counters"): n = 3 to 10 for the programmable counters */
#define WH_CSR_MCOUNTEREN 0x306
#define WH_CSR_SCOUNTEREN 0x106
#define WH_CSR_MCOUNTINHIBIT 0x320
#define WH_CSR_MHPMEVENT(n) (0x320 + (n))
#define WH_CSR_MCYCLE 0xB00
#define WH_CSR_MINSTRET 0xB02
#define WH_CSR_MHPMCOUNTER(n) (0xB00 + (n))
#define WH_CSR_CYCLE 0xC00
#define WH_CSR_TIME 0xC01
#define WH_CSR_INSTRET 0xC02
#define WH_CSR_HPMCOUNTER(n) (0xC00 + (n))
/* Sscofpmf ("Counter overflow") */
#define WH_CSR_SCOUNTOVF 0xDA0
/* Interrupt pending and enable registers ("Interrupts"), for LCOFI and MBEI */
#define WH_CSR_MIE 0x304
#define WH_CSR_MIP 0x344
/* Triggers ("Triggers") */
#define WH_CSR_TSELECT 0x7A0
#define WH_CSR_TDATA1 0x7A1
#define WH_CSR_TDATA2 0x7A2
#define WH_CSR_TDATA3 0x7A3
#define WH_CSR_TINFO 0x7A4

/* ---- mwhctl (registers chapter, "Custom registers", mwhctl): feature enables ------- */
#define WH_MWHCTL_MOP_GROUP_EN (1 << 0)      /* macro-op detection and grouping */
#define WH_MWHCTL_LOAD_SPEC_EN (1 << 1)      /* speculative wakeup of load consumers */
#define WH_MWHCTL_STORE_SET_EN (1 << 2)      /* store-set predictor */
#define WH_MWHCTL_PREFETCH_EN (1 << 3)       /* I-cache next-line prefetch */
#define WH_MWHCTL_BRANCH_PRED_EN (1 << 4)    /* branch prediction */
#define WH_MWHCTL_RESET 0x1F                 /* every feature enabled */

/* ---- mwhbuserr (registers chapter, "Custom registers", mwhbuserr) ----------------- */
#define WH_MWHBUSERR_VALID (1 << 0)          /* an error is recorded; drives mip.MBEIP */
#define WH_MWHBUSERR_OVERFLOW (1 << 1)       /* another error came while VALID was set */
#define WH_MWHBUSERR_CAUSE_SHIFT 2
#define WH_MWHBUSERR_CAUSE_MASK (7 << 2)     /* bits 4:2 */
#define WH_MWHBUSERR_LINE_SHIFT 6
#define WH_MWHBUSERR_LINE_MASK WH_U64(0xFFFFFFFFC0) /* bits 39:6 */
#define WH_MWHBUSERR_AXI_ID_SHIFT 6
#define WH_MWHBUSERR_AXI_ID_MASK (0xF << 6)  /* causes 2 to 6: the AXI ID, LINE bits 3:0 */
/* CAUSE values */
#define WH_MWHBUSERR_CAUSE_WRITEBACK 0       /* write-back of a dirty line; LINE = address */
#define WH_MWHBUSERR_CAUSE_STORE_REFILL 1    /* refill for committed stores (bytes lost) */
#define WH_MWHBUSERR_CAUSE_READ_ID_UNKNOWN 2 /* read data, ID with no read outstanding */
#define WH_MWHBUSERR_CAUSE_RLAST_EARLY 3     /* RLAST before the burst's last beat */
#define WH_MWHBUSERR_CAUSE_RLAST_MISSING 4   /* the burst's last beat without RLAST */
#define WH_MWHBUSERR_CAUSE_WRITE_ID_UNKNOWN 5 /* write response, ID with no write outstanding */
#define WH_MWHBUSERR_CAUSE_BRESP_EARLY 6     /* write response before the last data beat */
/* Writing a value with bit 0 clear (csrw mwhbuserr, x0) clears the whole register. */

/* ---- Interrupts (registers chapter, "Interrupts"): bits of mip and mie, and codes - */
#define WH_IRQ_LCOFI 13                      /* local counter overflow (Sscofpmf) */
#define WH_IRQ_MBEI 16                       /* bus error recorded in mwhbuserr */
#define WH_MIP_LCOFIP (1 << 13)
#define WH_MIE_LCOFIE (1 << 13)
#define WH_MIP_MBEIP (1 << 16)
#define WH_MIE_MBEIE (1 << 16)
#define WH_MCAUSE_INTERRUPT (WH_U64(1) << 63)

/* ---- Counters (registers chapter, "Counters") ------------------------------------- */
#define WH_PMU_FIRST_COUNTER 3               /* mhpmcounter3 .. mhpmcounter10 */
#define WH_PMU_COUNTERS 8
/* mcountinhibit */
#define WH_MCOUNTINHIBIT_CY (1 << 0)
#define WH_MCOUNTINHIBIT_IR (1 << 2)
#define WH_MCOUNTINHIBIT_HPM(n) (1 << (n))   /* n = 3 to 10 */
#define WH_MCOUNTINHIBIT_HPM_ALL 0x7F8
#define WH_MCOUNTINHIBIT_WRITE_MASK 0x7FD
/* mcounteren, scounteren */
#define WH_MCOUNTEREN_CY (1 << 0)
#define WH_MCOUNTEREN_TM (1 << 1)
#define WH_MCOUNTEREN_IR (1 << 2)
#define WH_MCOUNTEREN_HPM(n) (1 << (n))      /* n = 3 to 10 */
#define WH_MCOUNTEREN_WRITE_MASK 0x7FF
/* mhpmeventN, N = 3 to 10: event number and the Sscofpmf fields */
#define WH_MHPMEVENT_EVENT_MASK 0xFF         /* bits 7:0 */
#define WH_MHPMEVENT_UINH (WH_U64(1) << 60)  /* no count in U-mode */
#define WH_MHPMEVENT_SINH (WH_U64(1) << 61)  /* no count in S-mode */
#define WH_MHPMEVENT_MINH (WH_U64(1) << 62)  /* no count in M-mode (and debug mode) */
#define WH_MHPMEVENT_OF (WH_U64(1) << 63)    /* overflow flag */
#define WH_MHPMEVENT_WRITE_MASK WH_U64(0xF0000000000000FF)

/* ---- Counter overflow (registers chapter, "Counter overflow"): scountovf ---------- */
#define WH_SCOUNTOVF_OF(n) (1 << (n))        /* mhpmeventN.OF, n = 3 to 10 */
#define WH_SCOUNTOVF_MASK 0x7F8

/* ---- Event numbers (registers chapter, "Event numbers") -------------------------- */
#define WH_EVENT_NONE 0                      /* the counter holds its value */
#define WH_EVENT_CYCLES 1
#define WH_EVENT_INSNS_RETIRED 2
#define WH_EVENT_INSNS_ISSUED 3              /* grants on P0 to P7, a pair counting two */
#define WH_EVENT_FETCH_BUBBLES 4
#define WH_EVENT_PAIRS_FORMED 8
#define WH_EVENT_PAIRS_RETIRED 9
#define WH_EVENT_PAIR_REFUSED_CYCLE 10       /* detector rule 1: cycle heuristic */
#define WH_EVENT_PAIR_REFUSED_STORE_LOAD 11  /* rule 2: a store and a later load between */
#define WH_EVENT_PAIR_REFUSED_SERIALIZING 12 /* rule 3: serializing instruction between */
#define WH_EVENT_PAIR_REFUSED_INDIRECT_JUMP 13 /* rule 4: indirect jump between */
#define WH_EVENT_PAIR_REFUSED_TAKEN_TRANSFERS 14 /* rule 5: more than one taken transfer */
#define WH_EVENT_PAIR_REFUSED_HARMFUL 15     /* rule 6: pointer marked harmful */
#define WH_EVENT_MOP_POINTERS_UNCONFIRMED 16 /* not confirmed at formation */
#define WH_EVENT_PAIRS_SPLIT_DEADLOCK 17     /* split by the deadlock breaker */
#define WH_EVENT_LAST_ARRIVING_REPORTS 18    /* pointers marked harmful */
#define WH_EVENT_MOP_POINTERS_STALE 19       /* MPT pointers that decode finds stale */
#define WH_EVENT_REPLAYS_L1_MISS 20
#define WH_EVENT_REPLAYS_BANK_CONFLICT 21
#define WH_EVENT_REPLAYS_DTLB_MISS 22
#define WH_EVENT_REPLAYS_FORWARD_FAILURE 23
#define WH_EVENT_REPLAY_SQUASHED_ISSUES 24   /* issued instructions squashed by replays */
#define WH_EVENT_STORE_SET_LOAD_HOLDS 25
#define WH_EVENT_ICACHE_DEMAND_MISSES 28
#define WH_EVENT_ICACHE_PREFETCHES 29
#define WH_EVENT_DCACHE_PRIMARY_MISSES 30
#define WH_EVENT_DCACHE_SECONDARY_MISSES 31
#define WH_EVENT_DCACHE_WRITEBACKS 32
#define WH_EVENT_MSHR_FULL_CYCLES 33
#define WH_EVENT_DCACHE_BANK_CONFLICTS 34
#define WH_EVENT_STORE_LOAD_FORWARDS 35
#define WH_EVENT_UNCACHED_ACCESSES 36
#define WH_EVENT_ORDERING_VIOLATIONS 37
#define WH_EVENT_ITLB_MISSES 40
#define WH_EVENT_DTLB_MISSES 41
#define WH_EVENT_PAGE_WALKS_FETCH 42
#define WH_EVENT_PAGE_WALKS_DATA 43
#define WH_EVENT_BRANCHES_RESOLVED 48
#define WH_EVENT_BRANCH_MISPREDICTS 49
#define WH_EVENT_IF2_REDIRECTS 50
#define WH_EVENT_TAKEN_NOT_PREDICTED 51      /* taken transfers found only at resolution */
#define WH_EVENT_STALL_ROB_FULL 56
#define WH_EVENT_STALL_IQ_FULL 57
#define WH_EVENT_STALL_LQ_FULL 58
#define WH_EVENT_STALL_SQ_FULL 59
#define WH_EVENT_STALL_NO_PHYS_REG 60
#define WH_EVENT_STALL_NO_CHECKPOINT 61
#define WH_EVENT_ORDERING_FLUSHES 64
#define WH_EVENT_EXCEPTIONS 65
#define WH_EVENT_INTERRUPTS 66
#define WH_EVENT_COMMIT_FLUSHES 67
#define WH_EVENT_LOADS_RETIRED 68
#define WH_EVENT_STORES_RETIRED 69
#define WH_EVENT_TOPDOWN_SLOTS 80            /* W slots every cycle */
#define WH_EVENT_TOPDOWN_RETIRING 81
#define WH_EVENT_TOPDOWN_BAD_SPECULATION 82
#define WH_EVENT_TOPDOWN_FRONTEND_BOUND 83
#define WH_EVENT_TOPDOWN_MEMORY_BOUND 84
#define WH_EVENT_TOPDOWN_CORE_BOUND 85
#define WH_EVENT_RESTARTS_HIT 88             /* correct-path fetch hit I-cache and ITLB */
#define WH_EVENT_RESTART_CYCLES_HIT 89
#define WH_EVENT_RESTARTS_HIT_OVER_14 90
#define WH_EVENT_RESTARTS_MISS 91            /* correct-path fetch missed */
#define WH_EVENT_RESTART_CYCLES_MISS 92
#define WH_EVENT_RESTARTS_MISS_OVER_14 93
#define WH_EVENT_FP_ISSUED 94
#define WH_EVENT_FP_PAIRS_FORMED 95
#define WH_EVENT_FP_PAIR_REFUSED_SOURCES 96
#define WH_EVENT_STALL_NO_FP_PHYS_REG 97
#define WH_EVENT_FP_INSNS_RETIRED 98

/* ---- Top-down slots (registers chapter, "Top-down slots") ------------------------- */
/* The five classes, in the order of their events 81 to 85; over an interval that begins
 * and ends with an empty ROB they add up to event 80 (W x cycles). */
#define WH_TOPDOWN_RETIRING 0
#define WH_TOPDOWN_BAD_SPECULATION 1
#define WH_TOPDOWN_FRONTEND_BOUND 2
#define WH_TOPDOWN_MEMORY_BOUND 3
#define WH_TOPDOWN_CORE_BOUND 4
#define WH_TOPDOWN_CLASSES 5
#define WH_TOPDOWN_EVENT(c) (WH_EVENT_TOPDOWN_RETIRING + (c))

/* ---- Triggers (registers chapter, "Triggers"; Sdtrig mcontrol6) ------------------- */
#define WH_TRIGGERS 4                        /* tselect 0 to 3; chains (0, 1) and (2, 3) */
#define WH_TDATA1_TYPE_SHIFT 60
#define WH_TDATA1_TYPE(t) (WH_U64(t) << 60)
#define WH_TDATA1_TYPE_MCONTROL6 WH_TDATA1_TYPE(6)
#define WH_TDATA1_TYPE_DISABLED WH_TDATA1_TYPE(15) /* also the reset value of tdata1 */
#define WH_TDATA1_DMODE (WH_U64(1) << 59)    /* only debug mode may write the trigger */
#define WH_MCONTROL6_ACTION_SHIFT 12
#define WH_MCONTROL6_ACTION_BREAKPOINT (0 << 12) /* breakpoint exception */
#define WH_MCONTROL6_ACTION_DEBUG_MODE (1 << 12) /* debug-mode entry (needs DMODE) */
#define WH_MCONTROL6_CHAIN (1 << 11)
#define WH_MCONTROL6_MATCH_SHIFT 7
#define WH_MCONTROL6_MATCH(m) ((m) << 7)
#define WH_MCONTROL6_MATCH_EQUAL WH_MCONTROL6_MATCH(0)
#define WH_MCONTROL6_MATCH_NAPOT WH_MCONTROL6_MATCH(1)
#define WH_MCONTROL6_MATCH_GE WH_MCONTROL6_MATCH(2)  /* greater or equal, unsigned */
#define WH_MCONTROL6_MATCH_LT WH_MCONTROL6_MATCH(3)  /* less than, unsigned */
#define WH_MCONTROL6_M (1 << 6)              /* match in M-mode */
#define WH_MCONTROL6_S (1 << 4)              /* match in S-mode */
#define WH_MCONTROL6_U (1 << 3)              /* match in U-mode */
#define WH_MCONTROL6_EXECUTE (1 << 2)
#define WH_MCONTROL6_STORE (1 << 1)
#define WH_MCONTROL6_LOAD (1 << 0)
/* tdata2: the compare address. tdata3: reads 0, writes ignored. */
/* tinfo: version 1, types 6 (mcontrol6) and 15 (disabled) */
#define WH_TINFO_VERSION_SHIFT 24
#define WH_TINFO_TYPE_MCONTROL6 (1 << 6)
#define WH_TINFO_TYPE_DISABLED (1 << 15)
#define WH_TINFO_VALUE 0x01008040

#ifndef __ASSEMBLER__
/* CSR access from C by number (csr: a constant expression, such as WH_CSR_MWHCTL). */
#define WH_CSR_READ(csr) \
  ({ \
    unsigned long wh_v_; \
    __asm__ volatile("csrr %0, %1" : "=r"(wh_v_) : "i"(csr)); \
    wh_v_; \
  })
#define WH_CSR_WRITE(csr, val) \
  __asm__ volatile("csrw %0, %1" : : "i"(csr), "r"((unsigned long)(val)) : "memory")
#define WH_CSR_SET(csr, bits) \
  __asm__ volatile("csrs %0, %1" : : "i"(csr), "r"((unsigned long)(bits)) : "memory")
#define WH_CSR_CLEAR(csr, bits) \
  __asm__ volatile("csrc %0, %1" : : "i"(csr), "r"((unsigned long)(bits)) : "memory")
#endif /* __ASSEMBLER__ */

#endif /* WH_CORE_REGS_H */
