#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#include "trg_channel.h"
#include "trg_model.h"
#include "trg_model_core.h"

#define MAX_POINTS 12
#define TARGET_BER 1e-2
#define TAPS 0x48000000u
#define SEED_X 0x00000001u
#define SEED_Y 0x0000ACE1u
#define PILOT_POWER (2.0 * TRG_PILOT_LEVEL * TRG_PILOT_LEVEL)
#define MAX_SPACING 128
#define PHASE_STEPS 241

static const char *format_names[3] = {"qpsk", "16qam", "64qam"};
static const char *mode_names[3] = {"pilot", "pb", "blind"};

static const int levels_qpsk[2] = {-36, 36};
static const int levels_16qam[4] = {-48, -16, 16, 48};
static const int levels_64qam[8] = {-56, -40, -24, -8, 8, 24, 40, 56};

struct run {
    int format;
    int est_mode;
    int phases;
    int sliding;
    int window;
    int joint;
    int pol_avg;
    int spacing;
    int lanes;
    int sf_words;
    int settle;
    uint32_t loop;
    double phase;
    double linewidth;
    double dispersion;
    long words;
    int seed;
    double first_snr;
    double step;
};

/* derotation phase error of the payload, per point and per distance t from
 * the estimate on the left */
struct phase_stats {
    double count[MAX_POINTS][MAX_SPACING];
    double sum[MAX_POINTS][MAX_SPACING];
    double square[MAX_POINTS][MAX_SPACING];
};

/* total derotation error of the payload after the search and the quadrant,
 * and the slips the model reported, per point */
struct search_stats {
    double symbols;
    double square;
    double wrong;
    double slips;
    double corrected;
    double coarse;
    double coarse_square;
};

/* the two channels of a run share the seed, so both models see the same
 * noise */
struct path {
    int exact;
    void *model;
    void *channel;
    long sent;
    long received;
    int points;
    long point_start[MAX_POINTS];
    const struct run *run;
    struct phase_stats *phase;
    struct search_stats search[MAX_POINTS];
    uint32_t out[TRG_DATA_WORDS];
    double sym[4 * TRG_MAX_LANES];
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
static void pack(const double *sym, int lanes, uint32_t *data)
{
    memset(data, 0, sizeof(uint32_t) * TRG_DATA_WORDS);
    for (int k = 0; k < 2 * lanes; k++) {
        int component[2];
        for (int c = 0; c < 2; c++) {
            double v = floor(sym[2 * k + c]);
            component[c] = v > 127 ? 127 : v < -128 ? -128 : (int)v;
        }
        uint32_t field = (uint32_t)(uint8_t)component[0] | (uint32_t)(uint8_t)component[1] << 8;
        data[k * 16 / 32] |= field << (k * 16 % 32);
    }
}

static int point_of(const struct path *path, long index)
{
    for (int k = path->points - 1; k >= 0; k--)
        if (index >= path->point_start[k])
            return index >= path->point_start[k] + path->run->settle ? k : -1;
    return -1;
}

/* measuring point of a framed output word, -1 where it counts for none */
static int word_point(const struct path *path, long index)
{
    const struct trg_word *word = trg_word_at(path->model, index);

    if (!word->framed || word->index != index)
        return -1;
    return point_of(path, index);
}

/* angle from the input symbol to the coarse symbol, none where either is zero */
static int coarse_angle(const struct trg_sym *sym, int p, double *angle)
{
    double cross = sym->rq[p] * sym->ci[p] - sym->ri[p] * sym->cq[p];
    double dot = sym->ri[p] * sym->ci[p] + sym->rq[p] * sym->cq[p];

    if (cross == 0 && dot == 0)
        return 0;
    *angle = atan2(cross, dot);
    return 1;
}

/* The phase applied by the coarse derotation is read back as the angle
 * between the input and the coarse symbol, and compared with the carrier
 * phase of the channel. In pilot-only mode it is the whole correction. */
static void add_phase_errors(struct path *path, long index, int point)
{
    const struct trg_core *core = path->model;
    const struct trg_word *word = trg_word_at(core, index);
    const struct run *run = path->run;

    for (int i = 0; i < run->lanes; i++) {
        const struct trg_sym *sym = trg_sym_at(core, index * run->lanes + i);
        if (sym->pilot)
            continue;
        long t = (word->position + i + run->spacing / 2) % run->spacing;
        for (int p = 0; p < 2; p++) {
            double coarse;
            if (!coarse_angle(sym, p, &coarse))
                continue;
            double error = remainder(coarse - run->phase, 2.0 * TRG_PI);
            path->phase->count[point][t] += 1;
            path->phase->sum[point][t] += error;
            path->phase->square[point][t] += error * error;
        }
    }
}

/* With the search on and phase noise off, the whole derotation is the coarse
 * phase, the test angle and the quadrant. A symbol more than pi/4 off the carrier lies in the
 * wrong quadrant, so it is counted apart and left out of the square. */
static void add_search_errors(struct path *path, long index, int point)
{
    const struct trg_core *core = path->model;
    const struct trg_word *word = trg_word_at(core, index);
    const struct run *run = path->run;
    struct search_stats *stats = &path->search[point];
    stats->slips += word->slip_events[0] + word->slip_events[1];
    stats->corrected += word->corrected[0] + word->corrected[1];
    for (int i = 0; i < run->lanes; i++) {
        const struct trg_sym *sym = trg_sym_at(core, index * run->lanes + i);
        if (sym->pilot)
            continue;
        for (int p = 0; p < 2; p++) {
            double coarse;
            if (!coarse_angle(sym, p, &coarse))
                continue;
            coarse = remainder(coarse, 2.0 * TRG_PI);
            double angle = coarse + (sym->fine[p] - 16) * TRG_PI / 64 +
                           (sym->quad[p] & 3) * TRG_PI / 2;
            double error = remainder(angle - run->phase, 2.0 * TRG_PI);
            stats->symbols += 1;
            stats->coarse += coarse;
            stats->coarse_square += coarse * coarse;
            if (fabs(error) > TRG_PI / 4)
                stats->wrong += 1;
            else
                stats->square += error * error;
        }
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
            pack(path->sym, path->run->lanes, path->out);
        } else if (!trg_model_pop(path->model, path->out, pilot, &sof, &lock, &slip)) {
            break;
        }
        if (trg_channel_receive(path->channel, (int)path->received, path->out) < 0) {
            fprintf(stderr, "trg_qloss: output word %ld no longer held\n", path->received);
            exit(1);
        }
        int point = word_point(path, path->received);
        if (point >= 0 && path->phase)
            add_phase_errors(path, path->received, point);
        else if (point >= 0 && path->run->linewidth == 0)
            add_search_errors(path, path->received, point);
        path->received++;
    }
}

static void start(struct path *path, const struct run *run, int exact)
{
    uint32_t spacing_code = run->spacing == 32 ? 0 : run->spacing == 64 ? 1 : 2;
    uint32_t mode = (uint32_t)run->format | (uint32_t)run->est_mode << 2 | spacing_code << 4 |
                    (uint32_t)run->pol_avg << 6;
    uint32_t bps = (run->phases == 16) | run->sliding << 1 |
                   (run->window == 16 ? 0 : run->window == 32 ? 1 : 2) << 2 | run->joint << 4;
    uint32_t idle[TRG_DATA_WORDS] = {0};

    memset(path, 0, sizeof(*path));
    path->exact = exact;
    path->run = run;
    if (run->est_mode == 0) {
        path->phase = calloc(1, sizeof(struct phase_stats));
        if (!path->phase) {
            fprintf(stderr, "trg_qloss: out of memory\n");
            exit(1);
        }
    }
    path->model = exact ? trg_dmodel_new(run->lanes) : trg_model_new(run->lanes);
    path->channel = trg_channel_new(run->lanes, run->seed);
    trg_channel_set_frame(path->channel, 1, run->format, run->spacing, 0, TAPS, SEED_X, SEED_Y,
                          run->sf_words);
    trg_channel_set_phase(path->channel, run->linewidth, 0.0, run->phase);
    trg_channel_set_dispersion(path->channel, run->dispersion);

    /* pready rises an edge after presetn, so the first write waits one edge */
    for (int k = 0; k < 4; k++)
        edge(path, 0, 0, 0, idle, 0, 0, 0);
    edge(path, 1, 0, 0, idle, 0, 0, 0);
    edge(path, 1, 0, 0, idle, 1, 0x010, mode);
    edge(path, 1, 0, 0, idle, 1, 0x014, bps);
    edge(path, 1, 0, 0, idle, 1, 0x024, run->loop);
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

static const int *format_levels(int format, int *count)
{
    *count = format == 0 ? 2 : format == 1 ? 4 : 8;
    return format == 0 ? levels_qpsk : format == 1 ? levels_16qam : levels_64qam;
}

static double payload_power(int format)
{
    int count;
    const int *levels = format_levels(format, &count);
    double sum = 0;
    for (int k = 0; k < count; k++)
        sum += levels[k] * levels[k];
    return 2.0 * sum / count;
}

/* The 8-bit input rounding adds 1/12 per component to the channel noise, of
 * pilots and payload alike. */
static double noise_power(int format, double snr)
{
    return payload_power(format) / pow(10.0, snr / 10.0) + 1.0 / 6.0;
}

static double gauss_tail(double x)
{
    return 0.5 * erfc(x / M_SQRT2);
}

static double axis_errors(const int *levels, int count, int sent, double value, double sigma)
{
    double errors = 0;
    for (int j = 0; j < count; j++) {
        if (j == sent)
            continue;
        double low = j == 0 ? -INFINITY : 0.5 * (levels[j - 1] + levels[j]);
        double high = j == count - 1 ? INFINITY : 0.5 * (levels[j] + levels[j + 1]);
        double chance = gauss_tail((low - value) / sigma) - gauss_tail((high - value) / sigma);
        errors += chance * __builtin_popcount((unsigned)((j ^ j >> 1) ^ (sent ^ sent >> 1)));
    }
    return errors;
}

/* BER of the constellation turned by phi, Gray mapped per axis */
static double turned_ber(int format, double sigma, double phi)
{
    int count;
    const int *levels = format_levels(format, &count);
    double c = cos(phi), s = sin(phi), errors = 0;

    for (int i = 0; i < count; i++)
        for (int q = 0; q < count; q++) {
            errors += axis_errors(levels, count, i, levels[i] * c - levels[q] * s, sigma);
            errors += axis_errors(levels, count, q, levels[i] * s + levels[q] * c, sigma);
        }
    return errors / (count * count * 2 * (format + 1));
}

/* Phase error variance in rad^2, to first order in the noise. A pilot
 * position contributes one product per polarization that the estimate
 * averages, and the pair estimates on either side of a symbol share the
 * middle pilot, so its phase at distance t from the left estimate is
 * (1 - x)/2 phi(k - 1) + 1/2 phi(k) + x/2 phi(k + 1) with x = t / S. */
static double position_variance(const struct run *run, double snr)
{
    return noise_power(run->format, snr) / (2.0 * PILOT_POWER) / (run->pol_avg ? 2 : 1);
}

static double interpolated_variance(const struct run *run, double snr, int t)
{
    double x = (double)t / run->spacing;
    return position_variance(run, snr) * ((1 - x) * (1 - x) + 1 + x * x) / 4.0;
}

/* mean BER over the payload positions of a spacing, the pilot sitting at
 * t = S/2, with a Gaussian phase error of the interpolated variance times
 * scale */
static double predicted_ber(const struct run *run, double snr, double scale)
{
    double sigma = sqrt(noise_power(run->format, snr) / 2.0);
    double widest = sqrt(scale * interpolated_variance(run, snr, 0));
    double phi[PHASE_STEPS], ber[PHASE_STEPS], total = 0;

    for (int k = 0; k < PHASE_STEPS; k++) {
        phi[k] = widest * 8.0 * (2.0 * k / (PHASE_STEPS - 1) - 1.0);
        ber[k] = turned_ber(run->format, sigma, phi[k]);
    }
    for (int t = 0; t < run->spacing; t++) {
        if (t == run->spacing / 2)
            continue;
        double variance = scale * interpolated_variance(run, snr, t), weights = 0, sum = 0;
        for (int k = 0; k < PHASE_STEPS; k++) {
            double weight = exp(-phi[k] * phi[k] / (2.0 * variance));
            weights += weight;
            sum += weight * ber[k];
        }
        total += sum / weights;
    }
    return total / (run->spacing - 1);
}

static double predicted_snr(const struct run *run, double theory, double scale)
{
    double low = theory, high = theory + 6.0;
    for (int k = 0; k < 40; k++) {
        double middle = 0.5 * (low + high);
        if (predicted_ber(run, middle, scale) > TARGET_BER)
            low = middle;
        else
            high = middle;
    }
    return 0.5 * (low + high);
}

static double measured_variance(const struct phase_stats *phase, int point, int spacing, int t)
{
    double count = 0, square = 0;
    for (int k = 0; k < spacing; k++) {
        if (k == spacing / 2 || (t >= 0 && k != t))
            continue;
        count += phase->count[point][k];
        square += phase->square[point][k];
    }
    return count > 0 ? square / count : -1;
}

static double mean_error(const struct phase_stats *phase, int point, int spacing)
{
    double count = 0, sum = 0;
    for (int k = 0; k < spacing; k++) {
        if (k == spacing / 2)
            continue;
        count += phase->count[point][k];
        sum += phase->sum[point][k];
    }
    return sum / count;
}

static double mean_variance(const struct run *run, double snr)
{
    double sum = 0;
    for (int t = 0; t < run->spacing; t++)
        if (t != run->spacing / 2)
            sum += interpolated_variance(run, snr, t);
    return sum / (run->spacing - 1);
}

/* Measured variances are referred to the SNR of BER 1e-2 by the noise power
 * and averaged over the points. */
static void report_pilot(struct path *paths, const struct run *run, const double *snr, int points,
                         double theory, double fixed, double exact)
{
    double estimate[2] = {0, 0}, interpolated[2] = {0, 0};

    for (int k = 0; k < points; k++) {
        double at_estimate[2], over_payload[2];
        for (int m = 0; m < 2; m++) {
            at_estimate[m] = measured_variance(paths[m].phase, k, run->spacing, 0);
            over_payload[m] = measured_variance(paths[m].phase, k, run->spacing, -1);
            if (at_estimate[m] < 0 || over_payload[m] < 0) {
                fprintf(stderr, "trg_qloss: no phase error measured at %.2f dB\n", snr[k]);
                exit(1);
            }
            double scale = noise_power(run->format, theory) / noise_power(run->format, snr[k]);
            estimate[m] += at_estimate[m] * scale / points;
            interpolated[m] += over_payload[m] * scale / points;
        }
        printf("phase snr %.2f estimate fixed %.3e double %.3e predicted %.3e "
               "interpolated fixed %.3e double %.3e predicted %.3e mean fixed %.1e double %.1e\n",
               snr[k], at_estimate[0], at_estimate[1], interpolated_variance(run, snr[k], 0),
               over_payload[0], over_payload[1], mean_variance(run, snr[k]),
               mean_error(paths[0].phase, k, run->spacing), mean_error(paths[1].phase, k, run->spacing));
    }
    /* the second prediction takes the variance the double model measured */
    double predicted = mean_variance(run, theory);
    printf("pilot %s avg %d S %d penalty double %.3f fixed %.3f difference %.3f predicted %.3f "
           "from_measured %.3f estimate variance predicted %.3e double %.3e fixed %.3e "
           "interpolated variance predicted %.3e double %.3e fixed %.3e\n",
           format_names[run->format], run->pol_avg, run->spacing, exact - theory, fixed - theory,
           fixed - exact, predicted_snr(run, theory, 1.0) - theory,
           predicted_snr(run, theory, interpolated[1] / predicted) - theory,
           interpolated_variance(run, theory, 0), estimate[1], estimate[0], predicted,
           interpolated[1], interpolated[0]);
}

/* The residual carrier is the channel phase less the mean coarse phase, and
 * its offset is the distance to the nearest test angle. */
static void report_search(const struct path *paths, const struct run *run, int points,
                          double theory, double fixed, double exact)
{
    int step = run->est_mode == 2 ? (run->phases == 8 ? 4 : 2) : (run->phases == 8 ? 2 : 1);
    double grid = step * TRG_PI / 64;
    double coarse[2], offset[2], variance[2], wrong[2], slips[2], corrected[2], detector[2],
        turned[2];

    for (int m = 0; m < 2; m++) {
        struct search_stats total = {0};
        detector[m] = turned[m] = 0;
        for (int k = 0; k < points; k++) {
            const struct search_stats *stats = &paths[m].search[k];
            total.symbols += stats->symbols;
            total.square += stats->square;
            total.wrong += stats->wrong;
            total.slips += stats->slips;
            total.corrected += stats->corrected;
            total.coarse += stats->coarse;
            detector[m] += trg_channel_slips(paths[m].channel, k);
            turned[m] += trg_channel_turned(paths[m].channel, k);
        }
        coarse[m] = total.coarse / total.symbols;
        offset[m] = remainder(run->phase - coarse[m], grid);
        variance[m] = total.square / (total.symbols - total.wrong);
        wrong[m] = total.wrong;
        slips[m] = total.slips;
        corrected[m] = total.corrected;
    }
    printf("offset %s %s lanes %d loop 0x%03x seed %d carrier %.4f grid %.4f "
           "coarse %.4f %.4f offset %.4f %.4f variance %.2e %.2e wrong %.0f %.0f "
           "slips %.0f %.0f corrected %.0f %.0f detector %.0f %.0f turned %.0f %.0f "
           "penalty %.3f %.3f\n",
           format_names[run->format], mode_names[run->est_mode], run->lanes, run->loop, run->seed,
           run->phase, grid, coarse[0], coarse[1], offset[0], offset[1], variance[0], variance[1],
           wrong[0], wrong[1], slips[0], slips[1], corrected[0], corrected[1], detector[0],
           detector[1], turned[0], turned[1], fixed - theory, exact - theory);
}

static double ber(void *channel, int point)
{
    double bits = trg_channel_bits(channel, point);
    return bits > 0 ? trg_channel_errors(channel, point) / bits : 1.0;
}

static void usage(void)
{
    fprintf(stderr,
            "usage: trg_qloss [-f qpsk|16qam|64qam] [-m pilot|pb|blind] [-p phases]\n"
            "                 [-a block|sliding] [-w window] [-j 0|1] [-v pol_avg] [-S spacing]\n"
            "                 [-o phase_rad] [-l linewidth_hz] [-d ps_per_nm] [-n words]\n"
            "                 [-s seed] [-r first_snr_db] [-t step_db] [-L lanes]\n"
            "                 [-F superframe_words] [-g loop_register]\n");
    exit(2);
}

int main(int argc, char **argv)
{
    struct run run = {
        .format = 1, .est_mode = 1, .phases = 16, .sliding = 1, .window = 32, .joint = 1,
        .pol_avg = 1, .spacing = 32, .phase = 0.0, .linewidth = 100e3, .dispersion = 0.0,
        .words = 4000, .seed = 1, .first_snr = 0.0, .step = 0.25, .lanes = 256, .sf_words = 64,
        .loop = 0xA51,
    };
    int option;

    while ((option = getopt(argc, argv, "f:m:p:a:w:j:v:S:o:l:d:n:s:r:t:L:F:g:")) != -1) {
        switch (option) {
        case 'f': run.format = lookup(optarg, format_names, 3); break;
        case 'm': run.est_mode = lookup(optarg, mode_names, 3); break;
        case 'p': run.phases = atoi(optarg); break;
        case 'a': run.sliding = !strcmp(optarg, "sliding"); break;
        case 'w': run.window = atoi(optarg); break;
        case 'j': run.joint = atoi(optarg); break;
        case 'v': run.pol_avg = atoi(optarg) != 0; break;
        case 'S': run.spacing = atoi(optarg); break;
        case 'o': run.phase = atof(optarg); break;
        case 'l': run.linewidth = atof(optarg); break;
        case 'd': run.dispersion = atof(optarg); break;
        case 'n': run.words = atol(optarg); break;
        case 's': run.seed = atoi(optarg); break;
        case 'r': run.first_snr = atof(optarg); break;
        case 't': run.step = atof(optarg); break;
        case 'L': run.lanes = atoi(optarg); break;
        case 'F': run.sf_words = atoi(optarg); break;
        case 'g': run.loop = (uint32_t)strtoul(optarg, 0, 0); break;
        default: usage();
        }
    }
    if (optind != argc || run.words < 1 || run.step <= 0 ||
        (run.spacing != 32 && run.spacing != 64 && run.spacing != 128) || run.lanes < 4 ||
        run.lanes > TRG_MAX_LANES || (run.lanes & (run.lanes - 1)) || run.sf_words < 1)
        usage();
    run.settle = 8 * TRG_MAX_LANES / run.lanes;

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
            paths[k].point_start[points] = paths[k].sent;
            paths[k].points = points + 1;
            trg_channel_set_noise(paths[k].channel, snr[points]);
            trg_channel_set_point(paths[k].channel, points, run.settle);
            run_words(&paths[k], run.words + run.settle);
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
    int search = run.est_mode != 0 && run.linewidth == 0;
    for (int k = 0; k < points && search; k++) {
        printf("search snr %.2f lanes %d", snr[k], run.lanes);
        for (int m = 0; m < 2; m++) {
            const struct search_stats *stats = &paths[m].search[k];
            if (stats->symbols == 0) {
                fprintf(stderr, "trg_qloss: no search error measured at %.2f dB\n", snr[k]);
                return 1;
            }
            double mean = stats->coarse / stats->symbols;
            printf(" %s symbols %.0f wrong %.0f variance %.3e slips %.0f corrected %.0f"
                   " coarse mean %.4f variance %.3e",
                   m ? "double" : "fixed", stats->symbols, stats->wrong,
                   stats->square / (stats->symbols - stats->wrong), stats->slips, stats->corrected,
                   mean, stats->coarse_square / stats->symbols - mean * mean);
        }
        printf("\n");
    }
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
    if (run.est_mode == 0)
        report_pilot(paths, &run, snr, points, theory, fixed, exact);
    else if (search)
        report_search(paths, &run, points, theory, fixed, exact);

    for (int k = 0; k < 2; k++) {
        free(paths[k].phase);
        if (k)
            trg_dmodel_free(paths[k].model);
        else
            trg_model_free(paths[k].model);
        trg_channel_free(paths[k].channel);
    }
    return 0;
}
