#include <math.h>
#include <stdlib.h>

#include "trg_model_core.h"

static int quarter_wave[257];
int trg_rc[32];
int trg_rs[32];
int trg_kc[32];
int trg_ks[32];
static int tables_done;

static const int cordic_atan[12] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5};

int64_t trg_sra(int64_t value, int shift)
{
    if (value >= 0)
        return value >> shift;
    return -((-value - 1) >> shift) - 1;
}

int64_t trg_rnd(int64_t value, int shift)
{
    return trg_sra(value + ((int64_t)1 << (shift - 1)), shift);
}

int64_t trg_sat(int64_t value, int width)
{
    int64_t high = ((int64_t)1 << (width - 1)) - 1;
    int64_t low = -((int64_t)1 << (width - 1));
    return value > high ? high : value < low ? low : value;
}

int64_t trg_clamp(int64_t value, int64_t limit)
{
    return value > limit ? limit : value < -limit ? -limit : value;
}

int trg_wrap12(int64_t value)
{
    int64_t low = value & 4095;
    return (int)(low >= 2048 ? low - 4096 : low);
}

void trg_tables_init(void)
{
    if (tables_done)
        return;
    for (int j = 0; j <= 256; j++)
        quarter_wave[j] = (int)round(1023.0 * sin(TRG_PI * j / 512.0));
    for (int a = 0; a < 32; a++) {
        double angle = (a - 16) * TRG_PI / 64.0;
        trg_rc[a] = (int)round(512.0 * cos(angle));
        trg_rs[a] = (int)round(512.0 * sin(angle));
        trg_kc[a] = (int)round(ldexp(cos(angle), TRG_BPS_COEF_SHIFT));
        trg_ks[a] = (int)round(ldexp(sin(angle), TRG_BPS_COEF_SHIFT));
    }
    tables_done = 1;
}

void trg_sincos(int phase, int *cosine, int *sine)
{
    int table = ((phase + 2) >> 2) & 1023;
    int quadrant = table >> 8;
    int j = table & 255;
    int low = quarter_wave[j];
    int high = quarter_wave[256 - j];

    switch (quadrant) {
    case 0:
        *cosine = high;
        *sine = low;
        break;
    case 1:
        *cosine = -low;
        *sine = high;
        break;
    case 2:
        *cosine = -high;
        *sine = -low;
        break;
    default:
        *cosine = low;
        *sine = -high;
        break;
    }
}

int trg_cordic(int64_t ei, int64_t eq)
{
    int64_t x = trg_sra(ei, 6);
    int64_t y = trg_sra(eq, 6);
    int64_t acc = 0;

    if (x == 0 && y == 0)
        return 0;
    if (x < 0) {
        x = -x;
        y = -y;
        acc = 32768;
    }
    for (int i = 0; i < 12; i++) {
        int64_t next_x, next_y;
        if (y >= 0) {
            next_x = x + trg_sra(y, i);
            next_y = y - trg_sra(x, i);
            acc += cordic_atan[i];
        } else {
            next_x = x - trg_sra(y, i);
            next_y = y + trg_sra(x, i);
            acc -= cordic_atan[i];
        }
        x = next_x;
        y = next_y;
    }
    acc &= 65535;
    return (int)(((acc + 8) >> 4) & 4095);
}

/* quantization points, identities in the double-precision model */

double trg_q_rnd(const struct trg_core *core, double value, int shift)
{
    if (core->exact)
        return ldexp(value, -shift);
    return (double)trg_rnd((int64_t)value, shift);
}

double trg_q_sat(const struct trg_core *core, double value, int width)
{
    if (core->exact)
        return value;
    return (double)trg_sat((int64_t)value, width);
}

double trg_q_wrap(const struct trg_core *core, double value)
{
    if (core->exact)
        return value - 4096.0 * floor((value + 2048.0) / 4096.0);
    return trg_wrap12((int64_t)value);
}

double trg_q_mod(const struct trg_core *core, double value)
{
    if (core->exact)
        return value - 4096.0 * floor(value / 4096.0);
    return (double)((int64_t)value & 4095);
}

/* the double-precision model uses a unit amplitude of 1024 so that the coarse
 * symbol sits exactly on four times the input grid. */
void trg_q_sincos(const struct trg_core *core, double phase, double *cosine, double *sine)
{
    if (core->exact) {
        double angle = phase * (2.0 * TRG_PI / 4096.0);
        *cosine = 1024.0 * cos(angle);
        *sine = 1024.0 * sin(angle);
        return;
    }
    int c, s;
    trg_sincos((int)phase, &c, &s);
    *cosine = c;
    *sine = s;
}

double trg_q_rc(const struct trg_core *core, int index)
{
    if (core->exact)
        return 512.0 * cos((index - 16) * TRG_PI / 64.0);
    return trg_rc[index];
}

double trg_q_rs(const struct trg_core *core, int index)
{
    if (core->exact)
        return 512.0 * sin((index - 16) * TRG_PI / 64.0);
    return trg_rs[index];
}

int trg_quadrant(double i, double q)
{
    if (q >= 0)
        return i >= 0 ? 0 : 1;
    return i < 0 ? 2 : 3;
}
