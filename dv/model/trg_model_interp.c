#include "trg_model_core.h"

/* estimate at position e counted from the restart word, which keeps counting
 * through superframe starts that do not restart. It exists from the second
 * pilot of the segment on and is available when its pilot is within limit. */
static int estimate_at(const struct trg_core *core, const struct trg_word *word, int64_t e,
                       int64_t limit, const struct trg_sym **est)
{
    const struct trg_cfg *cfg = &word->cfg;
    int64_t first = word->seg_first * core->lanes;

    if (e < cfg->offset + cfg->spacing / 2)
        return 0;
    if ((first + e + cfg->spacing / 2) / core->lanes > limit)
        return 0;
    *est = trg_sym_at(core, first + e);
    return (*est)->est_valid;
}

static double interpolate(const struct trg_core *core, const struct trg_word *word, int64_t g,
                          int64_t limit, int p)
{
    const struct trg_cfg *cfg = &word->cfg;
    int spacing = cfg->spacing;
    int64_t pos = g - word->seg_first * core->lanes;
    int64_t phase = (pos - cfg->offset - spacing / 2) % spacing;
    if (phase < 0)
        phase += spacing;
    int64_t e0 = pos - phase;
    const struct trg_sym *left = 0, *right = 0;
    int64_t left_pos = 0;

    if (estimate_at(core, word, e0, limit, &left)) {
        left_pos = e0;
    } else if (!estimate_at(core, word, e0 - spacing, limit, &left)) {
        left = 0;
    } else {
        left_pos = e0 - spacing;
    }
    /* before the first estimate of a segment the nearest one on the right
     * can be two spacings ahead */
    if (!estimate_at(core, word, e0 + spacing, limit, &right)) {
        right = 0;
        if (!left && !estimate_at(core, word, e0 + 2 * spacing, limit, &right))
            right = 0;
    }

    if (left && right) {
        double delta = trg_q_wrap(core, right->est_psi[p] - left->est_psi[p]);
        return left->est_psi[p] + trg_q_rnd(core, (pos - left_pos) * delta, cfg->log2_spacing);
    }
    if (left)
        return left->est_psi[p];
    if (right)
        return right->est_psi[p];
    return 0;
}

int trg_interp_word(struct trg_core *core, int64_t index)
{
    const struct trg_word *word = trg_word_at(core, index);
    int pilot_psi = word->framed && word->cfg.est_mode != 2;
    int64_t limit = 0;

    if (pilot_psi) {
        limit = trg_visible_limit(core, index, core->la_interp);
        if (limit < 0 || limit >= core->next_ready)
            return 0;
    }

    for (int i = 0; i < core->lanes; i++) {
        int64_t g = index * core->lanes + i;
        struct trg_sym *sym = trg_sym_at(core, g);
        for (int p = 0; p < 2; p++) {
            double psi = pilot_psi ? interpolate(core, word, g, limit, p) : 0;
            double phase = trg_q_mod(core, sym->nco + psi);
            double cosine, sine;
            trg_q_sincos(core, phase, &cosine, &sine);
            double ci = trg_q_rnd(core, sym->ri[p] * cosine + sym->rq[p] * sine, 8);
            double cq = trg_q_rnd(core, sym->rq[p] * cosine - sym->ri[p] * sine, 8);
            sym->ci[p] = trg_q_sat(core, ci, 10);
            sym->cq[p] = trg_q_sat(core, cq, 10);
        }
    }
    trg_bps_distances(core, index);
    return 1;
}
