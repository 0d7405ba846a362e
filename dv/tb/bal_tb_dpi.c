/* Testbench glue to the reference model */

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "../fer/bal_fer_points.h"
#include "bal_channel.h"
#include "bal_model.h"
#include "bal_regs.h"

#define MEM_PAGE_BITS 12
#define MEM_PAGE_BYTES (1u << MEM_PAGE_BITS)
#define MEM_HASH_SIZE 8192
#define MAX_CODES 64
#define MAX_REGIONS 65536
#define MAX_JOBS 16384
#define MAX_STAGED 256
#define BEAT_BYTES 32
#define GAP_BYTES 96

enum region_kind { REGION_NONE = 0, REGION_SRC, REGION_DST, REGION_SQ, REGION_CQ, REGION_FLASH };

enum job_kind { JOB_DECODE = 0, JOB_ENCODE, JOB_INVALID };

typedef struct mem_page {
    uint64_t key;
    uint8_t data[MEM_PAGE_BYTES];
    uint16_t owner[MEM_PAGE_BYTES];
    struct mem_page *next;
} mem_page_t;

typedef struct {
    uint64_t lo;
    uint64_t hi;
    int kind;
    int job;
    int active;
    int no_read;
} region_t;

typedef struct {
    int used;
    int kind;
    int code;
    int slot;
    int tag;
    int tag_bound;
    int recorded;
    int retired;
    uint64_t src;
    uint64_t dst;
    int src_bytes;
    int dst_bytes;
    int src_region;
    int dst_region;
    uint8_t *dst_fill;
    uint8_t *expect;
    uint8_t *decoded_frame;
    int expect_status;
    int expect_invalid;
    bal_decode_result_t result;
    int pending_bursts;
    int64_t last_data_b_cycle;
    int64_t src_bytes_read;
    int64_t dst_bytes_written;
    int bit_errors;
    int ring;
    int accept;
    int64_t bind_order;
    int64_t record_addr;
    int64_t record_issue;
    int core;
    int64_t dispatch_cycle;
    uint8_t *sent;
    int expect_rung;
    int recover;
} job_t;

typedef struct {
    int used;
    int count;
    uint64_t addr[16];
    uint8_t data[16][BEAT_BYTES];
    uint32_t strb[16];
} staged_t;

typedef struct {
    char name[64];
    bal_code_t code;
} named_code_t;

static mem_page_t *mem_hash[MEM_HASH_SIZE];
static region_t regions[MAX_REGIONS];
static int region_count = 1;
static job_t jobs[MAX_JOBS];
static int job_count;
static staged_t staged[MAX_STAGED];
static named_code_t codes[MAX_CODES];
static int code_count;
static int8_t llr_tables[BAL_LLR_TABLES][BAL_LLR_ENTRIES];
static int nm = 16;
static int error_count;
static uint64_t rng_state = 0x9E3779B97F4A7C15ull;
static uint64_t alloc_next = 0x0000004280000000ull;
static int64_t bind_count;
static uint64_t fer_seed = 1;
static uint64_t fer_state[BAL_FER_POINTS];
static int symbol_error_count;
static int symbol_error_index[BAL_N_MAX];
static int symbol_error_value[BAL_N_MAX];

/* Error reporting */

void tb_error(const char *message)
{
    error_count++;
    printf("ERROR: %s\n", message);
    fflush(stdout);
}

static void fail(const char *format, ...)
{
    char text[512];
    va_list args;

    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    tb_error(text);
}

int tb_errors(void)
{
    return error_count;
}

/* Random numbers */

static uint64_t rng_next(void)
{
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 0x2545F4914F6CDD1Dull;
}

static int rng_below(int limit)
{
    return limit <= 1 ? 0 : (int)(rng_next() % (uint64_t)limit);
}

/* Sparse memory */

static uint8_t fill_byte(uint64_t addr)
{
    uint64_t x = addr * 0x9E3779B97F4A7C15ull;
    return (uint8_t)(x >> 56);
}

static mem_page_t *page_find(uint64_t addr, int create)
{
    uint64_t key = addr >> MEM_PAGE_BITS;
    unsigned bucket = (unsigned)((key * 0x9E3779B97F4A7C15ull) >> 51) % MEM_HASH_SIZE;
    mem_page_t *page;

    for (page = mem_hash[bucket]; page; page = page->next)
        if (page->key == key)
            return page;
    if (!create)
        return NULL;
    page = calloc(1, sizeof *page);
    page->key = key;
    for (unsigned i = 0; i < MEM_PAGE_BYTES; i++)
        page->data[i] = fill_byte((key << MEM_PAGE_BITS) + i);
    page->next = mem_hash[bucket];
    mem_hash[bucket] = page;
    return page;
}

static uint8_t mem_get(uint64_t addr)
{
    mem_page_t *page = page_find(addr, 0);

    return page ? page->data[addr & (MEM_PAGE_BYTES - 1)] : fill_byte(addr);
}

static void mem_put(uint64_t addr, uint8_t value)
{
    page_find(addr, 1)->data[addr & (MEM_PAGE_BYTES - 1)] = value;
}

static int mem_owner(uint64_t addr)
{
    mem_page_t *page = page_find(addr, 0);

    return page ? page->owner[addr & (MEM_PAGE_BYTES - 1)] : 0;
}

static void mem_get_block(uint64_t addr, uint8_t *bytes, int count)
{
    for (int i = 0; i < count; i++)
        bytes[i] = mem_get(addr + (uint64_t)i);
}

static void mem_put_block(uint64_t addr, const uint8_t *bytes, int count)
{
    for (int i = 0; i < count; i++)
        mem_put(addr + (uint64_t)i, bytes[i]);
}

void tb_mem_reset(void)
{
    for (int b = 0; b < MEM_HASH_SIZE; b++) {
        while (mem_hash[b]) {
            mem_page_t *next = mem_hash[b]->next;
            free(mem_hash[b]);
            mem_hash[b] = next;
        }
    }
    region_count = 1;
}

void tb_mem_fill(long long addr, int bytes, int value)
{
    for (int i = 0; i < bytes; i++)
        mem_put((uint64_t)addr + (uint64_t)i, (uint8_t)value);
}

int tb_mem_read32(long long addr)
{
    uint32_t value = 0;

    for (int i = 0; i < 4; i++)
        value |= (uint32_t)mem_get((uint64_t)addr + (uint64_t)i) << (8 * i);
    return (int)value;
}

void tb_mem_write32(long long addr, int value)
{
    for (int i = 0; i < 4; i++)
        mem_put((uint64_t)addr + (uint64_t)i, (uint8_t)((uint32_t)value >> (8 * i)));
}

/* Regions own bytes, so a write can be traced to a job */

static int region_add(uint64_t lo, int bytes, int kind, int job, int no_read)
{
    int id = region_count;

    if (region_count >= MAX_REGIONS) {
        fail("testbench region table full");
        return 0;
    }
    region_count++;
    regions[id].lo = lo;
    regions[id].hi = lo + (uint64_t)bytes;
    regions[id].kind = kind;
    regions[id].job = job;
    regions[id].active = 1;
    regions[id].no_read = no_read;
    for (int i = 0; i < bytes; i++) {
        mem_page_t *page = page_find(lo + (uint64_t)i, 1);
        page->owner[(lo + (uint64_t)i) & (MEM_PAGE_BYTES - 1)] = (uint16_t)id;
    }
    return id;
}

int tb_region_ring(long long addr, int bytes, int completion)
{
    return region_add((uint64_t)addr, bytes, completion ? REGION_CQ : REGION_SQ, -1, 0);
}

void tb_region_disable(int id)
{
    if (id > 0 && id < region_count)
        regions[id].active = 0;
}

/* Buffers start anywhere in a fresh page so that bursts cross 4 KiB edges */
long long tb_alloc(int bytes, int align)
{
    uint64_t base = (alloc_next + MEM_PAGE_BYTES - 1) & ~(uint64_t)(MEM_PAGE_BYTES - 1);
    uint64_t offset = (uint64_t)rng_below((int)MEM_PAGE_BYTES);

    if (align > 1)
        offset &= ~(uint64_t)(align - 1);
    if (align == 0)
        offset = 0;
    alloc_next = base + offset + (uint64_t)bytes + GAP_BYTES;
    return (long long)(base + offset);
}

long long tb_alloc_ring(int bytes)
{
    uint64_t base = (alloc_next + MEM_PAGE_BYTES - 1) & ~(uint64_t)(MEM_PAGE_BYTES - 1);

    alloc_next = base + (uint64_t)bytes + MEM_PAGE_BYTES;
    return (long long)base;
}

/* AXI memory model hooks */

void tb_mem_read_beat(long long addr, svBitVecVal *data)
{
    uint64_t base = (uint64_t)addr & ~(uint64_t)(BEAT_BYTES - 1);

    for (int w = 0; w < BEAT_BYTES / 4; w++)
        data[w] = 0;
    for (int i = 0; i < BEAT_BYTES; i++) {
        uint64_t a = base + (uint64_t)i;
        int owner = mem_owner(a);
        data[i / 4] |= (svBitVecVal)mem_get(a) << (8 * (i % 4));
        if (owner && regions[owner].active) {
            if (regions[owner].no_read)
                fail("read of 0x%llx, a buffer of job %d that must not be read", (unsigned long long)a,
                     regions[owner].job);
            if (regions[owner].kind == REGION_SRC && regions[owner].job >= 0)
                jobs[regions[owner].job].src_bytes_read++;
        }
    }
}

void tb_mem_corrupt_beat(svBitVecVal *data)
{
    for (int w = 0; w < BEAT_BYTES / 4; w++)
        data[w] = (svBitVecVal)rng_next();
}

static int burst_job(uint64_t addr, int len)
{
    uint64_t base = addr & ~(uint64_t)(BEAT_BYTES - 1);

    for (uint64_t a = base; a < base + (uint64_t)BEAT_BYTES * (uint64_t)(len + 1); a += 8) {
        int owner = mem_owner(a);
        if (owner && regions[owner].active && regions[owner].kind == REGION_DST)
            return regions[owner].job;
    }
    return -1;
}

void tb_mem_write_issue(long long addr, int len)
{
    int job = burst_job((uint64_t)addr, len);

    if (job >= 0)
        jobs[job].pending_bursts++;
}

int tb_mem_stage_open(void)
{
    for (int s = 0; s < MAX_STAGED; s++) {
        if (!staged[s].used) {
            staged[s].used = 1;
            staged[s].count = 0;
            return s;
        }
    }
    fail("testbench write staging full");
    return 0;
}

void tb_mem_stage_beat(int handle, long long addr, const svBitVecVal *data, const svBitVecVal *strb)
{
    staged_t *s = &staged[handle];

    if (s->count >= 16) {
        fail("write burst with more than 16 beats");
        return;
    }
    s->addr[s->count] = (uint64_t)addr & ~(uint64_t)(BEAT_BYTES - 1);
    for (int i = 0; i < BEAT_BYTES; i++)
        s->data[s->count][i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    s->strb[s->count] = strb[0];
    s->count++;
}

static int dst_matches(const job_t *job, const uint8_t *expect, int bytes, int *first);

/* Whether a record's fields fit what the job may report */
static int record_fits(const job_t *job, const uint32_t word[4])
{
    int status = (int)BAL_FIELD_GET(word[0], BAL_CPL_STATUS);
    int first;

    if (job->ring >= 0 && (int)BAL_FIELD_GET(word[3], BAL_CPL_RING) != job->ring)
        return 0;
    if (job->accept ? !((job->accept >> status) & 1) : status != job->expect_status)
        return 0;
    if (job->kind == JOB_DECODE && (status == BAL_OK || status == BAL_UNCORRECTABLE))
        return (int)BAL_FIELD_GET(word[1], BAL_CPL_ITERATIONS) == job->result.iterations &&
               (int)BAL_FIELD_GET(word[2], BAL_CPL_ZERO_TO_ONE) == job->result.zero_to_one &&
               (int)BAL_FIELD_GET(word[2], BAL_CPL_ONE_TO_ZERO) == job->result.one_to_zero;
    if (job->kind == JOB_ENCODE && status == BAL_OK)
        return dst_matches(job, job->expect, job->dst_bytes, &first);
    return 1;
}

/* Whether every data write of the job had its response before aw_cycle */
static int record_after_data(const job_t *job, int64_t aw_cycle)
{
    return job->pending_bursts == 0 && job->last_data_b_cycle < aw_cycle;
}

/* Whether the destination already holds the model's output */
static int data_as_expected(const job_t *job)
{
    int first;

    return job->expect && !job->expect_invalid && dst_matches(job, job->expect, job->dst_bytes, &first);
}

/* Record against data. Jobs that share a tag are told apart by ring and by
   the record's other fields, preferring one whose data writes have all had
   their responses and then one whose data matches, oldest first. Every data
   write of the chosen job must have had its response before the record's
   address was issued. The job is marked with the record's address, which
   the scoreboard uses to pick the same job. */
static void check_record_order(uint64_t addr, int64_t aw_cycle)
{
    uint32_t word[4] = {0, 0, 0, 0};
    job_t *best = NULL;
    job_t *oldest = NULL;
    int best_score = -1;

    for (int w = 0; w < 4; w++)
        for (int i = 0; i < 4; i++)
            word[w] |= (uint32_t)mem_get(addr + (uint64_t)(4 * w + i)) << (8 * i);
    uint32_t tag = BAL_FIELD_GET(word[0], BAL_CPL_TAG);

    for (int j = 0; j < job_count; j++) {
        job_t *job = &jobs[j];
        int score;
        if (!job->used || !job->tag_bound || job->recorded || job->tag != (int)tag)
            continue;
        if (!oldest || job->bind_order < oldest->bind_order)
            oldest = job;
        if (!record_fits(job, word))
            continue;
        score = 2 * record_after_data(job, aw_cycle) + data_as_expected(job);
        if (score > best_score || (score == best_score && job->bind_order < best->bind_order)) {
            best = job;
            best_score = score;
        }
    }
    if (!oldest)
        return;
    if (!best) {
        /* nothing fits, so the scoreboard reports the oldest job's mismatch */
        best = oldest;
    } else if (best->pending_bursts != 0) {
        fail("record for tag 0x%x written while a data write of its job still waits for its response", tag);
    } else if (!record_after_data(best, aw_cycle)) {
        fail("record for tag 0x%x issued at cycle %lld before its data response at cycle %lld", tag,
             (long long)aw_cycle, (long long)best->last_data_b_cycle);
    }
    best->recorded = 1;
    best->record_addr = (int64_t)addr;
    best->record_issue = aw_cycle;
}

int tb_mem_stage_close(int handle, int commit, long long aw_cycle, long long b_cycle)
{
    staged_t *s = &staged[handle];
    uint64_t records[16 * 2];
    int record_count = 0;
    int job_seen = -1;

    for (int b = 0; b < s->count && commit; b++) {
        for (int i = 0; i < BEAT_BYTES; i++) {
            if (!((s->strb[b] >> i) & 1))
                continue;
            uint64_t a = s->addr[b] + (uint64_t)i;
            int owner = mem_owner(a);
            region_t *region = &regions[owner];
            if (!owner || !region->active) {
                fail("write to 0x%llx, outside every destination buffer and the completion ring",
                     (unsigned long long)a);
                continue;
            }
            if (region->kind == REGION_DST) {
                job_t *job = &jobs[region->job];
                if (job->recorded || job->retired)
                    fail("write to 0x%llx in the buffer of tag 0x%x after its completion record",
                         (unsigned long long)a, job->tag);
                if (job->kind == JOB_INVALID)
                    fail("write to 0x%llx in the buffer of invalid job tag 0x%x", (unsigned long long)a, job->tag);
                job->dst_bytes_written++;
                job_seen = region->job;
            } else if (region->kind == REGION_CQ) {
                uint64_t record = a & ~(uint64_t)(BAL_CPL_BYTES - 1);
                if (record_count == 0 || records[record_count - 1] != record)
                    records[record_count++] = record;
            } else {
                fail("write to 0x%llx in a source buffer or submission ring", (unsigned long long)a);
            }
            mem_put(a, s->data[b][i]);
        }
    }
    for (int r = 0; r < record_count; r++)
        check_record_order(records[r], aw_cycle);

    if (s->count > 0) {
        int job = burst_job(s->addr[0], s->count - 1);
        if (job < 0)
            job = job_seen;
        if (job >= 0) {
            if (jobs[job].pending_bursts > 0)
                jobs[job].pending_bursts--;
            if (b_cycle > jobs[job].last_data_b_cycle)
                jobs[job].last_data_b_cycle = b_cycle;
        }
    }
    s->used = 0;
    return record_count;
}

/* Codes */

/* Code list fields, in either "name value" or "name=value" form */
static int set_code_field(bal_code_t *code, const char *name, int value)
{
    if (!strcmp(name, "z"))
        code->z = value;
    else if (!strcmp(name, "dc"))
        code->dc = value;
    else if (!strcmp(name, "shortening"))
        code->shortening = value;
    else if (!strcmp(name, "limit") || !strcmp(name, "iter_limit"))
        code->iter_limit = value;
    else if (!strcmp(name, "offset") || !strcmp(name, "vnp_offset"))
        code->vnp_offset = value;
    else if (!strcmp(name, "hard_table"))
        code->hard_table = value;
    else
        return 0;
    return 1;
}

static int parse_codes(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[4096];
    named_code_t *current = NULL;

    if (!file) {
        fail("cannot open the code list %s", path);
        return 0;
    }
    while (fgets(line, sizeof line, file)) {
        char *text = line;
        char key[64];
        int used = 0;

        while (*text == ' ' || *text == '\t')
            text++;
        if (*text == '#' || *text == '\n' || *text == 0)
            continue;
        if (sscanf(text, "%63s%n", key, &used) != 1)
            continue;
        text += used;
        if (!strcmp(key, "code")) {
            char field[64];
            if (code_count >= MAX_CODES) {
                fail("too many codes in %s", path);
                break;
            }
            current = &codes[code_count++];
            memset(current, 0, sizeof *current);
            current->code.valid = 1;
            current->code.iter_limit = 20;
            current->code.hard_table = (5 * code_count + 1) % BAL_LLR_TABLES;
            if (sscanf(text, "%63s%n", current->name, &used) == 1)
                text += used;

            /* the rest of the line is name=value pairs */
            while (sscanf(text, "%63s%n", field, &used) == 1) {
                char *equals = strchr(field, '=');
                text += used;
                if (!equals)
                    continue;
                *equals = 0;
                set_code_field(&current->code, field, atoi(equals + 1));
            }
            continue;
        }
        if (!current)
            continue;
        if (set_code_field(&current->code, key, atoi(text)))
            continue;
        if (!strncmp(key, "shift", 5) || !strncmp(key, "coef", 4)) {
            int row = key[strlen(key) - 1] - '0';
            int *dest = key[0] == 's' ? current->code.shift[row & 1] : current->code.coef[row & 1];
            int limit = key[0] == 's' ? BAL_INFO_COLS_MAX : BAL_DC_MAX;
            for (int b = 0; b < limit; b++) {
                int value;
                if (sscanf(text, "%d%n", &value, &used) != 1)
                    break;
                dest[b] = value;
                text += used;
            }
        }
    }
    fclose(file);
    for (int c = 0; c < code_count; c++)
        if (!bal_code_valid(&codes[c].code))
            fail("code %s in %s is not valid", codes[c].name, path);
    return code_count;
}

int tb_codes_load(const char *path)
{
    code_count = 0;
    return parse_codes(path);
}

int tb_code_count(void)
{
    return code_count;
}

int tb_code_find(const char *name)
{
    for (int c = 0; c < code_count; c++)
        if (!strcmp(codes[c].name, name))
            return c;
    return -1;
}

/* Index of a solvable code of exactly N symbols with the given dc and
   shortening, the nominal code first, or -1 */
int tb_code_find_shape(int n, int dc, int shortening)
{
    int named = tb_code_find("nominal");

    if (named >= 0 && bal_code_n(&codes[named].code) == n && codes[named].code.dc == dc &&
        codes[named].code.shortening == shortening && !bal_code_singular(&codes[named].code))
        return named;
    for (int c = 0; c < code_count; c++)
        if (bal_code_n(&codes[c].code) == n && codes[c].code.dc == dc && codes[c].code.shortening == shortening &&
            !bal_code_singular(&codes[c].code))
            return c;
    return -1;
}

/* Copy a code, optionally with a singular staircase (rho = 1) */
int tb_code_derive(int base, int singular, int iter_limit, int vnp_offset, int hard_table)
{
    named_code_t *copy;

    if (code_count >= MAX_CODES || base < 0 || base >= code_count) {
        fail("cannot derive a code from index %d", base);
        return -1;
    }
    char base_name[64];

    copy = &codes[code_count];
    *copy = codes[base];
    memcpy(base_name, codes[base].name, sizeof base_name);
    snprintf(copy->name, sizeof copy->name, "%.40s_%s", base_name, singular ? "singular" : "variant");
    if (singular) {
        int a = copy->code.dc - 2;
        int b = copy->code.dc - 1;
        copy->code.coef[0][a] = 1;
        copy->code.coef[1][a] = 1;
        copy->code.coef[0][b] = 1;
        copy->code.coef[1][b] = 1;
        if (!bal_code_singular(&copy->code))
            fail("derived code is not singular");
    }
    if (iter_limit > 0)
        copy->code.iter_limit = iter_limit;
    if (vnp_offset >= 0)
        copy->code.vnp_offset = vnp_offset;
    if (hard_table >= 0)
        copy->code.hard_table = hard_table;
    return code_count++;
}

int tb_code_singular(int code)
{
    return bal_code_singular(&codes[code].code);
}

int tb_code_user_bytes(int code)
{
    return bal_user_bytes(&codes[code].code);
}

int tb_code_frame_bytes(int code)
{
    return bal_frame_bytes(&codes[code].code);
}

int tb_code_dc(int code)
{
    return codes[code].code.dc;
}

int tb_code_iter_limit(int code)
{
    return codes[code].code.iter_limit;
}

const char *tb_code_name(int code)
{
    return codes[code].name;
}

/* Word w of the register writes that stage a code and commit it to a slot,
   returning 0 past the end */
int tb_slot_word(int code, int slot, int word, int *addr, int *data)
{
    const bal_code_t *c = &codes[code].code;

    if (word == 0) {
        *addr = BAL_REG_STG_GEOMETRY;
        *data = (int)(BAL_FIELD_PUT(c->z, BAL_STG_Z) | BAL_FIELD_PUT(c->dc, BAL_STG_DC) |
                      BAL_FIELD_PUT(c->shortening, BAL_STG_SHORTENING));
        return 1;
    }
    if (word == 1) {
        *addr = BAL_REG_STG_DECODE;
        *data = (int)(BAL_FIELD_PUT(c->iter_limit, BAL_STG_ITER_LIMIT) |
                      BAL_FIELD_PUT(c->vnp_offset, BAL_STG_VNP_OFFSET) |
                      BAL_FIELD_PUT(c->hard_table, BAL_STG_HARD_TABLE));
        return 1;
    }
    word -= 2;
    if (word < 2 * 2 * BAL_STG_WORDS_PER_ROW) {
        int coef = word >= 2 * BAL_STG_WORDS_PER_ROW;
        int row = (word / BAL_STG_WORDS_PER_ROW) & 1;
        int w = word % BAL_STG_WORDS_PER_ROW;
        uint32_t value = 0;
        for (int i = 0; i < 4; i++) {
            int column = 4 * w + i;
            uint32_t field = 0;
            if (coef && column < c->dc)
                field = (uint32_t)c->coef[row][column] & BAL_STG_COEF_BYTE_MASK;
            if (!coef && column < c->dc - 2)
                field = (uint32_t)c->shift[row][column] & BAL_STG_SHIFT_BYTE_MASK;
            value |= field << (8 * i);
        }
        *addr = (int)(coef ? BAL_REG_STG_COEF(row, w) : BAL_REG_STG_SHIFT(row, w));
        *data = (int)value;
        return 1;
    }
    if (word == 2 * 2 * BAL_STG_WORDS_PER_ROW) {
        *addr = BAL_REG_SLOT_COMMIT;
        *data = (int)(slot & BAL_SLOT_COMMIT_SLOT_MASK);
        return 1;
    }
    return 0;
}

/* LLR tables */

void tb_llr_set(int table, int entry, int value)
{
    llr_tables[table][entry] = (int8_t)value;
}

int tb_llr_word(int table, int word)
{
    uint32_t value = 0;

    for (int i = 0; i < 4; i++)
        value |= ((uint32_t)(uint8_t)llr_tables[table][4 * word + i] & BAL_LLR_ENTRY_MASK) << (8 * i);
    return (int)value;
}

/* Register map */

int tb_reg(const char *name, int index)
{
    static const struct {
        const char *name;
        unsigned offset;
    } fixed[] = {
        {"ID", BAL_REG_ID},
        {"BUILD", BAL_REG_BUILD},
        {"CTRL", BAL_REG_CTRL},
        {"STATUS", BAL_REG_STATUS},
        {"ERR_STATUS", BAL_REG_ERR_STATUS},
        {"IRQ_ENABLE", BAL_REG_IRQ_ENABLE},
        {"IRQ_STATUS", BAL_REG_IRQ_STATUS},
        {"COAL_COUNT", BAL_REG_COAL_COUNT},
        {"COAL_TIME", BAL_REG_COAL_TIME},
        {"ABORT", BAL_REG_ABORT},
        {"RR_EPOCH", BAL_REG_RR_EPOCH},
        {"RR_TIMEOUT", BAL_REG_RR_TIMEOUT},
        {"CQ_BASE_LO", BAL_REG_CQ_BASE_LO},
        {"CQ_BASE_HI", BAL_REG_CQ_BASE_HI},
        {"CQ_SIZE", BAL_REG_CQ_SIZE},
        {"CQ_HEAD", BAL_REG_CQ_HEAD},
        {"CQ_TAIL", BAL_REG_CQ_TAIL},
        {"CQ_ERROR", BAL_REG_CQ_ERROR},
        {"STAT_OK", BAL_REG_STAT_OK},
        {"STAT_UNCORR", BAL_REG_STAT_UNCORR},
        {"STAT_AXI_ERROR", BAL_REG_STAT_AXI_ERROR},
        {"STAT_ABORTED", BAL_REG_STAT_ABORTED},
        {"STAT_ZERO_TO_ONE_LO", BAL_REG_STAT_ZERO_TO_ONE_LO},
        {"STAT_ZERO_TO_ONE_HI", BAL_REG_STAT_ZERO_TO_ONE_HI},
        {"STAT_ONE_TO_ZERO_LO", BAL_REG_STAT_ONE_TO_ZERO_LO},
        {"STAT_ONE_TO_ZERO_HI", BAL_REG_STAT_ONE_TO_ZERO_HI},
        {"STAT_CLEAR", BAL_REG_STAT_CLEAR},
        {"RR_STALE", BAL_REG_RR_STALE},
        {"STG_GEOMETRY", BAL_REG_STG_GEOMETRY},
        {"STG_DECODE", BAL_REG_STG_DECODE},
        {"SLOT_COMMIT", BAL_REG_SLOT_COMMIT},
        {"SLOT_VALID", BAL_REG_SLOT_VALID},
        {"SLOT_BUSY", BAL_REG_SLOT_BUSY},
    };

    for (unsigned i = 0; i < sizeof fixed / sizeof fixed[0]; i++)
        if (!strcmp(name, fixed[i].name))
            return (int)fixed[i].offset;
    if (!strcmp(name, "SQ_BASE_LO"))
        return (int)BAL_REG_SQ_BASE_LO(index);
    if (!strcmp(name, "SQ_BASE_HI"))
        return (int)BAL_REG_SQ_BASE_HI(index);
    if (!strcmp(name, "SQ_SIZE"))
        return (int)BAL_REG_SQ_SIZE(index);
    if (!strcmp(name, "SQ_HEAD"))
        return (int)BAL_REG_SQ_HEAD(index);
    if (!strcmp(name, "SQ_TAIL"))
        return (int)BAL_REG_SQ_TAIL(index);
    if (!strcmp(name, "SQ_WEIGHT"))
        return (int)BAL_REG_SQ_WEIGHT(index);
    if (!strcmp(name, "SQ_ERROR"))
        return (int)BAL_REG_SQ_ERROR(index);
    if (!strcmp(name, "STAT_CORE_BUSY_LO"))
        return (int)BAL_REG_STAT_CORE_BUSY_LO(index);
    if (!strcmp(name, "STAT_CORE_BUSY_HI"))
        return (int)BAL_REG_STAT_CORE_BUSY_HI(index);
    if (!strcmp(name, "STAT_HIST"))
        return (int)BAL_REG_STAT_HIST(index / BAL_STAT_HIST_BINS, index % BAL_STAT_HIST_BINS);
    if (!strcmp(name, "STG_SHIFT"))
        return (int)BAL_REG_STG_SHIFT(index / BAL_STG_WORDS_PER_ROW, index % BAL_STG_WORDS_PER_ROW);
    if (!strcmp(name, "STG_COEF"))
        return (int)BAL_REG_STG_COEF(index / BAL_STG_WORDS_PER_ROW, index % BAL_STG_WORDS_PER_ROW);
    if (!strcmp(name, "LLR_TABLE"))
        return (int)BAL_REG_LLR_TABLE(index / 2, index % 2);
    fail("unknown register %s", name);
    return 0xFFFF;
}

int tb_const(const char *name)
{
    static const struct {
        const char *name;
        uint32_t value;
    } table[] = {
        {"ID_VALUE", BAL_ID_VALUE},
        {"CTRL_ENABLE", BAL_CTRL_ENABLE},
        {"CTRL_HALT", BAL_CTRL_HALT},
        {"STATUS_IDLE", BAL_STATUS_IDLE},
        {"STATUS_BUSY", BAL_STATUS_BUSY},
        {"STATUS_CQ_STALLED", BAL_STATUS_CQ_STALLED},
        {"STATUS_SQ_STOPPED_SHIFT", BAL_STATUS_SQ_STOPPED_SHIFT},
        {"STATUS_JOBS_SHIFT", BAL_STATUS_JOBS_SHIFT},
        {"STATUS_JOBS_MASK", BAL_STATUS_JOBS_MASK},
        {"ERR_FETCH", BAL_ERR_FETCH},
        {"ERR_CPL", BAL_ERR_CPL},
        {"IRQ_CPL", BAL_IRQ_CPL},
        {"IRQ_ERR", BAL_IRQ_ERR},
        {"SQ_ERROR_STOPPED", BAL_SQ_ERROR_STOPPED},
        {"SQ_ERROR_RESTART", BAL_SQ_ERROR_RESTART},
        {"CQ_ERROR_STALLED", BAL_CQ_ERROR_STALLED},
        {"CQ_ERROR_RETRY", BAL_CQ_ERROR_RETRY},
        {"SLOT_COMMIT_CLEAR", BAL_SLOT_COMMIT_CLEAR},
        {"STAT_CLEAR_ALL", BAL_STAT_CLEAR_ALL},
        {"DESC_BYTES", BAL_DESC_BYTES},
        {"CPL_BYTES", BAL_CPL_BYTES},
        {"OP_ENCODE", BAL_OP_ENCODE},
        {"OP_DECODE_HARD", BAL_OP_DECODE_HARD},
        {"OP_DECODE_SOFT", BAL_OP_DECODE_SOFT},
        {"OP_RECOVER", BAL_OP_RECOVER},
        {"BUILD_CORES_SHIFT", BAL_BUILD_CORES_SHIFT},
        {"BUILD_CORES_MASK", BAL_BUILD_CORES_MASK},
        {"BUILD_CNPS_SHIFT", BAL_BUILD_CNPS_SHIFT},
        {"BUILD_CNPS_MASK", BAL_BUILD_CNPS_MASK},
        {"BUILD_NM_SHIFT", BAL_BUILD_NM_SHIFT},
        {"BUILD_NM_MASK", BAL_BUILD_NM_MASK},
        {"BUILD_LARGE_MASK", BAL_BUILD_LARGE_MASK},
    };

    for (unsigned i = 0; i < sizeof table / sizeof table[0]; i++)
        if (!strcmp(name, table[i].name))
            return (int)table[i].value;
    fail("unknown register constant %s", name);
    return 0;
}

/* Descriptors and completion records */

void tb_desc_write(long long addr, int opcode, int slot, int reads, int tag, int llr_table, int stride, long long src,
                   long long dst)
{
    bal_desc_t desc;
    uint8_t bytes[BAL_DESC_BYTES];

    /* fill fields the opcode does not use with noise, since they must be ignored */
    memset(&desc, 0, sizeof desc);
    if (opcode != BAL_OP_DECODE_SOFT) {
        reads = (int)(rng_next() & 15);
        llr_table = (int)(rng_next() & 31);
        stride = (int)rng_next();
    }
    desc.word0 = BAL_FIELD_PUT(opcode, BAL_DESC_OPCODE) | BAL_FIELD_PUT(slot, BAL_DESC_SLOT) |
                 BAL_FIELD_PUT(reads, BAL_DESC_READS) | BAL_FIELD_PUT(tag, BAL_DESC_TAG) |
                 ((uint32_t)rng_next() & 0x000000F8u);
    desc.word1 = BAL_FIELD_PUT(llr_table, BAL_DESC_LLR_TABLE) | ((uint32_t)rng_next() & ~BAL_DESC_LLR_TABLE_MASK);
    desc.word2 = (uint32_t)rng_next();
    desc.stride = (uint32_t)stride;
    desc.src = (uint64_t)src;
    desc.dst = (uint64_t)dst;
    for (int i = 0; i < 8; i++)
        desc.reserved[i] = (uint32_t)rng_next();

    for (int i = 0; i < 4; i++) {
        bytes[i] = (uint8_t)(desc.word0 >> (8 * i));
        bytes[4 + i] = (uint8_t)(desc.word1 >> (8 * i));
        bytes[8 + i] = (uint8_t)(desc.word2 >> (8 * i));
        bytes[12 + i] = (uint8_t)(desc.stride >> (8 * i));
    }
    for (int i = 0; i < 8; i++) {
        bytes[16 + i] = (uint8_t)(desc.src >> (8 * i));
        bytes[24 + i] = (uint8_t)(desc.dst >> (8 * i));
    }
    for (int w = 0; w < 8; w++)
        for (int i = 0; i < 4; i++)
            bytes[32 + 4 * w + i] = (uint8_t)(desc.reserved[w] >> (8 * i));
    mem_put_block((uint64_t)addr, bytes, BAL_DESC_BYTES);
}

/* RECOVER reason flags, RR_ERROR (19) and RR_TIMEOUT (20) */
#define CPL_RR_FLAGS 0x00180000u

/* Fields of the record at addr, returning 1 when its reserved bits are clear */
int tb_cpl_read(long long addr, int *tag, int *status, int *invalid, int *phase, int *iterations, int *rung,
                int *corrected, int *zero_to_one, int *one_to_zero, int *ring)
{
    uint32_t word[4] = {0, 0, 0, 0};

    for (int w = 0; w < 4; w++)
        for (int i = 0; i < 4; i++)
            word[w] |= (uint32_t)mem_get((uint64_t)addr + (uint64_t)(4 * w + i)) << (8 * i);
    *tag = (int)BAL_FIELD_GET(word[0], BAL_CPL_TAG);
    *status = (int)BAL_FIELD_GET(word[0], BAL_CPL_STATUS);
    *invalid = (word[0] & BAL_CPL_INVALID) != 0;
    *phase = (word[0] & BAL_CPL_PHASE) != 0;
    *iterations = (int)BAL_FIELD_GET(word[1], BAL_CPL_ITERATIONS);
    *rung = (int)BAL_FIELD_GET(word[1], BAL_CPL_RUNG);
    *corrected = (int)BAL_FIELD_GET(word[1], BAL_CPL_CORRECTED);
    *zero_to_one = (int)BAL_FIELD_GET(word[2], BAL_CPL_ZERO_TO_ONE);
    *one_to_zero = (int)BAL_FIELD_GET(word[2], BAL_CPL_ONE_TO_ZERO);
    *ring = (int)BAL_FIELD_GET(word[3], BAL_CPL_RING);
    if (word[0] & ~(BAL_CPL_TAG_MASK | BAL_CPL_STATUS_MASK | BAL_CPL_INVALID | BAL_CPL_PHASE | CPL_RR_FLAGS))
        return 0;
    if (word[1] & ~(BAL_CPL_ITERATIONS_MASK | BAL_CPL_RUNG_MASK | BAL_CPL_CORRECTED_MASK))
        return 0;
    if (word[2] & ~(BAL_CPL_ZERO_TO_ONE_MASK | BAL_CPL_ONE_TO_ZERO_MASK))
        return 0;
    if (word[3] & ~BAL_CPL_RING_MASK)
        return 0;
    return 1;
}

/* Jobs */

static job_t *job_new(int kind, int code, int slot)
{
    job_t *job;

    if (job_count >= MAX_JOBS) {
        fail("testbench job table full");
        job_count = 0;
    }
    job = &jobs[job_count++];
    free(job->dst_fill);
    free(job->expect);
    free(job->decoded_frame);
    free(job->sent);
    memset(job, 0, sizeof *job);
    job->used = 1;
    job->kind = kind;
    job->code = code;
    job->slot = slot;
    job->last_data_b_cycle = -1;
    job->ring = -1;
    job->record_addr = -1;
    job->record_issue = -1;
    job->core = -1;
    job->dispatch_cycle = -1;
    return job;
}

static void job_place_dst(job_t *job, int bytes, int align)
{
    job->dst_bytes = bytes;
    job->dst = (uint64_t)tb_alloc(bytes, align);
    job->dst_fill = malloc((size_t)bytes);
    for (int i = 0; i < bytes; i++)
        job->dst_fill[i] = (uint8_t)rng_next();
    mem_put_block(job->dst, job->dst_fill, bytes);
    job->dst_region = region_add(job->dst, bytes, REGION_DST, (int)(job - jobs), 0);
}

static void job_place_src(job_t *job, const uint8_t *bytes, int count, int align, int no_read)
{
    job->src_bytes = count;
    job->src = (uint64_t)tb_alloc(count, align);
    mem_put_block(job->src, bytes, count);
    job->src_region = region_add(job->src, count, REGION_SRC, (int)(job - jobs), no_read);
}

/* Set the unused bits of a last byte, which must be ignored on read */
static void dirty_tail(uint8_t *bytes, int symbols)
{
    int bits = 6 * symbols;

    if (bits % 8)
        bytes[bits / 8] |= (uint8_t)(rng_next() & ~((1u << (bits % 8)) - 1));
}

static void flip_distinct(uint8_t *frame, int bits, int count)
{
    uint8_t flipped[6 * BAL_N_MAX];

    memset(flipped, 0, sizeof flipped);
    if (count > bits)
        count = bits;
    for (int e = 0; e < count; e++) {
        int bit;
        do
            bit = rng_below(bits);
        while (flipped[bit]);
        flipped[bit] = 1;
        frame[bit / 8] ^= (uint8_t)(1u << (bit % 8));
    }
}

static void random_user(const bal_code_t *code, uint8_t *user)
{
    int count = bal_code_k(code) - code->shortening;
    uint8_t symbols[BAL_N_MAX];

    for (int m = 0; m < count; m++)
        symbols[m] = (uint8_t)(rng_next() & 63);
    bal_pack_symbols(symbols, count, user);
}

static void expect_decode(job_t *job, const uint8_t *frame)
{
    const bal_code_t *code = &codes[job->code].code;
    const int8_t *table = llr_tables[code->hard_table];
    int8_t *bit_llr = malloc((size_t)(6 * bal_code_stored(code)));
    int user_symbols = bal_code_k(code) - code->shortening;
    uint8_t symbols[BAL_N_MAX];
    const uint8_t *frames[1] = {frame};

    job->decoded_frame = calloc(1, (size_t)bal_frame_bytes(code));
    job->expect = calloc(1, (size_t)bal_user_bytes(code));
    bal_combine(code, 1, frames, table, bit_llr);
    bal_decode_bits(nm, code, bit_llr, job->decoded_frame, &job->result);
    bal_unpack_symbols(job->decoded_frame, user_symbols, symbols);
    bal_pack_symbols(symbols, user_symbols, job->expect);
    job->expect_status = job->result.status;
    free(bit_llr);
}

/* Flip bit_errors distinct frame bits of a codeword with random user data */
int tb_job_decode(int code_index, int slot, int bit_errors, int src_align, int dst_align)
{
    const bal_code_t *code = &codes[code_index].code;
    job_t *job = job_new(JOB_DECODE, code_index, slot);
    int frame_bytes = bal_frame_bytes(code);
    int bits = 6 * bal_code_stored(code);
    uint8_t user[BAL_N_MAX];
    uint8_t frame[BAL_N_MAX];

    random_user(code, user);
    if (bal_encode(code, user, frame) != 0)
        fail("decode job on singular code %s", codes[code_index].name);
    flip_distinct(frame, bits, bit_errors);
    job->bit_errors = bit_errors;
    dirty_tail(frame, bal_code_stored(code));
    expect_decode(job, frame);
    job_place_src(job, frame, frame_bytes, src_align, 0);
    job_place_dst(job, bal_user_bytes(code), dst_align);
    return (int)(job - jobs);
}

/* Symbol errors for the next tb_job_decode_symbols, by stored symbol index */
void tb_symbol_errors_clear(void)
{
    symbol_error_count = 0;
}

void tb_symbol_error_add(int stored_index, int value)
{
    if (symbol_error_count >= BAL_N_MAX) {
        fail("too many symbol errors staged");
        return;
    }
    symbol_error_index[symbol_error_count] = stored_index;
    symbol_error_value[symbol_error_count] = value & 63;
    symbol_error_count++;
}

/* A codeword with random user data and the staged symbol errors added */
int tb_job_decode_symbols(int code_index, int slot, int src_align, int dst_align)
{
    const bal_code_t *code = &codes[code_index].code;
    job_t *job = job_new(JOB_DECODE, code_index, slot);
    int stored = bal_code_stored(code);
    uint8_t user[BAL_N_MAX];
    uint8_t frame[BAL_N_MAX];
    uint8_t symbols[BAL_N_MAX];

    random_user(code, user);
    if (bal_encode(code, user, frame) != 0)
        fail("decode job on singular code %s", codes[code_index].name);
    bal_unpack_symbols(frame, stored, symbols);
    for (int e = 0; e < symbol_error_count; e++) {
        int m = symbol_error_index[e];
        if (m < 0 || m >= stored) {
            fail("symbol error at %d, outside the %d stored symbols", m, stored);
            continue;
        }
        symbols[m] ^= (uint8_t)symbol_error_value[e];
        for (int b = 0; b < 6; b++)
            job->bit_errors += (symbol_error_value[e] >> b) & 1;
    }
    bal_pack_symbols(symbols, stored, frame);
    dirty_tail(frame, stored);
    expect_decode(job, frame);
    job_place_src(job, frame, bal_frame_bytes(code), src_align, 0);
    job_place_dst(job, bal_user_bytes(code), dst_align);
    return (int)(job - jobs);
}

int tb_code_stored(int code)
{
    return bal_code_stored(&codes[code].code);
}

int tb_code_info_stored(int code)
{
    return bal_code_k(&codes[code].code) - codes[code].code.shortening;
}

/* Seed of the frame error rate frames, as given to make fer */
void tb_fer_seed(int seed)
{
    fer_seed = (uint64_t)(uint32_t)seed;
}

/* The frame error rate run's code, with the point's channel LLRs in the given
   table. The code and the point's frames are drawn as make fer draws them. */
int tb_code_fer(int point, int table)
{
    uint64_t state = fer_seed;
    bal_channel_t channel = bal_fer_channel(point);
    named_code_t *named;

    if (code_count >= MAX_CODES || point < 0 || point >= BAL_FER_POINTS) {
        fail("cannot add the code of channel point %d", point);
        return -1;
    }
    named = &codes[code_count];
    memset(named, 0, sizeof *named);
    bal_fer_code(&named->code, &state);
    fer_state[point] = state;
    named->code.hard_table = table;
    snprintf(named->name, sizeof named->name, "fer_point%d", point);
    bal_channel_table(&channel, BAL_FER_LLR_SCALE, llr_tables[table]);
    return code_count++;
}

double tb_fer_sigma(int point)
{
    return bal_fer_sigma[point];
}

/* The point's next frame of make fer, read once through the NAND channel */
int tb_job_channel(int code_index, int slot, int point)
{
    const bal_code_t *code = &codes[code_index].code;
    job_t *job = job_new(JOB_DECODE, code_index, slot);
    bal_channel_t channel = bal_fer_channel(point);
    int stored_bits = 6 * bal_code_stored(code);
    int user_bytes = bal_user_bytes(code);
    uint8_t user[BAL_N_MAX];
    uint8_t frame[BAL_N_MAX];
    uint8_t read[BAL_N_MAX];

    if (point < 0 || point >= BAL_FER_POINTS || bal_fer_frame(code, &channel, &fer_state[point], user, frame, read))
        fail("channel job on code %s at point %d", codes[code_index].name, point);
    for (int bit = 0; bit < stored_bits; bit++)
        job->bit_errors += ((frame[bit / 8] ^ read[bit / 8]) >> (bit % 8)) & 1;
    job->sent = malloc((size_t)user_bytes);
    memcpy(job->sent, user, (size_t)user_bytes);
    expect_decode(job, read);
    job_place_src(job, read, bal_frame_bytes(code), 32, 0);
    job_place_dst(job, user_bytes, 32);
    return (int)(job - jobs);
}

int tb_job_bit_errors(int handle)
{
    return jobs[handle].bit_errors;
}

/* Whether the destination differs from the user data that was sent */
int tb_job_frame_error(int handle)
{
    job_t *job = &jobs[handle];
    int first;

    if (!job->sent) {
        fail("job %d has no sent data to compare with", handle);
        return 1;
    }
    return !dst_matches(job, job->sent, job->dst_bytes, &first);
}

int tb_job_model_frame_error(int handle)
{
    job_t *job = &jobs[handle];

    return !job->sent || memcmp(job->expect, job->sent, (size_t)job->dst_bytes) != 0;
}

/* Decode a frame that already sits in memory, such as an encoder output */
int tb_job_decode_at(int code_index, int slot, long long src, int bit_errors, int dst_align)
{
    const bal_code_t *code = &codes[code_index].code;
    job_t *job = job_new(JOB_DECODE, code_index, slot);
    int frame_bytes = bal_frame_bytes(code);
    int bits = 6 * bal_code_stored(code);
    uint8_t frame[BAL_N_MAX];

    mem_get_block((uint64_t)src, frame, frame_bytes);
    flip_distinct(frame, bits, bit_errors);
    job->bit_errors = bit_errors;
    expect_decode(job, frame);
    job_place_src(job, frame, frame_bytes, 1, 0);
    job_place_dst(job, bal_user_bytes(code), dst_align);
    return (int)(job - jobs);
}

int tb_job_encode(int code_index, int slot, int src_align, int dst_align)
{
    const bal_code_t *code = &codes[code_index].code;
    job_t *job = job_new(JOB_ENCODE, code_index, slot);
    int user_bytes = bal_user_bytes(code);
    uint8_t user[BAL_N_MAX];

    random_user(code, user);
    job->expect = calloc(1, (size_t)bal_frame_bytes(code));
    if (bal_encode(code, user, job->expect) != 0) {
        job->expect_status = BAL_ABORTED;
        job->expect_invalid = 1;
    } else {
        job->expect_status = BAL_OK;
    }
    dirty_tail(user, bal_code_k(code) - code->shortening);
    job_place_src(job, user, user_bytes, src_align, 0);
    job_place_dst(job, bal_frame_bytes(code), dst_align);
    return (int)(job - jobs);
}

/* A job with a malformed descriptor, which must read and write nothing */
int tb_job_invalid(int code_index, int slot)
{
    const bal_code_t *code = &codes[code_index].code;
    job_t *job = job_new(JOB_INVALID, code_index, slot);
    uint8_t frame[BAL_N_MAX];

    for (int i = 0; i < bal_frame_bytes(code); i++)
        frame[i] = (uint8_t)rng_next();
    job->expect_status = BAL_ABORTED;
    job->expect_invalid = 1;
    job_place_src(job, frame, bal_frame_bytes(code), 1, 1);
    job_place_dst(job, bal_frame_bytes(code), 1);
    return (int)(job - jobs);
}

long long tb_job_src(int handle)
{
    return (long long)jobs[handle].src;
}

long long tb_job_dst(int handle)
{
    return (long long)jobs[handle].dst;
}

int tb_job_src_bytes(int handle)
{
    return jobs[handle].src_bytes;
}

int tb_job_dst_bytes(int handle)
{
    return jobs[handle].dst_bytes;
}

long long tb_job_src_read(int handle)
{
    return jobs[handle].src_bytes_read;
}

long long tb_job_dst_written(int handle)
{
    return jobs[handle].dst_bytes_written;
}

int tb_job_pending(int handle)
{
    return jobs[handle].pending_bursts;
}

int tb_job_expect_status(int handle)
{
    return jobs[handle].expect_status;
}

int tb_job_expect_iterations(int handle)
{
    return jobs[handle].kind == JOB_DECODE ? jobs[handle].result.iterations : 0;
}

int tb_job_expect_z2o(int handle)
{
    return jobs[handle].kind == JOB_DECODE ? jobs[handle].result.zero_to_one : 0;
}

int tb_job_expect_o2z(int handle)
{
    return jobs[handle].kind == JOB_DECODE ? jobs[handle].result.one_to_zero : 0;
}

int tb_job_user_bytes(int handle)
{
    return bal_user_bytes(&codes[jobs[handle].code].code);
}

void tb_job_bind(int handle, int tag)
{
    jobs[handle].tag = tag;
    jobs[handle].tag_bound = 1;
    jobs[handle].bind_order = bind_count++;
}

/* Ring and accepted statuses, used to tell apart jobs that share a tag */
void tb_job_bind_ring(int handle, int ring, int accept)
{
    jobs[handle].ring = ring;
    jobs[handle].accept = accept;
}

long long tb_job_record_addr(int handle)
{
    return (long long)jobs[handle].record_addr;
}

/* Cycle of the write address handshake of the burst that carried the record */
long long tb_job_record_issue(int handle)
{
    return (long long)jobs[handle].record_issue;
}

/* Cycle of the latest write response to the job's destination */
long long tb_job_last_response(int handle)
{
    return (long long)jobs[handle].last_data_b_cycle;
}

/* A core took the job whose destination is dst. A RECOVER job goes to a core
   once per rung it tries, so it may be taken again. */
void tb_job_dispatched(long long dst, int core, long long cycle)
{
    for (int j = 0; j < job_count; j++) {
        job_t *job = &jobs[j];
        if (job->used && job->tag_bound && !job->retired && job->dst == (uint64_t)dst &&
            (job->core < 0 || job->recover)) {
            job->core = core;
            job->dispatch_cycle = cycle;
            return;
        }
    }
    fail("a core took a job with destination 0x%llx, which no outstanding job has", (unsigned long long)dst);
}

int tb_job_core(int handle)
{
    return jobs[handle].core;
}

long long tb_job_dispatch_cycle(int handle)
{
    return (long long)jobs[handle].dispatch_cycle;
}

int tb_job_code(int handle)
{
    return jobs[handle].code;
}

/* Drop a job that a reset discarded */
void tb_job_forget(int handle)
{
    job_t *job = &jobs[handle];

    job->tag_bound = 0;
    job->retired = 1;
    if (job->dst_region)
        regions[job->dst_region].active = 0;
    if (job->src_region)
        regions[job->src_region].active = 0;
}

static int dst_untouched(const job_t *job)
{
    for (int i = 0; i < job->dst_bytes; i++)
        if (mem_get(job->dst + (uint64_t)i) != job->dst_fill[i])
            return 0;
    return 1;
}

static int dst_matches(const job_t *job, const uint8_t *expect, int bytes, int *first)
{
    for (int i = 0; i < bytes; i++) {
        if (mem_get(job->dst + (uint64_t)i) != expect[i]) {
            *first = i;
            return 0;
        }
    }
    return 1;
}

/* Whether the output buffer already holds the expected data */
int tb_job_data_ready(int handle)
{
    job_t *job = &jobs[handle];
    int first;

    if (!job->expect || job->expect_invalid)
        return 1;
    return dst_matches(job, job->expect, job->dst_bytes, &first);
}

/* Compare a record with the model. A nonzero accept lists the statuses the
   test allows (bit per status) in place of the model's own. Returns the
   mismatch count. */
int tb_job_check(int handle, int accept, int status, int invalid, int iterations, int rung, int corrected,
                 int zero_to_one, int one_to_zero)
{
    job_t *job = &jobs[handle];
    const bal_code_t *code = &codes[job->code].code;
    int before = error_count;
    int first = 0;

    /* status */
    if (accept ? !((accept >> status) & 1) : status != job->expect_status) {
        fail("tag 0x%x (%s, code %s, %d bit errors): status %d iterations %d corrected %d counts %d %d, "
             "expected status %d iterations %d corrected %d counts %d %d",
             job->tag,
             job->recover                ? "RECOVER"
             : job->kind == JOB_ENCODE   ? "ENCODE"
             : job->kind == JOB_DECODE   ? "DECODE_HARD"
                                         : "invalid",
             codes[job->code].name, job->bit_errors, status, iterations, corrected, zero_to_one, one_to_zero,
             job->expect_status, job->result.iterations, job->result.corrected_symbols, job->result.zero_to_one,
             job->result.one_to_zero);
        goto done;
    }
    if (invalid != (status == BAL_ABORTED && job->expect_invalid))
        fail("tag 0x%x: INVALID is %d", job->tag, invalid);
    if (status <= BAL_UNCORRECTABLE ? rung != job->expect_rung : rung != 0 && !job->recover)
        fail("tag 0x%x: RUNG is %d, expected %d", job->tag, rung, status <= BAL_UNCORRECTABLE ? job->expect_rung : 0);

    /* counts */
    if (job->kind == JOB_DECODE && (status == BAL_OK || status == BAL_UNCORRECTABLE)) {
        if (iterations != job->result.iterations || corrected != job->result.corrected_symbols ||
            zero_to_one != job->result.zero_to_one || one_to_zero != job->result.one_to_zero)
            fail("tag 0x%x (code %s): iterations %d corrected %d 0-to-1 %d 1-to-0 %d, expected %d %d %d %d",
                 job->tag, codes[job->code].name, iterations, corrected, zero_to_one, one_to_zero,
                 job->result.iterations, job->result.corrected_symbols, job->result.zero_to_one,
                 job->result.one_to_zero);
    } else if (iterations || corrected || zero_to_one || one_to_zero) {
        fail("tag 0x%x: status %d carries counts %d %d %d %d, expected all 0", job->tag, status, iterations,
             corrected, zero_to_one, one_to_zero);
    }

    /* data */
    if (job->kind == JOB_DECODE && (status == BAL_OK || status == BAL_UNCORRECTABLE)) {
        if (!dst_matches(job, job->expect, job->dst_bytes, &first))
            fail("tag 0x%x (code %s): user data differs from the model at byte %d of %d (0x%02x, expected 0x%02x)",
                 job->tag, codes[job->code].name, first, job->dst_bytes, mem_get(job->dst + (uint64_t)first),
                 job->expect[first]);
        if (status == BAL_OK) {
            uint8_t output[BAL_N_MAX];
            uint8_t frame[BAL_N_MAX];
            mem_get_block(job->dst, output, job->dst_bytes);
            if (bal_syndrome_weight(code, job->decoded_frame) != 0)
                fail("tag 0x%x: the model's decoded frame has a nonzero syndrome", job->tag);
            if (bal_encode(code, output, frame) == 0 && memcmp(frame, job->decoded_frame, (size_t)bal_frame_bytes(code)))
                fail("tag 0x%x: output re-encodes to a frame other than the decoded codeword", job->tag);
        }
    } else if (job->kind == JOB_ENCODE && status == BAL_OK) {
        if (!dst_matches(job, job->expect, job->dst_bytes, &first))
            fail("tag 0x%x (code %s): encoder output differs from the model at byte %d of %d (0x%02x, expected 0x%02x)",
                 job->tag, codes[job->code].name, first, job->dst_bytes, mem_get(job->dst + (uint64_t)first),
                 job->expect[first]);
        uint8_t frame[BAL_N_MAX];
        mem_get_block(job->dst, frame, job->dst_bytes);
        if (bal_syndrome_weight(code, frame) != 0)
            fail("tag 0x%x: encoder output has a nonzero syndrome", job->tag);
    } else if (status == BAL_ABORTED) {
        if (!dst_untouched(job))
            fail("tag 0x%x: ABORTED job wrote its output buffer", job->tag);
        if (job->expect_invalid && job->src_bytes_read)
            fail("tag 0x%x: invalid job read its source buffer", job->tag);
    }

done:
    job->tag_bound = 0;
    job->retired = 1;
    if (job->src_region)
        regions[job->src_region].active = 0;
    return error_count - before;
}

/* Jobs whose sources and expected results the recovery tests build */

const bal_code_t *tb_code_get(int code)
{
    return &codes[code].code;
}

int tb_job_external(int code_index, int slot, long long src, int src_bytes, int dst_align, const uint8_t *frame,
                    const bal_decode_result_t *result, int rung, int recover)
{
    const bal_code_t *code = &codes[code_index].code;
    job_t *job = job_new(JOB_DECODE, code_index, slot);
    int user_symbols = bal_code_k(code) - code->shortening;
    uint8_t symbols[BAL_N_MAX];

    job->decoded_frame = calloc(1, (size_t)bal_frame_bytes(code));
    job->expect = calloc(1, (size_t)bal_user_bytes(code));
    job->result = *result;
    job->expect_status = result->status;
    job->expect_rung = rung;
    job->recover = recover;
    if (src_bytes > 0) {
        job->src = (uint64_t)src;
        job->src_bytes = src_bytes;
        job->src_region = region_add(job->src, src_bytes, REGION_SRC, (int)(job - jobs), 0);
    }
    job_place_dst(job, bal_user_bytes(code), dst_align);

    /* Without a decoded frame the job must leave its destination untouched */
    if (frame) {
        memcpy(job->decoded_frame, frame, (size_t)bal_frame_bytes(code));
        bal_unpack_symbols(frame, user_symbols, symbols);
        bal_pack_symbols(symbols, user_symbols, job->expect);
    } else {
        memcpy(job->expect, job->dst_fill, (size_t)job->dst_bytes);
    }
    return (int)(job - jobs);
}

/* Corrupt a stored frame in memory, as a channel would */
void tb_mem_flip_bits(long long addr, int bits, int count)
{
    for (int e = 0; e < count; e++) {
        int bit = rng_below(bits);
        uint64_t a = (uint64_t)addr + (uint64_t)(bit / 8);
        mem_put(a, mem_get(a) ^ (uint8_t)(1u << (bit % 8)));
    }
}

/* Flash buffers for re-read responses, locked until released */
long long tb_flash_buffer(int bytes)
{
    uint64_t addr = (uint64_t)tb_alloc(bytes, 32);

    for (int i = 0; i < bytes; i++)
        mem_put(addr + (uint64_t)i, (uint8_t)rng_next());
    region_add(addr, bytes, REGION_FLASH, -1, 0);
    return (long long)addr;
}

int tb_flash_release(long long addr)
{
    int owner = mem_owner((uint64_t)addr);

    if (!owner || regions[owner].kind != REGION_FLASH || !regions[owner].active || regions[owner].lo != (uint64_t)addr)
        return 0;
    regions[owner].active = 0;
    return 1;
}

/* Setup */

void tb_init(int large, int seed)
{
    nm = large ? 16 : 12;
    rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)(uint32_t)seed * 0xD1B54A32D192ED03ull);
    if (!rng_state)
        rng_state = 1;
    for (int i = 0; i < 16; i++)
        rng_next();
    memset(llr_tables, 0, sizeof llr_tables);
}

int tb_nm(void)
{
    return nm;
}
