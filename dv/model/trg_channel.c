#include "trg_channel.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define RING_WORDS 8192
#define SLIP_WINDOW 64
#define BAUD 150e9
#define WAVELENGTH 1550e-9
#define LIGHT_SPEED 299792458.0
#define FFT_SIZE 16384
#define FFT_GUARD 2048
#define MAX_STEPS 64

typedef struct {
  double re;
  double im;
} cplx;

typedef struct {
  uint64_t s[4];
} rng_t;

/* overlap-save block filter, centred so that output k belongs to input k */
typedef struct {
  cplx *response;
  cplx *block;
  cplx *input;
  int fill;
  cplx *output;
  int out_head;
  int out_count;
} cd_filter;

typedef struct {
  int format;
  int framed;
  int spacing;
  int offset;
  uint32_t taps;
  uint32_t seed[2];
  int sf_words;
} frame_cfg;

typedef struct {
  int index;
  int format;
  int point;
  int counted;
  int8_t *tx;      /* I, Q per lane, X lanes first */
  uint8_t *pilot;  /* per lane */
  int received;
  uint8_t *errors; /* bit errors of each quarter turn per lane, X lanes first */
} word_rec;

typedef struct {
  double bits;
  double errors;
  double slips;
  double turned;
  double outlived;
  double longest;
  double bad_pilots;
  double snr_db;
  int used;
} point_stats;

typedef struct {
  int lanes;
  rng_t rng;
  uint32_t prbs[2];

  frame_cfg cfg;
  frame_cfg next_cfg;
  int started;
  int sf_count;
  long position;
  uint32_t lfsr[2];
  int in_frame;

  double snr_db;
  double linewidth;
  double freq;
  double phase;
  double carrier;
  long symbol_count;
  long step_at[MAX_STEPS];
  double step[MAX_STEPS];
  int steps;
  double gain;
  double skew;
  double cd;
  cd_filter *apply[2];
  cd_filter *comp[2];

  /* generated words waiting for the end of the impairment chain */
  int generated;
  int emitted;
  int drop;
  cplx *pending[2];
  int pending_count;
  int pending_size;

  word_rec ring[RING_WORDS];

  int point;
  int point_words;
  int skip;
  point_stats stats[TRG_CHANNEL_MAX_POINTS];

  /* cycle-slip detector per polarization */
  int window_fill[2];
  double window_errors[2][4];
  int best[2];

  /* rotation per pilot segment */
  int segment_fill[2];
  double segment_errors[2][4];
  int segment_turn[2];
  int segment_counted[2];
  int segment_run[2];
} channel_t;

static const int levels_qpsk[2] = {-36, 36};
static const int levels_16[4] = {-48, -16, 16, 48};
static const int levels_64[8] = {-56, -40, -24, -8, 8, 24, 40, 56};

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t rng_next(rng_t *r) {
  uint64_t result = rotl(r->s[1] * 5, 7) * 9;
  uint64_t t = r->s[1] << 17;
  r->s[2] ^= r->s[0];
  r->s[3] ^= r->s[1];
  r->s[1] ^= r->s[2];
  r->s[0] ^= r->s[3];
  r->s[2] ^= t;
  r->s[3] = rotl(r->s[3], 45);
  return result;
}

static void rng_seed(rng_t *r, uint64_t seed) {
  uint64_t z = seed;
  for (int i = 0; i < 4; i++) {
    z += 0x9E3779B97F4A7C15ull;
    uint64_t x = z;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    r->s[i] = x ^ (x >> 31);
  }
}

static double rng_uniform(rng_t *r) {
  return ((rng_next(r) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double rng_gauss(rng_t *r) {
  double u = rng_uniform(r);
  double v = rng_uniform(r);
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

/* prbs31, x^31 + x^28 + 1 */
static int prbs_bit(uint32_t *state) {
  uint32_t s = *state;
  int bit = ((s >> 30) ^ (s >> 27)) & 1;
  *state = ((s << 1) | bit) & 0x7fffffffu;
  return bit;
}

static int bits_per_axis(int format) { return format == 0 ? 1 : format == 1 ? 2 : 3; }

static int normalized_format(int format) { return format >= 2 ? 2 : format; }

static const int *format_levels(int format) {
  return format == 0 ? levels_qpsk : format == 1 ? levels_16 : levels_64;
}

static int gray(int k) { return k ^ (k >> 1); }

static int level_index(int format, int value) {
  int count = 1 << bits_per_axis(format);
  const int *levels = format_levels(format);
  for (int k = 0; k < count; k++)
    if (levels[k] == value) return k;
  return -1;
}

/* nearest level on the input grid, thresholds midway */
static int decide_index(int format, int value) {
  int count = 1 << bits_per_axis(format);
  const int *levels = format_levels(format);
  int k = 0;
  while (k + 1 < count && 2 * value >= levels[k] + levels[k + 1]) k++;
  return k;
}

static double payload_power(int format) {
  int count = 1 << bits_per_axis(format);
  const int *levels = format_levels(format);
  double sum = 0.0;
  for (int k = 0; k < count; k++) sum += (double)levels[k] * levels[k];
  return 2.0 * sum / count;
}

static void fft(cplx *x, int n, int inverse) {
  for (int i = 1, j = 0; i < n; i++) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) {
      cplx t = x[i];
      x[i] = x[j];
      x[j] = t;
    }
  }
  for (int len = 2; len <= n; len <<= 1) {
    double angle = (inverse ? 2.0 : -2.0) * M_PI / len;
    cplx step = {cos(angle), sin(angle)};
    for (int i = 0; i < n; i += len) {
      cplx w = {1.0, 0.0};
      for (int k = 0; k < len / 2; k++) {
        cplx a = x[i + k];
        cplx b = x[i + k + len / 2];
        cplx wb = {b.re * w.re - b.im * w.im, b.re * w.im + b.im * w.re};
        x[i + k].re = a.re + wb.re;
        x[i + k].im = a.im + wb.im;
        x[i + k + len / 2].re = a.re - wb.re;
        x[i + k + len / 2].im = a.im - wb.im;
        double wr = w.re * step.re - w.im * step.im;
        w.im = w.re * step.im + w.im * step.re;
        w.re = wr;
      }
    }
  }
  if (inverse)
    for (int i = 0; i < n; i++) {
      x[i].re /= n;
      x[i].im /= n;
    }
}

static cd_filter *cd_filter_new(double cd_ps_nm, int compensate, int lead) {
  cd_filter *f = calloc(1, sizeof(*f));
  f->response = malloc(sizeof(cplx) * FFT_SIZE);
  f->block = malloc(sizeof(cplx) * FFT_SIZE);
  f->input = calloc(FFT_SIZE, sizeof(cplx));
  f->output = malloc(sizeof(cplx) * FFT_SIZE);
  double dz = cd_ps_nm * 1e-3;
  for (int k = 0; k < FFT_SIZE; k++) {
    double freq = (k < FFT_SIZE / 2 ? k : k - FFT_SIZE) * BAUD / FFT_SIZE;
    double angle = WAVELENGTH * WAVELENGTH * M_PI * dz / LIGHT_SPEED * freq * freq;
    if (compensate) angle = -angle;
    f->response[k].re = cos(angle);
    f->response[k].im = sin(angle);
  }
  f->fill = lead;
  return f;
}

static void cd_filter_free(cd_filter *f) {
  if (!f) return;
  free(f->response);
  free(f->block);
  free(f->input);
  free(f->output);
  free(f);
}

/* pushes one sample; returns 1 when a block of outputs became available */
static int cd_filter_push(cd_filter *f, cplx x) {
  f->input[f->fill++] = x;
  if (f->fill < FFT_SIZE) return 0;
  memcpy(f->block, f->input, sizeof(cplx) * FFT_SIZE);
  fft(f->block, FFT_SIZE, 0);
  for (int k = 0; k < FFT_SIZE; k++) {
    cplx a = f->block[k];
    cplx h = f->response[k];
    f->block[k].re = a.re * h.re - a.im * h.im;
    f->block[k].im = a.re * h.im + a.im * h.re;
  }
  fft(f->block, FFT_SIZE, 1);
  int valid = FFT_SIZE - 2 * FFT_GUARD;
  memcpy(f->output, f->block + FFT_GUARD, sizeof(cplx) * valid);
  f->out_head = 0;
  f->out_count = valid;
  memmove(f->input, f->input + valid, sizeof(cplx) * 2 * FFT_GUARD);
  f->fill = 2 * FFT_GUARD;
  return 1;
}

void *trg_rng_new(int seed) {
  rng_t *r = malloc(sizeof(*r));
  rng_seed(r, 0x5EEDull * 7919u + (uint32_t)seed);
  return r;
}

void trg_rng_free(void *rng) { free(rng); }

uint32_t trg_rng_u32(void *rng) { return (uint32_t)(rng_next(rng) >> 32); }

int trg_rng_below(void *rng, int limit) {
  if (limit <= 1) return 0;
  return (int)((rng_next(rng) >> 33) % (uint64_t)limit);
}

void *trg_channel_new(int lanes, int seed) {
  channel_t *c = calloc(1, sizeof(*c));
  c->lanes = lanes;
  rng_seed(&c->rng, (uint64_t)(uint32_t)seed * 0x100000001ull + 17);
  for (int p = 0; p < 2; p++) {
    c->prbs[p] = (uint32_t)(rng_next(&c->rng) & 0x7fffffffu);
    if (!c->prbs[p]) c->prbs[p] = 1;
  }
  frame_cfg d = {1, 0, 32, 0, 0x48000000u, {1u, 0xACE1u}, 64};
  c->cfg = d;
  c->next_cfg = d;
  c->snr_db = 200.0;
  for (int i = 0; i < RING_WORDS; i++) {
    c->ring[i].index = -1;
    c->ring[i].tx = calloc(4 * lanes, 1);
    c->ring[i].pilot = calloc(lanes, 1);
    c->ring[i].errors = calloc(8 * lanes, 1);
  }
  c->pending_size = 4 * FFT_SIZE + 4 * lanes;
  for (int p = 0; p < 2; p++) c->pending[p] = malloc(sizeof(cplx) * c->pending_size);
  c->best[0] = c->best[1] = -1;
  c->gain = 1.0;
  c->stats[0].snr_db = c->snr_db;
  c->stats[0].used = 1;
  return c;
}

void trg_channel_free(void *channel) {
  channel_t *c = channel;
  if (!c) return;
  for (int i = 0; i < RING_WORDS; i++) {
    free(c->ring[i].tx);
    free(c->ring[i].pilot);
    free(c->ring[i].errors);
  }
  for (int p = 0; p < 2; p++) {
    cd_filter_free(c->apply[p]);
    cd_filter_free(c->comp[p]);
    free(c->pending[p]);
  }
  free(c);
}

void trg_channel_set_frame(void *channel, int framed, int format, int spacing,
                           int offset, uint32_t taps, uint32_t seed_x,
                           uint32_t seed_y, int sf_words) {
  channel_t *c = channel;
  frame_cfg n = {format, framed, spacing, offset, taps, {seed_x, seed_y},
                 sf_words > 0 ? sf_words : 1};
  if (!c->started) c->cfg = n;
  c->next_cfg = n;
}

void trg_channel_set_noise(void *channel, double snr_db) {
  channel_t *c = channel;
  c->snr_db = snr_db;
  if (!c->point_words) c->stats[c->point].snr_db = snr_db;
}

void trg_channel_set_phase(void *channel, double linewidth_hz, double offset_hz,
                           double phase0_rad) {
  channel_t *c = channel;
  c->linewidth = linewidth_hz;
  c->freq = offset_hz;
  if (!c->started) c->phase = phase0_rad;
}

void trg_channel_set_dispersion(void *channel, double cd_ps_nm) {
  channel_t *c = channel;
  if (c->started) {
    fprintf(stderr, "trg_channel: dispersion must be set before the first word\n");
    return;
  }
  c->cd = cd_ps_nm;
  for (int p = 0; p < 2; p++) {
    cd_filter_free(c->apply[p]);
    cd_filter_free(c->comp[p]);
    c->apply[p] = c->comp[p] = NULL;
    if (cd_ps_nm != 0.0) {
      c->apply[p] = cd_filter_new(cd_ps_nm, 0, 2 * FFT_GUARD);
      c->comp[p] = cd_filter_new(cd_ps_nm, 1, FFT_GUARD);
    }
  }
  c->drop = cd_ps_nm != 0.0 ? FFT_GUARD : 0;
}

void trg_channel_set_step(void *channel, long symbol, double radians) {
  channel_t *c = channel;
  if (c->steps == MAX_STEPS || symbol < c->symbol_count) {
    fprintf(stderr, "trg_channel: step at symbol %ld refused\n", symbol);
    abort();
  }
  c->step_at[c->steps] = symbol;
  c->step[c->steps] = radians;
  c->steps++;
}

void trg_channel_set_signal(void *channel, double gain) {
  channel_t *c = channel;
  c->gain = gain;
}

void trg_channel_set_skew(void *channel, double radians) {
  channel_t *c = channel;
  c->skew = radians;
}

void trg_channel_set_point(void *channel, int point, int skip_words) {
  channel_t *c = channel;
  if (point < 0 || point >= TRG_CHANNEL_MAX_POINTS) point = 0;
  c->point = point;
  c->point_words = 0;
  c->skip = skip_words;
  c->stats[point].snr_db = c->snr_db;
  c->stats[point].used = 1;
}

static int map_axis(channel_t *c, int p, int format) {
  int k = 0;
  for (int b = 0; b < bits_per_axis(format); b++) k = (k << 1) | prbs_bit(&c->prbs[p]);
  /* bits are the gray code of the level index */
  int index = 0;
  for (int g = k; g; g >>= 1) index ^= g;
  return format_levels(format)[index];
}

static int lfsr_step(uint32_t *state, uint32_t taps) {
  int out = *state & 1u;
  *state = (*state >> 1) ^ (out ? taps : 0u);
  return out;
}

/* builds the transmitted word and stores it in the ring */
static word_rec *frame_word(channel_t *c, int *sof) {
  int lanes = c->lanes;
  *sof = 0;
  if (c->cfg.framed || c->next_cfg.framed) {
    if (!c->in_frame || c->sf_count >= c->cfg.sf_words) {
      c->cfg = c->next_cfg;
      if (c->cfg.framed) {
        *sof = 1;
        c->in_frame = 1;
        c->sf_count = 0;
        c->position = 0;
        c->lfsr[0] = c->cfg.seed[0];
        c->lfsr[1] = c->cfg.seed[1];
      } else {
        c->in_frame = 0;
      }
    }
  }
  c->started = 1;

  word_rec *w = &c->ring[c->generated % RING_WORDS];
  w->index = c->generated;
  w->received = 0;
  w->format = normalized_format(c->cfg.format);
  w->point = c->point;
  c->point_words++;
  w->counted = c->skip <= 0;
  if (c->skip > 0) c->skip--;

  int spacing = c->cfg.spacing;
  int offset = c->cfg.offset % spacing;
  for (int i = 0; i < lanes; i++) {
    int pilot = c->in_frame && (c->position + i) % spacing == offset;
    w->pilot[i] = (uint8_t)pilot;
    for (int p = 0; p < 2; p++) {
      int8_t *s = &w->tx[2 * (p * lanes + i)];
      if (pilot) {
        int b0 = lfsr_step(&c->lfsr[p], c->cfg.taps);
        int b1 = lfsr_step(&c->lfsr[p], c->cfg.taps);
        s[0] = (int8_t)(b0 ? -36 : 36);
        s[1] = (int8_t)(b1 ? -36 : 36);
      } else {
        s[0] = (int8_t)map_axis(c, p, w->format);
        s[1] = (int8_t)map_axis(c, p, w->format);
      }
    }
  }
  if (c->in_frame) {
    c->position += lanes;
    c->sf_count++;
  }
  c->generated++;
  return w;
}

static cplx rotate(cplx x, double angle) {
  cplx r = {x.re * cos(angle) - x.im * sin(angle), x.re * sin(angle) + x.im * cos(angle)};
  return r;
}

/* phase noise, frequency offset and noise on one symbol time of both
 * polarizations, which share the local oscillator */
static void oscillator(channel_t *c, cplx *x) {
  for (int k = 0; k < c->steps; k++)
    if (c->step_at[k] == c->symbol_count) {
      c->phase += c->step[k];
      c->steps--;
      c->step_at[k] = c->step_at[c->steps];
      c->step[k] = c->step[c->steps];
      k--;
    }
  double angle = c->phase + c->carrier;
  double sigma = 0.0;
  if (c->snr_db < 100.0) {
    int format = normalized_format(c->cfg.format);
    sigma = sqrt(payload_power(format) / pow(10.0, c->snr_db / 10.0) / 2.0);
  }
  for (int p = 0; p < 2; p++) {
    x[p] = rotate(x[p], p ? angle + c->skew : angle);
    if (sigma > 0.0) {
      x[p].re += sigma * rng_gauss(&c->rng);
      x[p].im += sigma * rng_gauss(&c->rng);
    }
  }
  if (c->linewidth > 0.0) c->phase += sqrt(2.0 * M_PI * c->linewidth / BAUD) * rng_gauss(&c->rng);
  c->carrier = fmod(c->carrier + 2.0 * M_PI * c->freq / BAUD, 2.0 * M_PI);
  c->symbol_count++;
}

static void push_pending(channel_t *c, cplx *x) {
  for (int p = 0; p < 2; p++) c->pending[p][c->pending_count] = x[p];
  c->pending_count++;
}

/* dispersion, oscillator and noise, compensation */
static void chain_symbol(channel_t *c, cplx *tx) {
  if (c->cd == 0.0) {
    oscillator(c, tx);
    push_pending(c, tx);
    return;
  }
  int ready = 0;
  for (int p = 0; p < 2; p++) ready = cd_filter_push(c->apply[p], tx[p]);
  if (!ready) return;
  while (c->apply[0]->out_head < c->apply[0]->out_count) {
    cplx x[2];
    for (int p = 0; p < 2; p++) x[p] = c->apply[p]->output[c->apply[p]->out_head++];
    oscillator(c, x);
    int done = 0;
    for (int p = 0; p < 2; p++) done = cd_filter_push(c->comp[p], x[p]);
    if (done) {
      /* the dispersed signal starts a guard length before the first
         symbol, so the first outputs of the compensation are dropped */
      for (int k = 0; k < c->comp[0]->out_count; k++) {
        if (c->drop > 0) {
          c->drop--;
          continue;
        }
        cplx y[2] = {c->comp[0]->output[k], c->comp[1]->output[k]};
        push_pending(c, y);
      }
      c->comp[0]->out_count = c->comp[1]->out_count = 0;
    }
  }
}

static int quantize(double v) {
  double r = floor(v + 0.5);
  if (r > 127.0) r = 127.0;
  if (r < -128.0) r = -128.0;
  return (int)r;
}

int trg_channel_next(void *channel, uint32_t *data, int *sof, uint32_t *pilot) {
  channel_t *c = channel;
  int lanes = c->lanes;
  while (c->pending_count < lanes) {
    int word_sof;
    word_rec *w = frame_word(c, &word_sof);
    w->counted |= word_sof << 1;
    for (int i = 0; i < lanes; i++) {
      cplx tx[2];
      for (int p = 0; p < 2; p++) {
        tx[p].re = c->gain * w->tx[2 * (p * lanes + i)];
        tx[p].im = c->gain * w->tx[2 * (p * lanes + i) + 1];
      }
      chain_symbol(c, tx);
    }
  }

  word_rec *w = &c->ring[c->emitted % RING_WORDS];
  *sof = (w->counted >> 1) & 1;
  w->counted &= 1;
  memset(data, 0, (size_t)lanes * 2 * 16 / 8);
  memset(pilot, 0, (size_t)((lanes + 31) / 32) * 4);
  for (int i = 0; i < lanes; i++) {
    if (w->pilot[i]) pilot[i / 32] |= 1u << (i % 32);
    for (int p = 0; p < 2; p++) {
      int re = quantize(c->pending[p][i].re);
      int im = quantize(c->pending[p][i].im);
      /* pilot received in another quadrant, a fair count only without
         carrier rotation */
      if (w->pilot[i] && (w->counted & 1) &&
          ((re < 0) != (w->tx[2 * (p * lanes + i)] < 0) || (im < 0) != (w->tx[2 * (p * lanes + i) + 1] < 0)))
        c->stats[w->point].bad_pilots += 1;
      uint32_t field = (uint32_t)(uint8_t)re | (uint32_t)(uint8_t)im << 8;
      int bit = (p * lanes + i) * 16;
      data[bit / 32] |= field << (bit % 32);
    }
  }
  c->pending_count -= lanes;
  for (int p = 0; p < 2; p++)
    memmove(c->pending[p], c->pending[p] + lanes, sizeof(cplx) * c->pending_count);
  return c->emitted++;
}

int trg_channel_peek_sof(void *channel) {
  channel_t *c = channel;
  if (c->generated > c->emitted) return (c->ring[c->emitted % RING_WORDS].counted >> 1) & 1;
  if (!c->next_cfg.framed && !c->cfg.framed) return 0;
  return (!c->in_frame || c->sf_count >= c->cfg.sf_words) && c->next_cfg.framed;
}

static int bit_errors(int format, int tx_level, int rx_value) {
  int a = gray(level_index(format, tx_level));
  int b = gray(decide_index(format, rx_value));
  return __builtin_popcount((unsigned)(a ^ b));
}

/* a pilot closes the segment of payload symbols before it; ties go to the
 * unturned constellation */
static void close_segment(channel_t *c, int p, int counted, point_stats *st) {
  int turn = 0;
  if (c->segment_fill[p] == 0) return;
  for (int r = 1; r < 4; r++)
    if (c->segment_errors[p][r] < c->segment_errors[p][turn]) turn = r;
  if (counted) {
    if (turn != 0) st->turned += 1;
    if (turn != 0 && turn == c->segment_turn[p] && c->segment_counted[p]) {
      st->outlived += 1;
      c->segment_run[p]++;
      if (c->segment_run[p] > st->longest) st->longest = c->segment_run[p];
    } else {
      c->segment_run[p] = 0;
    }
  }
  c->segment_turn[p] = turn;
  c->segment_counted[p] = counted;
  c->segment_fill[p] = 0;
  memset(c->segment_errors[p], 0, sizeof(c->segment_errors[p]));
}

int trg_channel_receive(void *channel, int index, const uint32_t *data) {
  channel_t *c = channel;
  int lanes = c->lanes;
  word_rec *w = &c->ring[index % RING_WORDS];
  if (index < 0 || w->index != index) return -1;
  point_stats *st = &c->stats[w->point];
  int format = w->format;
  int bits = 2 * bits_per_axis(format);
  for (int p = 0; p < 2; p++) {
    for (int i = 0; i < lanes; i++) {
      if (w->pilot[i]) {
        close_segment(c, p, w->counted & 1, st);
        continue;
      }
      int bit = (p * lanes + i) * 16;
      uint32_t field = (data[bit / 32] >> (bit % 32)) & 0xffffu;
      int rx_i = (int8_t)(field & 0xff);
      int rx_q = (int8_t)(field >> 8);
      int tx_i = w->tx[2 * (p * lanes + i)];
      int tx_q = w->tx[2 * (p * lanes + i) + 1];
      int rot_i = tx_i;
      int rot_q = tx_q;
      for (int r = 0; r < 4; r++) {
        int e = bit_errors(format, rot_i, rx_i) + bit_errors(format, rot_q, rx_q);
        if (r == 0 && (w->counted & 1)) {
          st->bits += bits;
          st->errors += e;
        }
        w->errors[4 * (p * lanes + i) + r] = (uint8_t)e;
        c->window_errors[p][r] += e;
        c->segment_errors[p][r] += e;
        int t = rot_i;
        rot_i = -rot_q;
        rot_q = t;
      }
      c->segment_fill[p]++;
      if (++c->window_fill[p] == SLIP_WINDOW) {
        int best = 0;
        for (int r = 1; r < 4; r++)
          if (c->window_errors[p][r] < c->window_errors[p][best]) best = r;
        if (c->best[p] >= 0 && best != c->best[p] && (w->counted & 1)) st->slips += 1;
        c->best[p] = best;
        c->window_fill[p] = 0;
        memset(c->window_errors[p], 0, sizeof(c->window_errors[p]));
      }
    }
  }
  w->received = 1;
  return 0;
}

int trg_channel_turn(void *channel, long first, long last, int p) {
  channel_t *c = channel;
  double errors[4] = {0, 0, 0, 0};
  int payload = 0;
  for (long n = first; n <= last; n++) {
    long index = n / c->lanes;
    int lane = (int)(n % c->lanes);
    word_rec *w = &c->ring[index % RING_WORDS];
    if (n < 0 || w->index != index || !w->received) return -1;
    if (w->pilot[lane]) continue;
    for (int r = 0; r < 4; r++) errors[r] += w->errors[4 * (p * c->lanes + lane) + r];
    payload++;
  }
  if (!payload) return -1;
  int turn = 0;
  for (int r = 1; r < 4; r++)
    if (errors[r] < errors[turn]) turn = r;
  return turn;
}

int trg_channel_symbol_turn(void *channel, long symbol, int p) {
  channel_t *c = channel;
  long index = symbol / c->lanes;
  int lane = (int)(symbol % c->lanes);
  word_rec *w = &c->ring[index % RING_WORDS];
  if (symbol < 0 || w->index != index || !w->received || w->pilot[lane]) return -1;
  const uint8_t *errors = &w->errors[4 * (p * c->lanes + lane)];
  if (errors[0] == 0) return 0;
  for (int r = 1; r < 4; r++)
    if (errors[r] == 0) return r;
  return 0;
}

double trg_channel_bits(void *channel, int point) { return ((channel_t *)channel)->stats[point].bits; }

double trg_channel_errors(void *channel, int point) {
  return ((channel_t *)channel)->stats[point].errors;
}

double trg_channel_slips(void *channel, int point) { return ((channel_t *)channel)->stats[point].slips; }

double trg_channel_turned(void *channel, int point) {
  return ((channel_t *)channel)->stats[point].turned;
}

double trg_channel_outlived(void *channel, int point) {
  return ((channel_t *)channel)->stats[point].outlived;
}

double trg_channel_longest(void *channel, int point) {
  return ((channel_t *)channel)->stats[point].longest;
}

double trg_channel_bad_pilots(void *channel, int point) {
  return ((channel_t *)channel)->stats[point].bad_pilots;
}

double trg_channel_snr(void *channel, int point) { return ((channel_t *)channel)->stats[point].snr_db; }

static double gauss_tail(double x) { return 0.5 * erfc(x / M_SQRT2); }

/* exact per-axis BER of Gray PAM with midway thresholds */
double trg_ber_theory(int format, double snr_db) {
  format = normalized_format(format);
  int count = 1 << bits_per_axis(format);
  const int *levels = format_levels(format);
  double sigma = sqrt(payload_power(format) / pow(10.0, snr_db / 10.0) / 2.0);
  double errors = 0.0;
  for (int i = 0; i < count; i++) {
    for (int j = 0; j < count; j++) {
      double low = j == 0 ? -INFINITY : 0.5 * (levels[j - 1] + levels[j]);
      double high = j == count - 1 ? INFINITY : 0.5 * (levels[j] + levels[j + 1]);
      double prob = gauss_tail((low - levels[i]) / sigma) - gauss_tail((high - levels[i]) / sigma);
      errors += prob * __builtin_popcount((unsigned)(gray(i) ^ gray(j)));
    }
  }
  return errors / (count * bits_per_axis(format));
}

double trg_snr_for_ber(int format, double ber) {
  double low = -10.0;
  double high = 40.0;
  for (int k = 0; k < 60; k++) {
    double mid = 0.5 * (low + high);
    if (trg_ber_theory(format, mid) > ber)
      low = mid;
    else
      high = mid;
  }
  return 0.5 * (low + high);
}

double trg_channel_required_snr(void *channel, int points, double ber) {
  channel_t *c = channel;
  double best = -1.0;
  for (int a = 0; a < points; a++) {
    for (int b = 0; b < points; b++) {
      point_stats *pa = &c->stats[a];
      point_stats *pb = &c->stats[b];
      if (pa->snr_db >= pb->snr_db || pa->errors <= 0.0 || pb->errors <= 0.0) continue;
      double ba = pa->errors / pa->bits;
      double bb = pb->errors / pb->bits;
      if (!(ba >= ber && bb <= ber)) continue;
      /* nearest bracketing pair */
      int inner = 1;
      for (int k = 0; k < points; k++) {
        double s = c->stats[k].snr_db;
        if (k != a && k != b && s > pa->snr_db && s < pb->snr_db && c->stats[k].bits > 0) inner = 0;
      }
      if (!inner) continue;
      double la = log10(ba);
      double lb = log10(bb);
      double t = la == lb ? 0.0 : (la - log10(ber)) / (la - lb);
      best = pa->snr_db + t * (pb->snr_db - pa->snr_db);
    }
  }
  return best;
}
