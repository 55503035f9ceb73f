#include <string.h>

#include "trg_model_core.h"

void trg_regs_default(struct trg_regs *regs)
{
    regs->mode = 0x45;
    regs->bps = 0x17;
    regs->taps = 0x48000000u;
    regs->seed_x = 0x00000001u;
    regs->seed_y = 0x0000ACE1u;
    regs->loop = 0xA51;
    regs->loop_init = 0;
    regs->lock = 0x040426;
    regs->slip = 32;
}

void trg_cfg_decode(const struct trg_regs *regs, struct trg_cfg *cfg)
{
    int spacing_code = (regs->mode >> 4) & 3;
    int window_code = (regs->bps >> 2) & 3;
    int32_t init = (int32_t)(regs->loop_init << 8) >> 8;

    memset(cfg, 0, sizeof(*cfg));
    cfg->format = regs->mode & 3;
    if (cfg->format == 3)
        cfg->format = 2;
    cfg->est_mode = (regs->mode >> 2) & 3;
    if (cfg->est_mode == 3)
        cfg->est_mode = 2;
    if (spacing_code == 3)
        spacing_code = 2;
    cfg->log2_spacing = 5 + spacing_code;
    cfg->spacing = 1 << cfg->log2_spacing;
    cfg->pol_avg = (regs->mode >> 6) & 1;
    cfg->offset = (int)((regs->mode >> 8) & 0x7F) % cfg->spacing;

    cfg->phases = (regs->bps & 1) ? 16 : 8;
    if (cfg->est_mode == 2)
        cfg->step = cfg->phases == 8 ? 4 : 2;
    else
        cfg->step = cfg->phases == 8 ? 2 : 1;
    cfg->sliding = (regs->bps >> 1) & 1;
    if (window_code == 3)
        window_code = 2;
    cfg->window = 16 << window_code;
    cfg->joint = (regs->bps >> 4) & 1;

    cfg->enable = regs->loop & 1;
    cfg->gain_p = (regs->loop >> 4) & 15;
    cfg->gain_i = (regs->loop >> 8) & 15;
    cfg->init = (int32_t)trg_clamp(init, TRG_FMAX);

    cfg->win_log2 = regs->lock & 15;
    if (cfg->win_log2 < 3)
        cfg->win_log2 = 3;
    cfg->err_shift = (regs->lock >> 4) & 7;
    cfg->loss_run = (regs->lock >> 8) & 255;
    if (cfg->loss_run == 0)
        cfg->loss_run = 1;
    cfg->lock_run = (regs->lock >> 16) & 255;
    if (cfg->lock_run == 0)
        cfg->lock_run = 1;
    cfg->floor = regs->slip & 0xFFF;

    cfg->taps = regs->taps;
    cfg->seed[0] = regs->seed_x;
    cfg->seed[1] = regs->seed_y;
}

struct trg_word *trg_word_at(const struct trg_core *core, int64_t index)
{
    return &core->words[index & (core->ring_words - 1)];
}

struct trg_sym *trg_sym_at(const struct trg_core *core, int64_t g)
{
    return &core->syms[g & (core->ring_syms - 1)];
}

/* last word visible from word within ahead words, or -1 while a cut flag in
 * between is still unknown. Past the returned word nothing is needed. */
int64_t trg_visible_limit(const struct trg_core *core, int64_t word, int64_t ahead)
{
    for (int64_t c = word; c < word + ahead; c++) {
        if (c >= core->next_index)
            return -1;
        int cut = trg_word_at(core, c)->cut_after;
        if (cut < 0)
            return -1;
        if (cut)
            return c;
    }
    return word + ahead;
}

/* 1 when word to is visible from word from, 0 when not, -1 when unknown */
int trg_sees(const struct trg_core *core, int64_t from, int64_t to)
{
    if (to <= from)
        return trg_word_at(core, to)->seg_first == trg_word_at(core, from)->seg_first;
    int64_t limit = trg_visible_limit(core, from, to - from);
    return limit < 0 ? -1 : limit == to;
}

static int lfsr_step(uint32_t *state, uint32_t taps)
{
    int out = (int)(*state & 1);
    *state = (*state >> 1) ^ (out ? taps : 0);
    return out;
}

struct trg_word *trg_frame_word(struct trg_core *core, int sof, const uint32_t *in_data,
                                int commit)
{
    int64_t index = core->next_index;
    struct trg_word *word = trg_word_at(core, index);
    struct trg_word *prev = index > core->reset_index ? trg_word_at(core, index - 1) : NULL;
    int lanes = core->lanes;

    memset(word, 0, sizeof(*word));
    word->index = index;
    word->seq = index - core->reset_index;
    word->accept_edge = core->edge;
    word->sof = sof;
    word->cut_after = -1;
    trg_cfg_decode(&core->active, &word->cfg);
    const struct trg_cfg *cfg = &word->cfg;

    /* restart and positions */
    if (sof) {
        int64_t before = core->position + lanes;
        if (!core->framed || commit || before % cfg->spacing != 0)
            word->restart = 1;
        core->framed = 1;
        core->position = 0;
        core->lfsr[0] = cfg->seed[0];
        core->lfsr[1] = cfg->seed[1];
        if (word->restart)
            core->seg_first = index;
    } else if (core->framed) {
        core->position += lanes;
    }
    word->framed = core->framed;
    word->position = core->position;
    word->seg_first = core->framed ? core->seg_first : -1;
    if (prev && prev->cut_after < 0)
        prev->cut_after = word->restart;

    /* symbols and pilots */
    for (int i = 0; i < lanes; i++) {
        struct trg_sym *sym = trg_sym_at(core, index * lanes + i);
        memset(sym, 0, sizeof(*sym));
        for (int p = 0; p < 2; p++) {
            int bit = (p * lanes + i) * 16;
            uint32_t field = (in_data[bit >> 5] >> (bit & 31)) & 0xFFFF;
            sym->ri[p] = (int8_t)(field & 0xFF);
            sym->rq[p] = (int8_t)(field >> 8);
        }
        sym->fine[0] = sym->fine[1] = 16;
        if (word->framed && (word->position + i) % cfg->spacing == cfg->offset) {
            sym->pilot = 1;
            for (int p = 0; p < 2; p++) {
                int b0 = lfsr_step(&core->lfsr[p], cfg->taps);
                int b1 = lfsr_step(&core->lfsr[p], cfg->taps);
                sym->code[p] = (uint8_t)(b1 << 1 | b0);
            }
        }
    }

    core->next_index++;
    return word;
}
