/* Soft decode, recovery and flash glue */

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "bal_channel.h"
#include "bal_model.h"
#include "bal_model_recover.h"
#include "bal_regs.h"

#define MAX_PAGES 512
#define MAX_BUFFERS 256
#define MAX_REQUESTS 8192
#define THRESH_STEP (1.0 / 64.0)
#define LLR_TABLES 32

enum buffer_state { BUFFER_FREE = 0, BUFFER_PRESENTED, BUFFER_HELD };

typedef struct {
    int code;
    int die;
    int block;
    int page;
    double sigma;
    double drift;
    double *voltage;
    uint8_t frame[BAL_N_MAX];
    int job;
    int last_rung;
    int requests;
    int responses;
    int errors;
    int error_on;
    int delay_on;
    int delay_cycles;
    int hold;
    int retired;
    int reach_rung;
    int reach_status;
    int read_mask;
} page_t;

typedef struct {
    uint64_t addr;
    int state;
    int request;
} rr_buffer_t;

typedef struct {
    int page;
    int thresh;
    int id;
    int error;
} rr_request_t;

/* Calls into the main testbench glue */
void tb_error(const char *message);
long long tb_alloc(int bytes, int align);
long long tb_flash_buffer(int bytes);
void tb_mem_fill(long long addr, int bytes, int value);
int tb_mem_read32(long long addr);
int tb_llr_word(int table, int word);
void tb_llr_set(int table, int entry, int value);
int tb_nm(void);
const bal_code_t *tb_code_get(int code);
int tb_job_external(int code_index, int slot, long long src, int src_bytes, int dst_align, const uint8_t *frame,
                    const bal_decode_result_t *result, int rung, int recover);

static page_t pages[MAX_PAGES];
static int page_count;
static rr_buffer_t buffers[MAX_BUFFERS];
static int buffer_count;
static int buffer_bytes;
static rr_request_t requests[MAX_REQUESTS];
static int request_count;
static bal_ladder_t ladder;
static int ladder_rungs;
static int current_epoch;
static uint64_t rng_state = 0x2545F4914F6CDD1Dull;

static void fail(const char *format, ...)
{
    char message[512];
    va_list args;

    va_start(args, format);
    vsnprintf(message, sizeof message, format, args);
    va_end(args);
    tb_error(message);
}

static int rng_below(int limit)
{
    return limit > 0 ? (int)(bal_rand_next(&rng_state) % (uint64_t)limit) : 0;
}

static void put_bytes(uint64_t addr, const uint8_t *bytes, int count)
{
    for (int i = 0; i < count; i++)
        tb_mem_fill((long long)(addr + (uint64_t)i), 1, bytes[i]);
}

/* Unused bits of a last byte must be ignored on read, so they carry noise */
static void dirty_tail(uint8_t *bytes, int symbols)
{
    int bits = 6 * symbols;

    if (bits % 8)
        bytes[bits / 8] |= (uint8_t)(bal_rand_next(&rng_state) & ~((1u << (bits % 8)) - 1));
}

static void random_codeword(const bal_code_t *code, uint8_t *frame)
{
    int count = bal_code_k(code) - code->shortening;
    uint8_t symbols[BAL_N_MAX];
    uint8_t user[BAL_N_MAX];

    for (int m = 0; m < count; m++)
        symbols[m] = (uint8_t)(bal_rand_next(&rng_state) & 63);
    bal_pack_symbols(symbols, count, user);
    if (bal_encode(code, user, frame) != 0)
        fail("recovery job on a singular code");
}

double tb_thresh_voltage(int set)
{
    return (double)(int8_t)(uint8_t)set * THRESH_STEP;
}

/* Threshold sets of up to seven reads, one byte each, read 0 lowest */
static int set_of(long long sets, int read)
{
    return (int)(((uint64_t)sets >> (8 * read)) & 255);
}

void tb_recover_seed(int seed)
{
    rng_state = 0x2545F4914F6CDD1Dull ^ ((uint64_t)(uint32_t)seed * 0x9E3779B97F4A7C15ull);
}

/* LLR tables */

static void read_tables(int8_t tables[LLR_TABLES][8])
{
    for (int t = 0; t < LLR_TABLES; t++)
        for (int w = 0; w < 2; w++) {
            uint32_t word = (uint32_t)tb_llr_word(t, w);
            for (int i = 0; i < 4; i++)
                tables[t][4 * w + i] = (int8_t)(((word >> (8 * i)) & 63) ^ 32) - 32;
        }
}

/* Fill table t with the scaled region LLRs of reads at the given threshold sets */
void tb_soft_table(int table, int reads, long long sets, int sigma_milli, int drift_milli, int scale_tenths)
{
    bal_channel_t channel;
    int8_t entries[8];

    memset(&channel, 0, sizeof channel);
    channel.sigma_erased = sigma_milli / 1000.0;
    channel.sigma_programmed = sigma_milli / 1000.0;
    channel.drift = drift_milli / 1000.0;
    channel.reads = reads;
    for (int r = 0; r < reads; r++)
        channel.thresholds[r] = tb_thresh_voltage(set_of(sets, r));
    bal_channel_table(&channel, scale_tenths / 10.0, entries);
    for (int e = 0; e < 8; e++)
        tb_llr_set(table, e, entries[e]);
}

/* DECODE_SOFT jobs */

static int soft_stride;

/* A page read at the given threshold sets, read r placed at src + r x stride */
int tb_soft_job(int code_index, int slot, int reads, long long sets, int table, int sigma_milli, int drift_milli,
                int src_align, int stride_extra, int dst_align)
{
    const bal_code_t *code = tb_code_get(code_index);
    int frame_bytes = bal_frame_bytes(code);
    int bits = 6 * bal_code_stored(code);
    bal_channel_t channel;
    uint8_t codeword[BAL_N_MAX];
    uint8_t decoded[BAL_N_MAX];
    uint8_t *frames[BAL_READS_MAX];
    double *voltage = malloc(sizeof(double) * (size_t)bits);
    int8_t tables[LLR_TABLES][8];
    int8_t *bit_llr = malloc((size_t)bits);
    bal_decode_result_t result;
    int stride = frame_bytes + stride_extra;
    int src_bytes = (reads - 1) * stride + frame_bytes;
    uint64_t src = (uint64_t)tb_alloc(src_bytes, src_align);

    memset(&channel, 0, sizeof channel);
    channel.sigma_erased = sigma_milli / 1000.0;
    channel.sigma_programmed = sigma_milli / 1000.0;
    channel.drift = drift_milli / 1000.0;
    random_codeword(code, codeword);
    bal_channel_draw(&channel, codeword, bits, voltage, &rng_state);

    /* Gaps between reads hold noise that the job must skip */
    for (int i = 0; i < src_bytes; i++)
        tb_mem_fill((long long)(src + (uint64_t)i), 1, (int)(bal_rand_next(&rng_state) & 255));
    for (int r = 0; r < reads; r++) {
        frames[r] = calloc(1, BAL_N_MAX);
        bal_channel_sense(voltage, bits, tb_thresh_voltage(set_of(sets, r)), frames[r]);
        dirty_tail(frames[r], bal_code_stored(code));
        put_bytes(src + (uint64_t)r * (uint64_t)stride, frames[r], frame_bytes);
    }

    /* Expected result from the model with the table as loaded */
    read_tables(tables);
    bal_combine(code, reads, (const uint8_t *const *)frames, tables[table], bit_llr);
    bal_decode_bits(tb_nm(), code, bit_llr, decoded, &result);

    for (int r = 0; r < reads; r++)
        free(frames[r]);
    free(voltage);
    free(bit_llr);
    soft_stride = stride;
    return tb_job_external(code_index, slot, (long long)src, src_bytes, dst_align, decoded, &result, 0, 0);
}

int tb_soft_stride(void)
{
    return soft_stride;
}

/* Ladder table as the tests load it */

void tb_ladder_clear(void)
{
    memset(&ladder, 0, sizeof ladder);
    ladder_rungs = 0;
}

void tb_ladder_rung(int rung, int reads, int table)
{
    ladder.reads[rung] = reads;
    ladder.table[rung] = table;
    if (rung + 1 > ladder_rungs)
        ladder_rungs = rung + 1;
}

void tb_ladder_thresh(int read, int set)
{
    ladder.thresh[read] = set;
}

int tb_ladder_reads(int rung)
{
    return ladder.reads[rung];
}

int tb_ladder_table(int rung)
{
    return ladder.table[rung];
}

int tb_ladder_set(int read)
{
    return ladder.thresh[read];
}

/* Pages on the flash, one per RECOVER job */

int tb_page_new(int code_index, int sigma_milli, int drift_milli)
{
    const bal_code_t *code = tb_code_get(code_index);
    int bits = 6 * bal_code_stored(code);
    bal_channel_t channel;
    page_t *p;

    if (page_count >= MAX_PAGES) {
        fail("testbench page table full");
        page_count = 0;
    }
    p = &pages[page_count];
    free(p->voltage);
    memset(p, 0, sizeof *p);
    p->code = code_index;
    p->sigma = sigma_milli / 1000.0;
    p->drift = drift_milli / 1000.0;
    p->die = page_count % 251;
    p->block = 0x100 + page_count * 7;
    p->page = (page_count * 37 + 5) & 0xFFFF;
    p->job = -1;
    p->error_on = -1;
    p->delay_on = -1;
    p->voltage = malloc(sizeof(double) * (size_t)bits);
    memset(&channel, 0, sizeof channel);
    channel.sigma_erased = p->sigma;
    channel.sigma_programmed = p->sigma;
    channel.drift = p->drift;
    random_codeword(code, p->frame);
    bal_channel_draw(&channel, p->frame, bits, p->voltage, &rng_state);
    return page_count++;
}

int tb_page_die(int page) { return pages[page].die; }
int tb_page_block(int page) { return pages[page].block; }
int tb_page_page(int page) { return pages[page].page; }
int tb_page_requests(int page) { return pages[page].requests; }
int tb_page_responses(int page) { return pages[page].responses; }
int tb_page_errors(int page) { return pages[page].errors; }
int tb_page_reach_rung(int page) { return pages[page].reach_rung; }
int tb_page_reach_status(int page) { return pages[page].reach_status; }

/* Answer request number n of the page (0 first) with an error */
void tb_page_error_on(int page, int n)
{
    pages[page].error_on = n;
}

/* Delay request number n of the page by extra cycles */
void tb_page_delay_on(int page, int n, int cycles)
{
    pages[page].delay_on = n;
    pages[page].delay_cycles = cycles;
}

/* Hold every answer for the page while set */
void tb_page_hold(int page, int hold)
{
    pages[page].hold = hold;
}

/* The page's job is finished, so later requests for it are an error */
void tb_page_retire(int page)
{
    pages[page].retired = 1;
}

static void page_reads(const page_t *p, const bal_code_t *code, uint8_t *frames[BAL_READS_MAX])
{
    int bits = 6 * bal_code_stored(code);

    for (int r = 0; r < BAL_READS_MAX; r++) {
        frames[r] = calloc(1, BAL_N_MAX);
        bal_channel_sense(p->voltage, bits, tb_thresh_voltage(ladder.thresh[r]), frames[r]);
    }
}

/* Run the ladder model on a page and return the rung reached */
static int page_model(page_t *p, int last_rung, uint8_t *decoded, bal_decode_result_t *result)
{
    const bal_code_t *code = tb_code_get(p->code);
    uint8_t *frames[BAL_READS_MAX];
    int8_t tables[LLR_TABLES][8];
    int rung;

    bal_ladder_t job_ladder = ladder;

    /* Rung 0 is a hard decode with the slot's table */
    job_ladder.table[0] = code->hard_table;
    page_reads(p, code, frames);
    read_tables(tables);
    rung = bal_recover(tb_nm(), code, &job_ladder, last_rung, (const uint8_t *const *)frames,
                       (const int8_t(*)[8])tables, decoded, result);
    for (int r = 0; r < BAL_READS_MAX; r++)
        free(frames[r]);
    p->reach_rung = rung;
    p->reach_status = result->status;
    return rung;
}

/* Draw pages until the ladder ends at want_rung with the wanted status. The
   drift range sets which rung's thresholds suit the page. The first tries
   draw from the range. Later tries draw around a centre that each outcome
   moves, up after a ladder that ended OK too early and down after one that
   went past the wanted end, because the drift at which one rung just
   succeeds depends on n_m and the iteration limit. Returns -1, or the page
   after at most 4 x tries draws. */
int tb_page_search(int code_index, int last_rung, int want_rung, int want_ok, int sigma_milli, int drift_lo,
                   int drift_hi, int tries)
{
    uint8_t decoded[BAL_N_MAX];
    bal_decode_result_t result;
    int centre = (drift_lo + drift_hi) / 2;
    int spread = (drift_hi - drift_lo) / 4;
    int step = (drift_hi - drift_lo) / 20 > 2 ? (drift_hi - drift_lo) / 20 : 2;

    for (int t = 0; t < 4 * tries; t++) {
        int drift = t < tries ? drift_lo + rng_below(drift_hi - drift_lo + 1)
                              : centre - spread + rng_below(2 * spread + 1);
        if (drift < 0)
            drift = 0;
        int page = tb_page_new(code_index, sigma_milli, drift);
        int rung = page_model(&pages[page], last_rung, decoded, &result);
        int ok = result.status == BAL_OK;
        if (rung == want_rung && ok == (want_ok != 0))
            return page;
        page_count--;

        /* Move the centre by the outcome */
        if (ok && (rung < want_rung || !want_ok))
            centre += step;
        else if (rung > want_rung || (rung == want_rung && !ok))
            centre -= step;
    }
    return -1;
}

/* Bind a RECOVER job to a page, expecting the ladder model's result */
int tb_recover_job(int page, int slot, int last_rung, int dst_align)
{
    if (page < 0 || page >= page_count) {
        fail("RECOVER job on page %d, which was never drawn", page);
        page = 0;
    }
    page_t *p = &pages[page];
    uint8_t decoded[BAL_N_MAX];
    bal_decode_result_t result;
    int rung;

    rung = page_model(p, last_rung, decoded, &result);
    p->last_rung = last_rung;
    p->job = tb_job_external(p->code, slot, 0, 0, dst_align, decoded, &result, rung, 1);
    return p->job;
}

/* Flash buffer pool */

void tb_rr_pool(int count, int bytes)
{
    if (count > MAX_BUFFERS)
        count = MAX_BUFFERS;
    buffer_bytes = bytes;
    while (buffer_count < count) {
        buffers[buffer_count].addr = (uint64_t)tb_flash_buffer(bytes);
        buffers[buffer_count].state = BUFFER_FREE;
        buffer_count++;
    }
}

static int buffer_find(uint64_t addr)
{
    for (int b = 0; b < buffer_count; b++)
        if (buffers[b].addr == addr)
            return b;
    return -1;
}

static void poison(int b)
{
    for (int i = 0; i < buffer_bytes; i++)
        tb_mem_fill((long long)(buffers[b].addr + (uint64_t)i), 1, (int)(bal_rand_next(&rng_state) & 255));
}

/* Take a request and return its handle, and whether it is to fail or be delayed */
int tb_rr_request(int id, int die, int block, int page_number, int thresh, int force_error, int *error, int *delay)
{
    int page = -1;
    int r;

    *error = force_error != 0;
    *delay = 0;
    for (int p = 0; p < page_count; p++)
        if (pages[p].die == die && pages[p].block == block && pages[p].page == page_number)
            page = p;
    if (page < 0) {
        fail("re-read request id 0x%04x for die %d block 0x%x page %d, which no RECOVER job names", id, die, block,
             page_number);
        return -1;
    }
    if (pages[page].retired)
        fail("re-read request id 0x%04x for page %d after its job completed", id, page);

    /* The id names the current epoch and a read of the job's ladder, at that read's set */
    int epoch = (id >> BAL_RR_ID_EPOCH_SHIFT) & 15;
    int read = (id >> BAL_RR_ID_READ_SHIFT) & 7;
    if (epoch != current_epoch)
        fail("re-read request id 0x%04x carries epoch %d, RR_EPOCH is %d", id, epoch, current_epoch);
    if (read >= ladder.reads[pages[page].last_rung])
        fail("re-read request id 0x%04x asks for read %d, beyond the %d reads of rung %d", id, read,
             ladder.reads[pages[page].last_rung], pages[page].last_rung);
    else if (ladder.thresh[read] != thresh)
        fail("re-read request id 0x%04x for read %d uses threshold set 0x%02x, the ladder gives 0x%02x", id, read,
             thresh, ladder.thresh[read]);
    if ((pages[page].read_mask >> read) & 1)
        fail("re-read request id 0x%04x asks for read %d of page %d a second time", id, read, page);
    pages[page].read_mask |= 1 << read;

    if (pages[page].error_on == pages[page].requests)
        *error = 1;
    if (pages[page].delay_on == pages[page].requests)
        *delay = pages[page].delay_cycles;
    pages[page].requests++;

    if (request_count >= MAX_REQUESTS) {
        fail("testbench request table full");
        request_count = 0;
    }
    r = request_count++;
    requests[r].page = page;
    requests[r].thresh = thresh;
    requests[r].id = id;
    requests[r].error = *error;
    return r;
}

int tb_rr_request_held(int request)
{
    return request >= 0 && pages[requests[request].page].hold;
}

/* Take a free buffer and read the page into it, returning 0 when the pool is
   empty. An error response carries no buffer, only a noise address. */
int tb_rr_answer(int request, long long *addr)
{
    if (request >= 0 && requests[request].error) {
        pages[requests[request].page].errors++;
        *addr = (long long)bal_rand_next(&rng_state);
        return 1;
    }
    for (int b = 0; b < buffer_count; b++) {
        if (buffers[b].state != BUFFER_FREE)
            continue;
        buffers[b].state = BUFFER_PRESENTED;
        buffers[b].request = request;
        if (request >= 0) {
            page_t *p = &pages[requests[request].page];
            const bal_code_t *code = tb_code_get(p->code);
            int bits = 6 * bal_code_stored(code);
            uint8_t frame[BAL_N_MAX];
            bal_channel_sense(p->voltage, bits, tb_thresh_voltage(requests[request].thresh), frame);
            dirty_tail(frame, bal_code_stored(code));
            put_bytes(buffers[b].addr, frame, bal_frame_bytes(code));
            p->responses++;
        } else {
            poison(b);
        }
        *addr = (long long)buffers[b].addr;
        return 1;
    }
    return 0;
}

int tb_rr_request_id(int request)
{
    return request >= 0 ? requests[request].id : 0;
}

int tb_rr_request_page(int request)
{
    return request >= 0 ? requests[request].page : -1;
}

int tb_rr_request_error(int request)
{
    return request >= 0 ? requests[request].error : 0;
}

/* The response with this buffer was accepted by the subsystem */
void tb_rr_delivered(long long addr)
{
    int b = buffer_find((uint64_t)addr);

    if (b < 0 || buffers[b].state != BUFFER_PRESENTED)
        fail("flash model: response buffer 0x%llx was not presented", (unsigned long long)addr);
    else
        buffers[b].state = BUFFER_HELD;
}

/* Release from the subsystem, returning 0 for an unknown or free buffer */
int tb_rr_release(long long addr)
{
    int b = buffer_find((uint64_t)addr);

    if (b < 0 || buffers[b].state != BUFFER_HELD)
        return 0;
    poison(b);
    buffers[b].state = BUFFER_FREE;
    return 1;
}

int tb_rr_held(void)
{
    int held = 0;

    for (int b = 0; b < buffer_count; b++)
        held += buffers[b].state == BUFFER_HELD;
    return held;
}

int tb_rr_free(void)
{
    int free_count = 0;

    for (int b = 0; b < buffer_count; b++)
        free_count += buffers[b].state == BUFFER_FREE;
    return free_count;
}

/* After a reset the subsystem has forgotten its buffers, so firmware takes them back */
int tb_rr_reclaim(void)
{
    int count = 0;

    for (int b = 0; b < buffer_count; b++) {
        if (buffers[b].state == BUFFER_HELD) {
            poison(b);
            buffers[b].state = BUFFER_FREE;
            count++;
        }
    }
    return count;
}

/* A RECOVER job that must end without writing, such as on a re-read error or timeout */
int tb_recover_job_unwritten(int page, int slot, int last_rung, int dst_align, int status, int rung)
{
    page_t *p = &pages[page];
    bal_decode_result_t result;

    memset(&result, 0, sizeof result);
    result.status = status;
    p->last_rung = last_rung;
    p->job = tb_job_external(p->code, slot, 0, 0, dst_align, NULL, &result, rung, 1);
    return p->job;
}

/* Descriptors with every field, unused ones filled with noise */
void tb_desc_write_full(long long addr, int opcode, int slot, int reads, int tag, int llr_table, int ladder_rung,
                        int die, int block, int page, int stride, long long src, long long dst)
{
    uint32_t word[16];
    uint8_t bytes[BAL_DESC_BYTES];

    for (int w = 0; w < 16; w++)
        word[w] = (uint32_t)bal_rand_next(&rng_state);
    if (opcode != BAL_OP_DECODE_SOFT) {
        reads = (int)(bal_rand_next(&rng_state) & 15);
        llr_table = (int)(bal_rand_next(&rng_state) & 31);
        stride = (int)bal_rand_next(&rng_state);
        if (opcode == BAL_OP_RECOVER) {
            src = (long long)bal_rand_next(&rng_state);
        }
    }
    if (opcode != BAL_OP_RECOVER) {
        ladder_rung = (int)(bal_rand_next(&rng_state) & 7);
        die = (int)(bal_rand_next(&rng_state) & 255);
        block = (int)(bal_rand_next(&rng_state) & 0xFFFF);
        page = (int)(bal_rand_next(&rng_state) & 0xFFFF);
    }
    word[0] = BAL_FIELD_PUT(opcode, BAL_DESC_OPCODE) | BAL_FIELD_PUT(slot, BAL_DESC_SLOT) |
              BAL_FIELD_PUT(reads, BAL_DESC_READS) | BAL_FIELD_PUT(tag, BAL_DESC_TAG) | (word[0] & 0x000000F8u);
    word[1] = BAL_FIELD_PUT(llr_table, BAL_DESC_LLR_TABLE) | BAL_FIELD_PUT(ladder_rung, BAL_DESC_LADDER) |
              BAL_FIELD_PUT(die, BAL_DESC_DIE) |
              (word[1] & ~(BAL_DESC_LLR_TABLE_MASK | BAL_DESC_LADDER_MASK | BAL_DESC_DIE_MASK));
    word[2] = BAL_FIELD_PUT(block, BAL_DESC_BLOCK) | BAL_FIELD_PUT(page, BAL_DESC_PAGE);
    word[3] = (uint32_t)stride;
    word[4] = (uint32_t)src;
    word[5] = (uint32_t)((uint64_t)src >> 32);
    word[6] = (uint32_t)dst;
    word[7] = (uint32_t)((uint64_t)dst >> 32);
    for (int w = 0; w < 16; w++)
        for (int i = 0; i < 4; i++)
            bytes[4 * w + i] = (uint8_t)(word[w] >> (8 * i));
    put_bytes((uint64_t)addr, bytes, BAL_DESC_BYTES);
}

void tb_rr_epoch(int epoch)
{
    current_epoch = epoch & 15;
}

/* Pages among first to first + count - 1 that have requested a read */
int tb_pages_requesting(int first, int count)
{
    int n = 0;

    for (int p = first; p < first + count && p < page_count; p++)
        n += pages[p].requests > 0;
    return n;
}

/* Recovery register addresses by name */
int tb_rreg(const char *name, int index)
{
    if (!strcmp(name, "RR_STALE"))
        return (int)BAL_REG_RR_STALE;
    if (!strcmp(name, "LLR_BUSY"))
        return (int)BAL_REG_LLR_BUSY;
    if (!strcmp(name, "LADDER_STG_RUNG"))
        return (int)BAL_REG_LADDER_STG_RUNG(index);
    if (!strcmp(name, "LADDER_STG_TH"))
        return (int)BAL_REG_LADDER_STG_TH(index);
    if (!strcmp(name, "LADDER_COMMIT"))
        return (int)BAL_REG_LADDER_COMMIT;
    if (!strcmp(name, "LADDER_STATUS"))
        return (int)BAL_REG_LADDER_STATUS;
    if (!strcmp(name, "LADDER_RUNG"))
        return (int)BAL_REG_LADDER_RUNG(index);
    if (!strcmp(name, "LADDER_TH"))
        return (int)BAL_REG_LADDER_TH(index);
    fail("unknown recovery register %s", name);
    return 0xFFFF;
}

/* RR_ERROR and RR_TIMEOUT of the record at addr, as bits 0 and 1 */
int tb_cpl_rr_flags(long long addr)
{
    uint32_t word = (uint32_t)tb_mem_read32(addr);

    return ((word & BAL_CPL_RR_ERROR) ? 1 : 0) | ((word & BAL_CPL_RR_TIMEOUT) ? 2 : 0);
}
