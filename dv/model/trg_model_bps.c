#include <math.h>

#include "trg_model_core.h"

static double unit_cos[32], unit_sin[32];
static int unit_done;

static int reduce_shift(int format)
{
    return (format == 2 ? 6 : 7) - TRG_BPS_GRID;
}

/* levels are the odd multiples of the unit up to +/-outer units */
static double slicer_unit(const struct trg_core *core, int format)
{
    if (core->exact)
        return format == 0 ? 144 : format == 1 ? 64 : 32;
    if (format == 0)
        return 144 >> reduce_shift(format);
    return 1 << (TRG_BPS_GRID - 1);
}

static double slice_error(double v, double unit, int outer)
{
    double k = 2.0 * floor(v / (2.0 * unit)) + 1.0;

    if (k > outer)
        k = outer;
    else if (k < -outer)
        k = -outer;
    return v - k * unit;
}

/* the double-precision model keeps the plain square of the whole error */
static double distance_term(const struct trg_core *core, double error)
{
    double magnitude = fabs(error);

    if (!core->exact && magnitude > TRG_BPS_ERR_MAX)
        magnitude = TRG_BPS_ERR_MAX;
    return magnitude * magnitude;
}

static void reduce(const struct trg_core *core, const struct trg_sym *sym, int p, int format,
                   double *ri, double *rq)
{
    if (core->exact) {
        *ri = sym->ci[p];
        *rq = sym->cq[p];
        return;
    }
    int shift = reduce_shift(format);
    int64_t ci = (int64_t)sym->ci[p], cq = (int64_t)sym->cq[p];
    if (shift > 0) {
        ci = trg_rnd(ci, shift);
        cq = trg_rnd(cq, shift);
    }
    *ri = (double)trg_sat(ci, TRG_BPS_RED_W);
    *rq = (double)trg_sat(cq, TRG_BPS_RED_W);
}

static void rotate(const struct trg_core *core, double ri, double rq, int a, double *vi,
                   double *vq)
{
    if (core->exact) {
        if (!unit_done) {
            for (int k = 0; k < 32; k++) {
                unit_cos[k] = cos((k - 16) * TRG_PI / 64.0);
                unit_sin[k] = sin((k - 16) * TRG_PI / 64.0);
            }
            unit_done = 1;
        }
        *vi = ri * unit_cos[a] + rq * unit_sin[a];
        *vq = rq * unit_cos[a] - ri * unit_sin[a];
        return;
    }
    int64_t i = (int64_t)ri, q = (int64_t)rq;
    *vi = (double)trg_rnd(i * trg_kc[a] + q * trg_ks[a], TRG_BPS_COEF_SHIFT);
    *vq = (double)trg_rnd(q * trg_kc[a] - i * trg_ks[a], TRG_BPS_COEF_SHIFT);
}

static int test_index(const struct trg_cfg *cfg, int b)
{
    return 16 + (b - cfg->phases / 2) * cfg->step;
}

/* running sums over the whole stream, so any window is a difference of two
 * entries. The bit-true sums stay exact integers in a double. */
void trg_bps_distances(struct trg_core *core, int64_t index)
{
    const struct trg_word *word = trg_word_at(core, index);
    const struct trg_cfg *cfg = &word->cfg;
    int active = word->framed && cfg->est_mode != 0;
    double unit = slicer_unit(core, cfg->format);
    int outer = cfg->format == 0 ? 1 : cfg->format == 1 ? 3 : 7;

    for (int i = 0; i < core->lanes; i++) {
        int64_t g = index * core->lanes + i;
        struct trg_sym *sym = trg_sym_at(core, g);
        const struct trg_sym *prev = g > 0 ? trg_sym_at(core, g - 1) : 0;
        int counted = active && !sym->pilot;

        sym->cum_count = (prev ? prev->cum_count : 0) + counted;
        for (int p = 0; p < 2; p++) {
            double ri, rq;
            reduce(core, sym, p, cfg->format, &ri, &rq);
            for (int b = 0; b < 16; b++) {
                double d = 0;
                if (counted && b < cfg->phases) {
                    double vi, vq;
                    rotate(core, ri, rq, test_index(cfg, b), &vi, &vq);
                    d = distance_term(core, slice_error(vi, unit, outer)) +
                        distance_term(core, slice_error(vq, unit, outer));
                }
                sym->cum[p][b] = (prev ? prev->cum[p][b] : 0) + d;
            }
        }
    }
}

static void window_range(const struct trg_core *core, const struct trg_word *word, int lane,
                         int64_t limit, int64_t *first, int64_t *last)
{
    const struct trg_cfg *cfg = &word->cfg;
    int64_t g = word->index * core->lanes + lane;
    int64_t end = (limit + 1) * core->lanes - 1;

    if (cfg->sliding) {
        /* sliding windows run over restart segments, which may hold several
         * superframes */
        int64_t start = word->seg_first * core->lanes;
        *first = g - cfg->window / 2;
        *last = g + cfg->window / 2 - 1;
        if (*first < start)
            *first = start;
    } else {
        /* a block ends at the next superframe start, where positions restart */
        *first = g - (word->position + lane) % cfg->window;
        *last = *first + cfg->window - 1;
        for (int64_t w = word->index + 1; w <= limit && w * core->lanes <= *last; w++)
            if (trg_word_at(core, w)->sof) {
                if (w * core->lanes - 1 < *last)
                    *last = w * core->lanes - 1;
                break;
            }
    }
    if (*last > end)
        *last = end;
}

static double window_sum(const struct trg_core *core, int64_t first, int64_t last, int p, int b)
{
    double before = first > 0 ? trg_sym_at(core, first - 1)->cum[p][b] : 0;
    return trg_sym_at(core, last)->cum[p][b] - before;
}

static int64_t window_count(const struct trg_core *core, int64_t first, int64_t last)
{
    int64_t before = first > 0 ? trg_sym_at(core, first - 1)->cum_count : 0;
    return trg_sym_at(core, last)->cum_count - before;
}

static int argmin(const double *sums, int phases)
{
    int best = 0;
    for (int b = 1; b < phases; b++)
        if (sums[b] < sums[best])
            best = b;
    return best;
}

int trg_bps_word(struct trg_core *core, int64_t index)
{
    const struct trg_word *word = trg_word_at(core, index);
    const struct trg_cfg *cfg = &word->cfg;
    int lanes = core->lanes;

    if (word->framed && cfg->est_mode != 0) {
        int64_t limit = trg_visible_limit(core, index, core->la_bps);
        if (limit < 0 || core->next_coarse <= limit)
            return 0;

        for (int i = 0; i < lanes; i++) {
            struct trg_sym *sym = trg_sym_at(core, index * lanes + i);
            int64_t first, last;
            double sums[2][16];

            window_range(core, word, i, limit, &first, &last);
            int empty = window_count(core, first, last) == 0;
            for (int p = 0; p < 2; p++)
                for (int b = 0; b < cfg->phases; b++)
                    sums[p][b] = window_sum(core, first, last, p, b);
            if (empty) {
                sym->fine[0] = sym->fine[1] = 16;
            } else if (cfg->joint) {
                double joint[16];
                for (int b = 0; b < cfg->phases; b++)
                    joint[b] = sums[0][b] + sums[1][b];
                sym->fine[0] = sym->fine[1] = test_index(cfg, argmin(joint, cfg->phases));
            } else {
                for (int p = 0; p < 2; p++)
                    sym->fine[p] = test_index(cfg, argmin(sums[p], cfg->phases));
            }
            /* a pilot is judged against the reference of the payload before it */
            if (sym->pilot && !(word->restart && i == 0))
                for (int p = 0; p < 2; p++)
                    sym->fine[p] = trg_sym_at(core, index * lanes + i - 1)->fine[p];
            if (sym->pilot)
                for (int p = 0; p < 2; p++) {
                    double ri, rq, vi, vq;
                    reduce(core, sym, p, cfg->format, &ri, &rq);
                    rotate(core, ri, rq, sym->fine[p], &vi, &vq);
                    sym->qv[p] = trg_quadrant(vi, vq);
                }
        }
    }

    trg_slip_unwrap(core, index);
    return 1;
}
