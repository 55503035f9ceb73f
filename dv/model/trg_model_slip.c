#include <stdio.h>
#include <stdlib.h>

#include "trg_model_core.h"

static int64_t word_of(const struct trg_core *core, int64_t g)
{
    return g / core->lanes;
}

/* offset in force after the pilot at g, or 0 before the first pilot */
static int offset_after(const struct trg_core *core, const struct trg_word *word, int64_t g, int p)
{
    if (g < word->seg_first * core->lanes)
        return 0;
    return trg_sym_at(core, g)->k_after[p];
}

/* TRG_SLIP_TRACE in the environment prints every pilot decision of the
 * bit-true model */
static int tracing(void)
{
    static int state = -1;

    if (state < 0)
        state = getenv("TRG_SLIP_TRACE") != 0;
    return state;
}

/* quarter-turn unwrap and pilot candidates of a blind-mode word, called in
 * stream order */
void trg_slip_unwrap(struct trg_core *core, int64_t index)
{
    static const int quadrant[4] = {0, 1, 3, 2};
    const struct trg_word *word = trg_word_at(core, index);
    const struct trg_cfg *cfg = &word->cfg;

    if (!(word->framed && cfg->est_mode == 2))
        return;
    for (int i = 0; i < core->lanes; i++) {
        struct trg_sym *sym = trg_sym_at(core, index * core->lanes + i);
        for (int p = 0; p < 2; p++) {
            int f = sym->fine[p] - 16;
            if (word->restart && i == 0) {
                core->unwrap[p] = 0;
                sym->step[p] = 0;
            } else {
                int delta = f - core->prev_fine[p];
                int turn = delta > 16 ? -1 : delta < -16 ? 1 : 0;
                core->unwrap[p] += turn;
                sym->step[p] = delta + 32 * turn;
            }
            core->prev_fine[p] = f;
            sym->u[p] = core->unwrap[p];
            if (sym->pilot) {
                sym->cand[p] = ((sym->qv[p] - quadrant[sym->code[p] & 3] - sym->u[p]) % 4 + 4) % 4;
                sym->floor_ok[p] = sym->mag[p] >= cfg->floor;
            }
        }
    }
}

/* largest unwrapped step of the segment that ends at pilot g, the earliest
 * on a tie */
static int64_t largest_step(const struct trg_core *core, int64_t first, int64_t g, int p,
                            int *size)
{
    int64_t location = first;

    *size = -1;
    for (int64_t n = first; n <= g; n++) {
        int magnitude = abs(trg_sym_at(core, n)->step[p]);
        if (magnitude > *size) {
            *size = magnitude;
            location = n;
        }
    }
    return location;
}

static void decide_pilot(struct trg_core *core, struct trg_word *word, int64_t g, int next_seen)
{
    const struct trg_cfg *cfg = &word->cfg;
    struct trg_sym *sym = trg_sym_at(core, g);
    const struct trg_sym *next = next_seen ? trg_sym_at(core, g + cfg->spacing) : 0;
    int64_t seg_start = word->seg_first * core->lanes;

    for (int p = 0; p < 2; p++) {
        int before = core->offset_k[p];

        sym->k_before[p] = before;
        sym->confirmed[p] = !next || !next->floor_ok[p] || next->cand[p] == sym->cand[p];
        sym->accepted[p] = sym->floor_ok[p] && sym->cand[p] != before;
        sym->location[p] = g;
        sym->rule[p] = 0;

        int64_t first = g - cfg->spacing + 1;
        if (first < seg_start)
            first = seg_start;
        int size;
        int64_t step_at = largest_step(core, first, g, p, &size);
        if (sym->accepted[p]) {
            /* a single wrong pilot is taken back whole, a confirmed slip
             * goes to its step, and any other ends at the pilot */
            if (core->unconfirmed[p] && sym->cand[p] == core->unconfirmed_from[p] && size < 8) {
                sym->rule[p] = 1;
                sym->location[p] = first;
            } else if (sym->confirmed[p]) {
                sym->rule[p] = 2;
                sym->location[p] = step_at;
            } else {
                sym->rule[p] = 3;
            }
            core->offset_k[p] = sym->cand[p];

            uint32_t corrected = 0;
            for (int64_t n = sym->location[p]; n <= g; n++)
                if (trg_sees(core, word_of(core, n), word->index) == 1)
                    corrected++;
            word->slip_flags |= 1 << p;
            word->slip_events[p]++;
            word->corrected[p] += corrected;
        }
        if (sym->floor_ok[p]) {
            core->unconfirmed[p] = sym->accepted[p] && !sym->confirmed[p];
            core->unconfirmed_from[p] = before;
        }
        sym->k_after[p] = core->offset_k[p];
        if (tracing() && !core->exact)
            printf("SLIP pilot %lld pol %d fine %d count %d quadrant %d code %d candidate %d "
                   "magnitude %.0f floor %d next %d before %d confirmed %d accepted %d largest %d "
                   "rule %d location %lld\n",
                   (long long)g, p, sym->fine[p], sym->u[p], sym->qv[p], sym->code[p], sym->cand[p],
                   sym->mag[p], sym->floor_ok[p], next && next->floor_ok[p] ? next->cand[p] : -1,
                   before, sym->confirmed[p], sym->accepted[p], size, sym->rule[p],
                   (long long)sym->location[p]);
    }
}

/* pilot decisions run in stream order, each once the next pilot is known to
 * be visible or not from the pilot's word. */
int trg_slip_decide(struct trg_core *core)
{
    int progress = 0;

    while (core->next_decision < core->next_fine) {
        int64_t index = core->next_decision;
        struct trg_word *word = trg_word_at(core, index);
        const struct trg_cfg *cfg = &word->cfg;
        int blind = word->framed && cfg->est_mode == 2;

        if (blind && word->restart && core->next_decision_lane == 0)
            for (int p = 0; p < 2; p++)
                core->offset_k[p] = core->unconfirmed[p] = 0;
        for (; blind && core->next_decision_lane < core->lanes; core->next_decision_lane++) {
            int64_t g = index * core->lanes + core->next_decision_lane;
            if (!trg_sym_at(core, g)->pilot)
                continue;
            int64_t next_word = word_of(core, g + cfg->spacing);
            int seen = trg_sees(core, index, next_word);
            if (seen < 0 || (seen && next_word >= core->next_fine))
                return progress;
            decide_pilot(core, word, g, seen);
            progress = 1;
        }
        core->next_decision_lane = 0;
        core->next_decision++;
        progress = 1;
    }
    return progress;
}

int trg_slip_word(struct trg_core *core, int64_t index)
{
    const struct trg_word *word = trg_word_at(core, index);
    const struct trg_cfg *cfg = &word->cfg;
    int lanes = core->lanes;

    if (!(word->framed && cfg->est_mode == 2)) {
        for (int i = 0; i < lanes; i++) {
            struct trg_sym *sym = trg_sym_at(core, index * lanes + i);
            sym->quad[0] = sym->quad[1] = 0;
        }
        return 1;
    }

    /* check that every pilot this word needs is decided */
    int64_t last = index * lanes + lanes - 1;
    int64_t seg_start = word->seg_first * lanes;
    int64_t pos = last - seg_start;
    int64_t last_pilot = last + ((cfg->offset - pos) % cfg->spacing + cfg->spacing) % cfg->spacing;
    int seen = trg_sees(core, index, word_of(core, last_pilot));
    if (seen < 0)
        return 0;
    int64_t needed = seen ? last_pilot : last_pilot - cfg->spacing;
    int64_t done = core->next_decision * lanes + core->next_decision_lane;
    if (needed >= done)
        return 0;

    for (int i = 0; i < lanes; i++) {
        int64_t g = index * lanes + i;
        struct trg_sym *sym = trg_sym_at(core, g);
        int64_t offset = ((cfg->offset - (g - seg_start)) % cfg->spacing + cfg->spacing) % cfg->spacing;
        int64_t pilot = g + offset;
        int visible = trg_sees(core, index, word_of(core, pilot)) == 1;
        for (int p = 0; p < 2; p++) {
            int k;
            if (visible) {
                const struct trg_sym *at = trg_sym_at(core, pilot);
                k = (at->accepted[p] && g >= at->location[p]) ? at->k_after[p] : at->k_before[p];
            } else {
                k = offset_after(core, word, pilot - cfg->spacing, p);
            }
            sym->quad[p] = (sym->u[p] + k) & 3;
        }
    }
    return 1;
}
