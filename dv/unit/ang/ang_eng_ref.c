/* =============================================================================
 * ang_eng_ref.c : angle FFTs, powers and log powers, from the specification
 * ============================================================================= */

#include <math.h>
#include <stdint.h>

/* The simulator builds this file as C++ and calls it with C linkage */
#ifdef __cplusplus
extern "C" {
#endif
int ang_eng_ref(int a_log2, int rows, int e_log2, int az_scale, int el_scale,
                const uint32_t *grid, uint32_t *result);
#ifdef __cplusplus
}
#endif

#define MAX_GRID 512
#define MAX_POINTS 128
#define TWIDDLES 256
#define LQ_ZERO 0xFFFF

typedef struct {
    int64_t re;
    int64_t im;
} cplx;

static int twiddle_re[TWIDDLES];
static int twiddle_im[TWIDDLES];
static int twiddles_ready;

static const int log_table[32] = {0,   11,  22,  33,  44,  54,  63,  73,  82,  92,  100,
                                  109, 118, 126, 134, 142, 150, 157, 165, 172, 179, 186,
                                  193, 200, 207, 213, 220, 226, 232, 238, 244, 250};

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

static int64_t sat16(int64_t value, int *count)
{
    if (value > 32767) {
        (*count)++;
        return 32767;
    }
    if (value < -32768) {
        (*count)++;
        return -32768;
    }
    return value;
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

/* Section 9.2 on n = 2^log2 points, input already in bit-reversed order */
static void fft(cplx *a, int log2, int scale, int *sat)
{
    int n = 1 << log2;
    for (int s = 0; s < log2; s++) {
        int shift = 14 + ((scale >> s) & 1);
        for (int p = 0; p < n; p++) {
            if (p & (1 << s))
                continue;
            int q = p + (1 << s);
            int j = (p % (1 << s)) << (8 - s);
            int64_t c = twiddle_re[j];
            int64_t d = twiddle_im[j];
            int64_t t_re = a[q].re * c - a[q].im * d;
            int64_t t_im = a[q].re * d + a[q].im * c;
            int64_t u_re = a[p].re * 16384;
            int64_t u_im = a[p].im * 16384;
            a[p].re = sat16(rhe(u_re + t_re, shift), sat);
            a[p].im = sat16(rhe(u_im + t_im, shift), sat);
            a[q].re = sat16(rhe(u_re - t_re, shift), sat);
            a[q].im = sat16(rhe(u_im - t_im, shift), sat);
        }
    }
}

/* order in which the engine's last stage completes the sums */
static int stream_position(int index, int points)
{
    return points == 1 ? 0 : 2 * (index % (points / 2)) + (index >= points / 2);
}

/* 1 when an equal maximum at a higher index completes before the lowest one */
static int late_tie(const uint64_t *power, int points, int best)
{
    for (int u = best + 1; u < points; u++)
        if (power[u] == power[best] &&
            stream_position(u, points) < stream_position(best, points))
            return 1;
    return 0;
}

/* Section 10.6 */
static uint32_t lq(uint64_t value)
{
    if (value == 0)
        return LQ_ZERO;
    int e = 0;
    while ((value >> (e + 1)) != 0)
        e++;
    unsigned f = (unsigned)(((value << 5) >> e) % 32);
    return (uint32_t)(256 * e + log_table[f]);
}

static int16_t part(uint32_t word, int shift)
{
    return (int16_t)(uint16_t)(word >> shift);
}

/*
 * grid: word e*A + a holds G[e][a] with I in bits 15:0 and Q in 31:16.
 * result: u*, v*, ANG_VALID, the six Lq values, 1 when either argmax had an
 * equal maximum completed ahead of the lowest index, and the clip count of
 * step 6. Returns the clip count of steps 4 and 6.
 */
int ang_eng_ref(int a_log2, int rows, int e_log2, int az_scale, int el_scale,
                const uint32_t *grid, uint32_t *result)
{
    static cplx x[MAX_GRID];
    cplx z[MAX_POINTS];
    uint64_t power[MAX_POINTS];
    uint64_t q_power[MAX_POINTS];
    int sat = 0;
    int a = 1 << a_log2;
    int e_points = 1 << e_log2;

    if (!twiddles_ready)
        make_twiddles();

    /* step 4 */
    for (int e = 0; e < rows; e++) {
        cplx *row = &x[e * a];
        for (int p = 0; p < a; p++) {
            uint32_t word = grid[e * a + bitrev(p, a_log2)];
            row[p].re = part(word, 0);
            row[p].im = part(word, 16);
        }
        fft(row, a_log2, az_scale, &sat);
    }

    /* step 5 */
    int u_best = 0;
    for (int u = 0; u < a; u++) {
        power[u] = 0;
        for (int e = 0; e < rows; e++)
            power[u] += (uint64_t)(x[e * a + u].re * x[e * a + u].re) +
                        (uint64_t)(x[e * a + u].im * x[e * a + u].im);
        if (power[u] > power[u_best])
            u_best = u;
    }

    /* step 6 */
    cplx column[MAX_POINTS];
    for (int e = 0; e < e_points; e++) {
        column[e].re = 0;
        column[e].im = 0;
        if (e < rows)
            column[e] = x[e * a + u_best];
    }
    for (int p = 0; p < e_points; p++)
        z[p] = column[bitrev(p, e_log2)];
    int az_sat = sat;
    fft(z, e_log2, el_scale, &sat);
    int v_best = 0;
    for (int v = 0; v < e_points; v++) {
        q_power[v] = (uint64_t)(z[v].re * z[v].re) + (uint64_t)(z[v].im * z[v].im);
        if (q_power[v] > q_power[v_best])
            v_best = v;
    }

    /* step 7 */
    result[0] = (uint32_t)u_best;
    result[1] = (uint32_t)v_best;
    result[2] = power[u_best] != 0;
    result[3] = lq(power[(u_best + a - 1) % a]);
    result[4] = lq(power[u_best]);
    result[5] = lq(power[(u_best + 1) % a]);
    result[6] = lq(q_power[(v_best + e_points - 1) % e_points]);
    result[7] = lq(q_power[v_best]);
    result[8] = lq(q_power[(v_best + 1) % e_points]);
    result[9] = (uint32_t)(late_tie(power, a, u_best) | late_tie(q_power, e_points, v_best));
    result[10] = (uint32_t)(sat - az_sat);
    return sat;
}
