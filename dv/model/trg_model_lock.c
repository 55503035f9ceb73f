#include <string.h>

#include "trg_model_core.h"

static void derotate(const struct trg_core *core, struct trg_sym *sym, int p, int a, int quad)
{
    double rc = trg_q_rc(core, a), rs = trg_q_rs(core, a);
    double yi = sym->ci[p] * rc + sym->cq[p] * rs;
    double yq = sym->cq[p] * rc - sym->ci[p] * rs;
    double ri, rq;

    switch (quad & 3) {
    case 0:
        ri = yi;
        rq = yq;
        break;
    case 1:
        ri = yq;
        rq = -yi;
        break;
    case 2:
        ri = -yi;
        rq = -yq;
        break;
    default:
        ri = -yq;
        rq = yi;
        break;
    }
    sym->oi[p] = trg_q_sat(core, trg_q_rnd(core, ri, 11), 8);
    sym->oq[p] = trg_q_sat(core, trg_q_rnd(core, rq, 11), 8);
}

static void lock_window(struct trg_core *core, struct trg_word *word, int pilots, double pilot_power,
                        double error_power, struct trg_event *event)
{
    const struct trg_cfg *cfg = &word->cfg;

    if (word->restart) {
        core->window_pilot = 0;
        core->window_error = 0;
        core->window_count = 0;
    }
    core->window_pilot += pilot_power;
    core->window_error += error_power;
    core->window_count += pilots;
    if (core->window_count < ((int64_t)1 << cfg->win_log2))
        return;

    int bad = core->window_error * (double)(1 << cfg->err_shift) > core->window_pilot;
    event->closed = 1;
    event->pilot_power = core->window_pilot;
    event->error_power = core->window_error;
    core->window_pilot = 0;
    core->window_error = 0;
    core->window_count = 0;

    if (bad) {
        core->good_run = 0;
        if (++core->bad_run >= cfg->loss_run) {
            if (core->lock_state) {
                core->lock_state = 0;
                event->delta[TRG_LOSSES]++;
            }
            trg_loop_request_reinit(core, word->seq + core->latency + TRG_K_LOCK_EXTRA);
            core->bad_run = 0;
        }
    } else {
        core->bad_run = 0;
        if (++core->good_run >= cfg->lock_run && !core->lock_state) {
            core->lock_state = 1;
            core->good_run = 0;
        }
    }
}

/* lock state after a word. It needs only the word's own pilots, whose
 * quadrant follows from the pilots next to them, so it runs ahead of the
 * full output and keeps the loop reinitialization causal down to LANES = 8. */
int trg_lock_word(struct trg_core *core, int64_t index)
{
    struct trg_word *word = trg_word_at(core, index);
    int blind = word->framed && word->cfg.est_mode == 2;
    int lanes = core->lanes;
    double pilot_power = 0, error_power = 0;
    int pilots = 0;

    int quads[TRG_MAX_LANES][2];
    for (int i = 0; i < lanes; i++)
        for (int p = 0; p < 2; p++) {
            int64_t g = index * lanes + i;
            quads[i][p] = blind && trg_sym_at(core, g)->pilot ? trg_slip_pilot(core, g, p) : 0;
            if (quads[i][p] < 0)
                return 0;
        }

    memset(&word->event, 0, sizeof(word->event));
    for (int i = 0; i < lanes; i++) {
        struct trg_sym *sym = trg_sym_at(core, index * lanes + i);
        if (!sym->pilot)
            continue;
        pilots++;
        for (int p = 0; p < 2; p++) {
            sym->quad[p] = quads[i][p];
            derotate(core, sym, p, sym->fine[p], sym->quad[p]);
            double pi = (sym->code[p] & 1) ? -TRG_PILOT_LEVEL : TRG_PILOT_LEVEL;
            double pq = (sym->code[p] & 2) ? -TRG_PILOT_LEVEL : TRG_PILOT_LEVEL;
            pilot_power += sym->oi[p] * sym->oi[p] + sym->oq[p] * sym->oq[p];
            error_power += (sym->oi[p] - pi) * (sym->oi[p] - pi) + (sym->oq[p] - pq) * (sym->oq[p] - pq);
        }
    }

    if (word->framed)
        lock_window(core, word, pilots, pilot_power, error_power, &word->event);
    word->lock_after = core->lock_state;
    return 1;
}

int trg_output_word(struct trg_core *core, int64_t index)
{
    struct trg_word *word = trg_word_at(core, index);
    int lanes = core->lanes;
    struct trg_event event = word->event;
    uint32_t *data;
    double *sym_out;

    struct trg_output *out = trg_push_output(core, &data, &sym_out);
    out->release_edge = word->accept_edge + core->latency - 1;
    out->sof = word->sof;
    out->slip = word->slip_flags;
    out->est_mode = word->framed ? word->cfg.est_mode : 0;
    out->phases = word->cfg.phases;
    if (word->framed && word->seq >= TRG_K_FLAG)
        out->lock = trg_word_at(core, index - TRG_K_FLAG)->lock_after;

    for (int i = 0; i < lanes; i++) {
        struct trg_sym *sym = trg_sym_at(core, index * lanes + i);
        if (sym->pilot)
            out->pilot[i >> 5] |= 1u << (i & 31);
        for (int p = 0; p < 2; p++) {
            int a = sym->turned[p] ? sym->turn_idx[p] : sym->fine[p];
            derotate(core, sym, p, a, sym->turned[p] ? sym->turn_quad[p] : sym->quad[p]);
            out->fine_used |= 1u << (a & 31);
            int bit = (p * lanes + i) * 16;
            uint32_t field = ((uint32_t)(int)sym->oi[p] & 0xFF) | (((uint32_t)(int)sym->oq[p] & 0xFF) << 8);
            if (data)
                data[bit >> 5] |= field << (bit & 31);
            if (sym_out) {
                sym_out[(p * lanes + i) * 2] = sym->oi[p];
                sym_out[(p * lanes + i) * 2 + 1] = sym->oq[p];
            }
        }
    }

    if (out->lock) {
        event.delta[TRG_SLIPS_X] = word->slip_events[0];
        event.delta[TRG_SLIPS_Y] = word->slip_events[1];
        event.delta[TRG_CORR_X] = word->corrected[0];
        event.delta[TRG_CORR_Y] = word->corrected[1];
    }
    event.lock_state = word->lock_after;
    event.accept_edge = word->accept_edge;
    event.edge = word->accept_edge + core->latency + TRG_EVENT_DELAY;
    trg_push_event(core, &event);
    return 1;
}
