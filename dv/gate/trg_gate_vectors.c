#include <stddef.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "trg_channel.h"
#include "trg_model.h"

#define REG_CTRL 0x004
#define REG_STATUS 0x008
#define REG_FREQ 0x00c
#define REG_MODE 0x010
#define REG_BPS 0x014
#define REG_LFSR_TAPS 0x018
#define REG_SEED_X 0x01c
#define REG_SEED_Y 0x020
#define REG_LOOP 0x024
#define REG_LOOP_INIT 0x028
#define REG_LOCK 0x02c
#define REG_SLIP 0x030
#define REG_SLIPS_X 0x040
#define REG_PILOT_POWER 0x060
#define REG_ERROR_POWER 0x064

/* superframe starts wait this long after the resets and after MODE and
 * LFSR_TAPS writes, well past the start-up after a reset */
#define TABLE_CLOCKS 24

enum check { CHECK_NONE, CHECK_WRITE, CHECK_READ };

struct settings {
    int lanes;
    int seed;
    int words;
    int format;
    int est;
    int phases;
    int sliding;
    int window;
    int joint;
    int spacing;
    int offset;
    int pol_avg;
    int sf_words;
    int gaps;
    uint32_t lock;
    int floor;
    long step_symbol;
    int step_quarters;
};

struct cycle {
    int rst_n;
    int presetn;
    int psel;
    int penable;
    int pwrite;
    int paddr;
    uint32_t pwdata;
    int pstrb;
    int in_valid;
    int in_sof;
    uint32_t data[TRG_DATA_WORDS];
};

struct writer {
    const struct settings *set;
    void *model;
    void *channel;
    void *rng;
    FILE *stimulus;
    FILE *expected;
    int latency;
    long cycle;
    long tables_ready;
    long words_in;
    long words_out;
    long *accepted;
    long lock_words;
    long slip_words;
    long pilot_words;
    long sof_words;
    uint32_t junk[TRG_DATA_WORDS];
};

static int latency_of(int lanes)
{
    int interp = 1 + 254 / lanes;
    int bps = lanes >= 64 ? 1 : (1 + 30 / lanes > 64 / lanes - 1 ? 1 + 30 / lanes : 64 / lanes - 1);
    int slip = 1 + 254 / lanes;
    return 29 + interp + bps + slip;
}

static void print_bits(FILE *file, const uint32_t *words, int bits)
{
    for (int digit = (bits + 3) / 4 - 1; digit >= 0; digit--)
        fprintf(file, "%x", (words[digit / 8] >> (4 * (digit % 8))) & 15);
}

static void drain_model(struct writer *w)
{
    uint32_t data[TRG_DATA_WORDS];
    uint32_t pilot[TRG_PILOT_WORDS];
    int sof, lock, slip;
    int lanes = w->set->lanes;

    while (trg_model_pop(w->model, data, pilot, &sof, &lock, &slip)) {
        int marks = 0;
        if (w->words_out >= w->words_in) {
            fprintf(stderr, "trg_gate_vectors: the model gave more words than were sent\n");
            exit(1);
        }
        for (int lane = 0; lane < lanes; lane++)
            marks |= (pilot[lane / 32] >> (lane % 32)) & 1;
        fprintf(w->expected, "%ld %d %d %d ", w->accepted[w->words_out] + w->latency, sof, lock,
                slip & 3);
        print_bits(w->expected, pilot, lanes);
        fputc(' ', w->expected);
        print_bits(w->expected, data, 2 * lanes * 16);
        fputc('\n', w->expected);
        w->lock_words += lock != 0;
        w->slip_words += (slip & 3) != 0;
        w->pilot_words += marks;
        w->sof_words += sof != 0;
        w->words_out++;
    }
}

/* One line per clock, applied before the rising edge that samples it. A read
 * carries the value that the model gives after the previous edge. */
static void clock(struct writer *w, const struct cycle *c, enum check check)
{
    uint32_t read_data = 0;
    int apb_write = c->psel && c->penable && c->pwrite && c->presetn;

    if (check == CHECK_READ)
        read_data = trg_model_read(w->model, c->paddr);
    fprintf(w->stimulus, "%d %d %d %d %d %03x %08x %x %d %d ", c->rst_n, c->presetn, c->psel,
            c->penable, c->pwrite, c->paddr, c->pwdata, c->pstrb, c->in_valid, c->in_sof);
    print_bits(w->stimulus, c->data, 2 * w->set->lanes * 16);
    fprintf(w->stimulus, " %d %08x\n", check, read_data);

    trg_model_edge(w->model, c->rst_n, c->presetn, c->in_valid, c->in_sof, c->data, apb_write,
                   c->paddr, c->pwdata, c->pstrb);
    if (c->rst_n && c->in_valid) {
        w->accepted[w->words_in] = w->cycle;
        w->words_in++;
    }
    drain_model(w);
    w->cycle++;
}

/* idle clocks carry changing data and superframe flags, which the block must ignore */
static void idle_inputs(struct writer *w, struct cycle *c)
{
    int bits = 2 * w->set->lanes * 16;
    int bit = trg_rng_below(w->rng, bits);

    w->junk[bit / 32] ^= 1u << (bit % 32);
    c->in_valid = 0;
    c->in_sof = trg_rng_below(w->rng, 2);
    memcpy(c->data, w->junk, sizeof(w->junk));
}

static void idle_clock(struct writer *w, struct cycle *c)
{
    idle_inputs(w, c);
    clock(w, c, CHECK_NONE);
}

static void apb_access(struct writer *w, struct cycle *c, int write, int addr, uint32_t data,
                       int strb)
{
    c->psel = 1;
    c->penable = 0;
    c->pwrite = write;
    c->paddr = addr;
    c->pwdata = write ? data : 0;
    c->pstrb = write ? strb : 0;
    idle_clock(w, c);
    c->penable = 1;
    idle_inputs(w, c);
    clock(w, c, write ? CHECK_WRITE : CHECK_READ);
    if (write && (addr == REG_MODE || addr == REG_LFSR_TAPS))
        w->tables_ready = w->cycle + TABLE_CLOCKS;
    c->psel = 0;
    c->penable = 0;
    c->pwrite = 0;
}

static int spacing_code(int spacing)
{
    return spacing == 32 ? 0 : spacing == 64 ? 1 : 2;
}

static int window_code(int window)
{
    return window == 16 ? 0 : window == 32 ? 1 : 2;
}

static void configure(struct writer *w, struct cycle *c)
{
    const struct settings *s = w->set;
    uint32_t mode = (uint32_t)(s->format & 3) | (uint32_t)(s->est & 3) << 2 |
                    (uint32_t)spacing_code(s->spacing) << 4 | (uint32_t)s->pol_avg << 6 |
                    (uint32_t)(s->offset & 127) << 8;
    uint32_t bps = (uint32_t)(s->phases == 16) | (uint32_t)s->sliding << 1 |
                   (uint32_t)window_code(s->window) << 2 | (uint32_t)s->joint << 4;

    apb_access(w, c, 1, REG_BPS, bps, 15);
    apb_access(w, c, 1, REG_LOOP, 1 | 5 << 4 | 10 << 8, 15);
    apb_access(w, c, 1, REG_LOOP_INIT, 0, 15);
    apb_access(w, c, 1, REG_SLIP, (uint32_t)s->floor, 15);
    apb_access(w, c, 1, REG_LOCK, s->lock, 15);
    apb_access(w, c, 1, REG_MODE, mode, 15);
    apb_access(w, c, 1, REG_LFSR_TAPS, 0x48000000u, 15);
    apb_access(w, c, 1, REG_SEED_X, 0x00000001u, 15);
    apb_access(w, c, 1, REG_SEED_Y, 0x0000ace1u, 15);
    apb_access(w, c, 1, REG_CTRL, 1, 1);
    trg_channel_set_frame(w->channel, 1, s->format, s->spacing, s->offset, 0x48000000u,
                          0x00000001u, 0x0000ace1u, s->sf_words);
}

/* STATUS every 16 clocks, alongside the traffic */
static enum check poll_status(struct writer *w, struct cycle *c)
{
    if (c->psel && !c->penable) {
        c->penable = 1;
        return CHECK_READ;
    }
    c->psel = 0;
    c->penable = 0;
    if (w->cycle % 16 == 0) {
        c->psel = 1;
        c->pwrite = 0;
        c->paddr = REG_STATUS;
        c->pwdata = 0;
        c->pstrb = 0;
    }
    return CHECK_NONE;
}

static void stream(struct writer *w, struct cycle *c)
{
    uint32_t pilot[TRG_PILOT_WORDS];
    long sent = 0;

    while (sent < w->set->words) {
        enum check check = poll_status(w, c);
        int gap = trg_rng_below(w->rng, 100) < w->set->gaps;
        int held = trg_channel_peek_sof(w->channel) && w->cycle < w->tables_ready;

        if (gap || held) {
            idle_inputs(w, c);
        } else {
            c->in_valid = 1;
            trg_channel_next(w->channel, c->data, &c->in_sof, pilot);
            sent++;
        }
        clock(w, c, check);
    }
    if (c->psel) {
        idle_inputs(w, c);
        c->penable = 1;
        clock(w, c, CHECK_READ);
    }
    c->psel = 0;
    c->penable = 0;
}

static void finish_reads(struct writer *w, struct cycle *c)
{
    static const int list[] = {REG_STATUS, REG_FREQ, REG_SLIPS_X, REG_SLIPS_X + 4,
                               REG_SLIPS_X + 8, REG_SLIPS_X + 12, REG_SLIPS_X + 16,
                               REG_SLIPS_X + 20, REG_PILOT_POWER, REG_ERROR_POWER};

    apb_access(w, c, 1, REG_CTRL, 2, 1);
    for (size_t k = 0; k < sizeof(list) / sizeof(list[0]); k++)
        apb_access(w, c, 0, list[k], 0, 0);
}

static int parse(struct settings *s, const char *text)
{
    static const struct {
        const char *key;
        size_t offset;
    } ints[] = {
        {"WORDS", offsetof(struct settings, words)},
        {"FORMAT", offsetof(struct settings, format)},
        {"EST", offsetof(struct settings, est)},
        {"PHASES", offsetof(struct settings, phases)},
        {"SLIDING", offsetof(struct settings, sliding)},
        {"WINDOW", offsetof(struct settings, window)},
        {"JOINT", offsetof(struct settings, joint)},
        {"SPACING", offsetof(struct settings, spacing)},
        {"OFFSET", offsetof(struct settings, offset)},
        {"POL_AVG", offsetof(struct settings, pol_avg)},
        {"SF_WORDS", offsetof(struct settings, sf_words)},
        {"GAPS", offsetof(struct settings, gaps)},
        {"FLOOR", offsetof(struct settings, floor)},
        {"STEP_QUARTERS", offsetof(struct settings, step_quarters)},
    };
    const char *equals = strchr(text, '=');

    if (*text == '+')
        text++;
    if (!equals)
        return 0;
    for (size_t k = 0; k < sizeof(ints) / sizeof(ints[0]); k++)
        if (strlen(ints[k].key) == (size_t)(equals - text) && !strncmp(text, ints[k].key, (size_t)(equals - text))) {
            *(int *)((char *)s + ints[k].offset) = (int)strtol(equals + 1, 0, 0);
            return 1;
        }
    if (!strncmp(text, "LOCK=", 5)) {
        s->lock = (uint32_t)strtoul(equals + 1, 0, 0);
        return 1;
    }
    if (!strncmp(text, "STEP=", 5)) {
        s->step_symbol = strtol(equals + 1, 0, 0);
        return 1;
    }
    return 0;
}

int main(int argc, char **argv)
{
    struct settings s = {
        .words = 64, .format = 1, .est = 1, .phases = 16, .sliding = 1, .window = 32,
        .joint = 1, .spacing = 32, .offset = 0, .pol_avg = 1, .sf_words = 16, .gaps = 0,
        .lock = 0x00040426, .floor = 32, .step_symbol = -1, .step_quarters = 1,
    };
    static const double snr[3] = {12.0, 18.0, 24.0};
    struct writer w;
    struct cycle c;
    char path[4096];
    void *setup;

    if (argc < 4) {
        fprintf(stderr, "usage: %s folder lanes seed [KEY=value ...]\n", argv[0]);
        return 2;
    }
    s.lanes = atoi(argv[2]);
    s.seed = atoi(argv[3]);
    for (int k = 4; k < argc; k++)
        if (!parse(&s, argv[k])) {
            fprintf(stderr, "trg_gate_vectors: unknown setting %s\n", argv[k]);
            return 2;
        }

    memset(&w, 0, sizeof(w));
    memset(&c, 0, sizeof(c));
    w.set = &s;
    w.latency = latency_of(s.lanes);
    w.model = trg_model_new(s.lanes);
    w.channel = trg_channel_new(s.lanes, s.seed);
    w.rng = trg_rng_new(s.seed);
    setup = trg_rng_new(s.seed + 1000);
    w.accepted = calloc((size_t)s.words + 1, sizeof(long));
    if (!w.model || !w.channel || !w.accepted)
        return 1;
    for (int k = 0; k < TRG_DATA_WORDS; k++)
        w.junk[k] = trg_rng_u32(w.rng);

    /* impairments of the mode tests */
    trg_channel_set_noise(w.channel, snr[s.format > 2 ? 2 : s.format]);
    trg_channel_set_phase(w.channel, 1e6, 20e6, 0.1 + 0.7 * trg_rng_below(setup, 9));
    if (s.step_symbol >= 0)
        trg_channel_set_step(w.channel, s.step_symbol, s.step_quarters * 3.14159265358979 / 2);

    snprintf(path, sizeof(path), "%s/stimulus.txt", argv[1]);
    w.stimulus = fopen(path, "w");
    snprintf(path, sizeof(path), "%s/expected.txt", argv[1]);
    w.expected = fopen(path, "w");
    if (!w.stimulus || !w.expected) {
        fprintf(stderr, "trg_gate_vectors: cannot write to %s\n", argv[1]);
        return 1;
    }

    /* the header lines are filled in at the end, when the counts are known */
    fprintf(w.stimulus, "%4d %8d\n", 0, 0);
    fprintf(w.expected, "%4d %8d\n", 0, 0);

    c.rst_n = 0;
    c.presetn = 0;
    for (int k = 0; k < 4; k++)
        idle_clock(&w, &c);
    c.rst_n = 1;
    c.presetn = 1;
    w.tables_ready = w.cycle + TABLE_CLOCKS;

    configure(&w, &c);
    stream(&w, &c);
    for (int k = 0; k < w.latency + 8; k++)
        idle_clock(&w, &c);
    finish_reads(&w, &c);
    idle_clock(&w, &c);

    if (w.words_out != w.words_in) {
        fprintf(stderr, "trg_gate_vectors: %ld words sent, the model gave %ld\n", w.words_in,
                w.words_out);
        return 1;
    }
    rewind(w.stimulus);
    fprintf(w.stimulus, "%4d %8ld\n", s.lanes, w.cycle);
    rewind(w.expected);
    fprintf(w.expected, "%4d %8ld\n", s.lanes, w.words_out);
    fclose(w.stimulus);
    fclose(w.expected);
    printf("%ld clocks, %ld words, %ld with pilot marks, %ld superframe starts, %ld locked, "
           "%ld with a slip flag\n",
           w.cycle, w.words_out, w.pilot_words, w.sof_words, w.lock_words, w.slip_words);
    return 0;
}
