#ifndef TRG_MODEL_CORE_H
#define TRG_MODEL_CORE_H

#include <stdint.h>

#include "trg_model.h"

#define TRG_PI 3.14159265358979323846
#define TRG_FMAX 22369
#define TRG_K_FO 24
#define TRG_K_LOCK_EXTRA 16
#define TRG_K_FLAG 8
#define TRG_PILOT_LEVEL 36
#define TRG_TABLES_BUSY 4
#define TRG_REINIT_RING 4096

/* blind phase search widths, equal to those of trg_pkg; a build may override
 * them to measure other widths */
#ifndef TRG_BPS_GRID
#define TRG_BPS_GRID 4
#endif
#ifndef TRG_BPS_RED_W
#define TRG_BPS_RED_W 8
#endif
#ifndef TRG_BPS_COEF_SHIFT
#define TRG_BPS_COEF_SHIFT 6
#endif
#ifndef TRG_BPS_ERR_MAX
#define TRG_BPS_ERR_MAX 15
#endif

/* fraction bits of the loop integrator */
#define TRG_LOOP_FRAC 15

/* register effects of a word land LATENCY + TRG_EVENT_DELAY edges after it is accepted */
#define TRG_EVENT_DELAY 4

enum trg_counter {
    TRG_SLIPS_X,
    TRG_SLIPS_Y,
    TRG_CORR_X,
    TRG_CORR_Y,
    TRG_LOSSES,
    TRG_SUPERFRAMES,
    TRG_COUNTERS
};

struct trg_regs {
    uint32_t mode;
    uint32_t bps;
    uint32_t taps;
    uint32_t seed_x;
    uint32_t seed_y;
    uint32_t loop;
    uint32_t loop_init;
    uint32_t lock;
    uint32_t slip;
};

struct trg_cfg {
    int format;
    int est_mode;
    int spacing;
    int log2_spacing;
    int pol_avg;
    int offset;
    int phases;
    int step;
    int sliding;
    int window;
    int joint;
    int enable;
    int gain_p;
    int gain_i;
    int32_t init;
    int win_log2;
    int err_shift;
    int loss_run;
    int lock_run;
    int floor;
    uint32_t taps;
    uint32_t seed[2];
};

struct trg_sym {
    double ri[2], rq[2];
    double nco;
    double mag[2];
    uint8_t pilot;
    uint8_t code[2];
    uint8_t est_valid;
    double est_psi[2];
    double ci[2], cq[2];
    double cum[2][16];
    int64_t cum_count;
    int fine[2];
    int qv[2];
    double phase[2];
    int u[2];
    int step[2];
    int quad[2];
    int turned[2];
    int turn_idx[2];
    int turn_quad[2];
    double oi[2], oq[2];
};

struct trg_event {
    int64_t edge;
    int64_t accept_edge;
    int lock_state;
    int closed;
    double pilot_power;
    double error_power;
    uint32_t delta[TRG_COUNTERS];
};

struct trg_word {
    int64_t index;
    int64_t seq;
    int64_t accept_edge;
    int sof;
    int restart;
    int framed;
    int cut_after;
    int64_t seg_first;
    int64_t position;
    struct trg_cfg cfg;
    double inc;
    double base;
    double err;
    double loop_out;
    int slip_flags;
    uint32_t slip_events[2];
    uint32_t corrected[2];
    int lock_after;
    struct trg_event event;
};


struct trg_output {
    int64_t release_edge;
    int sof;
    int lock;
    int slip;
    uint32_t pilot[TRG_PILOT_WORDS];
    int est_mode;
    int phases;
    uint32_t fine_used;
};

struct trg_core {
    int lanes;
    int log2_lanes;
    int exact;
    int latency;
    int la_interp;
    int la_bps;
    int la_slip;
    int64_t ring_words;
    int64_t ring_syms;
    struct trg_word *words;
    struct trg_sym *syms;
    int64_t edge;

    /* register file */
    struct trg_regs shadow;
    struct trg_regs active;
    int commit_pending;
    int commit_taken;
    int64_t commits;
    int presetn_last;
    int sof_last;
    int64_t tables_trigger;
    uint32_t counters[TRG_COUNTERS];
    uint32_t snapshot[TRG_COUNTERS];
    uint32_t pilot_power_reg;
    uint32_t error_power_reg;
    int lock_reg;
    int framed_reg;
    double freq_reg;
    double freq_word;

    /* framing */
    int64_t next_index;
    int64_t reset_index;
    int framed;
    int64_t seg_first;
    int64_t position;
    uint32_t lfsr[2];

    /* pilot estimate context */
    int have_pilot;
    double last_zi[2], last_zq[2];
    int have_est;
    double last_psi[2];

    /* loop */
    int64_t loop_next;
    double integrator;
    int64_t reinit_tag[TRG_REINIT_RING];

    /* stage pointers, global word indices */
    int64_t next_ready;
    int64_t next_coarse;
    int64_t next_fine;
    int64_t next_quad;
    int64_t next_lock;
    int64_t next_out;

    /* unwrap and slip context */
    int prev_fine[2];
    int unwrap[2];
    int offset_k[2];

    /* lock machine */
    int lock_state;
    int bad_run;
    int good_run;
    double window_pilot;
    double window_error;
    int64_t window_count;

    /* queues */
    struct trg_event *events;
    int64_t event_head, event_tail, event_cap;
    struct trg_output *outputs;
    uint32_t *out_data;
    double *out_sym;
    int64_t out_head, out_tail, out_cap;
    struct trg_output last_out;
};

/* math */
int64_t trg_sra(int64_t value, int shift);
int64_t trg_rnd(int64_t value, int shift);
int64_t trg_sat(int64_t value, int width);
int64_t trg_clamp(int64_t value, int64_t limit);
int trg_wrap12(int64_t value);
void trg_tables_init(void);
void trg_sincos(int phase, int *cosine, int *sine);
int trg_cordic(int64_t ei, int64_t eq);
extern int trg_rc[32];
extern int trg_rs[32];
extern int trg_kc[32];
extern int trg_ks[32];
double trg_q_rnd(const struct trg_core *core, double value, int shift);
double trg_q_sat(const struct trg_core *core, double value, int width);
double trg_q_wrap(const struct trg_core *core, double value);
double trg_q_mod(const struct trg_core *core, double value);
void trg_q_sincos(const struct trg_core *core, double phase, double *cosine, double *sine);
double trg_q_rc(const struct trg_core *core, int index);
double trg_q_rs(const struct trg_core *core, int index);
int trg_quadrant(double i, double q);

/* framing, ring and visibility */
struct trg_word *trg_word_at(const struct trg_core *core, int64_t index);
struct trg_sym *trg_sym_at(const struct trg_core *core, int64_t g);
void trg_cfg_decode(const struct trg_regs *regs, struct trg_cfg *cfg);
void trg_regs_default(struct trg_regs *regs);
int64_t trg_visible_limit(const struct trg_core *core, int64_t word, int64_t ahead);
int trg_sees(const struct trg_core *core, int64_t from, int64_t to);
struct trg_word *trg_frame_word(struct trg_core *core, int sof, const uint32_t *in_data,
                                int commit);

/* pilot estimate, loop and NCO */
void trg_loop_reset(struct trg_core *core);
void trg_loop_request_reinit(struct trg_core *core, int64_t seq);
void trg_estimate_word(struct trg_core *core, struct trg_word *word);

/* later stages */
int trg_interp_word(struct trg_core *core, int64_t index);
void trg_bps_distances(struct trg_core *core, int64_t index);
int trg_bps_word(struct trg_core *core, int64_t index);
void trg_slip_unwrap(struct trg_core *core, int64_t index);
int trg_slip_pilot(const struct trg_core *core, int64_t g, int p);
int trg_slip_word(struct trg_core *core, int64_t index);
int trg_lock_word(struct trg_core *core, int64_t index);
int trg_output_word(struct trg_core *core, int64_t index);

/* registers */
void trg_regs_reset(struct trg_core *core);
void trg_regs_edge(struct trg_core *core, int rst_n, int presetn, int in_valid, int in_sof,
                   int apb_write, int apb_addr, uint32_t apb_wdata, int apb_strb, int *commit);
uint32_t trg_regs_read(const struct trg_core *core, int addr);
void trg_apply_events(struct trg_core *core, uint32_t *delta);

/* core */
struct trg_core *trg_core_new(int lanes, int exact);
void trg_core_free(struct trg_core *core);
void trg_core_edge(struct trg_core *core, int rst_n, int presetn, int in_valid, int in_sof,
                   const uint32_t *in_data, int apb_write, int apb_addr, uint32_t apb_wdata,
                   int apb_strb);
void trg_push_event(struct trg_core *core, const struct trg_event *event);
void trg_drop_due_events(struct trg_core *core);
struct trg_output *trg_push_output(struct trg_core *core, uint32_t **data, double **sym);
int trg_pop_output(struct trg_core *core, struct trg_output *output, uint32_t *data,
                   double *sym);

#endif
