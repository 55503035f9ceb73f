#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "trg_model_core.h"

static int log2_int(int value)
{
    int bits = 0;
    while ((1 << bits) < value)
        bits++;
    return bits;
}

static void *allocate(size_t count, size_t size)
{
    void *memory = calloc(count, size);
    if (!memory) {
        fprintf(stderr, "trg_model: out of memory\n");
        abort();
    }
    return memory;
}

struct trg_core *trg_core_new(int lanes, int exact)
{
    if (lanes < 4 || lanes > TRG_MAX_LANES || (lanes & (lanes - 1))) {
        fprintf(stderr, "trg_model: LANES %d is not a power of two from 4 to %d\n", lanes,
                TRG_MAX_LANES);
        return 0;
    }
    trg_tables_init();

    struct trg_core *core = (struct trg_core *)allocate(1, sizeof(*core));
    core->lanes = lanes;
    core->log2_lanes = log2_int(lanes);
    core->exact = exact;
    core->la_interp = 1 + 254 / lanes;
    core->la_bps = lanes >= 64 ? 1 : (1 + 30 / lanes > 64 / lanes - 1 ? 1 + 30 / lanes : 64 / lanes - 1);
    core->la_slip = 1 + 254 / lanes;
    core->latency = 29 + core->la_interp + core->la_bps + core->la_slip;

    int64_t needed = core->latency + 64 + 3 * (256 / lanes);
    core->ring_words = 1;
    while (core->ring_words < needed)
        core->ring_words <<= 1;
    core->ring_syms = core->ring_words * lanes;
    core->words = (struct trg_word *)allocate((size_t)core->ring_words, sizeof(struct trg_word));
    core->syms = (struct trg_sym *)allocate((size_t)core->ring_syms, sizeof(struct trg_sym));

    core->event_cap = 64;
    core->events = (struct trg_event *)allocate((size_t)core->event_cap, sizeof(struct trg_event));
    core->out_cap = 64;
    core->outputs = (struct trg_output *)allocate((size_t)core->out_cap, sizeof(struct trg_output));
    if (exact)
        core->out_sym = (double *)allocate((size_t)core->out_cap * 4 * lanes, sizeof(double));
    else
        core->out_data = (uint32_t *)allocate((size_t)core->out_cap * TRG_DATA_WORDS, sizeof(uint32_t));

    /* power-up state: defaults, tables ready */
    core->presetn_last = 1;
    trg_regs_reset(core);
    trg_regs_default(&core->active);
    core->tables_trigger = -TRG_TABLES_BUSY;
    core->seg_first = -1;
    trg_loop_reset(core);
    return core;
}

void trg_core_free(struct trg_core *core)
{
    if (!core)
        return;
    free(core->words);
    free(core->syms);
    free(core->events);
    free(core->outputs);
    free(core->out_data);
    free(core->out_sym);
    free(core);
}

/* queues */

void trg_push_event(struct trg_core *core, const struct trg_event *event)
{
    if (core->event_tail - core->event_head == core->event_cap) {
        int64_t cap = core->event_cap * 2;
        struct trg_event *events = (struct trg_event *)allocate((size_t)cap, sizeof(*events));
        for (int64_t i = core->event_head; i < core->event_tail; i++)
            events[i % cap] = core->events[i % core->event_cap];
        free(core->events);
        core->events = events;
        core->event_cap = cap;
    }
    core->events[core->event_tail % core->event_cap] = *event;
    core->event_tail++;
}

/* a datapath reset discards every register effect due at its edge or later,
 * also those of words that have already left the output */
void trg_drop_due_events(struct trg_core *core)
{
    while (core->event_tail > core->event_head &&
           core->events[(core->event_tail - 1) % core->event_cap].edge >= core->edge)
        core->event_tail--;
}

struct trg_output *trg_push_output(struct trg_core *core, uint32_t **data, double **sym)
{
    int64_t sym_len = 4 * (int64_t)core->lanes;

    if (core->out_tail - core->out_head == core->out_cap) {
        int64_t cap = core->out_cap * 2;
        struct trg_output *outputs = (struct trg_output *)allocate((size_t)cap, sizeof(*outputs));
        uint32_t *out_data = core->out_data ? (uint32_t *)allocate((size_t)cap * TRG_DATA_WORDS, sizeof(uint32_t)) : 0;
        double *out_sym = core->out_sym ? (double *)allocate((size_t)(cap * sym_len), sizeof(double)) : 0;
        for (int64_t i = core->out_head; i < core->out_tail; i++) {
            int64_t from = i % core->out_cap, to = i % cap;
            outputs[to] = core->outputs[from];
            if (out_data)
                memcpy(&out_data[to * TRG_DATA_WORDS], &core->out_data[from * TRG_DATA_WORDS],
                       TRG_DATA_WORDS * sizeof(uint32_t));
            if (out_sym)
                memcpy(&out_sym[to * sym_len], &core->out_sym[from * sym_len],
                       (size_t)sym_len * sizeof(double));
        }
        free(core->outputs);
        free(core->out_data);
        free(core->out_sym);
        core->outputs = outputs;
        core->out_data = out_data;
        core->out_sym = out_sym;
        core->out_cap = cap;
    }

    int64_t slot = core->out_tail % core->out_cap;
    core->out_tail++;
    memset(&core->outputs[slot], 0, sizeof(struct trg_output));
    *data = 0;
    *sym = 0;
    if (core->out_data) {
        *data = &core->out_data[slot * TRG_DATA_WORDS];
        memset(*data, 0, TRG_DATA_WORDS * sizeof(uint32_t));
    }
    if (core->out_sym) {
        *sym = &core->out_sym[slot * sym_len];
        memset(*sym, 0, (size_t)sym_len * sizeof(double));
    }
    return &core->outputs[slot];
}

int trg_pop_output(struct trg_core *core, struct trg_output *output, uint32_t *data, double *sym)
{
    int64_t sym_len = 4 * (int64_t)core->lanes;

    if (core->out_head == core->out_tail)
        return 0;
    int64_t slot = core->out_head % core->out_cap;
    if (core->outputs[slot].release_edge > core->edge)
        return 0;
    *output = core->outputs[slot];
    core->last_out = *output;
    if (data && core->out_data)
        memcpy(data, &core->out_data[slot * TRG_DATA_WORDS], TRG_DATA_WORDS * sizeof(uint32_t));
    if (sym && core->out_sym)
        memcpy(sym, &core->out_sym[slot * sym_len], (size_t)sym_len * sizeof(double));
    core->out_head++;
    return 1;
}

/* stage scheduling */

static void advance(struct trg_core *core)
{
    int progress = 1;

    while (progress) {
        progress = 0;
        while (core->next_coarse < core->next_ready && trg_interp_word(core, core->next_coarse)) {
            core->next_coarse++;
            progress = 1;
        }
        while (core->next_fine < core->next_coarse && trg_bps_word(core, core->next_fine)) {
            core->next_fine++;
            progress = 1;
        }
        while (core->next_quad < core->next_fine && trg_slip_word(core, core->next_quad)) {
            core->next_quad++;
            progress = 1;
        }
        while (core->next_lock < core->next_fine && trg_lock_word(core, core->next_lock)) {
            core->next_lock++;
            progress = 1;
        }
        while (core->next_out < core->next_quad && core->next_out < core->next_lock &&
               trg_output_word(core, core->next_out)) {
            core->next_out++;
            progress = 1;
        }
    }
}

static void cut_last_word(struct trg_core *core)
{
    if (core->next_index > core->reset_index) {
        struct trg_word *last = trg_word_at(core, core->next_index - 1);
        if (last->cut_after < 0)
            last->cut_after = 1;
    }
}

static void datapath_reset(struct trg_core *core)
{
    /* finish the words inside, then drop those the reset discards. A word
     * accepted at edge e survives only when no reset edge falls in
     * e + 1 .. e + LATENCY - 1, so its output register was loaded before. */
    cut_last_word(core);
    advance(core);
    while (core->out_tail > core->out_head &&
           core->outputs[(core->out_tail - 1) % core->out_cap].release_edge >= core->edge)
        core->out_tail--;
    trg_drop_due_events(core);

    core->reset_index = core->next_index;
    core->next_ready = core->next_coarse = core->next_fine = core->next_index;
    core->next_quad = core->next_lock = core->next_out = core->next_index;
    core->framed = 0;
    core->seg_first = -1;
    core->position = 0;
    trg_loop_reset(core);
    core->offset_k[0] = core->offset_k[1] = 0;
    core->unwrap[0] = core->unwrap[1] = 0;
    core->lock_state = 0;
    core->bad_run = 0;
    core->good_run = 0;
    core->window_pilot = 0;
    core->window_error = 0;
    core->window_count = 0;
    core->lock_reg = 0;
    core->framed_reg = 0;
    core->freq_reg = 0;
    core->freq_word = 0;
    trg_regs_default(&core->active);
}

void trg_core_edge(struct trg_core *core, int rst_n, int presetn, int in_valid, int in_sof,
                   const uint32_t *in_data, int apb_write, int apb_addr, uint32_t apb_wdata,
                   int apb_strb)
{
    int commit;

    /* FREQ shows the increment of a word from the edge after its acceptance */
    core->edge++;
    core->freq_reg = core->freq_word;
    trg_regs_edge(core, rst_n, presetn, in_valid, in_sof, apb_write, apb_addr, apb_wdata, apb_strb,
                  &commit);
    if (!rst_n) {
        datapath_reset(core);
        return;
    }
    if (!in_valid) {
        cut_last_word(core);
        advance(core);
        return;
    }

    if (core->next_index - core->next_out >= core->ring_words - 64 - 3 * (256 / core->lanes)) {
        fprintf(stderr, "trg_model: %lld words pending, ring too small\n",
                (long long)(core->next_index - core->next_out));
        abort();
    }
    struct trg_word *word = trg_frame_word(core, in_sof, in_data, commit);
    if (in_sof)
        core->framed_reg = 1;

    /* settle lock decisions that the cut of the previous word releases
     * before the loop runs */
    advance(core);
    trg_estimate_word(core, word);
    core->next_ready = core->next_index;
    advance(core);
}

/* bit-true interface */

void *trg_model_new(int lanes)
{
    return trg_core_new(lanes, 0);
}

void trg_model_free(void *model)
{
    trg_core_free((struct trg_core *)model);
}

void trg_model_edge(void *model, int rst_n, int presetn, int in_valid, int in_sof,
                    const uint32_t *in_data, int apb_write, int apb_addr, uint32_t apb_wdata,
                    int apb_strb)
{
    trg_core_edge((struct trg_core *)model, rst_n, presetn, in_valid, in_sof, in_data, apb_write, apb_addr, apb_wdata,
                  apb_strb);
}

int trg_model_pop(void *model, uint32_t *out_data, uint32_t *out_pilot, int *out_sof,
                  int *out_lock, int *out_slip)
{
    struct trg_output output;

    if (!trg_pop_output((struct trg_core *)model, &output, out_data, 0))
        return 0;
    memcpy(out_pilot, output.pilot, sizeof(output.pilot));
    *out_sof = output.sof;
    *out_lock = output.lock;
    *out_slip = output.slip;
    return 1;
}

uint32_t trg_model_last_rotation(void *model, int *est_mode, int *phases)
{
    const struct trg_core *core = (const struct trg_core *)model;

    *est_mode = core->last_out.est_mode;
    *phases = core->last_out.phases;
    return core->last_out.fine_used;
}

uint32_t trg_model_read(void *model, int addr)
{
    return trg_regs_read((const struct trg_core *)model, addr);
}

static void *duplicate(const void *from, size_t size)
{
    void *memory = allocate(1, size);
    memcpy(memory, from, size);
    return memory;
}

void *trg_model_copy(const void *model)
{
    const struct trg_core *from = (const struct trg_core *)model;
    struct trg_core *core = (struct trg_core *)duplicate(from, sizeof(*from));

    core->words = (struct trg_word *)duplicate(from->words, (size_t)from->ring_words * sizeof(struct trg_word));
    core->syms = (struct trg_sym *)duplicate(from->syms, (size_t)from->ring_syms * sizeof(struct trg_sym));
    core->events = (struct trg_event *)duplicate(from->events, (size_t)from->event_cap * sizeof(struct trg_event));
    core->outputs = (struct trg_output *)duplicate(from->outputs, (size_t)from->out_cap * sizeof(struct trg_output));
    if (from->out_data)
        core->out_data = (uint32_t *)duplicate(from->out_data,
                                               (size_t)from->out_cap * TRG_DATA_WORDS * sizeof(uint32_t));
    if (from->out_sym)
        core->out_sym = (double *)duplicate(from->out_sym,
                                            (size_t)(from->out_cap * 4 * from->lanes) * sizeof(double));
    return core;
}

void trg_model_drop_commit(void *model)
{
    struct trg_core *core = (struct trg_core *)model;

    core->commit_pending = 0;
    core->commit_taken = 0;
}

uint32_t trg_model_commits(const void *model)
{
    return (uint32_t)((const struct trg_core *)model)->commits;
}

/* double-precision interface */

void *trg_dmodel_new(int lanes)
{
    return trg_core_new(lanes, 1);
}

void trg_dmodel_free(void *model)
{
    trg_core_free((struct trg_core *)model);
}

void trg_dmodel_edge(void *model, int rst_n, int presetn, int in_valid, int in_sof,
                     const uint32_t *in_data, int apb_write, int apb_addr, uint32_t apb_wdata,
                     int apb_strb)
{
    trg_core_edge((struct trg_core *)model, rst_n, presetn, in_valid, in_sof, in_data, apb_write, apb_addr, apb_wdata,
                  apb_strb);
}

int trg_dmodel_pop(void *model, double *out_sym, uint32_t *out_pilot, int *out_sof)
{
    struct trg_output output;

    if (!trg_pop_output((struct trg_core *)model, &output, 0, out_sym))
        return 0;
    memcpy(out_pilot, output.pilot, sizeof(output.pilot));
    *out_sof = output.sof;
    return 1;
}
