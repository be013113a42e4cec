/* =============================================================================
 * eu_mem.h : sparse byte-addressed test memory
 * ============================================================================= */

#ifndef EU_MEM_H
#define EU_MEM_H

#include <stddef.h>
#include <stdint.h>

#define EU_MEM_ADDR_BITS  40
#define EU_MEM_ADDR_MASK  ((1ull << EU_MEM_ADDR_BITS) - 1)
#define EU_MEM_PAGE_BITS  12
#define EU_MEM_PAGE_BYTES (1u << EU_MEM_PAGE_BITS)

/* Fill of bytes never written: a fixed pattern, or zero for masks */
typedef enum { EU_FILL_PATTERN = 0, EU_FILL_ZERO = 1 } eu_fill_t;

typedef struct eu_mem eu_mem_t;

eu_mem_t *eu_mem_new(eu_fill_t fill);
void      eu_mem_free(eu_mem_t *mem);
void      eu_mem_clear(eu_mem_t *mem);
void      eu_mem_copy(eu_mem_t *dst, const eu_mem_t *src);

uint8_t   eu_mem_fill_byte(const eu_mem_t *mem, uint64_t addr);
uint8_t   eu_mem_rd8(const eu_mem_t *mem, uint64_t addr);
uint16_t  eu_mem_rd16(const eu_mem_t *mem, uint64_t addr);
uint32_t  eu_mem_rd32(const eu_mem_t *mem, uint64_t addr);
void      eu_mem_wr8(eu_mem_t *mem, uint64_t addr, uint8_t value);
void      eu_mem_wr16(eu_mem_t *mem, uint64_t addr, uint16_t value);
void      eu_mem_wr32(eu_mem_t *mem, uint64_t addr, uint32_t value);
void      eu_mem_read(const eu_mem_t *mem, uint64_t addr, void *buf, size_t len);
void      eu_mem_write(eu_mem_t *mem, uint64_t addr, const void *buf, size_t len);
void      eu_mem_set(eu_mem_t *mem, uint64_t addr, uint8_t value, size_t len);

/* Page walk: page numbers of every allocated page, in no order */
size_t    eu_mem_page_count(const eu_mem_t *mem);
size_t    eu_mem_pages(const eu_mem_t *mem, uint64_t *list, size_t max);
const uint8_t *eu_mem_page(const eu_mem_t *mem, uint64_t page);

#endif
