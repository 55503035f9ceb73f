#ifndef TRG_MODEL_H
#define TRG_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Widths of the packed buses passed through DPI: sized for LANES = 256,
 * upper bits unused at smaller lane counts. */
#define TRG_MAX_LANES 256
#define TRG_DATA_WORDS (2 * TRG_MAX_LANES * 16 / 32)
#define TRG_PILOT_WORDS (TRG_MAX_LANES / 32)

/* Bit-true model of the block, driven edge by edge.
 * Each call describes what the block samples at one rising clock edge. */
void *trg_model_new(int lanes);
void trg_model_free(void *model);

/* apb_write is 1 when a write transfer completes at this edge. */
void trg_model_edge(void *model, int rst_n, int presetn, int in_valid,
                    int in_sof, const uint32_t *in_data, int apb_write,
                    int apb_addr, uint32_t apb_wdata, int apb_strb);

/* Next output word in order. Returns 1 and fills the outputs when one is
 * complete, 0 otherwise. A word is complete once the model has seen the
 * edges that decide its look-ahead. */
int trg_model_pop(void *model, uint32_t *out_data, uint32_t *out_pilot,
                  int *out_sof, int *out_lock, int *out_slip);

/* Rotation table indices that the final derotation used in the word that
 * trg_model_pop returned last, bit a for index a, with the estimation mode
 * (0 for an unframed word) and the number of test phases of that word. */
uint32_t trg_model_last_rotation(void *model, int *est_mode, int *phases);

/* Register read as the block would answer after the last edge. */
uint32_t trg_model_read(void *model, int addr);

/* Independent copy of a model and its queues, which a test can drive on
 * another course from the last edge. */
void *trg_model_copy(const void *model);

/* Drops a pending commit request, as if its write had not been made. */
void trg_model_drop_commit(void *model);

/* Number of commits taken since the model was made. A commit counts from
 * the edge that accepts its word, and a datapath reset at the next edge
 * takes it back. */
uint32_t trg_model_commits(const void *model);

/* Double-precision model of the same algorithm on the same interface.
 * Output symbols are doubles, I and Q interleaved per lane, X lanes first. */
void *trg_dmodel_new(int lanes);
void trg_dmodel_free(void *model);
void trg_dmodel_edge(void *model, int rst_n, int presetn, int in_valid,
                     int in_sof, const uint32_t *in_data, int apb_write,
                     int apb_addr, uint32_t apb_wdata, int apb_strb);
int trg_dmodel_pop(void *model, double *out_sym, uint32_t *out_pilot,
                   int *out_sof);

#ifdef __cplusplus
}
#endif

#endif
