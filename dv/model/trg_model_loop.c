#include <math.h>
#include <string.h>

#include "trg_model_core.h"

void trg_loop_reset(struct trg_core *core)
{
    core->loop_next = 0;
    core->integrator = 0;
    for (int i = 0; i < TRG_REINIT_RING; i++)
        core->reinit_tag[i] = -1;
    core->reinit_tag[0] = 0;
    core->have_pilot = 0;
    core->have_est = 0;
}

/* a decision that arrives after the loop has already run its target word
 * moves to the next word the loop has not run; K_LOCK is long enough that
 * this never happens. */
void trg_loop_request_reinit(struct trg_core *core, int64_t seq)
{
    if (seq < core->loop_next)
        seq = core->loop_next;
    core->reinit_tag[seq & (TRG_REINIT_RING - 1)] = seq;
}

static double clamp_fmax(double value, double limit)
{
    return value > limit ? limit : value < -limit ? -limit : value;
}

/* the bit-true integrator holds I scaled by 2^LOOP_FRAC; the double model
 * keeps it unscaled and drops the shifts' rounding. */
static void loop_run(struct trg_core *core, int64_t seq)
{
    struct trg_word *word = trg_word_at(core, core->reset_index + seq);
    const struct trg_cfg *cfg = &word->cfg;
    int reinit = core->reinit_tag[seq & (TRG_REINIT_RING - 1)] == seq;

    if (core->exact) {
        if (reinit)
            core->integrator = cfg->init;
        if (cfg->enable) {
            core->integrator = clamp_fmax(core->integrator + ldexp(word->err, -cfg->gain_i),
                                          TRG_FMAX);
            word->loop_out = clamp_fmax(core->integrator + ldexp(word->err, -cfg->gain_p),
                                        TRG_FMAX);
        } else {
            core->integrator = cfg->init;
            word->loop_out = cfg->init;
        }
        core->loop_next = seq + 1;
        return;
    }

    int64_t err = (int64_t)word->err;
    int64_t init = (int64_t)cfg->init;
    int64_t integrator = (int64_t)core->integrator;

    if (reinit)
        integrator = init << TRG_LOOP_FRAC;
    if (cfg->enable) {
        integrator = trg_clamp(integrator + err * ((int64_t)1 << (TRG_LOOP_FRAC - cfg->gain_i)),
                               (int64_t)TRG_FMAX << TRG_LOOP_FRAC);
        word->loop_out = (double)trg_clamp(trg_rnd(integrator, TRG_LOOP_FRAC)
                                           + trg_sra(err, cfg->gain_p), TRG_FMAX);
    } else {
        integrator = init << TRG_LOOP_FRAC;
        word->loop_out = (double)init;
    }
    core->integrator = (double)integrator;
    core->loop_next = seq + 1;
}

static double nco_phase(const struct trg_core *core, double base, double inc, int lane)
{
    if (core->exact) {
        double phase = fmod(base + lane * inc, 16777216.0);
        if (phase < 0)
            phase += 16777216.0;
        return trg_q_mod(core, phase / 4096.0);
    }
    int64_t phase = ((int64_t)base + lane * (int64_t)inc) & 0xFFFFFF;
    return (double)(((phase + 2048) >> 12) & 4095);
}

static double pilot_phase(const struct trg_core *core, double ei, double eq)
{
    if (core->exact) {
        if (ei == 0 && eq == 0)
            return 0;
        return trg_q_mod(core, atan2(eq, ei) * (4096.0 / (2.0 * TRG_PI)));
    }
    return trg_cordic((int64_t)ei, (int64_t)eq);
}

void trg_estimate_word(struct trg_core *core, struct trg_word *word)
{
    const struct trg_cfg *cfg = &word->cfg;
    int lanes = core->lanes;
    int64_t seq = word->seq;

    /* loop and NCO. Sequence numbers are counted without the 16-bit wrap, so
     * the start-up rules for m < K_FO and n < K_FLAG apply once per reset. */
    while (core->loop_next <= seq - TRG_K_FO)
        loop_run(core, core->loop_next);
    word->inc = seq >= TRG_K_FO ? trg_word_at(core, word->index - TRG_K_FO)->loop_out : 0;
    if (seq == 0) {
        word->base = 0;
    } else {
        const struct trg_word *prev = trg_word_at(core, word->index - 1);
        double base = prev->base + lanes * prev->inc;
        word->base = base - 16777216.0 * floor(base / 16777216.0);
    }
    core->freq_word = word->inc;
    for (int i = 0; i < lanes; i++)
        trg_sym_at(core, word->index * lanes + i)->nco = nco_phase(core, word->base, word->inc, i);

    if (word->restart) {
        core->have_pilot = 0;
        core->have_est = 0;
    }
    word->err = 0;
    if (!word->framed)
        return;

    /* pilot products, pair sums and unwrap */
    double diff[2] = {0, 0};
    int diffs = 0;
    for (int i = 0; i < lanes; i++) {
        int64_t g = word->index * lanes + i;
        struct trg_sym *sym = trg_sym_at(core, g);
        if (!sym->pilot)
            continue;

        double cosine, sine, zi[2], zq[2];
        trg_q_sincos(core, sym->nco, &cosine, &sine);
        for (int p = 0; p < 2; p++) {
            double si = (sym->code[p] & 1) ? -1 : 1;
            double sq = (sym->code[p] & 2) ? -1 : 1;
            double ref_i = si * cosine - sq * sine;
            double ref_q = -(si * sine + sq * cosine);
            zi[p] = sym->ri[p] * ref_i - sym->rq[p] * ref_q;
            zq[p] = sym->ri[p] * ref_q + sym->rq[p] * ref_i;
            /* unclamped in the double-precision model */
            double mag = (fabs(zi[p]) + fabs(zq[p])) / 256.0;
            if (!core->exact) {
                mag = floor(mag);
                if (mag > 4095)
                    mag = 4095;
            }
            sym->mag[p] = mag;
        }
        if (cfg->pol_avg) {
            sym->phase[0] = sym->phase[1] = pilot_phase(core, zi[0] + zi[1], zq[0] + zq[1]);
        } else {
            sym->phase[0] = pilot_phase(core, zi[0], zq[0]);
            sym->phase[1] = pilot_phase(core, zi[1], zq[1]);
        }

        if (core->have_pilot) {
            double ei[2], eq[2], psi[2];
            for (int p = 0; p < 2; p++) {
                ei[p] = core->last_zi[p] + zi[p];
                eq[p] = core->last_zq[p] + zq[p];
            }
            if (cfg->pol_avg) {
                psi[0] = psi[1] = pilot_phase(core, ei[0] + ei[1], eq[0] + eq[1]);
            } else {
                psi[0] = pilot_phase(core, ei[0], eq[0]);
                psi[1] = pilot_phase(core, ei[1], eq[1]);
            }
            struct trg_sym *est = trg_sym_at(core, g - cfg->spacing / 2);
            est->est_valid = 1;
            est->est_psi[0] = psi[0];
            est->est_psi[1] = psi[1];
            if (core->have_est) {
                for (int p = 0; p < 2; p++)
                    diff[p] += trg_q_wrap(core, psi[p] - core->last_psi[p]);
                diffs++;
            }
            core->have_est = 1;
            core->last_psi[0] = psi[0];
            core->last_psi[1] = psi[1];
        }
        core->have_pilot = 1;
        for (int p = 0; p < 2; p++) {
            core->last_zi[p] = zi[p];
            core->last_zq[p] = zq[p];
        }
    }

    /* the estimates of a word are those whose later pilot lies in it, even
     * when the estimate position falls in the previous word. */
    int log2_span = core->log2_lanes > cfg->log2_spacing ? core->log2_lanes : cfg->log2_spacing;
    int full = lanes >= cfg->spacing ? diffs == lanes / cfg->spacing : diffs == 1;
    if (full) {
        if (cfg->pol_avg)
            word->err = ldexp(diff[0], 12 - log2_span);
        else
            word->err = ldexp(diff[0] + diff[1], 11 - log2_span);
    }
}
