/*
 * Start-up code for the directed test programs (machine mode, no C library).
 * _start zeroes x1..x31, points mtvec at a handler that fails the test on any
 * unexpected trap,
 * sets the stack pointer, clears .bss, selects the events of the programmable
 * counters (mhpmevent3..10 = 81..85, the top-down slot classes retiring, bad
 * speculation, front end, memory bound, core bound, and 88..90, the
 * misprediction restarts whose correct-path fetch hit, their cycles and those
 * over 14 cycles; registers chapter, "Event numbers"; an FP program selects the FP
 * events 95, 94 and 98 on counters 8..10 instead), and calls main; main's
 * return value goes
 * to wh_exit. wh_exit(code): code 0 prints "PASS" on the UART and writes the
 * finisher pass value; any other code prints "FAIL xxxx" (16-bit code in hex)
 * and writes (code << 16) | 0x3333. QEMU's exit status is the low 8 bits of the
 * code, so a code whose low byte is zero is written with low byte 0xFF to keep
 * the status non-zero; the UART line keeps the full code.
 * No register value left by a boot ROM or a reset is relied on.
 * Built with -DWH_FP (the FP programs), _start also sets mstatus.FS to Initial,
 * writes f0..f31 and fcsr with zero (the FP registers are not reset) and sets FS to
 * Initial again, all before main; the other programs leave FS Off.
 */
#include "wh_test.h"

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  /* Registers hold no defined value at reset (the core's register file is
   * not reset; QEMU's boot ROM leaves a0, a1, a2 and t0 set): zero them all
   * so that no commit log depends on it. */
  .irp reg, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, \
    22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  li x\reg, 0
  .endr
  la t0, wh_unexpected_trap
  csrw mtvec, t0
#ifdef WH_FP
  li t0, 0x6000
  csrc mstatus, t0
  li t0, 0x2000
  csrs mstatus, t0
  .irp reg, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, \
    21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  fmv.d.x f\reg, zero
  .endr
  csrw fcsr, zero
  li t0, 0x6000
  csrc mstatus, t0
  li t0, 0x2000
  csrs mstatus, t0
#endif
  la sp, __stack_top
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  li t0, 81
  csrw mhpmevent3, t0
  li t0, 82
  csrw mhpmevent4, t0
  li t0, 83
  csrw mhpmevent5, t0
  li t0, 84
  csrw mhpmevent6, t0
  li t0, 85
  csrw mhpmevent7, t0
#ifdef WH_FP
  /* FP programs: FP pairs formed (95), FP instructions issued (94), F and D
   * instructions retired (98) on mhpmcounter8..10 (registers chapter, "Event numbers") */
  li t0, 95
  csrw mhpmevent8, t0
  li t0, 94
  csrw mhpmevent9, t0
  li t0, 98
  csrw mhpmevent10, t0
#else
  li t0, 88
  csrw mhpmevent8, t0
  li t0, 89
  csrw mhpmevent9, t0
  li t0, 90
  csrw mhpmevent10, t0
#endif
  call main
  j wh_exit

/* wh_exit(a0 = code): never returns. */
  .globl wh_exit
wh_exit:
  li t0, 0xFFFF
  and s0, a0, t0
  bnez s0, 3f
  la a0, wh_msg_pass
  call wh_print
  li t1, WH_FINISHER_PASS
  j 5f
3:
  la a0, wh_msg_fail
  call wh_print
  li s1, 12
4:
  srl t1, s0, s1
  andi t1, t1, 0xF
  la t2, wh_hex_digits
  add t2, t2, t1
  lbu a0, 0(t2)
  li t3, WH_UART_ADDR
  sb a0, 0(t3)
  addi s1, s1, -4
  bgez s1, 4b
  li a0, '\n'
  sb a0, 0(t3)
  andi t1, s0, 0xFF
  bnez t1, 6f
  ori s0, s0, 0xFF
6:
  slli t1, s0, 16
  li t2, WH_FINISHER_FAIL
  or t1, t1, t2
5:
  li t0, WH_FINISHER_ADDR
  /* The last instruction of every commit log: QEMU and the bench stop here. */
  .globl wh_finish_store
wh_finish_store:
  sw t1, 0(t0)
7:
  j 7b

/* wh_print(a0 = NUL-terminated string): transmit on the UART. */
wh_print:
  li t0, WH_UART_ADDR
8:
  lbu t1, 0(a0)
  beqz t1, 9f
  sb t1, 0(t0)
  addi a0, a0, 1
  j 8b
9:
  ret

/* Any trap a test did not install a handler for fails with 0xF000 + mcause. */
  .balign 4
  .globl wh_unexpected_trap
wh_unexpected_trap:
  csrr a0, mcause
  andi a0, a0, 0xFF
  li t0, WH_TRAP_FAIL_BASE
  or a0, a0, t0
  j wh_exit

  .section .rodata
wh_msg_pass:
  .string "PASS\n"
wh_msg_fail:
  .string "FAIL "
wh_hex_digits:
  .ascii "0123456789abcdef"

  .bss
  .balign 8
  .globl wh_perf
wh_perf:
  .zero 160
