/*
 * Fields of the mcontrol6 trigger register tdata1 (registers chapter, "Triggers"), for
 * the assembly programs that arm debug triggers (triggers, triggers_chain).
 */
#ifndef WH_TRIG_H
#define WH_TRIG_H

#define T_MC6 (6 << 60)
#define T_DMODE (1 << 59)
#define T_ACT_DEBUG (1 << 12)
#define T_CHAIN (1 << 11)
#define T_NAPOT (1 << 7)
#define T_GE (2 << 7)
#define T_LT (3 << 7)
#define T_M (1 << 6)
#define T_S (1 << 4)
#define T_U (1 << 3)
#define T_EXEC (1 << 2)
#define T_STORE (1 << 1)
#define T_LOAD (1 << 0)
#define T_DISABLED 0xF000000000000000

#endif /* WH_TRIG_H */
