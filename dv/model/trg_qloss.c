#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#include "trg_channel.h"
#include "trg_model.h"
#include "trg_model_core.h"

#define LANES 256
#define SETTLE_WORDS 8
#define MAX_POINTS 12
#define TARGET_BER 1e-2
#define TAPS 0x48000000u
#define SEED_X 0x00000001u
#define SEED_Y 0x0000ACE1u

static const char *format_names[3] = {"qpsk", "16qam", "64qam"};
static const char *mode_names[3] = {"pilot", "pb", "blind"};

struct run {
    int format;
    int est_mode;
    int phases;
    int sliding;
    int window;
    int joint;
    double linewidth;
    double dispersion;
    long words;
    int seed;
    double first_snr;
    double step;
};

/* the two channels of a run share the seed, so both models see the same
 * noise */
struct path {
    int exact;
    void *model;
    void *channel;
    long sent;
    long received;
    uint32_t out[TRG_DATA_WORDS];
    double sym[4 * LANES];
};

static int lookup(const char *text, const char *const *names, int count)
{
    for (int k = 0; k < count; k++)
        if (!strcmp(text, names[k]))
            return k;
    fprintf(stderr, "trg_qloss: unknown value %s\n", text);
    exit(2);
}

static void edge(struct path *path, int rst_n, int valid, int sof, const uint32_t *data,
                 int write, int addr, uint32_t wdata)
{
    if (path->exact)
        trg_dmodel_edge(path->model, rst_n, rst_n, valid, sof, data, write, addr, wdata, 0xF);
    else
        trg_model_edge(path->model, rst_n, rst_n, valid, sof, data, write, addr, wdata, 0xF);
}

/* the double output is floored onto the integer grid, which keeps every
 * decision of the demapper because its thresholds are integers */
static void pack(const double *sym, uint32_t *data)
{
    memset(data, 0, sizeof(uint32_t) * TRG_DATA_WORDS);
    for (int k = 0; k < 2 * LANES; k++) {
        int component[2];
        for (int c = 0; c < 2; c++) {
            double v = floor(sym[2 * k + c]);
            component[c] = v > 127 ? 127 : v < -128 ? -128 : (int)v;
        }
        uint32_t field = (uint32_t)(uint8_t)component[0] | (uint32_t)(uint8_t)component[1] << 8;
        data[k * 16 / 32] |= field << (k * 16 % 32);
    }
}

static void drain(struct path *path)
{
    uint32_t pilot[TRG_PILOT_WORDS];
    int sof, lock, slip;

    for (;;) {
        if (path->exact) {
            if (!trg_dmodel_pop(path->model, path->sym, pilot, &sof))
                break;
            pack(path->sym, path->out);
        } else if (!trg_model_pop(path->model, path->out, pilot, &sof, &lock, &slip)) {
            break;
        }
        if (trg_channel_receive(path->channel, (int)path->received, path->out) < 0) {
            fprintf(stderr, "trg_qloss: output word %ld no longer held\n", path->received);
            exit(1);
        }
        path->received++;
    }
}

static void start(struct path *path, const struct run *run, int exact)
{
    uint32_t mode = (uint32_t)run->format | (uint32_t)run->est_mode << 2 | 1u << 6;
    uint32_t bps = (run->phases == 16) | run->sliding << 1 |
                   (run->window == 16 ? 0 : run->window == 32 ? 1 : 2) << 2 | run->joint << 4;
    uint32_t idle[TRG_DATA_WORDS] = {0};

    memset(path, 0, sizeof(*path));
    path->exact = exact;
    path->model = exact ? trg_dmodel_new(LANES) : trg_model_new(LANES);
    path->channel = trg_channel_new(LANES, run->seed);
    trg_channel_set_frame(path->channel, 1, run->format, 32, 0, TAPS, SEED_X, SEED_Y, 64);
    trg_channel_set_phase(path->channel, run->linewidth, 0.0, 0.0);
    trg_channel_set_dispersion(path->channel, run->dispersion);

    for (int k = 0; k < 4; k++)
        edge(path, 0, 0, 0, idle, 0, 0, 0);
    edge(path, 1, 0, 0, idle, 1, 0x010, mode);
    edge(path, 1, 0, 0, idle, 1, 0x014, bps);
    edge(path, 1, 0, 0, idle, 1, 0x004, 1);

    /* the commit waits for the pilot tables */
    for (int k = 0; k < 32; k++)
        edge(path, 1, 0, 0, idle, 0, 0, 0);
}

static void run_words(struct path *path, long words)
{
    uint32_t data[TRG_DATA_WORDS], pilot[TRG_PILOT_WORDS];
    int sof;

    for (long w = 0; w < words; w++) {
        int index = trg_channel_next(path->channel, data, &sof, pilot);
        if (index != path->sent) {
            fprintf(stderr, "trg_qloss: channel word %d out of order\n", index);
            exit(1);
        }
        edge(path, 1, 1, sof, data, 0, 0, 0);
        path->sent++;
        drain(path);
    }
}

static void flush(struct path *path)
{
    uint32_t idle[TRG_DATA_WORDS] = {0};

    for (int k = 0; k < 256 && path->received < path->sent; k++) {
        edge(path, 1, 0, 0, idle, 0, 0, 0);
        drain(path);
    }
    if (path->received < path->sent) {
        fprintf(stderr, "trg_qloss: %ld words still held after the stream\n",
                path->sent - path->received);
        exit(1);
    }
}

static double ber(void *channel, int point)
{
    double bits = trg_channel_bits(channel, point);
    return bits > 0 ? trg_channel_errors(channel, point) / bits : 1.0;
}

static void usage(void)
{
    fprintf(stderr,
            "usage: trg_qloss [-f qpsk|16qam|64qam] [-m pb|blind] [-p phases] [-a block|sliding]\n"
            "                 [-w window] [-j 0|1] [-l linewidth_hz] [-d ps_per_nm] [-n words]\n"
            "                 [-s seed] [-r first_snr_db] [-t step_db]\n");
    exit(2);
}

int main(int argc, char **argv)
{
    struct run run = {1, 1, 16, 1, 32, 1, 100e3, 0.0, 4000, 1, 0.0, 0.25};
    int option;

    while ((option = getopt(argc, argv, "f:m:p:a:w:j:l:d:n:s:r:t:")) != -1) {
        switch (option) {
        case 'f': run.format = lookup(optarg, format_names, 3); break;
        case 'm': run.est_mode = lookup(optarg, mode_names, 3); break;
        case 'p': run.phases = atoi(optarg); break;
        case 'a': run.sliding = !strcmp(optarg, "sliding"); break;
        case 'w': run.window = atoi(optarg); break;
        case 'j': run.joint = atoi(optarg); break;
        case 'l': run.linewidth = atof(optarg); break;
        case 'd': run.dispersion = atof(optarg); break;
        case 'n': run.words = atol(optarg); break;
        case 's': run.seed = atoi(optarg); break;
        case 'r': run.first_snr = atof(optarg); break;
        case 't': run.step = atof(optarg); break;
        default: usage();
        }
    }
    if (optind != argc || run.words < 1 || run.step <= 0)
        usage();

    double theory = trg_snr_for_ber(run.format, TARGET_BER);
    if (run.first_snr == 0.0)
        run.first_snr = floor(theory / run.step) * run.step - run.step;

    /* points climb until both models are below the target BER */
    struct path paths[2];
    double snr[MAX_POINTS];
    int points = 0;
    start(&paths[0], &run, 0);
    start(&paths[1], &run, 1);
    for (;;) {
        if (points == MAX_POINTS) {
            fprintf(stderr, "trg_qloss: BER %.0e not reached by %.2f dB\n", TARGET_BER,
                    snr[points - 1]);
            return 1;
        }
        snr[points] = run.first_snr + points * run.step;
        for (int k = 0; k < 2; k++) {
            trg_channel_set_noise(paths[k].channel, snr[points]);
            trg_channel_set_point(paths[k].channel, points, SETTLE_WORDS);
            run_words(&paths[k], run.words + SETTLE_WORDS);
        }
        points++;

        /* the last words of a point leave the models during the next one, so
         * the decision looks at the point before */
        if (points >= 2 && ber(paths[0].channel, points - 2) < TARGET_BER &&
            ber(paths[1].channel, points - 2) < TARGET_BER)
            break;
    }
    for (int k = 0; k < 2; k++)
        flush(&paths[k]);
    for (int k = 0; k < points; k++)
        printf("snr %.2f fixed %.4e double %.4e theory %.4e bits %.0f slips %.0f %.0f\n", snr[k],
               ber(paths[0].channel, k), ber(paths[1].channel, k), trg_ber_theory(run.format, snr[k]),
               trg_channel_bits(paths[0].channel, k), trg_channel_slips(paths[0].channel, k),
               trg_channel_slips(paths[1].channel, k));
    if (ber(paths[0].channel, 0) < TARGET_BER || ber(paths[1].channel, 0) < TARGET_BER) {
        fprintf(stderr, "trg_qloss: first point %.2f dB is already below BER %.0e\n", snr[0],
                TARGET_BER);
        return 1;
    }

    double fixed = trg_channel_required_snr(paths[0].channel, points, TARGET_BER);
    double exact = trg_channel_required_snr(paths[1].channel, points, TARGET_BER);
    if (fixed < 0 || exact < 0) {
        fprintf(stderr, "trg_qloss: the points do not bracket BER %.0e\n", TARGET_BER);
        return 1;
    }
    printf("result %s %s G=%d RW=%d KW=%d EMAX=%d lw=%g cd=%g fixed %.3f double %.3f "
           "theory %.3f loss %.3f cost %.3f\n",
           format_names[run.format], mode_names[run.est_mode], TRG_BPS_GRID, TRG_BPS_RED_W,
           TRG_BPS_COEF_SHIFT, TRG_BPS_ERR_MAX, run.linewidth, run.dispersion, fixed, exact,
           theory, fixed - exact, exact - theory);

    for (int k = 0; k < 2; k++) {
        if (k)
            trg_dmodel_free(paths[k].model);
        else
            trg_model_free(paths[k].model);
        trg_channel_free(paths[k].channel);
    }
    return 0;
}
