// Spike side of the instruction-set cross-check
#include <stdint.h>

struct access {
  uint8_t kind;
  uint8_t priv;
  uint8_t sum;
  uint8_t mxr;
  uint64_t va;
};

#include "case.h"

enum { KIND_LOAD = 0, KIND_STORE = 1, KIND_FETCH = 2 };
enum { CAUSE_ECALL_U = 8, CAUSE_ECALL_S = 9 };

#define PROBE_VA_S 0x3fc0000000ull
#define PROBE_VA_U 0x3fc0001000ull
#define PROBE_PA 0x80001000ull
#define STORE_MARK 0x5a5a000000000000ull
#define NOT_FOUND 0xffffffffffffull

#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_SUM (1ull << 18)
#define MSTATUS_MXR (1ull << 19)

volatile uint64_t tohost __attribute__((section(".tohost"), aligned(64)));
volatile uint64_t fromhost __attribute__((section(".tohost"), aligned(64)));

extern char probe_load[], probe_store[], probe_fetch[];
extern volatile uint64_t probe_result, probe_cause, probe_tval;
void run_probe(uint64_t entry, uint64_t target, uint64_t value, uint64_t status);

// Console output through the host interface. The host clears tohost when
// it has taken a character and sends no answer to fromhost.
static void put_char(char c) {
  while (tohost != 0) {
  }
  tohost = (1ull << 56) | (1ull << 48) | (uint8_t)c;
}

static void put_text(const char *text) {
  while (*text) put_char(*text++);
}

static void put_decimal(uint64_t value) {
  char digits[24];
  int count = 0;
  do {
    digits[count++] = (char)('0' + value % 10);
    value /= 10;
  } while (value != 0);
  while (count > 0) put_char(digits[--count]);
}

static void put_hex(uint64_t value, int width) {
  for (int shift = 4 * (width - 1); shift >= 0; shift -= 4) {
    put_char("0123456789abcdef"[(value >> shift) & 0xf]);
  }
}

static uint64_t candidate(int access, int leaf) {
  return leaves[leaf][0] + (accesses[access].va & (leaves[leaf][1] - 1));
}

// A fetch target gets lui, addi, slli, srli and ecall, which return its own
// physical address in a0 (below 4 GiB, hence the zero extension).
static void write_stub(uint64_t pa) {
  volatile uint32_t *code = (volatile uint32_t *)pa;
  uint32_t upper = (uint32_t)((pa + 0x800) >> 12) & 0xfffff;
  uint32_t lower = (uint32_t)(pa - ((uint64_t)upper << 12)) & 0xfff;
  code[0] = (upper << 12) | (10 << 7) | 0x37;
  code[1] = (lower << 20) | (10 << 15) | (10 << 7) | 0x13;
  code[2] = (32 << 20) | (10 << 15) | (1 << 12) | (10 << 7) | 0x13;
  code[3] = (32 << 20) | (10 << 15) | (5 << 12) | (10 << 7) | 0x13;
  code[4] = 0x00000073;
}

static void set_up_memory(void) {
  for (int i = 0; i < TABLE_WORDS; i++) {
    *(volatile uint64_t *)table_words[i][0] = table_words[i][1];
  }
  for (int i = 0; i < ACCESSES; i++) {
    for (int leaf = 0; leaf < LEAVES; leaf++) {
      uint64_t pa = candidate(i, leaf);
      if (accesses[i].kind == KIND_FETCH) {
        write_stub(pa);
      } else {
        *(volatile uint64_t *)pa = pa;
      }
    }
  }
  asm volatile("fence.i" ::: "memory");
}

// Where the marked store landed, with the word given its address back
static uint64_t find_store(int access) {
  uint64_t found = NOT_FOUND;
  for (int leaf = 0; leaf < LEAVES; leaf++) {
    volatile uint64_t *word = (volatile uint64_t *)candidate(access, leaf);
    if (*word == (STORE_MARK | (uint64_t)access)) {
      found = (uint64_t)word;
      *word = (uint64_t)word;
    }
  }
  return found;
}

static void run_access(int i) {
  const struct access *access = &accesses[i];
  uint64_t page = access->priv == 0 ? PROBE_VA_U : PROBE_VA_S;
  uint64_t status = (uint64_t)access->priv << MSTATUS_MPP_SHIFT;
  char *probe = access->kind == KIND_LOAD ? probe_load : access->kind == KIND_STORE ? probe_store : probe_fetch;
  uint64_t expected_ecall = access->priv == 0 ? CAUSE_ECALL_U : CAUSE_ECALL_S;

  if (access->sum) status |= MSTATUS_SUM;
  if (access->mxr) status |= MSTATUS_MXR;
  asm volatile("sfence.vma" ::: "memory");
  run_probe(page + ((uint64_t)probe - PROBE_PA), access->va, STORE_MARK | (uint64_t)i, status);

  put_decimal((uint64_t)i);
  if (probe_cause == expected_ecall) {
    uint64_t pa = access->kind == KIND_STORE ? find_store(i) : probe_result;
    put_text(" pa ");
    put_hex(pa, 12);
  } else if (probe_tval == access->va) {
    put_text(" fault ");
    put_decimal(probe_cause);
  } else {
    // A trap on the probe page itself or the stub
    put_text(" trap ");
    put_decimal(probe_cause);
    put_text(" at ");
    put_hex(probe_tval, 16);
  }
  put_char('\n');
}

int main(void) {
  uint64_t satp;

  // One PMP region over all memory, or S and U mode could reach nothing
  asm volatile("csrw pmpaddr0, %0" ::"r"(~0ull >> 10));
  asm volatile("csrw pmpcfg0, %0" ::"r"(0x1full));

  set_up_memory();
  asm volatile("csrw satp, %0" ::"r"(CASE_SATP));
  asm volatile("csrr %0, satp" : "=r"(satp));
  if (satp != CASE_SATP) {
    put_text("satp refused ");
    put_hex(CASE_SATP, 16);
    put_char('\n');
    return 1;
  }

  for (int i = 0; i < ACCESSES; i++) run_access(i);
  return 0;
}
