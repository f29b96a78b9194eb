#include <stdint.h>

#define UART ((volatile uint8_t *)0x10000000)
#define EXIT ((volatile uint32_t *)0x00100000)

#define RAM_END 0x88000000ull
#define DATA_VA 0x40000000ull
#define DATA_PA 0x87f00000ull
#define WINDOW 2048

extern void enter_op(uint64_t base, const uint8_t *vd, const uint8_t *v0, uint64_t priv);
extern volatile uint64_t trap_info[5];
extern volatile uint64_t vl_before;

static uint8_t vd_image[8 * 256] __attribute__((aligned(64)));
static uint8_t vd_after[8 * 256] __attribute__((aligned(64)));
static uint8_t v0_image[256] __attribute__((aligned(64)));
static uint64_t root[512] __attribute__((aligned(4096)));
static uint64_t mid[512] __attribute__((aligned(4096)));
static uint64_t leaf[512] __attribute__((aligned(4096)));

static void put(char c) { *UART = (uint8_t)c; }

static void puts_(const char *s) {
  while (*s) put(*s++);
}

static void put_dec(uint64_t v) {
  char text[24];
  int n = 0;
  do {
    text[n++] = (char)('0' + v % 10);
    v /= 10;
  } while (v);
  while (n) put(text[--n]);
}

static void put_hex64(uint64_t v) {
  puts_("0x");
  for (int i = 60; i >= 0; i -= 4) put("0123456789abcdef"[(v >> i) & 15]);
}

static void put_bytes(const volatile uint8_t *p, uint64_t n) {
  for (uint64_t i = 0; i < n; i++) {
    put("0123456789abcdef"[p[i] >> 4]);
    put("0123456789abcdef"[p[i] & 15]);
  }
}

static void field(const char *name, uint64_t v) {
  puts_(name);
  put(' ');
  put_dec(v);
  put('\n');
}

static void field_hex(const char *name, uint64_t v) {
  puts_(name);
  put(' ');
  put_hex64(v);
  put('\n');
}

// the window as seen at virtual addresses, one line per page piece
static void dump_window(const char *name, uint64_t va, uint64_t pa, uint64_t n) {
  puts_(name);
  put(' ');
  put_hex64(va);
  put(' ');
  put_hex64(pa);
  put(' ');
  put_bytes((const volatile uint8_t *)pa, n);
  put('\n');
}

static void dump_memory(const char *name) {
#if PAGED
  dump_window(name, DATA_VA, DATA_PA + 0x1000, 0x1000);
  dump_window(name, DATA_VA + 0x1000, DATA_PA, 0x1000);
#else
  dump_window(name, RAM_END - WINDOW, RAM_END - WINDOW, WINDOW);
#endif
}

static uint64_t vlenb(void) {
  uint64_t v;
  __asm__ volatile("csrr %0, vlenb" : "=r"(v));
  return v;
}

static void store_group(uint8_t *buf) {
  __asm__ volatile("vs8r.v v8, (%0)" ::"r"(buf) : "memory");
}

// sv39: a gigapage over ram for the program, two swapped 4 KB data pages, the third page unmapped
static void build_tables(void) {
  root[2] = ((0x80000000ull >> 12) << 10) | 0xcf;
  root[DATA_VA >> 30] = (((uint64_t)mid >> 12) << 10) | 0x01;
  mid[0] = (((uint64_t)leaf >> 12) << 10) | 0x01;
  leaf[0] = (((DATA_PA + 0x1000) >> 12) << 10) | 0xc7;
  leaf[1] = ((DATA_PA >> 12) << 10) | 0xc7;
  uint64_t satp = (8ull << 60) | ((uint64_t)root >> 12);
  __asm__ volatile("csrw satp, %0\n\tsfence.vma" ::"r"(satp) : "memory");
}

static void fill(volatile uint8_t *p, uint64_t n, uint64_t pa) {
  for (uint64_t i = 0; i < n; i++) {
    uint64_t a = pa + i;
    p[i] = (uint8_t)(((a * 0x9dull) ^ (a >> 5) ^ (a >> 11)) & 0x7f);
  }
}

int main(void) {
  uint64_t bytes = vlenb();
  uint64_t mask = MASK;

  // memory bytes below 0x80, register bytes from 0x80 to 0xfe, so agnostic ones stand out
#if PAGED
  fill((volatile uint8_t *)DATA_PA, 0x2000, DATA_PA);
#else
  fill((volatile uint8_t *)(RAM_END - WINDOW), WINDOW, RAM_END - WINDOW);
#endif
  for (uint64_t i = 0; i < 8 * bytes; i++) {
    uint64_t b = i % bytes;
    uint8_t v = (uint8_t)(0x80 | ((b * 0x35 + 0x11) & 0x7f));
    vd_image[i] = v == 0xff ? 0xfe : v;
  }
  for (uint64_t i = 0; i < bytes; i++) v0_image[i] = (uint8_t)(mask >> (8 * (i % 8)));

  puts_("case " CASE_NAME "\n");
  field("vlen", bytes * 8);
  puts_(PAGED ? "mode sv39\n" : "mode bare\n");
  field("store", STORE);
  field("umop", UMOP);
  field("nf", NF);
  field("width", WIDTH);
  field("vm", !MASKED);
  field("vsew", VSEW);
  field("vlmul", VLMUL);
  field("vta", VTA);
  field("vma", VMA);
  field("vstart", VSTART);
  field_hex("rs1", BASE);
  field_hex("fault_from", PAGED ? DATA_VA + 0x2000 : RAM_END);
  puts_("v0 ");
  put_bytes(v0_image, bytes);
  puts_("\nvd_before ");
  put_bytes(vd_image, 8 * bytes);
  put('\n');
  dump_memory("mem_before");

#if PAGED
  build_tables();
  enter_op(BASE, vd_image, v0_image, 1);
  __asm__ volatile("csrw satp, zero\n\tsfence.vma" ::: "memory");
#else
  enter_op(BASE, vd_image, v0_image, 3);
#endif

  uint64_t vl_after;
  __asm__ volatile("csrr %0, vl" : "=r"(vl_after));
  store_group(vd_after);

  field("vl", vl_before);
  field("traps", trap_info[4]);
  field("mcause", trap_info[0]);
  field_hex("mtval", trap_info[1]);
  field("trap_vstart", trap_info[2]);
  field("vl_after", vl_after);
  puts_("vd_after ");
  put_bytes(vd_after, 8 * bytes);
  put('\n');
  dump_memory("mem_after");
  puts_("end\n");
  *EXIT = 0x5555;
  for (;;) {
  }
}
