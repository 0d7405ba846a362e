/* Reference model self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bal_model.h"

static int checks_passed;
static int checks_failed;
static uint64_t rng_state = 0x9e3779b97f4a7c15ull;

#define CHECK(cond, ...)                                      \
    do {                                                      \
        if (cond) {                                           \
            checks_passed++;                                  \
        } else {                                              \
            checks_failed++;                                  \
            if (checks_failed <= 40) {                        \
                printf("  FAIL %s:%d: ", __FILE__, __LINE__); \
                printf(__VA_ARGS__);                          \
                printf("\n");                                 \
            }                                                 \
        }                                                     \
    } while (0)

static uint32_t rnd(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (uint32_t)(rng_state >> 16);
}

static int rnd_range(int low, int high)
{
    return low + (int)(rnd() % (uint32_t)(high - low + 1));
}

static void section(const char *name)
{
    printf("[%d passed, %d failed] %s\n", checks_passed, checks_failed, name);
    fflush(stdout);
}

/* Random valid message with a chosen LLR style */
static void random_message(int nm, int style, bal_couple_t *msg)
{
    uint64_t used = 0;
    int llr = 0;

    for (int n = 0; n < nm; n++) {
        int sym;
        do {
            sym = rnd_range(0, 63);
        } while ((used >> sym) & 1);
        used |= 1ull << sym;
        if (n > 0) {
            switch (style) {
            case 0:
                llr += rnd_range(0, 8);
                break;
            case 1:
                llr += rnd_range(0, 1);
                break;
            case 2:
                llr = rnd_range(0, 3) == 0 ? llr : 63;
                break;
            default:
                llr += rnd_range(0, 30);
                break;
            }
        }
        if (llr > 63)
            llr = 63;
        msg[n].llr = (uint8_t)llr;
        msg[n].sym = (uint8_t)sym;
    }
}

/* Field tables and identities */
static void test_gf(void)
{
    int bad_comm = 0, bad_assoc = 0, bad_dist = 0, bad_inv = 0;

    section("GF(64) arithmetic");
    for (int a = 0; a < 64; a++) {
        CHECK(bal_gf_mul((uint8_t)a, 1) == a, "a*1 for a=%d", a);
        CHECK(bal_gf_mul((uint8_t)a, 0) == 0, "a*0 for a=%d", a);
        if (a)
            bad_inv += bal_gf_mul((uint8_t)a, bal_gf_inv((uint8_t)a)) != 1;
        for (int b = 0; b < 64; b++) {
            bad_comm += bal_gf_mul((uint8_t)a, (uint8_t)b) != bal_gf_mul((uint8_t)b, (uint8_t)a);
            for (int c = 0; c < 64; c++) {
                uint8_t ab = bal_gf_mul((uint8_t)a, (uint8_t)b);
                bad_assoc += bal_gf_mul(ab, (uint8_t)c) != bal_gf_mul((uint8_t)a, bal_gf_mul((uint8_t)b, (uint8_t)c));
                bad_dist += bal_gf_mul((uint8_t)a, (uint8_t)(b ^ c)) !=
                            (bal_gf_mul((uint8_t)a, (uint8_t)b) ^ bal_gf_mul((uint8_t)a, (uint8_t)c));
            }
        }
    }
    CHECK(bad_comm == 0, "%d non-commutative products", bad_comm);
    CHECK(bad_assoc == 0, "%d non-associative products", bad_assoc);
    CHECK(bad_dist == 0, "%d non-distributive products", bad_dist);
    CHECK(bad_inv == 0, "%d wrong inverses", bad_inv);
    CHECK(bal_gf_inv(0) == 0, "inv(0) must be 0");

    /* Check alpha^6 = alpha + 1 and that alpha has order 63 */
    CHECK(bal_gf_pow(2, 6) == 3, "alpha^6 = %d", bal_gf_pow(2, 6));
    uint8_t power = 1;
    int order = 0;
    do {
        power = bal_gf_mul(power, 2);
        order++;
    } while (power != 1 && order < 100);
    CHECK(order == 63, "alpha order %d", order);
}

/* Symbol LLRs against a direct enumeration */
static void check_symbol_llr(int nm, const int8_t bit[6])
{
    bal_couple_t msg[BAL_NM_MAX];
    int llr[64];
    int hard = 0;

    bal_symbol_llr(nm, bit, msg);
    for (int i = 0; i < 6; i++)
        hard |= (bit[i] < 0) << i;
    for (int x = 0; x < 64; x++) {
        int sum = 0;
        for (int i = 0; i < 6; i++)
            if (((x ^ hard) >> i) & 1)
                sum += bit[i] < 0 ? -bit[i] : bit[i];
        llr[x] = sum > 63 ? 63 : sum;
    }
    CHECK(bal_message_valid(nm, msg), "intrinsic not a valid message");
    CHECK(msg[0].sym == hard && msg[0].llr == 0, "first couple (%d,%d), hard %d", msg[0].llr, msg[0].sym, hard);

    /* Check that every listed couple is exact and nothing smaller was left out */
    for (int n = 0; n < nm; n++) {
        CHECK(msg[n].llr == llr[msg[n].sym], "couple %d LLR %d expected %d", n, msg[n].llr, llr[msg[n].sym]);
        if (n > 0 && msg[n].llr == msg[n - 1].llr)
            CHECK(msg[n].sym > msg[n - 1].sym, "tie not by symbol at %d", n);
    }
    for (int x = 0; x < 64; x++) {
        int listed = 0;
        for (int n = 0; n < nm; n++)
            listed |= msg[n].sym == x;
        if (!listed) {
            int last_llr = msg[nm - 1].llr;
            int last_sym = msg[nm - 1].sym;
            CHECK(llr[x] > last_llr || (llr[x] == last_llr && x > last_sym), "symbol %d (LLR %d) left out", x,
                  llr[x]);
        }
    }
}

static void test_symbol_llr(void)
{
    int8_t bit[6];

    section("symbol LLRs");
    for (int nm = 12; nm <= 16; nm += 4) {
        for (int pattern = 0; pattern < 64; pattern++) {
            for (int i = 0; i < 6; i++)
                bit[i] = (int8_t)(((pattern >> i) & 1) ? -rnd_range(0, 32) : rnd_range(0, 31));
            check_symbol_llr(nm, bit);
            for (int i = 0; i < 6; i++)
                bit[i] = (int8_t)(((pattern >> i) & 1) ? -32 : 31);
            check_symbol_llr(nm, bit);
            for (int i = 0; i < 6; i++)
                bit[i] = (int8_t)(((pattern >> i) & 1) ? -5 : 5);
            check_symbol_llr(nm, bit);
        }
        memset(bit, 0, sizeof bit);
        check_symbol_llr(nm, bit);
        for (int trial = 0; trial < 2000; trial++) {
            for (int i = 0; i < 6; i++)
                bit[i] = (int8_t)rnd_range(-32, 31);
            check_symbol_llr(nm, bit);
        }
    }

    /* List symbols 0 to nm-1 at LLR 0 when every magnitude is zero */
    bal_couple_t msg[BAL_NM_MAX];
    memset(bit, 0, sizeof bit);
    bal_symbol_llr(16, bit, msg);
    for (int n = 0; n < 16; n++)
        CHECK(msg[n].llr == 0 && msg[n].sym == n, "zero magnitudes couple %d", n);
}

/* Variable node worked examples and properties */
static void test_vnp(void)
{
    bal_couple_t v2c[BAL_NM_MAX];
    uint8_t decision;

    section("variable node");

    /* Break ties by smaller symbol, absent symbols at last plus offset */
    {
        const bal_couple_t intrinsic[4] = {{0, 5}, {3, 1}, {7, 2}, {9, 9}};
        const bal_couple_t c2v[4] = {{0, 1}, {2, 5}, {4, 3}, {6, 7}};
        const bal_couple_t expect[4] = {{0, 5}, {1, 1}, {13, 2}, {13, 3}};
        bal_vnp(4, intrinsic, c2v, 2, 0, v2c, &decision);
        for (int n = 0; n < 4; n++)
            CHECK(v2c[n].llr == expect[n].llr && v2c[n].sym == expect[n].sym, "example 1 couple %d (%d,%d)", n,
                  v2c[n].llr, v2c[n].sym);
        CHECK(decision == 5, "example 1 decision %d", decision);
    }

    /* Normalize sums beyond 63 before saturation */
    {
        const bal_couple_t intrinsic[4] = {{0, 0}, {40, 1}, {50, 2}, {60, 3}};
        const bal_couple_t c2v[4] = {{0, 4}, {40, 5}, {50, 6}, {60, 7}};
        const bal_couple_t expect[4] = {{0, 0}, {0, 4}, {40, 1}, {40, 5}};
        bal_vnp(4, intrinsic, c2v, 10, 0, v2c, &decision);
        for (int n = 0; n < 4; n++)
            CHECK(v2c[n].llr == expect[n].llr && v2c[n].sym == expect[n].sym, "example 2 couple %d (%d,%d)", n,
                  v2c[n].llr, v2c[n].sym);
        CHECK(decision == 0, "example 2 decision %d", decision);
    }

    for (int trial = 0; trial < 20000; trial++) {
        int nm = (trial & 1) ? 16 : 12;
        bal_couple_t intrinsic[BAL_NM_MAX], c2v[BAL_NM_MAX];
        int offset = rnd_range(0, 63);
        random_message(nm, rnd_range(0, 3), intrinsic);
        random_message(nm, rnd_range(0, 3), c2v);

        bal_vnp(nm, intrinsic, c2v, offset, 0, v2c, &decision);
        CHECK(bal_message_valid(nm, v2c), "V2C not valid, trial %d", trial);
        CHECK(decision == v2c[0].sym, "decision differs from first symbol");

        bal_vnp(nm, intrinsic, NULL, offset, 0, v2c, &decision);
        CHECK(memcmp(v2c, intrinsic, sizeof(bal_couple_t) * (size_t)nm) == 0 && decision == intrinsic[0].sym,
              "no message must pass the intrinsic");

        bal_vnp(nm, intrinsic, c2v, offset, 1, v2c, &decision);
        bal_couple_t zero[BAL_NM_MAX];
        bal_certain_zero(nm, zero);
        CHECK(memcmp(v2c, zero, sizeof(bal_couple_t) * (size_t)nm) == 0 && decision == 0,
              "known zero must send the certain-zero message");
    }
}

/* Second ECN implementation, one stable sort over every examined cell */
typedef struct {
    int sum, line, index, i, j;
} cell_t;

static int cell_order(const void *x, const void *y)
{
    const cell_t *a = x, *b = y;
    if (a->sum != b->sum)
        return a->sum - b->sum;
    if (a->line != b->line)
        return a->line - b->line;
    return a->index - b->index;
}

/* Kept cells in selection order, every examined cell sorted by (sum, line, index), valid and new symbols only */
static int ecn_kept_by_sort(int t, int rows, int cols, const bal_stream_t *a, const bal_stream_t *b, int *kept_llr,
                            int *kept_sym)
{
    cell_t cells[4 * BAL_T_MAX];
    uint64_t used = 0;
    int count = 0;
    int kept = 0;

    for (int r = 0; r < rows; r++)
        for (int j = 0; j < t; j++)
            cells[count++] = (cell_t){a->pos[r].llr + b->pos[j].llr, r, j, r, j};
    for (int c = 0; c < cols; c++)
        for (int i = rows; i < t; i++)
            cells[count++] = (cell_t){a->pos[i].llr + b->pos[c].llr, rows + c, i, i, c};
    qsort(cells, (size_t)count, sizeof cells[0], cell_order);
    for (int q = 0; q < count; q++) {
        const cell_t *cell = &cells[q];
        uint8_t sym = a->pos[cell->i].sym ^ b->pos[cell->j].sym;
        if (!a->pos[cell->i].valid || !b->pos[cell->j].valid || ((used >> sym) & 1))
            continue;
        used |= 1ull << sym;
        kept_llr[kept] = cell->sum > 63 ? 63 : cell->sum;
        kept_sym[kept] = sym;
        kept++;
    }
    return kept;
}

static void random_stream(int nm, bal_stream_t *stream)
{
    bal_couple_t msg[BAL_NM_MAX];

    random_message(nm, rnd_range(0, 3), msg);
    memset(stream, 0, sizeof *stream);
    for (int n = 0; n < nm + 4; n++) {
        stream->pos[n].valid = n < nm;
        stream->pos[n].llr = n < nm ? msg[n].llr : 63;
        stream->pos[n].sym = n < nm ? msg[n].sym : 0;
    }
}

static void test_ecn(void)
{
    bal_stream_t a, b, out;

    section("elementary check node");

    /* Give a tie to the earlier line and mark a repeat invalid */
    memset(&a, 0, sizeof a);
    memset(&b, 0, sizeof b);
    const int a_llr[4] = {0, 1, 5, 63}, a_sym[4] = {1, 2, 3, 0}, a_valid[4] = {1, 1, 1, 0};
    const int b_llr[4] = {0, 1, 1, 63}, b_sym[4] = {2, 1, 3, 0}, b_valid[4] = {1, 1, 1, 0};
    for (int n = 0; n < 4; n++) {
        a.pos[n] = (bal_stream_pos_t){(uint8_t)a_valid[n], (uint8_t)a_llr[n], (uint8_t)a_sym[n]};
        b.pos[n] = (bal_stream_pos_t){(uint8_t)b_valid[n], (uint8_t)b_llr[n], (uint8_t)b_sym[n]};
    }
    bal_ecn(4, 1, 1, &a, &b, &out);
    const int e_valid[4] = {1, 1, 1, 1}, e_llr[4] = {0, 1, 1, 5}, e_sym[4] = {3, 0, 2, 1};
    for (int s = 0; s < 4; s++)
        CHECK(out.pos[s].valid == e_valid[s] && out.pos[s].llr == e_llr[s] && out.pos[s].sym == e_sym[s],
              "worked ECN position %d: (%d,%d,%d)", s, out.pos[s].valid, out.pos[s].llr, out.pos[s].sym);
    CHECK(!out.cz, "ECN result must not be CZ");

    /* Pass a certain-zero operand through */
    a.cz = 1;
    bal_ecn(4, 1, 1, &a, &b, &out);
    CHECK(memcmp(&out, &b, sizeof out) == 0, "CZ first operand must pass the second");
    a.cz = 0;
    b.cz = 1;
    bal_ecn(4, 1, 1, &a, &b, &out);
    CHECK(memcmp(&out, &a, sizeof out) == 0, "CZ second operand must pass the first");

    /* Compare with the sorted-cell formulation, chained like the network */
    for (int trial = 0; trial < 20000; trial++) {
        int nm = (trial & 1) ? 16 : 12;
        int t = nm + 4;
        int rows = rnd_range(1, 2), cols = rnd_range(1, 2);
        random_stream(nm, &a);
        random_stream(nm, &b);
        if (trial % 3 == 0)
            bal_ecn(t, 2, 2, &a, &b, &a);
        bal_ecn(t, rows, cols, &a, &b, &out);
        /* Check that valid positions follow the kept cells in order and gaps repeat the LLR with symbol 0 */
        int kept_llr[4 * BAL_T_MAX], kept_sym[4 * BAL_T_MAX];
        int kept = ecn_kept_by_sort(t, rows, cols, &a, &b, kept_llr, kept_sym);
        int next = 0, bad = 0;
        for (int s = 0; s < t; s++) {
            if (out.pos[s].valid) {
                bad += next >= kept || out.pos[s].llr != kept_llr[next] || out.pos[s].sym != kept_sym[next];
                next++;
            } else {
                bad += s == 0 || out.pos[s].sym != 0 || out.pos[s].llr != out.pos[s - 1].llr;
            }
        }
        CHECK(bad == 0, "ECN (%d,%d) trial %d: %d positions differ from the kept cells", rows, cols, trial, bad);
        CHECK(out.pos[0].valid && out.pos[0].llr == 0, "ECN position 0");
        for (int s = 1; s < t; s++)
            CHECK(out.pos[s].llr >= out.pos[s - 1].llr, "ECN output not sorted");
    }

    /* Check the bubble table */
    int rows, cols;
    bal_ecn_bubbles(0, 3, &rows, &cols);
    CHECK(rows == 2 && cols == 2, "fwd 3");
    bal_ecn_bubbles(0, 4, &rows, &cols);
    CHECK(rows == 1 && cols == 2, "fwd 4");
    bal_ecn_bubbles(1, 12, &rows, &cols);
    CHECK(rows == 1 && cols == 2, "bwd 12");
    bal_ecn_bubbles(1, 13, &rows, &cols);
    CHECK(rows == 1 && cols == 1, "bwd 13");
    bal_ecn_bubbles(2, 6, &rows, &cols);
    CHECK(rows == 2 && cols == 2, "mrg 6");
    bal_ecn_bubbles(2, 15, &rows, &cols);
    CHECK(rows == 1 && cols == 1, "mrg 15");
}

/* Check-node stimulus shared by the property tests */
static void random_check(int nm, int dc, int style, bal_couple_t in[BAL_DC_MAX][BAL_NM_MAX], uint8_t coef[BAL_DC_MAX],
                         uint8_t cz[BAL_DC_MAX])
{
    for (int k = 0; k < BAL_DC_MAX; k++) {
        coef[k] = (uint8_t)rnd_range(1, 63);
        cz[k] = k >= dc || (style == 1 && rnd_range(0, 5) == 0);
        random_message(nm, style == 2 ? 2 : rnd_range(0, 3), in[k]);
        if (cz[k] && rnd_range(0, 1))
            bal_certain_zero(nm, in[k]);
    }
}

static int check_cnp_outputs(int nm, const bal_couple_t in[BAL_DC_MAX][BAL_NM_MAX], const uint8_t coef[BAL_DC_MAX],
                             const uint8_t cz[BAL_DC_MAX], bal_couple_t out[BAL_DC_MAX][BAL_NM_MAX], uint8_t parity)
{
    uint8_t expect = 0;
    int bad = 0;

    for (int k = 0; k < BAL_DC_MAX; k++)
        if (!cz[k])
            expect ^= bal_gf_mul(in[k][0].sym, coef[k]);
    CHECK(parity == expect, "parity %d expected %d", parity, expect);
    for (int k = 0; k < BAL_DC_MAX; k++) {
        uint8_t own = cz[k] ? 0 : bal_gf_mul(in[k][0].sym, coef[k]);
        if (!bal_message_valid(nm, out[k]))
            bad++;
        if (bal_gf_mul(out[k][0].sym, coef[k]) != (parity ^ own))
            bad++;
    }
    CHECK(bad == 0, "%d output messages invalid or with wrong first symbol", bad);
    return bad;
}

static void test_cnp(void)
{
    bal_couple_t in[BAL_DC_MAX][BAL_NM_MAX], out[BAL_DC_MAX][BAL_NM_MAX], again[BAL_DC_MAX][BAL_NM_MAX];
    uint8_t coef[BAL_DC_MAX], cz[BAL_DC_MAX], parity, parity_again;
    int pi[BAL_DC_MAX];

    section("check node");
    for (int trial = 0; trial < 3000; trial++) {
        int nm = (trial & 1) ? 16 : 12;
        int dc = 12 + 4 * rnd_range(0, 3);
        random_check(nm, dc, trial % 3, in, coef, cz);
        memset(out, 0, sizeof out);
        bal_cnp(nm, in, coef, cz, out, &parity);
        check_cnp_outputs(nm, in, coef, cz, out, parity);

        /* Check the pre-sort order */
        bal_cnp_presort(nm, in, cz, pi);
        uint32_t seen = 0;
        for (int p = 0; p < BAL_DC_MAX; p++) {
            seen |= 1u << pi[p];
            if (p > 0) {
                int key_before = cz[pi[p - 1]] ? 64 : in[pi[p - 1]][1].llr;
                int key = cz[pi[p]] ? 64 : in[pi[p]][1].llr;
                CHECK(key_before < key || (key_before == key && pi[p - 1] < pi[p]), "pre-sort order at %d", p);
            }
        }
        CHECK(seen == 0xffffffu, "pre-sort not a permutation");

        /* Ignore the couples of CZ inputs */
        for (int k = 0; k < BAL_DC_MAX; k++)
            if (cz[k])
                random_message(nm, 0, in[k]);
        memcpy(again, out, sizeof again);
        bal_cnp(nm, in, coef, cz, again, &parity_again);
        CHECK(memcmp(out, again, sizeof out) == 0 && parity == parity_again, "CZ input couples changed the result");
    }

    /* Exchange the messages of two live inputs */
    for (int trial = 0; trial < 200; trial++) {
        int nm = (trial & 1) ? 16 : 12;
        int x = rnd_range(0, 23), y;
        do {
            y = rnd_range(0, 23);
        } while (y == x);
        random_check(nm, 24, 0, in, coef, cz);
        for (int k = 0; k < BAL_DC_MAX; k++)
            cz[k] = k != x && k != y;
        bal_cnp(nm, in, coef, cz, out, &parity);
        int bad = 0;
        for (int n = 0; n < nm; n++) {
            bad += out[x][n].llr != in[y][n].llr;
            bad += out[x][n].sym != bal_gf_div(bal_gf_mul(in[y][n].sym, coef[y]), coef[x]);
            bad += out[y][n].llr != in[x][n].llr;
            bad += out[y][n].sym != bal_gf_div(bal_gf_mul(in[x][n].sym, coef[x]), coef[y]);
        }
        CHECK(bad == 0, "two-input exchange, inputs %d and %d", x, y);
        check_cnp_outputs(nm, in, coef, cz, out, parity);
    }

    /* Force padding with identical weighted inputs in the multiples of 4 */
    int padded = 0;
    for (int trial = 0; trial < 200; trial++) {
        int nm = (trial & 1) ? 16 : 12;
        bal_couple_t weighted_msg[BAL_NM_MAX];
        uint32_t used = 0;
        int llr = 0;
        for (int n = 0; n < nm; n++) {
            int sym;
            do {
                sym = rnd_range(0, 15);
            } while ((used >> sym) & 1);
            used |= 1u << sym;
            llr += n ? rnd_range(0, 3) : 0;
            weighted_msg[n].llr = (uint8_t)(llr > 63 ? 63 : llr);
            weighted_msg[n].sym = (uint8_t)(4 * sym);
        }
        for (int k = 0; k < BAL_DC_MAX; k++) {
            coef[k] = (uint8_t)rnd_range(1, 63);
            cz[k] = k >= 12 + 4 * (trial % 4);
            for (int n = 0; n < nm; n++) {
                in[k][n].llr = weighted_msg[n].llr;
                in[k][n].sym = bal_gf_div(weighted_msg[n].sym, coef[k]);
            }
        }
        memset(out, 0, sizeof out);
        bal_cnp(nm, in, coef, cz, out, &parity);
        check_cnp_outputs(nm, in, coef, cz, out, parity);
        for (int k = 0; k < BAL_DC_MAX; k++) {
            uint64_t present = 0;
            for (int n = 0; n < nm; n++) {
                uint8_t weighted = bal_gf_mul(out[k][n].sym, coef[k]);
                if (weighted % 4 != 0) {
                    padded++;
                    int smallest = 0;
                    while ((present >> smallest) & 1)
                        smallest++;
                    CHECK(out[k][n].llr == 63 && weighted == smallest, "padding symbol %d expected %d", weighted,
                          smallest);
                }
                present |= 1ull << weighted;
            }
        }
    }
    CHECK(padded > 0, "subspace inputs never reached padding");
    printf("  padded couples in subspace checks: %d\n", padded);

    /* Try identical inputs and all-zero LLRs */
    for (int trial = 0; trial < 100; trial++) {
        int nm = (trial & 1) ? 16 : 12;
        bal_couple_t msg[BAL_NM_MAX];
        random_message(nm, trial % 4, msg);
        for (int k = 0; k < BAL_DC_MAX; k++) {
            memcpy(in[k], msg, sizeof msg);
            if (trial % 5 == 0)
                for (int n = 0; n < nm; n++)
                    in[k][n].llr = 0;
            coef[k] = trial % 2 ? 1 : (uint8_t)rnd_range(1, 63);
            cz[k] = k >= 24 - 4 * (trial % 4);
        }
        bal_cnp(nm, in, coef, cz, out, &parity);
        check_cnp_outputs(nm, in, coef, cz, out, parity);
    }
}

/* Code construction */
static void make_code(bal_code_t *code, int dc, int z, int shortening, int limit)
{
    memset(code, 0, sizeof *code);
    code->valid = 1;
    code->dc = dc;
    code->z = z;
    code->shortening = shortening;
    code->iter_limit = limit;
    code->vnp_offset = 4;
    do {
        for (int r = 0; r < 2; r++) {
            for (int b = 0; b < dc; b++) {
                code->coef[r][b] = rnd_range(1, 63);
                if (b < dc - 2)
                    code->shift[r][b] = rnd_range(0, z - 1);
            }
        }
    } while (bal_code_singular(code));
}

static void random_user(const bal_code_t *code, uint8_t *user)
{
    uint8_t symbols[BAL_N_MAX];
    int count = bal_code_k(code) - code->shortening;

    for (int m = 0; m < count; m++)
        symbols[m] = (uint8_t)rnd_range(0, 63);
    bal_pack_symbols(symbols, count, user);
}

static void test_encoder(void)
{
    const int shapes[][3] = {{24, 64, 0}, {12, 128, 0}, {16, 96, 0}, {20, 64, 100}, {24, 16, 3}, {12, 16, 159}};
    uint8_t user[BAL_N_MAX], frame[BAL_N_MAX], corrupt[BAL_N_MAX];
    uint8_t stored[BAL_N_MAX], user_symbols[BAL_N_MAX];
    bal_code_t code;

    section("encoder and syndrome");
    for (size_t shape = 0; shape < sizeof shapes / sizeof shapes[0]; shape++) {
        for (int trial = 0; trial < 10; trial++) {
            make_code(&code, shapes[shape][0], shapes[shape][1], shapes[shape][2], 10);
            CHECK(bal_code_valid(&code), "generated code invalid");
            random_user(&code, user);
            CHECK(bal_encode(&code, user, frame) == 0, "encode refused a regular slot");
            CHECK(bal_syndrome_weight(&code, frame) == 0, "codeword syndrome weight %d (dc %d z %d)",
                  bal_syndrome_weight(&code, frame), code.dc, code.z);

            /* Check the systematic part and the zero tail bits */
            int info = bal_code_k(&code) - code.shortening;
            bal_unpack_symbols(frame, bal_code_stored(&code), stored);
            bal_unpack_symbols(user, info, user_symbols);
            CHECK(memcmp(stored, user_symbols, (size_t)info) == 0, "information symbols not copied");
            int bits = 6 * bal_code_stored(&code);
            if (bits % 8)
                CHECK((frame[bits / 8] >> (bits % 8)) == 0, "unused tail bits not zero");

            /* Check that every stored symbol sits in two checks */
            memcpy(corrupt, frame, (size_t)bal_frame_bytes(&code));
            int m = rnd_range(0, bal_code_stored(&code) - 1);
            stored[m] ^= (uint8_t)rnd_range(1, 63);
            bal_pack_symbols(stored, bal_code_stored(&code), corrupt);
            CHECK(bal_syndrome_weight(&code, corrupt) == 2, "one symbol error gave syndrome weight %d",
                  bal_syndrome_weight(&code, corrupt));
        }
    }

    /* Refuse a singular staircase (rho = 1) */
    make_code(&code, 24, 64, 0, 10);
    code.coef[0][22] = 5;
    code.coef[1][22] = 7;
    code.coef[0][23] = 9;
    code.coef[1][23] = bal_gf_div(bal_gf_mul(7, 9), 5);
    CHECK(bal_code_rho(&code) == 1, "rho %d", bal_code_rho(&code));
    CHECK(bal_code_singular(&code), "rho = 1 not singular");
    memset(frame, 0xa5, sizeof frame);
    random_user(&code, user);
    CHECK(bal_encode(&code, user, frame) == -1, "singular slot encoded");
    int untouched = 1;
    for (size_t j = 0; j < sizeof frame; j++)
        untouched &= frame[j] == 0xa5;
    CHECK(untouched, "singular slot wrote the frame");

    /* Check that rho of order 3 is singular at Z = 48 (rho^Z = 1) and not at Z = 32 */
    uint8_t rho3 = bal_gf_pow(2, 21);
    make_code(&code, 12, 48, 0, 10);
    code.coef[0][10] = 1;
    code.coef[0][11] = rho3;
    code.coef[1][10] = 1;
    code.coef[1][11] = 1;
    CHECK(bal_code_singular(&code), "rho^48 = 1 with rho of order 3 not singular");
    code.z = 32;
    CHECK(!bal_code_singular(&code), "rho^32 != 1 reported singular");
}

/* Hard-decision frame through bal_decode */
static void decode_hard(int nm, const bal_code_t *code, const uint8_t *frame, uint8_t *user_out,
                        bal_decode_result_t *result)
{
    const int8_t table[8] = {12, -12, 0, 0, 0, 0, 0, 0};
    const uint8_t *frames[1] = {frame};
    bal_decode(nm, code, 1, frames, table, user_out, result);
}

static void test_decoder(void)
{
    const int shapes[][3] = {{24, 64, 0}, {12, 128, 0}, {20, 64, 100}};
    uint8_t user[BAL_N_MAX], frame[BAL_N_MAX], corrupt[BAL_N_MAX], user_out[BAL_N_MAX];
    uint8_t stored[BAL_N_MAX];
    bal_decode_result_t result;
    bal_code_t code;

    section("decoder: codewords");
    for (size_t shape = 0; shape < sizeof shapes / sizeof shapes[0]; shape++) {
        for (int nm = 12; nm <= 16; nm += 4) {
            make_code(&code, shapes[shape][0], shapes[shape][1], shapes[shape][2], 8);
            random_user(&code, user);
            bal_encode(&code, user, frame);
            decode_hard(nm, &code, frame, user_out, &result);
            CHECK(result.status == BAL_OK && result.iterations == 1 && result.corrected_symbols == 0 &&
                      result.zero_to_one == 0 && result.one_to_zero == 0,
                  "codeword dc %d nm %d: status %d iterations %d corrected %d", code.dc, nm, result.status,
                  result.iterations, result.corrected_symbols);
            CHECK(memcmp(user, user_out, (size_t)bal_user_bytes(&code)) == 0, "codeword user data changed");
        }
    }

    section("decoder: single errors at every parity position and the last information symbol");
    for (size_t shape = 0; shape < sizeof shapes / sizeof shapes[0]; shape++) {
        int nm = shape == 1 ? 12 : 16;
        int failures = 0;
        make_code(&code, shapes[shape][0], shapes[shape][1], shapes[shape][2], 10);
        random_user(&code, user);
        bal_encode(&code, user, frame);
        int count = bal_code_stored(&code);
        int first_parity = bal_code_k(&code) - code.shortening;
        for (int m = first_parity - 1; m < count; m++) {
            uint8_t error = (uint8_t)rnd_range(1, 63);
            bal_unpack_symbols(frame, count, stored);
            uint8_t correct = stored[m];
            stored[m] ^= error;
            bal_pack_symbols(stored, count, corrupt);
            decode_hard(nm, &code, corrupt, user_out, &result);
            int zero_to_one = __builtin_popcount(correct & error);
            int one_to_zero = __builtin_popcount(~correct & error & 63);
            int ok = result.status == BAL_OK && result.corrected_symbols == 1 && result.zero_to_one == zero_to_one &&
                     result.one_to_zero == one_to_zero &&
                     memcmp(user, user_out, (size_t)bal_user_bytes(&code)) == 0;
            if (!ok && failures++ < 3)
                printf("  dc %d z %d stored %d error %02x: status %d iterations %d corrected %d\n", code.dc, code.z,
                       m, error, result.status, result.iterations, result.corrected_symbols);
        }
        CHECK(failures == 0, "dc %d z %d nm %d: %d of %d single-symbol errors not corrected", code.dc, code.z, nm,
              failures, count - first_parity + 1);
    }

    section("decoder: bit error frames, fixed against floating point");
    int both_ok = 0;
    for (int trial = 0; trial < 30; trial++) {
        int nm = (trial & 1) ? 16 : 12;
        uint8_t decoded[BAL_N_MAX], float_frame[BAL_N_MAX];
        int8_t bit_llr[6 * BAL_N_MAX];
        double float_llr[6 * BAL_N_MAX];
        bal_decode_result_t float_result;

        make_code(&code, shapes[trial % 3][0], shapes[trial % 3][1], shapes[trial % 3][2], 10);
        random_user(&code, user);
        bal_encode(&code, user, frame);
        int bits = 6 * bal_code_stored(&code);
        memcpy(corrupt, frame, (size_t)bal_frame_bytes(&code));
        for (int e = 0; e < 1 + trial % 6; e++) {
            int j = rnd_range(0, bits - 1);
            corrupt[j / 8] ^= (uint8_t)(1u << (j % 8));
        }
        for (int j = 0; j < bits; j++) {
            int one = (corrupt[j / 8] >> (j % 8)) & 1;
            bit_llr[j] = (int8_t)(one ? -12 : 12);
            float_llr[j] = one ? -12.0 : 12.0;
        }
        bal_decode_bits(nm, &code, bit_llr, decoded, &result);
        bal_float_decode_frame(nm, &code, float_llr, code.vnp_offset, float_frame, &float_result);
        CHECK(result.status == BAL_OK && memcmp(decoded, frame, (size_t)bal_frame_bytes(&code)) == 0,
              "fixed decoder failed an easy frame (trial %d status %d)", trial, result.status);
        CHECK(float_result.status == BAL_OK && memcmp(float_frame, frame, (size_t)bal_frame_bytes(&code)) == 0,
              "float decoder failed an easy frame (trial %d status %d)", trial, float_result.status);
        CHECK(result.corrected_symbols == float_result.corrected_symbols, "correction counts differ");
        if (result.status == BAL_OK)
            CHECK(bal_syndrome_weight(&code, decoded) == 0, "OK frame with nonzero syndrome");
        both_ok += result.status == BAL_OK && float_result.status == BAL_OK;
    }
    printf("  easy frames decoded by both: %d of 30\n", both_ok);

    section("decoder: uncorrectable frames");
    for (int trial = 0; trial < 4; trial++) {
        make_code(&code, 24, 64, 0, 5 + trial);
        for (int j = 0; j < bal_frame_bytes(&code); j++)
            corrupt[j] = (uint8_t)rnd();
        decode_hard(16, &code, corrupt, user_out, &result);
        CHECK(result.status == BAL_UNCORRECTABLE && result.iterations == code.iter_limit,
              "random frame: status %d iterations %d limit %d", result.status, result.iterations, code.iter_limit);
    }

    section("decoder: combined reads");
    {
        const int8_t table[8] = {20, 9, -3, -15, -32, 31, 1, 2};
        const uint8_t *frames[BAL_READS_MAX];
        uint8_t reads[BAL_READS_MAX][BAL_N_MAX];
        int8_t bit_llr[6 * BAL_N_MAX];
        make_code(&code, 16, 96, 10, 10);
        for (int r = 0; r < 5; r++) {
            for (int j = 0; j < bal_frame_bytes(&code); j++)
                reads[r][j] = (uint8_t)rnd();
            frames[r] = reads[r];
        }
        bal_combine(&code, 5, frames, table, bit_llr);
        int bad = 0;
        for (int j = 0; j < 6 * bal_code_stored(&code); j++) {
            int region = 0;
            for (int r = 0; r < 5; r++)
                region += (reads[r][j / 8] >> (j % 8)) & 1;
            bad += bit_llr[j] != table[region];
        }
        CHECK(bad == 0, "%d combined LLRs wrong", bad);
    }
}

int main(int argc, char **argv)
{
    if (argc > 1)
        rng_state ^= strtoull(argv[1], NULL, 0) * 0x2545f4914f6cdd1dull;

    test_gf();
    test_symbol_llr();
    test_vnp();
    test_ecn();
    test_cnp();
    test_encoder();
    test_decoder();

    printf("%d passed, %d failed\n", checks_passed, checks_failed);
    printf("%s\n", checks_failed ? "FAIL" : "PASS");
    return checks_failed ? 1 : 0;
}
