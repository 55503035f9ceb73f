#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "trg_model_core.h"

enum unit_kind { UNIT_BPS, UNIT_SLIP };

enum unit_test {
    TEST_RANDOM,
    TEST_TIES,
    TEST_PILOTS,
    TEST_SHORT,
    TEST_SWEEP,
    TEST_FLOOR,
    TEST_GAPS,
    TEST_GROUPS,
    TEST_SLOTS
};

#define MAX_DELAY 128
#define COMBOS 144
#define SHOW_MAX 20
#define GROUP_LANES 16

struct unit_cfg {
    int fmt, est, spacing, offset, pol_avg, phases16, sliding, window, joint, floor;
};

struct plan {
    int reset, valid, sof, commit, restart;
    struct unit_cfg cfg;
};

struct unit {
    int kind;
    int test;
    int lanes;
    int nslot;
    int delay;
    int seed;
    uint64_t rng;
    struct trg_core *core;

    /* stimulus */
    struct plan next;
    struct unit_cfg cfg;
    int framed;
    int64_t position;
    int seq;
    int sf_left;
    int gap_percent;
    int combo_order[COMBOS];
    int combo_next;
    double theta[2];
    double walk;
    double noise;
    int fine[2];
    int quarter[2];
    int last_phase[2];
    int sweep_lane;
    int slip_due[2];
    int force_gap;
    int reset_left;
    int64_t clocks;

    /* model side */
    int64_t pipe[MAX_DELAY];
    int64_t reset_index;
    int64_t next_check;
    int64_t seg_first;
    int offset_k[2];
    int64_t model_position;
    int model_framed;

    /* results */
    int64_t words;
    int64_t lanes_checked;
    int64_t turned;
    int64_t pilots_checked;
    int64_t slips;
    int64_t corrections;
    int64_t late_slips;
    int64_t rotated;
    int64_t zero_decided;
    int64_t mismatches;
    int combo_seen[COMBOS];
};

static uint64_t next_random(struct unit *u)
{
    u->rng ^= u->rng << 13;
    u->rng ^= u->rng >> 7;
    u->rng ^= u->rng << 17;
    return u->rng;
}

static int below(struct unit *u, int limit)
{
    return (int)(next_random(u) % (uint64_t)limit);
}

static double gaussian(struct unit *u)
{
    double a = (below(u, 1 << 30) + 0.5) / (double)(1 << 30);
    double b = below(u, 1 << 30) / (double)(1 << 30);
    return sqrt(-2.0 * log(a)) * cos(2.0 * TRG_PI * b);
}

static int spacing_of(const struct unit_cfg *cfg)
{
    return 32 << (cfg->spacing == 3 ? 2 : cfg->spacing);
}

static int format_of(const struct unit_cfg *cfg)
{
    return cfg->fmt == 3 ? 2 : cfg->fmt;
}

static int est_of(const struct unit_cfg *cfg)
{
    return cfg->est == 3 ? 2 : cfg->est;
}

static void cfg_default(struct unit_cfg *cfg)
{
    cfg->fmt = 1;
    cfg->est = 1;
    cfg->spacing = 0;
    cfg->offset = 0;
    cfg->pol_avg = 1;
    cfg->phases16 = 1;
    cfg->sliding = 1;
    cfg->window = 1;
    cfg->joint = 1;
    cfg->floor = 32;
}

/* combination number of the BPS fields that the random test must reach */
static int combo_of(const struct unit_cfg *cfg)
{
    int window = cfg->window == 3 ? 2 : cfg->window;
    return ((((format_of(cfg) * 2 + cfg->phases16) * 2 + (est_of(cfg) == 2)) * 2 + cfg->sliding) * 3 +
            window) * 2 + cfg->joint;
}

static void cfg_from_combo(struct unit_cfg *cfg, int combo)
{
    cfg->joint = combo % 2;
    combo /= 2;
    cfg->window = combo % 3;
    combo /= 3;
    cfg->sliding = combo % 2;
    combo /= 2;
    cfg->est = 1 + combo % 2;
    combo /= 2;
    cfg->phases16 = combo % 2;
    combo /= 2;
    cfg->fmt = combo;
}

static void choose_cfg(struct unit *u, struct unit_cfg *cfg)
{
    int pilot_only = below(u, 12) == 0;

    if (u->kind == UNIT_BPS && u->test == TEST_RANDOM && !pilot_only) {
        cfg_from_combo(cfg, u->combo_order[u->combo_next % COMBOS]);
        u->combo_next++;
    } else {
        cfg_from_combo(cfg, below(u, COMBOS));
    }
    if (u->kind == UNIT_SLIP)
        cfg->est = below(u, 8) == 0 ? below(u, 2) : 2;
    else if (pilot_only)
        cfg->est = 0;

    /* reserved encodings act as their documented neighbours */
    if (below(u, 16) == 0)
        cfg->est = cfg->est == 2 ? 3 : cfg->est;
    if (below(u, 16) == 0 && cfg->fmt == 2)
        cfg->fmt = 3;
    if (below(u, 16) == 0 && cfg->window == 2)
        cfg->window = 3;
    cfg->spacing = below(u, 4);
    if (u->test == TEST_SLOTS && below(u, 5) < 3)
        cfg->spacing = 0;
    cfg->offset = below(u, 128);
    if (below(u, 4) == 0)
        cfg->offset = below(u, 2) ? 0 : spacing_of(cfg) - 1;
    cfg->pol_avg = below(u, 2);
    cfg->floor = below(u, 4) ? 32 + below(u, 300) : below(u, 4096);
    if (u->test == TEST_FLOOR)
        cfg->floor = 200 + below(u, 100);
}

static void regs_of(const struct unit_cfg *cfg, struct trg_regs *regs)
{
    trg_regs_default(regs);
    regs->mode = (uint32_t)(cfg->fmt | cfg->est << 2 | cfg->spacing << 4 | cfg->pol_avg << 6 |
                            cfg->offset << 8);
    regs->bps = (uint32_t)(cfg->phases16 | cfg->sliding << 1 | cfg->window << 2 | cfg->joint << 4);
    regs->slip = (uint32_t)cfg->floor;
}

static int superframe_words(struct unit *u, const struct unit_cfg *cfg)
{
    int span = 2 * spacing_of(cfg) / u->lanes;
    if (u->test == TEST_SHORT)
        return 1 + below(u, 3);
    return 1 + below(u, span + 6);
}

/* plans the clock after the current one */
static void plan_next(struct unit *u)
{
    struct plan *n = &u->next;
    int gap = u->test == TEST_SHORT ? 40 : u->test == TEST_GAPS ? 35 :
              u->test == TEST_GROUPS ? 30 : u->gap_percent;

    memset(n, 0, sizeof(*n));
    n->cfg = u->cfg;
    if (u->reset_left > 0 || (u->clocks > 8 && below(u, 3000) == 0)) {
        if (u->reset_left <= 0)
            u->reset_left = 1 + below(u, 3);
        u->reset_left--;
        n->reset = 1;
        return;
    }
    if (u->force_gap || below(u, 100) < gap) {
        u->force_gap = 0;
        n->valid = 0;
        if (below(u, 20) == 0)
            u->force_gap = 1;
        return;
    }
    n->valid = 1;
    if (!u->framed && below(u, 4) != 0)
        n->sof = 1;
    if (u->framed && u->sf_left <= 0)
        n->sof = 1;
    if (n->sof && (!u->framed ? below(u, 4) != 0 : below(u, 2) == 0)) {
        n->commit = 1;
        choose_cfg(u, &n->cfg);
    }
    if (n->sof) {
        int64_t before = u->position + u->lanes;
        n->restart = !u->framed || n->commit || before % spacing_of(&n->cfg) != 0;
    }
}

static void pack(svBitVecVal *vec, int bit, int width, uint32_t value)
{
    for (int k = 0; k < width; k++) {
        int b = bit + k;
        if ((value >> k) & 1)
            vec[b >> 5] |= 1u << (b & 31);
        else
            vec[b >> 5] &= ~(1u << (b & 31));
    }
}

static uint32_t unpack(const svBitVecVal *vec, int bit, int width)
{
    uint32_t value = 0;
    for (int k = 0; k < width; k++) {
        int b = bit + k;
        value |= ((vec[b >> 5] >> (b & 31)) & 1u) << k;
    }
    return value;
}

static int signed_of(uint32_t value, int width)
{
    return (int)(value << (32 - width)) >> (32 - width);
}

static int clip10(double v)
{
    long r = lround(v);
    return r > 511 ? 511 : r < -512 ? -512 : (int)r;
}

/* coarse symbols of one word for the BPS unit */
static void bps_symbols(struct unit *u, const uint32_t *pilot_codes, const int *pilot_lane,
                        svBitVecVal *sym)
{
    static const int levels[3][8] = {{-144, 144}, {-192, -64, 64, 192},
                                     {-224, -160, -96, -32, 32, 96, 160, 224}};
    int format = format_of(&u->cfg);
    int count = format == 0 ? 2 : format == 1 ? 4 : 8;
    int pattern = below(u, 100);
    int constant_i = below(u, 1024) - 512, constant_q = below(u, 1024) - 512;

    if (u->test == TEST_TIES)
        pattern = below(u, 2) ? 75 : 85;
    if (u->test == TEST_PILOTS)
        pattern = 75;
    for (int p = 0; p < 2; p++)
        for (int i = 0; i < u->lanes; i++) {
            double si, sq;
            int ci, cq;
            /* each 16-lane group flat or at its own phase, so that sums taken
             * across a group or word edge move the decision */
            if (u->test == TEST_GROUPS && i % GROUP_LANES == 0) {
                pattern = below(u, 100) < 35 ? 75 : 0;
                u->theta[p] = (below(u, 1024) - 512) * (TRG_PI / 4.0) / 512.0;
            }
            u->theta[p] += u->walk * gaussian(u);
            if (pilot_lane[i] >= 0) {
                uint32_t code = pilot_codes[p * u->nslot + pilot_lane[i]];
                si = (code & 1) ? -144 : 144;
                sq = (code & 2) ? -144 : 144;
                if (u->test == TEST_PILOTS) {
                    /* far off the grid, so a sum that took them in would pick another phase */
                    si = 500 * cos(0.3 + p);
                    sq = 500 * sin(0.3 + p);
                }
            } else {
                si = levels[format][below(u, count)];
                sq = levels[format][below(u, count)];
            }
            if (pattern < 70 || pilot_lane[i] >= 0) {
                double c = cos(u->theta[p]), s = sin(u->theta[p]);
                double noise = u->test == TEST_PILOTS ? 0 :
                               u->test == TEST_GROUPS ? u->noise / 4 : u->noise;
                ci = clip10(si * c - sq * s + noise * gaussian(u));
                cq = clip10(si * s + sq * c + noise * gaussian(u));
                if (u->test == TEST_PILOTS && pilot_lane[i] < 0)
                    ci = cq = 0;
            } else if (pattern < 80) {
                ci = cq = 0;
            } else if (pattern < 90) {
                ci = constant_i;
                cq = pattern < 85 ? 0 : constant_q;
            } else if (pattern < 95) {
                ci = below(u, 2) ? 511 : -512;
                cq = below(u, 2) ? 511 : -512;
            } else {
                ci = below(u, 1024) - 512;
                cq = below(u, 1024) - 512;
            }
            pack(sym, (p * u->lanes + i) * 20, 10, (uint32_t)ci & 1023);
            pack(sym, (p * u->lanes + i) * 20 + 10, 10, (uint32_t)cq & 1023);
        }
}

static int fine_grid(const struct unit_cfg *cfg, int angle)
{
    int phases = cfg->phases16 ? 16 : 8;
    int step = est_of(cfg) == 2 ? (phases == 8 ? 4 : 2) : (phases == 8 ? 2 : 1);
    int b = (int)floor((double)angle / step + 0.5) + phases / 2;
    if (b < 0)
        b = 0;
    if (b > phases - 1)
        b = phases - 1;
    return 16 + (b - phases / 2) * step;
}

/* one slip in the segment of each pilot slot of the word with even odds, on
 * the segment's first lane, on the pilot itself or anywhere between, and
 * sometimes one after the last pilot */
static void slot_slips(struct unit *u, const int *pilot_lane, char *slip_at)
{
    int first = 0;

    for (int i = 0; i < u->lanes; i++) {
        if (pilot_lane[i] < 0)
            continue;
        if (below(u, 2)) {
            int roll = below(u, 4);
            slip_at[roll == 0 ? first : roll == 1 ? i : first + below(u, i - first + 1)] = 1;
        }
        first = i + 1;
    }
    if (first < u->lanes && below(u, 100) < 30)
        slip_at[first + below(u, u->lanes - first)] = 1;
}

/* fine indices and pilot quadrants of one word for the slip unit. Each
 * polarization follows a phase walk in pi/64 steps; a slip is a jump of the
 * fine angle together with a change of the quarter turn that the pilots
 * report. A pilot lane carries the fine index of the lane before it, as
 * trg_bps delivers it, so a jump placed on a pilot shows on the lane after. */
static void slip_inputs(struct unit *u, int restart, const uint32_t *pilot_codes,
                        const int *pilot_lane, svBitVecVal *idx, svBitVecVal *pquad,
                        svBitVecVal *pmag, svBitVecVal *pphase)
{
    static const int quadrant_of_code[4] = {0, 1, 3, 2};
    int spacing = spacing_of(&u->cfg);
    int sweep_word = u->test == TEST_SWEEP && below(u, (2 * spacing) / u->lanes + 1) == 0;

    for (int p = 0; p < 2; p++) {
        int slip_lane = -1;
        char slip_at[TRG_MAX_LANES];
        memset(slip_at, 0, sizeof(slip_at));
        if (sweep_word) {
            slip_lane = u->sweep_lane % u->lanes;
            if (p == 1)
                u->sweep_lane++;
            if (below(u, 2))
                u->force_gap = 1;
        } else if (u->test == TEST_SLOTS) {
            slot_slips(u, pilot_lane, slip_at);
        } else if (below(u, 100) < (u->test == TEST_RANDOM || u->test == TEST_GAPS ? 12 : 6)) {
            slip_lane = below(u, u->lanes);
            if (below(u, 4) == 0)
                slip_lane = below(u, 2) ? 0 : u->lanes - 1;
        }
        if (slip_lane >= 0)
            slip_at[slip_lane] = 1;
        for (int i = 0; i < u->lanes; i++) {
            int jump = 0;
            if (slip_at[i]) {
                int turn = below(u, 2) ? 1 : -1;
                if (below(u, 6) == 0)
                    turn = 2;
                u->quarter[p] = (u->quarter[p] + turn) & 3;
                jump = below(u, 2) ? 4 + below(u, 10) : -(4 + below(u, 10));
            } else if (below(u, 100) < 20) {
                jump = below(u, 2) ? 2 : -2;
            } else if (below(u, 400) == 0) {
                jump = below(u, 2) ? 20 : -20;
            }
            u->theta[p] += jump;
            u->theta[p] -= 32.0 * floor((u->theta[p] + 16.0) / 32.0);
            int fine = fine_grid(&u->cfg, (int)lround(u->theta[p]));
            if (pilot_lane[i] >= 0 && !(restart && i == 0))
                fine = u->fine[p];
            u->fine[p] = fine;
            pack(idx, (p * u->lanes + i) * 5, 5, (uint32_t)fine);

            if (pilot_lane[i] >= 0) {
                int slot = pilot_lane[i];
                uint32_t code = pilot_codes[p * u->nslot + slot];
                int reported = quadrant_of_code[code] + u->quarter[p];
                if (below(u, 100) < (u->test == TEST_SLOTS ? 1 : 4))
                    reported = below(u, 4);
                pack(pquad, (p * u->nslot + slot) * 2, 2, (uint32_t)reported & 3);

                int floor_value = u->cfg.floor;
                int roll = below(u, 100);
                int mag = roll < 15 ? floor_value : roll < 30 ? floor_value - 1 : roll < 33 ? 0 :
                          roll < 36 ? 4095 : floor_value + below(u, 400);
                if (u->test == TEST_FLOOR)
                    mag = roll < 45 ? floor_value : roll < 90 ? floor_value - 1 : floor_value + 1;
                if (u->test == TEST_SLOTS)
                    mag = roll < 5 ? floor_value - 1 : floor_value + below(u, 400);
                if (mag < 0)
                    mag = 0;
                if (mag > 4095)
                    mag = 4095;
                pack(pmag, (p * u->nslot + slot) * 12, 12, (uint32_t)mag);

                /* pilot phase near the fine angle turned by the quarter, with noise, wrong
                 * pilots and neighbours pi/4 apart to the unit */
                int phase = 32 * (fine - 16) + 1024 * u->quarter[p] +
                            (int)lround(gaussian(u) * (20 + 8 * u->noise));
                int edge = u->test == TEST_FLOOR ? 40 : 4;
                roll = below(u, 100);
                if (roll < 6)
                    phase = below(u, 4096);
                else if (roll < 10)
                    phase += 1024 * (1 + below(u, 3));
                else if (roll < 10 + edge)
                    phase = u->last_phase[p] + (below(u, 2) ? 1 : -1) * (512 + below(u, 2));
                phase &= 4095;
                u->last_phase[p] = phase;
                pack(pphase, (p * u->nslot + slot) * 12, 12, (uint32_t)phase);
            }
        }
    }
}

void *trg_unit_new(int kind, int lanes, int delay, int seed, const char *test)
{
    struct unit *u = (struct unit *)calloc(1, sizeof(struct unit));

    if (delay < 1 || delay > MAX_DELAY) {
        fprintf(stderr, "trg_unit: delay %d out of range\n", delay);
        abort();
    }
    u->kind = kind;
    u->lanes = lanes;
    u->nslot = lanes >= 32 ? lanes / 32 : 1;
    u->delay = delay;
    u->seed = seed;
    u->rng = 0x9e3779b97f4a7c15ull ^ (uint64_t)(seed * 2654435761u + 1);
    for (int k = 0; k < 8; k++)
        next_random(u);
    u->test = !strcmp(test, "random") ? TEST_RANDOM : !strcmp(test, "ties") ? TEST_TIES : !strcmp(test, "pilots") ? TEST_PILOTS :
              !strcmp(test, "short") ? TEST_SHORT : !strcmp(test, "sweep") ? TEST_SWEEP :
              !strcmp(test, "floor") ? TEST_FLOOR : !strcmp(test, "gaps") ? TEST_GAPS :
              !strcmp(test, "groups") ? TEST_GROUPS : !strcmp(test, "slots") ? TEST_SLOTS : -1;
    if (u->test < 0) {
        fprintf(stderr, "trg_unit: unknown test %s\n", test);
        abort();
    }
    for (int k = 0; k < COMBOS; k++)
        u->combo_order[k] = k;
    for (int k = COMBOS - 1; k > 0; k--) {
        int j = below(u, k + 1), t = u->combo_order[k];
        u->combo_order[k] = u->combo_order[j];
        u->combo_order[j] = t;
    }
    u->gap_percent = 12;
    cfg_default(&u->cfg);
    u->next.reset = 1;
    u->reset_left = 3;
    u->core = trg_core_new(lanes, 0);
    for (int k = 0; k < MAX_DELAY; k++)
        u->pipe[k] = -1;
    return u;
}

/* stimulus for the coming clock. The plan of the clock after it is made
 * first, because the word's cut-after flag depends on it. */
void trg_unit_drive(void *handle, int *rst_n, int *valid, int *sof, int *framed, int *restart,
                    int *cut_after, int *seq, int *fmt, int *est, int *spacing, int *offset,
                    int *pol_avg, int *phases16, int *sliding, int *window, int *joint, int *floor_value,
                    svBitVecVal *sym, svBitVecVal *pilot, svBitVecVal *pval, svBitVecVal *pmag,
                    svBitVecVal *pphase, svBitVecVal *idx, svBitVecVal *pquad)
{
    struct unit *u = (struct unit *)handle;
    struct plan now = u->next;
    uint32_t codes[2 * TRG_MAX_LANES / 32 + 2];
    int pilot_lane[TRG_MAX_LANES];

    u->clocks++;
    for (int k = 0; k < 2 * TRG_MAX_LANES * 20 / 32; k++)
        sym[k] = (uint32_t)next_random(u);
    for (int k = 0; k < 2 * TRG_MAX_LANES * 5 / 32; k++)
        idx[k] = (uint32_t)next_random(u);
    for (int k = 0; k < TRG_MAX_LANES / 32; k++)
        pilot[k] = 0;
    pval[0] = (uint32_t)next_random(u);
    pquad[0] = (uint32_t)next_random(u);
    for (int k = 0; k < 6; k++) {
        pmag[k] = (uint32_t)next_random(u);
        pphase[k] = (uint32_t)next_random(u);
    }

    *rst_n = !now.reset;
    if (now.reset) {
        u->framed = 0;
        u->position = 0;
        u->seq = 0;
        u->sf_left = 0;
        cfg_default(&u->cfg);
        *valid = below(u, 2);
    } else {
        *valid = now.valid;
    }
    if (!now.reset && now.valid) {
        if (now.commit)
            u->cfg = now.cfg;
        if (now.restart) {
            u->walk = below(u, 3) ? 0.002 + 0.02 * below(u, 100) / 100.0 : 0.0;
            u->noise = below(u, 40);
            u->quarter[0] = below(u, 4);
            u->quarter[1] = below(u, 4);
        }
        if (now.sof) {
            u->framed = 1;
            u->position = 0;
            u->sf_left = superframe_words(u, &u->cfg);
        } else if (u->framed) {
            u->position += u->lanes;
        }
        u->sf_left--;

        int spacing_now = spacing_of(&u->cfg);
        int offset_now = u->cfg.offset % spacing_now;
        int slot = 0;
        for (int i = 0; i < u->lanes; i++) {
            pilot_lane[i] = -1;
            if (u->framed && (u->position + i) % spacing_now == offset_now) {
                pilot_lane[i] = slot++;
                pack(pilot, i, 1, 1);
            }
        }
        for (int k = 0; k < 2 * u->nslot; k++)
            codes[k] = unpack(pval, 2 * k, 2);
        if (u->kind == UNIT_BPS)
            bps_symbols(u, codes, pilot_lane, sym);
        else
            slip_inputs(u, now.restart, codes, pilot_lane, idx, pquad, pmag, pphase);
    }
    *sof = now.valid ? now.sof : below(u, 2);
    *framed = now.valid ? u->framed : below(u, 2);
    *restart = now.valid ? now.restart : below(u, 2);
    *seq = u->seq & 0xFFFF;
    if (!now.reset && now.valid)
        u->seq++;

    plan_next(u);
    *cut_after = now.valid ? (!u->next.valid || u->next.reset || u->next.restart) : below(u, 2);

    *fmt = u->cfg.fmt;
    *est = u->cfg.est;
    *spacing = u->cfg.spacing;
    *offset = u->cfg.offset;
    *pol_avg = u->cfg.pol_avg;
    *phases16 = u->cfg.phases16;
    *sliding = u->cfg.sliding;
    *window = u->cfg.window;
    *joint = u->cfg.joint;
    *floor_value = u->cfg.floor;
}

static void model_reset(struct unit *u)
{
    trg_core_free(u->core);
    u->core = trg_core_new(u->lanes, 0);
    u->reset_index = 0;
    u->next_check = 0;
    u->seg_first = -1;
    u->model_position = 0;
    u->model_framed = 0;
    for (int k = 0; k < MAX_DELAY; k++)
        u->pipe[k] = -1;
}

/* one word as the unit sampled it */
static void model_word(struct unit *u, int sof, int framed, int restart, int cut_after, int fmt,
                       int est, int spacing, int offset, int pol_avg, int phases16, int sliding,
                       int window, int joint, int floor_value, const svBitVecVal *sym,
                       const svBitVecVal *pilot, const svBitVecVal *pval, const svBitVecVal *pmag,
                       const svBitVecVal *pphase, const svBitVecVal *idx, const svBitVecVal *pquad)
{
    struct trg_core *core = u->core;
    int64_t index = core->next_index;
    struct trg_word *word = trg_word_at(core, index);
    struct unit_cfg cfg = {fmt, est, spacing, offset, pol_avg, phases16, sliding, window, joint, floor_value};
    struct trg_regs regs;

    memset(word, 0, sizeof(*word));
    word->index = index;
    word->seq = index;
    word->sof = sof;
    word->restart = restart;
    word->cut_after = cut_after;
    regs_of(&cfg, &regs);
    trg_cfg_decode(&regs, &word->cfg);
    if (sof) {
        u->model_framed = 1;
        u->model_position = 0;
        if (restart)
            u->seg_first = index;
    } else if (u->model_framed) {
        u->model_position += u->lanes;
    }
    if (framed != u->model_framed) {
        printf("MISMATCH seed %d word %lld: driven framed flag %d, %d from the superframe starts\n",
               u->seed, (long long)index, framed, u->model_framed);
        u->mismatches++;
    }
    word->framed = u->model_framed;
    word->position = u->model_position;
    word->seg_first = u->model_framed ? u->seg_first : -1;

    int slot = 0;
    for (int i = 0; i < u->lanes; i++) {
        struct trg_sym *s = trg_sym_at(core, index * u->lanes + i);
        memset(s, 0, sizeof(*s));
        for (int p = 0; p < 2; p++) {
            s->ci[p] = signed_of(unpack(sym, (p * u->lanes + i) * 20, 10), 10);
            s->cq[p] = signed_of(unpack(sym, (p * u->lanes + i) * 20 + 10, 10), 10);
            s->fine[p] = u->kind == UNIT_BPS ? 16 : (int)unpack(idx, (p * u->lanes + i) * 5, 5);
        }
        if (unpack(pilot, i, 1) && slot < u->nslot) {
            s->pilot = 1;
            for (int p = 0; p < 2; p++) {
                s->code[p] = (uint8_t)unpack(pval, (p * u->nslot + slot) * 2, 2);
                s->mag[p] = unpack(pmag, (p * u->nslot + slot) * 12, 12);
                s->phase[p] = unpack(pphase, (p * u->nslot + slot) * 12, 12);
                s->qv[p] = (int)unpack(pquad, (p * u->nslot + slot) * 2, 2);
            }
            slot++;
        }
    }
    core->next_index++;
    core->next_ready = core->next_coarse = core->next_index;
    if (u->kind == UNIT_BPS) {
        trg_bps_distances(core, index);
    } else {
        trg_slip_unwrap(core, index);
        core->next_fine = core->next_index;
    }
}

static void mismatch(struct unit *u, const char *what, int64_t index, int p, int lane, int expected,
                     int got)
{
    if (u->mismatches == 0) {
        const struct trg_word *word = trg_word_at(u->core, index);
        const struct trg_cfg *cfg = &word->cfg;
        printf("CASE seed %d word %lld: sof %d restart %d framed %d cut_after %d position %lld segment %lld, "
               "format %d est %d phases %d %s window %d %s, S %d offset %d floor %d\n",
               u->seed, (long long)index, word->sof, word->restart, word->framed, word->cut_after,
               (long long)word->position, (long long)word->seg_first, cfg->format, cfg->est_mode,
               cfg->phases, cfg->sliding ? "sliding" : "block", cfg->window,
               cfg->joint ? "joint" : "per pol", cfg->spacing, cfg->offset, cfg->floor);
    }
    if (u->mismatches < SHOW_MAX)
        printf("MISMATCH seed %d word %lld pol %d lane %d %s expected %d got %d\n", u->seed,
               (long long)index, p, lane, what, expected, got);
    u->mismatches++;
}

static int check_bps(struct unit *u, int64_t index, const svBitVecVal *idx, const svBitVecVal *pquad)
{
    struct trg_core *core = u->core;

    while (core->next_fine <= index && trg_bps_word(core, core->next_fine))
        core->next_fine++;
    if (core->next_fine <= index)
        return 0;

    const struct trg_word *word = trg_word_at(core, index);
    int active = word->framed && word->cfg.est_mode != 0;
    int lowest = 16 - word->cfg.phases / 2 * word->cfg.step;
    int slot = 0;
    for (int i = 0; i < u->lanes; i++) {
        const struct trg_sym *s = trg_sym_at(core, index * u->lanes + i);
        for (int p = 0; p < 2; p++) {
            int got = (int)unpack(idx, (p * u->lanes + i) * 5, 5);
            if (got != s->fine[p])
                mismatch(u, "fine index", index, p, i, s->fine[p], got);
            u->turned += s->fine[p] != 16;
            /* a flat symbol ties every phase, so any other index came from its neighbours */
            if (active && !s->pilot && s->ci[p] == 0 && s->cq[p] == 0 && s->fine[p] != lowest)
                u->zero_decided++;
        }
        u->lanes_checked++;
        if (s->pilot && slot < u->nslot) {
            if (active)
                for (int p = 0; p < 2; p++) {
                    int got = (int)unpack(pquad, (p * u->nslot + slot) * 2, 2);
                    if (got != s->qv[p])
                        mismatch(u, "pilot quadrant", index, p, i, s->qv[p], got);
                }
            if (active)
                u->pilots_checked++;
            slot++;
        }
    }
    if (active) {
        struct unit_cfg cfg;
        cfg.fmt = word->cfg.format;
        cfg.est = word->cfg.est_mode;
        cfg.phases16 = word->cfg.phases == 16;
        cfg.sliding = word->cfg.sliding;
        cfg.window = word->cfg.window == 16 ? 0 : word->cfg.window == 32 ? 1 : 2;
        cfg.joint = word->cfg.joint;
        u->combo_seen[combo_of(&cfg)] = 1;
    }
    return 1;
}

static int check_slip(struct unit *u, int64_t index, const svBitVecVal *quad,
                      const svBitVecVal *rot, int slip, int event_valid, int event_seq,
                      const svBitVecVal *counts)
{
    struct trg_core *core = u->core;

    while (core->next_quad <= index && trg_slip_word(core, core->next_quad))
        core->next_quad++;
    if (core->next_quad <= index)
        return 0;

    const struct trg_word *word = trg_word_at(core, index);
    int blind = word->framed && word->cfg.est_mode == 2;
    int slot = 0;
    if (word->restart)
        u->offset_k[0] = u->offset_k[1] = 0;
    for (int i = 0; i < u->lanes; i++) {
        const struct trg_sym *s = trg_sym_at(core, index * u->lanes + i);
        for (int p = 0; p < 2; p++) {
            /* a lane turned to its reference leaves with the reference's
             * rotation, while its offset keeps the nearest quadrant */
            int want_quad = s->turned[p] ? s->turn_quad[p] : s->quad[p];
            int want_idx = s->turned[p] ? s->turn_idx[p] : s->fine[p];
            int got = (int)unpack(quad, (p * u->lanes + i) * 2, 2);
            if (got != want_quad)
                mismatch(u, "quadrant", index, p, i, want_quad, got);
            int got_idx = (int)unpack(rot, (p * u->lanes + i) * 5, 5);
            if (got_idx != want_idx)
                mismatch(u, "rotation index", index, p, i, want_idx, got_idx);
            u->turned += want_quad != 0;
            u->rotated += s->turned[p];
            if (blind && s->pilot) {
                int offset = (s->quad[p] - s->u[p]) & 3;
                u->late_slips += slot > 0 && offset != u->offset_k[p];
                u->offset_k[p] = offset;
            }
        }
        if (s->pilot) {
            u->pilots_checked++;
            slot++;
        }
        u->lanes_checked++;
    }
    for (int p = 0; p < 2; p++) {
        int expected = (word->slip_flags >> p) & 1;
        if (((slip >> p) & 1) != expected)
            mismatch(u, "slip flag", index, p, -1, expected, (slip >> p) & 1);
    }
    int events = word->slip_events[0] || word->slip_events[1] || word->corrected[0] ||
                 word->corrected[1];
    if (events && !event_valid)
        mismatch(u, "slip event valid", index, -1, -1, 1, 0);
    if (event_valid) {
        if (event_seq != (int)(word->seq & 0xFFFF))
            mismatch(u, "slip event sequence", index, -1, -1, (int)(word->seq & 0xFFFF), event_seq);
        for (int p = 0; p < 2; p++) {
            int got_slips = (int)unpack(counts, p * 4, 4);
            int got_corrected = (int)unpack(counts, 8 + p * 10, 10);
            if (got_slips != (int)word->slip_events[p])
                mismatch(u, "slip count", index, p, -1, (int)word->slip_events[p], got_slips);
            if (got_corrected != (int)word->corrected[p])
                mismatch(u, "corrected count", index, p, -1, (int)word->corrected[p], got_corrected);
        }
    }
    u->slips += word->slip_events[0] + word->slip_events[1];
    u->corrections += word->corrected[0] + word->corrected[1];
    return 1;
}

/* one falling edge: the outputs of the word that entered delay clocks ago
 * are checked, then the word now at the inputs goes into the model */
int trg_unit_sample(void *handle, int rst_n, int valid, int sof, int framed, int restart,
                    int cut_after, int fmt, int est, int spacing, int offset, int pol_avg,
                    int phases16, int sliding, int window, int joint, int floor_value,
                    const svBitVecVal *sym, const svBitVecVal *pilot, const svBitVecVal *pval,
                    const svBitVecVal *pmag, const svBitVecVal *pphase, const svBitVecVal *idx,
                    const svBitVecVal *pquad, int out_valid, const svBitVecVal *out_idx, const svBitVecVal *out_pquad,
                    const svBitVecVal *out_rot, int out_slip, int event_valid, int event_seq, const svBitVecVal *counts)
{
    struct unit *u = (struct unit *)handle;
    int64_t expected = u->pipe[u->delay - 1];
    int status = 0;

    if (out_valid != (expected >= 0)) {
        printf("MISMATCH seed %d output valid %d, expected %d\n", u->seed, out_valid, expected >= 0);
        u->mismatches++;
        status = 1;
    }
    if (expected >= 0) {
        int ready = u->kind == UNIT_BPS ? check_bps(u, expected, out_idx, out_pquad) :
                                          check_slip(u, expected, out_idx, out_rot, out_slip,
                                                     event_valid, event_seq, counts);
        if (!ready) {
            printf("MISMATCH seed %d word %lld: the model cannot decide it at its output clock\n",
                   u->seed, (long long)expected);
            u->mismatches++;
            status = 1;
        }
        u->words++;
    } else if (u->kind == UNIT_SLIP && event_valid) {
        printf("MISMATCH seed %d slip event without a word\n", u->seed);
        u->mismatches++;
    }

    for (int k = u->delay - 1; k > 0; k--)
        u->pipe[k] = u->pipe[k - 1];
    u->pipe[0] = -1;
    if (!rst_n) {
        model_reset(u);
    } else if (valid) {
        u->pipe[0] = u->core->next_index;
        model_word(u, sof, framed, restart, cut_after, fmt, est, spacing, offset, pol_avg, phases16,
                   sliding, window, joint, floor_value, sym, pilot, pval, pmag, pphase, idx, pquad);
    }
    return status || u->mismatches != 0;
}

/* prints the totals; returns the number of failures */
int trg_unit_finish(void *handle, int need_combos)
{
    struct unit *u = (struct unit *)handle;
    int combos = 0;

    for (int k = 0; k < COMBOS; k++)
        combos += u->combo_seen[k];
    if (u->kind == UNIT_BPS)
        printf("RESULT seed %d: %lld words, %lld lanes (%lld decisions off the zero angle), %lld pilot "
               "quadrants, %d of %d BPS field combinations, %lld mismatches\n",
               u->seed, (long long)u->words, (long long)u->lanes_checked, (long long)u->turned,
               (long long)u->pilots_checked, combos, COMBOS, (long long)u->mismatches);
    else
        printf("RESULT seed %d: %lld words, %lld lanes (%lld quadrants other than 0, %lld "
               "rotations taken from the reference), %lld pilots, %lld slips (%lld at slot 1 or "
               "later), %lld corrected symbols, %lld mismatches\n",
               u->seed, (long long)u->words, (long long)u->lanes_checked, (long long)u->turned,
               (long long)u->rotated, (long long)u->pilots_checked, (long long)u->slips,
               (long long)u->late_slips, (long long)u->corrections, (long long)u->mismatches);
    if (u->kind == UNIT_BPS && u->test == TEST_GROUPS)
        printf("RESULT seed %d: %lld flat symbols decided by their neighbours\n", u->seed,
               (long long)u->zero_decided);
    if (need_combos && combos < COMBOS) {
        printf("MISMATCH seed %d: only %d of %d BPS field combinations reached\n", u->seed, combos,
               COMBOS);
        return 1 + (int)u->mismatches;
    }
    if (u->words == 0) {
        printf("MISMATCH seed %d: no word was checked\n", u->seed);
        return 1;
    }
    if (u->test == TEST_GROUPS && u->zero_decided == 0) {
        printf("MISMATCH seed %d: no flat symbol was decided by its neighbours\n", u->seed);
        return 1 + (int)u->mismatches;
    }
    if (u->test == TEST_SLOTS && u->slips == 0) {
        printf("MISMATCH seed %d: no slip was accepted\n", u->seed);
        return 1 + (int)u->mismatches;
    }
    if (u->test == TEST_SLOTS && u->lanes >= 64 && u->late_slips == 0) {
        printf("MISMATCH seed %d: no slip at slot 1 or later\n", u->seed);
        return 1 + (int)u->mismatches;
    }
    return (int)u->mismatches;
}
