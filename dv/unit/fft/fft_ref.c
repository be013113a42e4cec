/* =============================================================================
 * fft_ref.c : window and FFT of one line, from the specification
 * ============================================================================= */

#include <math.h>
#include <stdint.h>

/* The simulator builds this file as C++ and calls it with C linkage */
#ifdef __cplusplus
extern "C" {
#endif
int fft_ref_line(int log2, int stage_scale, const uint32_t *x, const uint32_t *window,
                 uint32_t *y);
double fft_ref_error(int log2, int stage_scale, const uint32_t *x, const uint32_t *window,
                     const uint32_t *y);
#ifdef __cplusplus
}
#endif

#define MAX_POINTS 512
#define TWIDDLES 256

static int twiddle_re[TWIDDLES];
static int twiddle_im[TWIDDLES];
static int twiddles_ready;

/* floor(v / 2^n) */
static int64_t floor_shift(int64_t value, int shift)
{
    int64_t divisor = (int64_t)1 << shift;
    if (value >= 0)
        return value / divisor;
    return -((-value + divisor - 1) / divisor);
}

/* round half to even */
static int64_t rhe(int64_t value, int shift)
{
    if (shift == 0)
        return value;
    int64_t quotient = floor_shift(value, shift);
    int64_t remainder = value - quotient * ((int64_t)1 << shift);
    int64_t half = (int64_t)1 << (shift - 1);
    if (remainder > half || (remainder == half && (quotient & 1)))
        quotient += 1;
    return quotient;
}

static int sat16(int64_t value, int *count)
{
    if (value > 32767) {
        (*count)++;
        return 32767;
    }
    if (value < -32768) {
        (*count)++;
        return -32768;
    }
    return (int)value;
}

static void make_twiddles(void)
{
    const double pi = acos(-1.0);
    for (int j = 0; j < TWIDDLES; j++) {
        double angle = 2.0 * pi * j / 512.0;
        twiddle_re[j] = (int)lround(16384.0 * cos(angle));
        twiddle_im[j] = (int)lround(-16384.0 * sin(angle));
    }
    twiddles_ready = 1;
}

static unsigned bitrev(unsigned value, int bits)
{
    unsigned result = 0;
    for (int b = 0; b < bits; b++)
        if (value & (1u << b))
            result |= 1u << (bits - 1 - b);
    return result;
}

static int part_re(uint32_t sample) { return (int16_t)(sample & 0xffff); }
static int part_im(uint32_t sample) { return (int16_t)(sample >> 16); }

static uint32_t pack(int re, int im)
{
    return ((uint32_t)(uint16_t)im << 16) | (uint16_t)re;
}

/* Windowed D-point FFT of x[m] (chirp order) into y[k] (bin order).
 * Returns the number of clipped real values. */
int fft_ref_line(int log2, int stage_scale, const uint32_t *x, const uint32_t *window,
                 uint32_t *y)
{
    int points = 1 << log2;
    int64_t re[MAX_POINTS];
    int64_t im[MAX_POINTS];
    int saturations = 0;

    if (!twiddles_ready)
        make_twiddles();

    for (int p = 0; p < points; p++) {
        uint32_t sample = x[bitrev(p, log2)];
        int64_t coefficient = window[bitrev(p, log2)] & 0xffff;
        re[p] = sat16(rhe(part_re(sample) * coefficient, 15), &saturations);
        im[p] = sat16(rhe(part_im(sample) * coefficient, 15), &saturations);
    }

    for (int s = 0; s < log2; s++) {
        int shift = 14 + ((stage_scale >> s) & 1);
        for (int p = 0; p < points; p++) {
            if (p & (1 << s))
                continue;
            int q = p + (1 << s);
            int j = (p % (1 << s)) << (8 - s);
            int64_t c = twiddle_re[j];
            int64_t d = twiddle_im[j];
            int64_t t_re = re[q] * c - im[q] * d;
            int64_t t_im = re[q] * d + im[q] * c;
            int64_t u_re = re[p] * 16384;
            int64_t u_im = im[p] * 16384;
            re[p] = sat16(rhe(u_re + t_re, shift), &saturations);
            im[p] = sat16(rhe(u_im + t_im, shift), &saturations);
            re[q] = sat16(rhe(u_re - t_re, shift), &saturations);
            im[q] = sat16(rhe(u_im - t_im, shift), &saturations);
        }
    }

    for (int k = 0; k < points; k++)
        y[k] = pack((int)re[k], (int)im[k]);
    return saturations;
}

/* Direct DFT power error of the fixed-point result against a double-precision
 * transform of the windowed input, for the self-test of this model. */
double fft_ref_error(int log2, int stage_scale, const uint32_t *x, const uint32_t *window,
                     const uint32_t *y)
{
    const double pi = acos(-1.0);
    int points = 1 << log2;
    int halvings = 0;
    double error = 0.0;
    for (int s = 0; s < log2; s++)
        halvings += (stage_scale >> s) & 1;
    for (int k = 0; k < points; k++) {
        double acc_re = 0.0;
        double acc_im = 0.0;
        for (int m = 0; m < points; m++) {
            double w = (window[m] & 0xffff) / 32768.0;
            double a = part_re(x[m]) * w;
            double b = part_im(x[m]) * w;
            double angle = -2.0 * pi * (double)k * m / points;
            acc_re += a * cos(angle) - b * sin(angle);
            acc_im += a * sin(angle) + b * cos(angle);
        }
        acc_re = ldexp(acc_re, -halvings);
        acc_im = ldexp(acc_im, -halvings);
        double d_re = acc_re - part_re(y[k]);
        double d_im = acc_im - part_im(y[k]);
        error += d_re * d_re + d_im * d_im;
    }
    return error / points;
}
