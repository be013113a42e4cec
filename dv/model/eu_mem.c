/* =============================================================================
 * eu_mem.c : sparse byte-addressed test memory
 * ============================================================================= */

#include "eu_mem.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef struct {
  uint64_t page;
  uint8_t *data;
} eu_slot_t;

struct eu_mem {
  eu_fill_t  fill;
  size_t     used;
  size_t     cap;
  eu_slot_t *slots;
};

/* ---------------------------------------------------------------------------
 * Hash table of pages
 * --------------------------------------------------------------------------- */

static uint64_t hash_page(uint64_t page) {
  page ^= page >> 31;
  page *= 0x7fb5d329728ea185ull;
  page ^= page >> 27;
  page *= 0x81dadef4bc2dd44dull;
  return page ^ (page >> 33);
}

static eu_slot_t *find_slot(eu_slot_t *slots, size_t cap, uint64_t page) {
  size_t i = (size_t)hash_page(page) & (cap - 1);
  while (slots[i].data != NULL && slots[i].page != page) i = (i + 1) & (cap - 1);
  return &slots[i];
}

static void grow(eu_mem_t *mem) {
  size_t     cap   = mem->cap ? mem->cap * 2 : 1024;
  eu_slot_t *slots = calloc(cap, sizeof(eu_slot_t));
  if (slots == NULL) {
    fprintf(stderr, "eu_mem: out of memory\n");
    abort();
  }
  for (size_t i = 0; i < mem->cap; i++) {
    if (mem->slots[i].data != NULL) *find_slot(slots, cap, mem->slots[i].page) = mem->slots[i];
  }
  free(mem->slots);
  mem->slots = slots;
  mem->cap   = cap;
}

static const uint8_t *lookup(const eu_mem_t *mem, uint64_t page) {
  if (mem->cap == 0) return NULL;
  return find_slot(mem->slots, mem->cap, page)->data;
}

static uint8_t *touch(eu_mem_t *mem, uint64_t page) {
  if (mem->cap == 0 || 2 * (mem->used + 1) > mem->cap) grow(mem);
  eu_slot_t *slot = find_slot(mem->slots, mem->cap, page);
  if (slot->data == NULL) {
    slot->page = page;
    slot->data = malloc(EU_MEM_PAGE_BYTES);
    if (slot->data == NULL) {
      fprintf(stderr, "eu_mem: out of memory\n");
      abort();
    }
    uint64_t base = page << EU_MEM_PAGE_BITS;
    for (uint32_t i = 0; i < EU_MEM_PAGE_BYTES; i++) slot->data[i] = eu_mem_fill_byte(mem, base + i);
    mem->used++;
  }
  return slot->data;
}

/* ---------------------------------------------------------------------------
 * Allocation
 * --------------------------------------------------------------------------- */

eu_mem_t *eu_mem_new(eu_fill_t fill) {
  eu_mem_t *mem = calloc(1, sizeof(eu_mem_t));
  if (mem == NULL) abort();
  mem->fill = fill;
  return mem;
}

void eu_mem_clear(eu_mem_t *mem) {
  for (size_t i = 0; i < mem->cap; i++) free(mem->slots[i].data);
  free(mem->slots);
  mem->slots = NULL;
  mem->cap   = 0;
  mem->used  = 0;
}

void eu_mem_free(eu_mem_t *mem) {
  if (mem == NULL) return;
  eu_mem_clear(mem);
  free(mem);
}

void eu_mem_copy(eu_mem_t *dst, const eu_mem_t *src) {
  eu_mem_clear(dst);
  dst->fill = src->fill;
  for (size_t i = 0; i < src->cap; i++) {
    if (src->slots[i].data != NULL) {
      memcpy(touch(dst, src->slots[i].page), src->slots[i].data, EU_MEM_PAGE_BYTES);
    }
  }
}

/* ---------------------------------------------------------------------------
 * Byte access
 * --------------------------------------------------------------------------- */

/* Unwritten bytes read as a hash of their address, so a stray write of any
 * value, zero included, shows up in the comparison. */
uint8_t eu_mem_fill_byte(const eu_mem_t *mem, uint64_t addr) {
  if (mem->fill == EU_FILL_ZERO) return 0;
  uint64_t z = (addr >> 3) + 0x9e3779b97f4a7c15ull;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  z ^= z >> 31;
  return (uint8_t)(z >> (8 * (addr & 7)));
}

uint8_t eu_mem_rd8(const eu_mem_t *mem, uint64_t addr) {
  addr &= EU_MEM_ADDR_MASK;
  const uint8_t *data = lookup(mem, addr >> EU_MEM_PAGE_BITS);
  if (data == NULL) return eu_mem_fill_byte(mem, addr);
  return data[addr & (EU_MEM_PAGE_BYTES - 1)];
}

void eu_mem_wr8(eu_mem_t *mem, uint64_t addr, uint8_t value) {
  addr &= EU_MEM_ADDR_MASK;
  touch(mem, addr >> EU_MEM_PAGE_BITS)[addr & (EU_MEM_PAGE_BYTES - 1)] = value;
}

void eu_mem_read(const eu_mem_t *mem, uint64_t addr, void *buf, size_t len) {
  uint8_t *out = buf;
  while (len > 0) {
    uint64_t       a     = addr & EU_MEM_ADDR_MASK;
    size_t         off   = a & (EU_MEM_PAGE_BYTES - 1);
    size_t         chunk = EU_MEM_PAGE_BYTES - off;
    const uint8_t *data  = lookup(mem, a >> EU_MEM_PAGE_BITS);
    if (chunk > len) chunk = len;
    if (data != NULL) {
      memcpy(out, data + off, chunk);
    } else {
      for (size_t i = 0; i < chunk; i++) out[i] = eu_mem_fill_byte(mem, a + i);
    }
    out += chunk;
    addr += chunk;
    len -= chunk;
  }
}

void eu_mem_write(eu_mem_t *mem, uint64_t addr, const void *buf, size_t len) {
  const uint8_t *in = buf;
  while (len > 0) {
    uint64_t a     = addr & EU_MEM_ADDR_MASK;
    size_t   off   = a & (EU_MEM_PAGE_BYTES - 1);
    size_t   chunk = EU_MEM_PAGE_BYTES - off;
    if (chunk > len) chunk = len;
    memcpy(touch(mem, a >> EU_MEM_PAGE_BITS) + off, in, chunk);
    in += chunk;
    addr += chunk;
    len -= chunk;
  }
}

void eu_mem_set(eu_mem_t *mem, uint64_t addr, uint8_t value, size_t len) {
  while (len > 0) {
    uint64_t a     = addr & EU_MEM_ADDR_MASK;
    size_t   off   = a & (EU_MEM_PAGE_BYTES - 1);
    size_t   chunk = EU_MEM_PAGE_BYTES - off;
    if (chunk > len) chunk = len;
    memset(touch(mem, a >> EU_MEM_PAGE_BITS) + off, value, chunk);
    addr += chunk;
    len -= chunk;
  }
}

uint16_t eu_mem_rd16(const eu_mem_t *mem, uint64_t addr) {
  uint8_t b[2];
  eu_mem_read(mem, addr, b, 2);
  return (uint16_t)(b[0] | (b[1] << 8));
}

uint32_t eu_mem_rd32(const eu_mem_t *mem, uint64_t addr) {
  uint8_t b[4];
  eu_mem_read(mem, addr, b, 4);
  return (uint32_t)b[0] | ((uint32_t)b[1] << 8) | ((uint32_t)b[2] << 16) | ((uint32_t)b[3] << 24);
}

void eu_mem_wr16(eu_mem_t *mem, uint64_t addr, uint16_t value) {
  uint8_t b[2] = {(uint8_t)value, (uint8_t)(value >> 8)};
  eu_mem_write(mem, addr, b, 2);
}

void eu_mem_wr32(eu_mem_t *mem, uint64_t addr, uint32_t value) {
  uint8_t b[4] = {(uint8_t)value, (uint8_t)(value >> 8), (uint8_t)(value >> 16),
                  (uint8_t)(value >> 24)};
  eu_mem_write(mem, addr, b, 4);
}

/* ---------------------------------------------------------------------------
 * Page walk
 * --------------------------------------------------------------------------- */

size_t eu_mem_page_count(const eu_mem_t *mem) { return mem->used; }

size_t eu_mem_pages(const eu_mem_t *mem, uint64_t *list, size_t max) {
  size_t n = 0;
  for (size_t i = 0; i < mem->cap && n < max; i++) {
    if (mem->slots[i].data != NULL) list[n++] = mem->slots[i].page;
  }
  return n;
}

const uint8_t *eu_mem_page(const eu_mem_t *mem, uint64_t page) { return lookup(mem, page); }
