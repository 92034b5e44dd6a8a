#include <stdlib.h>
#include <string.h>

#include "ajg_model.h"

#define PAGE_BITS   12
#define PAGE_BYTES  (1u << PAGE_BITS)
#define ADDR_MASK   ((1ull << 40) - 1)
#define EMPTY_BYTE  0xA5
#define NO_KEY      UINT64_MAX

struct page_slot {
    uint64_t key;
    uint8_t *data;
};

static struct page_slot *slots;
static size_t slot_count;  /* power of two */
static size_t page_count;
static uint64_t last_key = NO_KEY;
static uint8_t *last_data;
static uint64_t version;

/* PAGE TABLE */
static size_t slot_index(uint64_t key)
{
    uint64_t h = key * 0x9E3779B97F4A7C15ull;
    return (size_t)(h >> 20) & (slot_count - 1);
}

static uint8_t *page_find(uint64_t key)
{
    size_t i;

    if (key == last_key)
        return last_data;
    if (slot_count == 0)
        return NULL;
    for (i = slot_index(key); slots[i].data; i = (i + 1) & (slot_count - 1)) {
        if (slots[i].key == key) {
            last_key = key;
            last_data = slots[i].data;
            return last_data;
        }
    }
    return NULL;
}

static void page_insert(uint64_t key, uint8_t *data)
{
    size_t i = slot_index(key);

    while (slots[i].data)
        i = (i + 1) & (slot_count - 1);
    slots[i].key = key;
    slots[i].data = data;
}

static void table_grow(void)
{
    struct page_slot *old = slots;
    size_t old_count = slot_count;
    size_t i;

    slot_count = old_count ? old_count * 2 : 1024;
    slots = (struct page_slot *)calloc(slot_count, sizeof *slots);
    if (!slots)
        abort();
    for (i = 0; i < old_count; i++)
        if (old[i].data)
            page_insert(old[i].key, old[i].data);
    free(old);
}

static uint8_t *page_get(uint64_t key)
{
    uint8_t *data = page_find(key);

    if (data)
        return data;
    if (2 * (page_count + 1) > slot_count)
        table_grow();
    data = (uint8_t *)malloc(PAGE_BYTES);
    if (!data)
        abort();
    memset(data, EMPTY_BYTE, PAGE_BYTES);
    page_insert(key, data);
    page_count++;
    last_key = key;
    last_data = data;
    return data;
}

/* BYTE ACCESS */
uint8_t ajg_mem_peek(uint64_t addr)
{
    uint8_t *data;

    addr &= ADDR_MASK;
    data = page_find(addr >> PAGE_BITS);
    return data ? data[addr & (PAGE_BYTES - 1)] : EMPTY_BYTE;
}

void ajg_mem_poke(uint64_t addr, uint8_t value)
{
    addr &= ADDR_MASK;
    page_get(addr >> PAGE_BITS)[addr & (PAGE_BYTES - 1)] = value;
    version++;
}

uint64_t ajg_mem_version(void)
{
    return version;
}

/* DPI-C */
void ajg_mem_clear(void)
{
    size_t i;

    for (i = 0; i < slot_count; i++)
        free(slots[i].data);
    free(slots);
    slots = NULL;
    slot_count = 0;
    page_count = 0;
    last_key = NO_KEY;
    last_data = NULL;
    version++;
    ajg_model_invalidate();
}

void ajg_mem_write8(long long addr, int value)
{
    ajg_mem_poke((uint64_t)addr, (uint8_t)value);
    ajg_model_invalidate();
}

int ajg_mem_read32(long long addr)
{
    uint64_t base = (uint64_t)addr;
    uint32_t word = 0;
    int i;

    for (i = 3; i >= 0; i--)
        word = (word << 8) | ajg_mem_peek(base + (uint64_t)i);
    return (int)word;
}
