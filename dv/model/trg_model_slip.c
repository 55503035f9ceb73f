#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "trg_model_core.h"

#define HALF_QUARTER 512
#define SPLIT 768
#define FAR_STEPS 6
#define PAIR_STEPS 10

static int64_t word_of(const struct trg_core *core, int64_t g)
{
    return g / core->lanes;
}

/* TRG_SLIP_TRACE in the environment prints the reference of every pilot
 * symbol of the bit-true model */
static int tracing(void)
{
    static int state = -1;

    if (state < 0)
        state = getenv("TRG_SLIP_TRACE") != 0;
    return state;
}

/* quarter-turn unwrap and unwrapped steps of a blind-mode word, called in
 * stream order */
void trg_slip_unwrap(struct trg_core *core, int64_t index)
{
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
        }
    }
}

static double wrap(const struct trg_core *core, double value)
{
    return trg_q_wrap(core, value);
}

/* pilot at g seen from word w: 1 available, 0 not, -1 not known yet */
static int available(const struct trg_core *core, int64_t w, int64_t g, int p)
{
    const struct trg_word *from = trg_word_at(core, w);

    if (g < from->seg_first * core->lanes || word_of(core, g) > w + core->la_slip)
        return 0;
    int seen = trg_sees(core, w, word_of(core, g));
    if (seen <= 0)
        return seen;
    /* a word is framed, and its cut flag settled, before its pilot products
     * are formed */
    if (word_of(core, g) >= core->next_ready)
        return -1;
    const struct trg_sym *sym = trg_sym_at(core, g);
    return sym->mag[p] >= trg_word_at(core, word_of(core, g))->cfg.floor;
}

/* a pilot that lies more than pi/4 from both its judges is left out: pilots
 * j - 1 and j + 1, or j + 1 and j + 2 when j - 1 is not available */
static int usable(const struct trg_core *core, int64_t w, int64_t g, int spacing, int p)
{
    int self = available(core, w, g, p);
    if (self <= 0)
        return self;
    int64_t first = g - spacing;
    int64_t second = g + spacing;
    int before = available(core, w, first, p);
    int after = available(core, w, second, p);
    if (before < 0 || after < 0)
        return -1;
    if (!before) {
        first = g + 2 * spacing;
        before = available(core, w, first, p);
        if (before < 0)
            return -1;
    }
    if (!before || !after)
        return 1;
    double phase = trg_sym_at(core, g)->phase[p];
    double left = fabs(wrap(core, phase - trg_sym_at(core, first)->phase[p]));
    double right = fabs(wrap(core, phase - trg_sym_at(core, second)->phase[p]));
    return !(left > HALF_QUARTER && right > HALF_QUARTER);
}

/* largest unwrapped step of the symbols first to last, the earliest on a
 * tie, or -1 while the search has not reached the last */
static int64_t largest_step(const struct trg_core *core, int64_t first, int64_t last, int p)
{
    if (word_of(core, last) >= core->next_fine)
        return -1;
    int64_t location = first;
    int size = -1;
    for (int64_t n = first; n <= last; n++) {
        int magnitude = abs(trg_sym_at(core, n)->step[p]);
        if (magnitude > size) {
            size = magnitude;
            location = n;
        }
    }
    return location;
}

/* quadrant of symbol g of word w: the quarter turn that brings its fine angle
 * nearest to the pilot reference of its segment, with the reference in pi/64
 * steps in *reference, or -1 where the segment has none. Returns -1 while a
 * pilot it needs is not known. */
static int quadrant(const struct trg_core *core, int64_t w, int64_t g, int p, int *reference)
{
    const struct trg_word *word = trg_word_at(core, w);
    const struct trg_cfg *cfg = &word->cfg;
    int spacing = cfg->spacing;
    int64_t seg_start = word->seg_first * core->lanes;
    int64_t right = g + ((cfg->offset - (g - seg_start)) % spacing + spacing) % spacing;
    int64_t left = right - spacing;
    const struct trg_sym *sym = trg_sym_at(core, g);

    *reference = -1;
    int use_left = usable(core, w, left, spacing, p);
    int use_right = usable(core, w, right, spacing, p);
    if (use_left < 0 || use_right < 0)
        return -1;

    double phase;
    if (use_left && use_right) {
        double a = trg_sym_at(core, left)->phase[p];
        double b = trg_sym_at(core, right)->phase[p];
        double step = wrap(core, b - a);
        if (fabs(step) <= SPLIT) {
            double half = core->exact ? step / 2 : (double)trg_sra((int64_t)step, 1);
            phase = a + half;
        } else {
            int64_t at = largest_step(core, left + 1, right, p);
            if (at < 0)
                return -1;
            phase = g >= at ? b : a;
        }
    } else if (use_left || use_right) {
        phase = trg_sym_at(core, use_left ? left : right)->phase[p];
    } else {
        /* the outer pilots stand in for a segment without a usable pilot */
        int outer_left = available(core, w, left - spacing, p);
        int outer_right = available(core, w, right + spacing, p);
        if (outer_left < 0 || outer_right < 0)
            return -1;
        if (!outer_left && !outer_right)
            return sym->u[p] & 3;
        phase = trg_sym_at(core, outer_left ? left - spacing : right + spacing)->phase[p];
    }
    phase -= 4096.0 * floor(phase / 4096.0);
    int r = (int)floor(phase / 32.0) & 127;
    int q = ((r - (sym->fine[p] - 16) + 16) & 127) >> 5;
    *reference = r;
    if (tracing() && !core->exact && sym->pilot)
        printf("SLIP pilot %lld pol %d from word %lld phase %.0f fine %d left %d right %d "
               "reference %d quadrant %d\n",
               (long long)g, p, (long long)w, sym->phase[p], sym->fine[p], use_left, use_right,
               r, q);
    return q;
}

/* search angle turned by the nearest quadrant, less the reference, in pi/64
 * steps from -16 to 15 */
static int residual_of(int reference, int fine)
{
    return ((reference - (fine - 16) + 16) & 31) - 16;
}

/* quadrant of a pilot symbol from its own word, for the lock stage */
int trg_slip_pilot(const struct trg_core *core, int64_t g, int p)
{
    int reference;
    return quadrant(core, word_of(core, g), g, p, &reference);
}

/* every symbol of a blind-mode word takes its quadrant, and every pilot
 * whose offset from the unwrap differs from that of the pilot before counts
 * a slip, called in stream order */
int trg_slip_word(struct trg_core *core, int64_t index)
{
    struct trg_word *word = trg_word_at(core, index);
    const struct trg_cfg *cfg = &word->cfg;
    int lanes = core->lanes;
    int quads[TRG_MAX_LANES][2];
    int refs[TRG_MAX_LANES][2];

    if (!(word->framed && cfg->est_mode == 2)) {
        for (int i = 0; i < lanes; i++) {
            struct trg_sym *sym = trg_sym_at(core, index * lanes + i);
            sym->quad[0] = sym->quad[1] = 0;
            sym->turned[0] = sym->turned[1] = 0;
        }
        return 1;
    }

    for (int i = 0; i < lanes; i++)
        for (int p = 0; p < 2; p++) {
            quads[i][p] = quadrant(core, index, index * lanes + i, p, &refs[i][p]);
            if (quads[i][p] < 0)
                return 0;
        }

    if (word->restart)
        core->offset_k[0] = core->offset_k[1] = 0;
    int64_t seg_start = word->seg_first * lanes;
    for (int i = 0; i < lanes; i++) {
        int64_t g = index * lanes + i;
        struct trg_sym *sym = trg_sym_at(core, g);
        for (int p = 0; p < 2; p++) {
            sym->quad[p] = quads[i][p];
            sym->turned[p] = 0;

            /* a payload symbol whose search angle lies more than 3pi/32 from
             * the reference moves seven eighths of the way to it, unless under
             * joint references both polarizations agree in sum and difference,
             * as a fixed phase between them leaves them */
            if (!sym->pilot && refs[i][p] >= 0) {
                int own = residual_of(refs[i][p], sym->fine[p]);
                int far = own > FAR_STEPS || own < -FAR_STEPS;
                if (cfg->pol_avg && refs[i][1 - p] >= 0) {
                    int other = residual_of(refs[i][1 - p], sym->fine[1 - p]);
                    int sum = own + other, difference = own - other;
                    far = far && (sum > PAIR_STEPS || sum < -PAIR_STEPS ||
                                  difference > PAIR_STEPS || difference < -PAIR_STEPS);
                }
                if (far) {
                    int pull = own < 0 ? -((-7 * own) >> 3) : (7 * own) >> 3;
                    int angle = (sym->fine[p] + 32 * sym->quad[p] + pull) & 127;
                    sym->turned[p] = 1;
                    sym->turn_idx[p] = angle & 31;
                    sym->turn_quad[p] = angle >> 5;
                }
            }
            int offset = (sym->quad[p] - sym->u[p]) & 3;
            if (!sym->pilot || offset == core->offset_k[p])
                continue;

            /* corrected symbols are those of the segment that took the new
             * offset and see the pilot */
            int64_t first = g - cfg->spacing + 1;
            if (first < seg_start)
                first = seg_start;
            uint32_t corrected = 0;
            for (int64_t n = first; n <= g; n++) {
                const struct trg_sym *at = trg_sym_at(core, n);
                if (((at->quad[p] - at->u[p]) & 3) == offset &&
                    trg_sees(core, word_of(core, n), index) == 1)
                    corrected++;
            }
            word->slip_flags |= 1 << p;
            word->slip_events[p]++;
            word->corrected[p] += corrected;
            core->offset_k[p] = offset;
        }
    }
    return 1;
}
