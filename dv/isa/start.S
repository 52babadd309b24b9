# Entry, probes and trap return of the cross-check program

  .section .text.init
  .globl _start
_start:
  la sp, stack_top
  la t0, trap_entry
  csrw mtvec, t0
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero
  call main
  # Exit code to the host once the last character is taken
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
1:
  ld t1, 0(t0)
  bnez t1, 1b
  sd a0, 0(t0)
2:
  j 2b

# Probes run in S or U mode from this page. Each ends in ecall, so a probe
# that does not fault comes back with cause 8 or 9 and its result in a0.
  .section .probe, "ax"
  .globl probe_load, probe_store, probe_fetch
probe_load:
  ld a0, 0(a1)
  ecall
probe_store:
  sd a2, 0(a1)
  ecall
probe_fetch:
  jr a1

# run_probe(entry, target, value, mstatus) enters the probe and returns at its
# trap with the cause, the trap value and a0 in probe_cause, probe_tval and
# probe_result.
  .text
  .globl run_probe
run_probe:
  la t0, saved
  sd ra, 0(t0)
  sd sp, 8(t0)
  sd s0, 16(t0)
  sd s1, 24(t0)
  sd gp, 32(t0)
  sd tp, 40(t0)
  csrw mstatus, a3
  csrw mepc, a0
  mret

  .align 2
trap_entry:
  la t0, probe_result
  sd a0, 0(t0)
  csrr t1, mcause
  la t0, probe_cause
  sd t1, 0(t0)
  csrr t1, mtval
  la t0, probe_tval
  sd t1, 0(t0)
  la t0, saved
  ld ra, 0(t0)
  ld sp, 8(t0)
  ld s0, 16(t0)
  ld s1, 24(t0)
  ld gp, 32(t0)
  ld tp, 40(t0)
  ret

  .bss
  .align 3
saved:
  .skip 48
  .globl probe_result, probe_cause, probe_tval
probe_result:
  .skip 8
probe_cause:
  .skip 8
probe_tval:
  .skip 8
