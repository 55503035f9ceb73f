#ifndef TRG_CHANNEL_H
#define TRG_CHANNEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define TRG_CHANNEL_MAX_POINTS 16

/* created unframed and unimpaired, 16QAM, 64 words per superframe */
void *trg_channel_new(int lanes, int seed);
void trg_channel_free(void *channel);

/* payload and pilot layout, taken at the next superframe start emitted */
void trg_channel_set_frame(void *channel, int framed, int format, int spacing,
                           int offset, uint32_t taps, uint32_t seed_x,
                           uint32_t seed_y, int sf_words);

/* impairments from the next symbol generated; snr_db >= 100 switches the
 * noise off, and dispersion must be set before the first word */
void trg_channel_set_noise(void *channel, double snr_db);
void trg_channel_set_phase(void *channel, double linewidth_hz,
                           double offset_hz, double phase0_rad);
void trg_channel_set_dispersion(void *channel, double cd_ps_nm);

/* phase step of radians added at a symbol time counted from the first symbol
 * generated (word * lanes + lane without dispersion); up to 64 pending */
void trg_channel_set_step(void *channel, long symbol, double radians);

/* amplitude of the transmitted symbols from the next symbol generated; 0
 * leaves noise only, or all-zero input with the noise off */
void trg_channel_set_signal(void *channel, double gain);

/* fixed phase of Y against X from the next symbol generated, as an
 * equalizer may leave it; the phase noise stays common */
void trg_channel_set_skew(void *channel, double radians);

/* result bin of the words generated from now on, and how many of its first
 * words are left out of the error count */
void trg_channel_set_point(void *channel, int point, int skip_words);

/* next word starts a superframe */
int trg_channel_peek_sof(void *channel);

/* next word packed as in_data; returns its index for trg_channel_receive */
int trg_channel_next(void *channel, uint32_t *data, int *sof, uint32_t *pilot);

/* output word of the block for a sent word: bit errors of the payload lanes
 * and the cycle-slip detector; -1 when the word is no longer held */
int trg_channel_receive(void *channel, int index, const uint32_t *data);

/* counts of one result bin */
double trg_channel_bits(void *channel, int point);
double trg_channel_errors(void *channel, int point);
double trg_channel_slips(void *channel, int point);
double trg_channel_snr(void *channel, int point);

/* pilot segments whose payload best matches a turned constellation, pilots
 * with the same turn on both sides (a slip that outlived the pilot), and the
 * most pilots one turn outlived; counted per polarization */
double trg_channel_turned(void *channel, int point);
double trg_channel_outlived(void *channel, int point);
double trg_channel_longest(void *channel, int point);

/* counter-clockwise quarter turns that best match the received payload
 * symbols first to last (word * lanes + lane) of one polarization to the
 * sent ones, by bit errors with ties to 0; -1 when a word of the range is
 * not received or no longer held, or the range holds no payload symbol */
int trg_channel_turn(void *channel, long first, long last, int p);

/* quarter turns of the sent payload symbol (word * lanes + lane) that the
 * received one equals when the sent one itself is missed, else 0; -1 for a
 * pilot or a word not received or no longer held. A decision error next to
 * a turned point is not taken for a turn. */
int trg_channel_symbol_turn(void *channel, long symbol, int p);

/* pilots received outside the quadrant of their known value */
double trg_channel_bad_pilots(void *channel, int point);

/* AWGN theory with Gray mapping per axis and SNR over the payload points */
double trg_ber_theory(int format, double snr_db);
double trg_snr_for_ber(int format, double ber);

/* SNR at which the measured points reach a BER, interpolating log10(BER)
 * linearly in dB; negative when no pair of points brackets it */
double trg_channel_required_snr(void *channel, int points, double ber);

/* seeded generator for stimulus decisions */
void *trg_rng_new(int seed);
void trg_rng_free(void *rng);
int trg_rng_below(void *rng, int limit);
uint32_t trg_rng_u32(void *rng);

#ifdef __cplusplus
}
#endif

#endif
