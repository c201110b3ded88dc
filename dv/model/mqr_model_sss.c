#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mqr_model.h"

#define SSS_SEQ_LEN 62
#define SSS_GROUPS 168
#define SSS_INDICES 9600
#define SSS_HALF_FRAME_TS 153600
#define SSS_FRAME_TS 307200
#define SSS_MAX_CAPTURES 8
#define SSS_METRIC_MAX ((1u << 24) - 1)
#define SSS_CYCLES_PER_INSTANT 160
#define SSS_TWIDDLES 1024
#define SSS_EST_LIMIT 4


static const int zc_root[3] = {25, 29, 34};

static int twiddle_re[SSS_TWIDDLES], twiddle_im[SSS_TWIDDLES];
static int rotation_re[256], rotation_im[256];
static int pss_conj_re[3][SSS_SEQ_LEN], pss_conj_im[3][SSS_SEQ_LEN];
static int tables_ready;

static int round_half_away(double v)
{
    return v >= 0.0 ? (int)floor(v + 0.5) : -(int)floor(-v + 0.5);
}

static void build_tables(void)
{
    int i, root, n;

    for (i = 0; i < SSS_TWIDDLES; i++) {
        twiddle_re[i] = round_half_away(16384.0 * cos(-2.0 * M_PI * i / SSS_TWIDDLES));
        twiddle_im[i] = round_half_away(16384.0 * sin(-2.0 * M_PI * i / SSS_TWIDDLES));
    }
    for (i = 0; i < 256; i++) {
        /* 9 kHz at 1.92 Msps is 3/640 turn per sample */
        double phase = -2.0 * M_PI * ((3 * i) % 640) / 640.0;

        rotation_re[i] = round_half_away(16384.0 * cos(phase));
        rotation_im[i] = round_half_away(16384.0 * sin(phase));
    }
    for (root = 0; root < 3; root++) {
        int u = zc_root[root];

        for (n = 0; n < SSS_SEQ_LEN; n++) {
            int half_turns = (n <= 30) ? u * n * (n + 1) % 126 : u * (n + 1) * (n + 2) % 126;
            double phase = -M_PI * half_turns / 63.0;

            /* conjugate of d_u(n) */
            pss_conj_re[root][n] = round_half_away(16384.0 * cos(phase));
            pss_conj_im[root][n] = round_half_away(-16384.0 * sin(phase));
        }
    }
    tables_ready = 1;
}

static int64_t sat(int64_t v, int64_t limit)
{
    if (v > limit)
        return limit;
    if (v < -limit)
        return -limit;
    return v;
}

static void m_sequence(int taps_mask, int *out)
{
    int x[31];
    int i;

    x[0] = 0;
    x[1] = 0;
    x[2] = 0;
    x[3] = 0;
    x[4] = 1;
    for (i = 0; i + 5 < 31; i++) {
        int sum = x[i];
        int t;

        for (t = 1; t < 5; t++)
            if ((taps_mask >> t) & 1)
                sum += x[i + t];
        x[i + 5] = sum & 1;
    }
    for (i = 0; i < 31; i++)
        out[i] = 1 - 2 * x[i];
}

/* sss d(n) of 3GPP TS 36.211 section 6.11.2.1, as +1 or -1 */
void mqr_model_sss_sequence(int group, int nid2, int subframe5, int *d)
{
    int s_tilde[31], c_tilde[31], z_tilde[31];
    int q_prime = group / 30;
    int q = (group + q_prime * (q_prime + 1) / 2) / 30;
    int m_prime = group + q * (q + 1) / 2;
    int m0 = m_prime % 31;
    int m1 = (m0 + m_prime / 31 + 1) % 31;
    int n;

    m_sequence(1 << 2, s_tilde);
    m_sequence(1 << 3, c_tilde);
    m_sequence((1 << 4) | (1 << 2) | (1 << 1), z_tilde);

    for (n = 0; n < 31; n++) {
        int s0 = s_tilde[(n + m0) % 31];
        int s1 = s_tilde[(n + m1) % 31];
        int c0 = c_tilde[(n + nid2) % 31];
        int c1 = c_tilde[(n + nid2 + 3) % 31];
        int z_m0 = z_tilde[(n + m0 % 8) % 31];
        int z_m1 = z_tilde[(n + m1 % 8) % 31];

        if (!subframe5) {
            d[2 * n] = s0 * c0;
            d[2 * n + 1] = s1 * c1 * z_m0;
        } else {
            d[2 * n] = s1 * c0;
            d[2 * n + 1] = s0 * c1 * z_m1;
        }
    }
}

static unsigned half_frame_time(unsigned time)
{
    unsigned tf = time & 0x7ffff;

    return tf < SSS_HALF_FRAME_TS ? tf : tf - SSS_HALF_FRAME_TS;
}

typedef struct {
    int sss_first, sss_len, pss_first;
    int16_t sss[MQR_MODEL_ANTENNAS][196][2];
    int16_t pss[MQR_MODEL_ANTENNAS][128][2];
    unsigned capture_time;
    int end_instant;
} capture_t;

static int16_t sat16(int64_t v)
{
    if (v > 32767)
        return 32767;
    if (v < -32768)
        return -32768;
    return (int16_t)v;
}

static void derotate(int x_word, int fhyp, int offset, int16_t *out)
{
    int64_t xi = (int16_t)(x_word & 0xffff);
    int64_t xq = (int16_t)((unsigned)x_word >> 16);
    int64_t ri = 16384, rq = 0;

    if (fhyp == 2) {
        ri = rotation_re[offset];
        rq = rotation_im[offset];
    } else if (fhyp == 0) {
        ri = rotation_re[offset];
        rq = -rotation_im[offset];
    }
    out[0] = sat16((xi * ri - xq * rq + 8192) >> 14);
    out[1] = sat16((xi * rq + xq * ri + 8192) >> 14);
}

/* returns the instant after the capture, or -1 when the samples end first */
static int run_capture(int num_antennas, int num_instants, const unsigned int *samples,
                       const unsigned int *times, int first_instant, int tdd,
                       const mqr_pss_cand_t *cand, capture_t *cap)
{
    unsigned t = cand->time;
    int i, a;
    int open = 0;

    cap->sss_first = (int)(((t + SSS_HALF_FRAME_TS - (tdd ? 7680 : 2560)) % SSS_HALF_FRAME_TS) >> 4);
    cap->sss_len = tdd ? 196 : 151;
    cap->pss_first = (int)(t >> 4);

    for (i = first_instant; i < num_instants; i++) {
        int idx = (int)(half_frame_time(times[i]) >> 4);
        int o_sss, o_pss;

        if (!open) {
            if (idx != cap->sss_first)
                continue;
            open = 1;
        }
        o_sss = (idx - cap->sss_first + SSS_INDICES) % SSS_INDICES;
        o_pss = (idx - cap->pss_first + SSS_INDICES) % SSS_INDICES;
        for (a = 0; a < num_antennas; a++) {
            int word = (int)samples[(size_t)i * num_antennas + a];

            if (o_sss < cap->sss_len)
                derotate(word, cand->fhyp, o_sss, cap->sss[a][o_sss]);
            if (o_pss < 128)
                derotate(word, cand->fhyp, o_pss, cap->pss[a][o_pss]);
        }
        if (o_pss == 0)
            cap->capture_time = times[i] & 0x7ffff;
        if (o_pss == 127) {
            cap->end_instant = i;
            return i + 1;
        }
    }
    return -1;
}

/* smallest s that brings every value into -limit to limit - 1 */
static int fit_shift(const int64_t *v, int count, int64_t limit)
{
    int s = 0, i;

    for (i = 0; i < count; i++)
        while ((v[i] >> s) < -limit || (v[i] >> s) > limit - 1)
            s++;
    return s;
}

static int freq_estimate(int num_antennas, int root, int16_t pss[][128][2])
{
    int taps_i[128], taps_q[128];
    int64_t half[MQR_MODEL_ANTENNAS * 4];
    int64_t v[2] = {0, 0};
    int a, h, m, s, z, e;

    mqr_model_pss_replica(root, 1, taps_i, taps_q);

    /* half sums against the replica */
    for (a = 0; a < num_antennas; a++) {
        for (h = 0; h < 2; h++) {
            int64_t sum_re = 0, sum_im = 0;

            for (m = 64 * h; m < 64 * h + 64; m++) {
                int64_t xi = pss[a][m][0], xq = pss[a][m][1];

                sum_re += xi * taps_i[m] - xq * taps_q[m];
                sum_im += xi * taps_q[m] + xq * taps_i[m];
            }
            half[4 * a + 2 * h] = sum_re;
            half[4 * a + 2 * h + 1] = sum_im;
        }
    }
    s = fit_shift(half, 4 * num_antennas, (int64_t)1 << 17);

    /* second half times the conjugate of the first */
    for (a = 0; a < num_antennas; a++) {
        int64_t ar = half[4 * a] >> s, ai = half[4 * a + 1] >> s;
        int64_t br = half[4 * a + 2] >> s, bi = half[4 * a + 3] >> s;

        v[0] += br * ar + bi * ai;
        v[1] += bi * ar - br * ai;
    }
    s = fit_shift(v, 2, (int64_t)1 << 23);
    z = mqr_model_trk_angle((int32_t)(v[0] >> s), (int32_t)(v[1] >> s));

    e = (z + 2048) >> 12;
    if (e < -SSS_EST_LIMIT)
        e = -SSS_EST_LIMIT;
    if (e > SSS_EST_LIMIT)
        e = SSS_EST_LIMIT;
    return e;
}

int mqr_model_sss_freq_est(int num_antennas, int root, const unsigned int *window)
{
    static int16_t pss[MQR_MODEL_ANTENNAS][128][2];
    int a, m;

    for (a = 0; a < num_antennas; a++) {
        for (m = 0; m < 128; m++) {
            pss[a][m][0] = (int16_t)(window[a * 128 + m] & 0xffff);
            pss[a][m][1] = (int16_t)(window[a * 128 + m] >> 16);
        }
    }
    return freq_estimate(num_antennas, root, pss);
}

/* bin shift of a capture from the power of its derotated PSS windows (SSS detector, Level) */
static int level_shift(int num_antennas, int16_t pss[][128][2])
{
    uint64_t power = 0;
    int a, m, top = 0;

    for (a = 0; a < num_antennas; a++)
        for (m = 0; m < 128; m++)
            power += (uint64_t)((int64_t)pss[a][m][0] * pss[a][m][0]) +
                     (uint64_t)((int64_t)pss[a][m][1] * pss[a][m][1]);
    while (power >> (top + 1))
        top++;
    return top >> 1 > 1 ? top >> 1 : 1;
}

/* bin b moved by e eighths of a subcarrier, shifted down by t */
static void transform_bin(int16_t window[][2], int b, int e, int t, int64_t *y_re, int64_t *y_im)
{
    int step = ((8 * b + e) % SSS_TWIDDLES + SSS_TWIDDLES) % SSS_TWIDDLES;
    int64_t sum_re = 0, sum_im = 0;
    int m;

    for (m = 0; m < 128; m++) {
        int w = (step * m) % SSS_TWIDDLES;

        sum_re += (int64_t)window[m][0] * twiddle_re[w] - (int64_t)window[m][1] * twiddle_im[w];
        sum_im += (int64_t)window[m][0] * twiddle_im[w] + (int64_t)window[m][1] * twiddle_re[w];
    }
    *y_re = sat((sum_re + ((int64_t)1 << (t - 1))) >> t, 131071);
    *y_im = sat((sum_im + ((int64_t)1 << (t - 1))) >> t, 131071);
}

/* metrics q[g][h][c] of one capture */
static void capture_metrics(int num_antennas, int tdd, int root, capture_t *cap,
                            uint32_t metric[SSS_GROUPS][2][2])
{
    static int sequence[SSS_GROUPS][2][SSS_SEQ_LEN];
    static int sequence_root = -1;
    int64_t g_re[2][SSS_SEQ_LEN], g_im[2][SSS_SEQ_LEN];
    int sss_offset[2];
    int e = freq_estimate(num_antennas, root, cap->pss);
    int t = level_shift(num_antennas, cap->pss);
    int n, a, c, group, h;

    if (sequence_root != root) {
        for (group = 0; group < SSS_GROUPS; group++)
            for (h = 0; h < 2; h++)
                mqr_model_sss_sequence(group, root, h, sequence[group][h]);
        sequence_root = root;
    }
    sss_offset[0] = tdd ? 68 : 23;
    sss_offset[1] = 0;

    for (n = 0; n < SSS_SEQ_LEN; n++) {
        int k = n <= 30 ? n - 31 : n - 30;
        int b = (k + 128) % 128;

        g_re[0][n] = g_im[0][n] = g_re[1][n] = g_im[1][n] = 0;
        for (a = 0; a < num_antennas; a++) {
            int64_t p_re, p_im, h_re, h_im;
            int64_t dr = pss_conj_re[root][n], di = pss_conj_im[root][n];

            transform_bin(cap->pss[a], b, e, t, &p_re, &p_im);
            h_re = sat((p_re * dr - p_im * di + 8192) >> 14, 131071);
            h_im = sat((p_re * di + p_im * dr + 8192) >> 14, 131071);
            for (c = 0; c < 2; c++) {
                int64_t s_re, s_im;

                transform_bin(&cap->sss[a][sss_offset[c]], b, e, t, &s_re, &s_im);
                /* conj(h) times y */
                g_re[c][n] += (h_re * s_re + h_im * s_im + 8192) >> 14;
                g_im[c][n] += (h_re * s_im - h_im * s_re + 8192) >> 14;
            }
        }
    }

    for (group = 0; group < SSS_GROUPS; group++) {
        for (h = 0; h < 2; h++) {
            for (c = 0; c < 2; c++) {
                int64_t z_re = 0, z_im = 0, zs_re, zs_im;
                uint64_t q;

                for (n = 0; n < SSS_SEQ_LEN; n++) {
                    z_re += sequence[group][h][n] * g_re[c][n];
                    z_im += sequence[group][h][n] * g_im[c][n];
                }
                zs_re = sat(z_re >> 6, 8388607);
                zs_im = sat(z_im >> 6, 8388607);
                q = (uint64_t)(zs_re * zs_re + zs_im * zs_im) >> 14;
                metric[group][h][c] = q > SSS_METRIC_MAX ? SSS_METRIC_MAX : (uint32_t)q;
            }
        }
    }
}

/* outcome of every candidate of the last detection, for the monitor's failure report */
typedef struct {
    uint32_t mb;
    uint64_t ms;
    int group, half, cp, passed, captures;
    unsigned capture_time[SSS_MAX_CAPTURES];
    int estimate[SSS_MAX_CAPTURES];
    int end_instant[SSS_MAX_CAPTURES];
} sss_trace_t;

static sss_trace_t trace[8];
static int trace_count;

void mqr_sss_detect(int num_antennas, int tdd, int halfframes, int num_instants, const unsigned int *samples,
                    const unsigned int *times, int start_instant, int num_cands,
                    const mqr_pss_cand_t *cands, mqr_sss_result_t *result)
{
    static capture_t cap[SSS_MAX_CAPTURES];
    static uint32_t metric[SSS_MAX_CAPTURES][SSS_GROUPS][2][2];
    int captures = halfframes < 2 ? 2 : (halfframes > SSS_MAX_CAPTURES ? SSS_MAX_CAPTURES : halfframes);
    int arm_delay = 23937 * num_antennas + 5475;
    int next = start_instant;
    uint32_t best_metric = 0;
    int best_found = 0;
    int k, i;

    if (!tables_ready)
        build_tables();
    memset(result, 0, sizeof *result);
    memset(trace, 0, sizeof trace);
    trace_count = 0;

    for (k = 0; k < num_cands; k++) {
        uint32_t combined, mb = 0;
        uint64_t ms = 0;
        int f[SSS_MAX_CAPTURES];
        int g, h, c, best_g = 0, best_h = 0, best_c = 0;

        for (i = 0; i < captures; i++) {
            int delay = arm_delay + (i == 0 && k > 0 ? 1 : 0);

            if (k > 0 || i > 0)
                next = cap[i ? i - 1 : captures - 1].end_instant +
                       (delay + SSS_CYCLES_PER_INSTANT - 1) / SSS_CYCLES_PER_INSTANT;
            memset(&cap[i], 0, sizeof cap[i]);
            next = run_capture(num_antennas, num_instants, samples, times, next, tdd, &cands[k],
                               &cap[i]);
            if (next < 0) {
                result->found = -1;
                return;
            }
            capture_metrics(num_antennas, tdd, cands[k].root, &cap[i], metric[i]);
            if (k < 8) {
                trace[k].captures = i + 1;
                trace[k].capture_time[i] = cap[i].capture_time;
                trace[k].estimate[i] = freq_estimate(num_antennas, cands[k].root, cap[i].pss);
                trace[k].end_instant[i] = cap[i].end_instant;
            }
            f[i] = (cap[0].capture_time >= SSS_HALF_FRAME_TS) != (cap[i].capture_time >= SSS_HALF_FRAME_TS);
        }

        for (g = 0; g < SSS_GROUPS; g++) {
            for (h = 0; h < 2; h++) {
                for (c = 0; c < 2; c++) {
                    uint64_t sum = 0;

                    /* every metric is positive, so clamping each add equals clamping the total */
                    for (i = 0; i < captures; i++)
                        sum += metric[i][g][h ^ f[i]][c];
                    combined = sum > SSS_METRIC_MAX ? SSS_METRIC_MAX : (uint32_t)sum;
                    ms += combined;
                    if (combined > mb) {
                        mb = combined;
                        best_g = g;
                        best_h = h;
                        best_c = c;
                    }
                }
            }
        }

        if (k < 8) {
            trace[k].mb = mb;
            trace[k].ms = ms;
            trace[k].group = best_g;
            trace[k].half = best_h;
            trace[k].cp = best_c;
            trace[k].passed = mb > 0 && 128ull * mb >= ms;
            trace_count = k + 1;
        }
        if (mb > 0 && 128ull * mb >= ms && (!best_found || mb > best_metric)) {
            static const unsigned distance[2][2] = {{13312, 13312}, {35264, 36352}};
            unsigned d = distance[tdd ? 1 : 0][best_c];

            best_found = 1;
            best_metric = mb;
            result->found = 1;
            result->cell_id = 3 * best_g + cands[k].root;
            result->cp_ext = best_c;
            result->metric = mb;
            result->frame_time = (unsigned)(((int64_t)cap[0].capture_time - d -
                                             (int64_t)SSS_HALF_FRAME_TS * best_h +
                                             2 * SSS_FRAME_TS) % SSS_FRAME_TS);
        }
    }
}

/* trace of candidate k of the last detection: Mb, Ms (low and high word), group, half-frame,
   CP, passed, captures, then per capture its time, estimate and last instant; 0 when k was
   not measured */
int mqr_model_sss_trace(int k, unsigned int *words)
{
    int i;

    memset(words, 0, 32 * sizeof *words);
    if (k < 0 || k >= trace_count)
        return 0;
    words[0] = trace[k].mb;
    words[1] = (unsigned int)trace[k].ms;
    words[2] = (unsigned int)(trace[k].ms >> 32);
    words[3] = (unsigned int)trace[k].group;
    words[4] = (unsigned int)trace[k].half;
    words[5] = (unsigned int)trace[k].cp;
    words[6] = (unsigned int)trace[k].passed;
    words[7] = (unsigned int)trace[k].captures;
    for (i = 0; i < trace[k].captures; i++) {
        words[8 + 3 * i] = trace[k].capture_time[i];
        words[9 + 3 * i] = (unsigned int)trace[k].estimate[i];
        words[10 + 3 * i] = (unsigned int)trace[k].end_instant[i];
    }
    return 1;
}
