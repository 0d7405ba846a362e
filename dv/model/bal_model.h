/* Ballater-LDPC reference model */

#ifndef BAL_MODEL_H
#define BAL_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define BAL_DC_MAX 24
#define BAL_INFO_COLS_MAX 22
#define BAL_NM_MAX 16
#define BAL_T_MAX 20
#define BAL_N_MAX 1536
#define BAL_READS_MAX 7
#define BAL_LLR_MAX 63

enum bal_status { BAL_OK = 0, BAL_UNCORRECTABLE = 1, BAL_AXI_ERROR = 2, BAL_ABORTED = 3 };

/* Code slot contents */
typedef struct {
    int valid;
    int z;
    int dc;
    int shortening;
    int iter_limit;
    int vnp_offset;
    int hard_table;
    int shift[2][BAL_INFO_COLS_MAX];
    int coef[2][BAL_DC_MAX];
} bal_code_t;

typedef struct {
    uint8_t llr;
    uint8_t sym;
} bal_couple_t;

typedef struct {
    int status;
    int iterations;
    int corrected_symbols;
    int zero_to_one;
    int one_to_zero;
} bal_decode_result_t;

/* GF(64), primitive polynomial x^6 + x + 1 */
uint8_t bal_gf_mul(uint8_t a, uint8_t b);
uint8_t bal_gf_inv(uint8_t a);

/* Code geometry */
int bal_code_n(const bal_code_t *code);
int bal_code_k(const bal_code_t *code);
int bal_frame_bytes(const bal_code_t *code);
int bal_user_bytes(const bal_code_t *code);
int bal_code_singular(const bal_code_t *code);

/* Check node. in[k][n] is couple n of input k, and out likewise. cz[k] flags
   certain-zero inputs, and the caller flags every k >= dc. */
void bal_cnp(int nm, const bal_couple_t in[BAL_DC_MAX][BAL_NM_MAX], const uint8_t coef[BAL_DC_MAX],
             const uint8_t cz[BAL_DC_MAX], bal_couple_t out[BAL_DC_MAX][BAL_NM_MAX], uint8_t *parity);

/* Variable node, c2v NULL for "no message" */
void bal_vnp(int nm, const bal_couple_t *intrinsic, const bal_couple_t *c2v, int offset, int known_zero,
             bal_couple_t *v2c, uint8_t *decision);

/* Intrinsic message of one symbol from its six bit LLRs (bit i = alpha^i) */
void bal_symbol_llr(int nm, const int8_t bit_llr[6], bal_couple_t *intrinsic);

/* Bit LLRs of a frame from R packed reads and the table's eight entries */
void bal_combine(const bal_code_t *code, int reads, const uint8_t *const *frames, const int8_t table[8],
                 int8_t *bit_llr);

/* Fixed-point layered EMS decoder, bit-exact to the specification.
   user_out receives bal_user_bytes(code) bytes. */
void bal_decode(int nm, const bal_code_t *code, int reads, const uint8_t *const *frames, const int8_t table[8],
                uint8_t *user_out, bal_decode_result_t *result);

/* Systematic encoder, returning 0, or -1 for a singular slot (frame untouched) */
int bal_encode(const bal_code_t *code, const uint8_t *user, uint8_t *frame);

/* Number of unsatisfied checks of a packed frame */
int bal_syndrome_weight(const bal_code_t *code, const uint8_t *frame);

/* Floating-point layered EMS decoder on real bit LLRs (stored symbols x 6) */
void bal_float_decode(int nm, const bal_code_t *code, const double *bit_llr, double offset, uint8_t *user_out,
                      bal_decode_result_t *result);

/* Model internals shared with the testbenches */

#define BAL_Q 64

/* Stream position and stream inside the check node */
typedef struct {
    uint8_t valid;
    uint8_t llr;
    uint8_t sym;
} bal_stream_pos_t;

typedef struct {
    int cz;
    bal_stream_pos_t pos[BAL_T_MAX];
} bal_stream_t;

typedef struct {
    double llr;
    uint8_t sym;
} bal_fcouple_t;

uint8_t bal_gf_div(uint8_t a, uint8_t b);
uint8_t bal_gf_pow(uint8_t a, int e);

/* Messages */
void bal_certain_zero(int nm, bal_couple_t *msg);
int bal_message_valid(int nm, const bal_couple_t *msg);

/* Check node parts, with the bubble parameters of ECN kind (0 fwd, 1 bwd, 2 mrg) at position p */
void bal_ecn_bubbles(int kind, int p, int *rows, int *cols);
void bal_ecn(int t, int rows, int cols, const bal_stream_t *a, const bal_stream_t *b, bal_stream_t *out);
void bal_cnp_presort(int nm, const bal_couple_t in[BAL_DC_MAX][BAL_NM_MAX], const uint8_t cz[BAL_DC_MAX],
                     int pi[BAL_DC_MAX]);

/* Code geometry */
int bal_code_stored(const bal_code_t *code);
int bal_code_shift(const bal_code_t *code, int r, int b);
int bal_code_symbol(const bal_code_t *code, int r, int k, int b);
int bal_stored_index(const bal_code_t *code, int m);
uint8_t bal_code_rho(const bal_code_t *code);
int bal_code_valid(const bal_code_t *code);

/* Symbol packing, LSB first */
void bal_pack_symbols(const uint8_t *sym, int count, uint8_t *bytes);
void bal_unpack_symbols(const uint8_t *bytes, int count, uint8_t *sym);

/* Decoder on bit LLRs (stored symbols x 6). frame_out receives the packed
   stored decisions (bal_frame_bytes bytes) and may be NULL. */
void bal_decode_bits(int nm, const bal_code_t *code, const int8_t *bit_llr, uint8_t *frame_out,
                     bal_decode_result_t *result);

/* Floating-point decoder with the full decoded frame */
void bal_float_decode_frame(int nm, const bal_code_t *code, const double *bit_llr, double offset,
                            uint8_t *frame_out, bal_decode_result_t *result);

/* Floating-point nodes */
void bal_float_symbol_llr(int nm, const double bit_llr[6], bal_fcouple_t *intrinsic);
void bal_float_vnp(int nm, const bal_fcouple_t *intrinsic, const bal_fcouple_t *c2v, double offset, int known_zero,
                   bal_fcouple_t *v2c, uint8_t *decision);
void bal_float_cnp(int nm, int dc, const bal_fcouple_t in[BAL_DC_MAX][BAL_NM_MAX], const uint8_t coef[BAL_DC_MAX],
                   const uint8_t cz[BAL_DC_MAX], bal_fcouple_t out[BAL_DC_MAX][BAL_NM_MAX], uint8_t *parity);

#ifdef __cplusplus
}
#endif

#endif
