#include "mpim_model_internal.h"

#include <stdlib.h>
#include <string.h>

#define PAGE_BYTES 4096
#define PAGE_SHIFT 12

struct page {
  uint64_t number;
  uint8_t data[PAGE_BYTES];
  uint8_t unknown[PAGE_BYTES / 8];
};

static struct page **pages;
static size_t page_capacity;
static size_t page_count;
static struct page *last_page;

static size_t page_slot(uint64_t number, size_t capacity) {
  return (size_t)((number * 0x9E3779B97F4A7C15ULL) >> 20) & (capacity - 1);
}

static void page_table_grow(void) {
  size_t capacity = page_capacity ? page_capacity * 2 : 1024;
  struct page **table = (struct page **)calloc(capacity, sizeof(*table));
  if (table == NULL) abort();
  for (size_t i = 0; i < page_capacity; i++) {
    struct page *entry = pages[i];
    if (entry == NULL) continue;
    size_t slot = page_slot(entry->number, capacity);
    while (table[slot] != NULL) slot = (slot + 1) & (capacity - 1);
    table[slot] = entry;
  }
  free(pages);
  pages = table;
  page_capacity = capacity;
}

static struct page *page_find(uint64_t addr, int create) {
  uint64_t number = (addr & ADDR_MASK) >> PAGE_SHIFT;
  if (last_page != NULL && last_page->number == number) return last_page;
  if (page_capacity == 0) {
    if (!create) return NULL;
    page_table_grow();
  }
  size_t slot = page_slot(number, page_capacity);
  while (pages[slot] != NULL) {
    if (pages[slot]->number == number) {
      last_page = pages[slot];
      return last_page;
    }
    slot = (slot + 1) & (page_capacity - 1);
  }
  if (!create) return NULL;
  if (2 * (page_count + 1) > page_capacity) {
    page_table_grow();
    return page_find(addr, create);
  }
  struct page *entry = (struct page *)calloc(1, sizeof(*entry));
  if (entry == NULL) abort();
  entry->number = number;
  pages[slot] = entry;
  page_count++;
  last_page = entry;
  return entry;
}

uint8_t mpim_image_read(uint64_t addr, uint8_t *known) {
  const struct page *entry = page_find(addr, 0);
  unsigned offset = (unsigned)(addr & (PAGE_BYTES - 1));
  if (entry == NULL) {
    *known = 1;
    return 0;
  }
  *known = !((entry->unknown[offset >> 3] >> (offset & 7)) & 1);
  return entry->data[offset];
}

void mpim_image_write(uint64_t addr, uint8_t value, int known) {
  struct page *entry = page_find(addr, 1);
  unsigned offset = (unsigned)(addr & (PAGE_BYTES - 1));
  entry->data[offset] = value;
  if (known)
    entry->unknown[offset >> 3] &= (uint8_t)~(1u << (offset & 7));
  else
    entry->unknown[offset >> 3] |= (uint8_t)(1u << (offset & 7));
}

void mpim_image_forget(uint64_t addr, uint64_t bytes) {
  for (uint64_t i = 0; i < bytes; i++) mpim_image_write((addr + i) & ADDR_MASK, 0, 0);
}

void mpim_image_clear(void) {
  for (size_t i = 0; i < page_capacity; i++) free(pages[i]);
  free(pages);
  pages = NULL;
  last_page = NULL;
  page_capacity = 0;
  page_count = 0;
}

void mpim_image_load(uint64_t addr, uint32_t length, uint8_t *bytes, uint8_t *known) {
  uint32_t done = 0;
  while (done < length) {
    uint64_t at = (addr + done) & ADDR_MASK;
    unsigned offset = (unsigned)(at & (PAGE_BYTES - 1));
    uint32_t chunk = PAGE_BYTES - offset;
    const struct page *entry = page_find(at, 0);
    if (chunk > length - done) chunk = length - done;
    if (entry == NULL) {
      memset(bytes + done, 0, chunk);
      memset(known + done, 1, chunk);
    } else {
      memcpy(bytes + done, entry->data + offset, chunk);
      for (uint32_t i = 0; i < chunk; i++)
        known[done + i] = !((entry->unknown[(offset + i) >> 3] >> ((offset + i) & 7)) & 1);
    }
    done += chunk;
  }
}

void mpim_image_store(uint64_t addr, uint32_t length, const uint8_t *bytes, const uint8_t *known) {
  uint32_t done = 0;
  while (done < length) {
    uint64_t at = (addr + done) & ADDR_MASK;
    unsigned offset = (unsigned)(at & (PAGE_BYTES - 1));
    uint32_t chunk = PAGE_BYTES - offset;
    struct page *entry = page_find(at, 1);
    if (chunk > length - done) chunk = length - done;
    memcpy(entry->data + offset, bytes + done, chunk);
    for (uint32_t i = 0; i < chunk; i++) {
      uint8_t bit = (uint8_t)(1u << ((offset + i) & 7));
      if (known[done + i])
        entry->unknown[(offset + i) >> 3] &= (uint8_t)~bit;
      else
        entry->unknown[(offset + i) >> 3] |= bit;
    }
    done += chunk;
  }
}
