#include <stdlib.h>
#include <string.h>

#include "hbf_model_core.h"

struct memory_entry {
  uint64_t key;
  uint32_t data;
  uint32_t mask;
  uint32_t generation;
  int used;
};

static struct memory_entry *table;
static size_t capacity;
static size_t used_count;
static uint32_t generation = 1;
static uint64_t *expect_keys;
static int expect_count;
static int expect_capacity;

static size_t slot_of(uint64_t key)
{
  uint64_t hash = key * 0x9e3779b97f4a7c15ull;

  return (size_t)(hash >> 20) & (capacity - 1);
}

static struct memory_entry *lookup(uint64_t key, int create);

static void grow(void)
{
  struct memory_entry *old = table;
  size_t old_capacity = capacity;
  size_t i;

  capacity = capacity ? capacity * 2 : 65536;
  table = calloc(capacity, sizeof(*table));
  used_count = 0;
  for (i = 0; i < old_capacity; i++) {
    if (old[i].used) {
      struct memory_entry *entry = lookup(old[i].key, 1);
      *entry = old[i];
    }
  }
  free(old);
}

static struct memory_entry *lookup(uint64_t key, int create)
{
  size_t slot;

  if (create && (used_count + 1) * 2 > capacity)
    grow();
  if (!capacity)
    return NULL;
  slot = slot_of(key);
  while (table[slot].used) {
    if (table[slot].key == key)
      return &table[slot];
    slot = (slot + 1) & (capacity - 1);
  }
  if (!create)
    return NULL;
  table[slot].used = 1;
  table[slot].key = key;
  table[slot].data = 0;
  table[slot].mask = 0xffffffffu;
  table[slot].generation = 0;
  used_count++;
  return &table[slot];
}

void hbf_memory_reset(void)
{
  free(table);
  table = NULL;
  capacity = 0;
  used_count = 0;
  expect_count = 0;
  generation++;
}

void hbf_memory_preload(uint64_t addr, uint32_t data)
{
  lookup(addr >> 2, 1)->data = data;
}

uint32_t hbf_memory_read(uint64_t addr)
{
  struct memory_entry *entry = lookup(addr >> 2, 0);

  return entry ? entry->data : 0;
}

void hbf_memory_write(uint64_t addr, uint32_t data, uint32_t mask)
{
  struct memory_entry *entry = lookup(addr >> 2, 1);

  entry->data = data;
  entry->mask = mask;
  if (entry->generation != generation) {
    entry->generation = generation;
    if (expect_count == expect_capacity) {
      expect_capacity = expect_capacity ? expect_capacity * 2 : 4096;
      expect_keys = realloc(expect_keys, expect_capacity * sizeof(*expect_keys));
    }
    expect_keys[expect_count++] = addr >> 2;
  }
}

int hbf_memory_expect_count(void)
{
  return expect_count;
}

void hbf_memory_expect_get(int index, uint64_t *addr, uint32_t *data, uint32_t *mask)
{
  struct memory_entry *entry;

  if (index < 0 || index >= expect_count) {
    *addr = 0;
    *data = 0;
    *mask = 0;
    return;
  }
  entry = lookup(expect_keys[index], 0);
  *addr = expect_keys[index] << 2;
  *data = entry->data;
  *mask = entry->mask;
}

void hbf_memory_expect_clear(void)
{
  expect_count = 0;
  generation++;
}

uint32_t hbf_memory_mask(uint64_t addr)
{
  struct memory_entry *entry = lookup(addr >> 2, 0);

  return entry ? entry->mask : 0xffffffffu;
}
