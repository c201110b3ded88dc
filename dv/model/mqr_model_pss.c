#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mqr_model.h"

#define PSS_TAPS 128
#define PSS_REPLICAS 9
#define PSS_INDICES 9600
#define PSS_HALF_FRAME_TS 153600
#define PSS_METRIC_MAX ((1u << 24) - 1)

static const int zc_root[3] = {25, 29, 34};
static const double freq_hyp[3] = {-9000.0, 0.0, 9000.0};

static int replica_i[PSS_REPLICAS][PSS_TAPS];
static int replica_q[PSS_REPLICAS][PSS_TAPS];
static int replica_ready;

static int round_half_away(double v)
{
    return v >= 0.0 ? (int)floor(v + 0.5) : -(int)floor(-v + 0.5);
}

static void build_replicas(void)
{
    static double hr[PSS_REPLICAS][PSS_TAPS], hi[PSS_REPLICAS][PSS_TAPS];
    double peak = 0.0;
    int root, fhyp, n, m;

    for (root = 0; root < 3; root++) {
        double pr[PSS_TAPS], pi[PSS_TAPS];
        int u = zc_root[root];

        for (m = 0; m < PSS_TAPS; m++) {
            pr[m] = 0.0;
            pi[m] = 0.0;
            for (n = 0; n < 62; n++) {
                double zc_phase = (n <= 30) ? -M_PI * u * n * (n + 1) / 63.0
                                            : -M_PI * u * (n + 1) * (n + 2) / 63.0;
                int k = (n <= 30) ? n - 31 : n - 30;
                double phase = zc_phase + 2.0 * M_PI * k * m / 128.0;

                pr[m] += cos(phase);
                pi[m] += sin(phase);
            }
        }

        for (fhyp = 0; fhyp < 3; fhyp++) {
            int j = 3 * root + fhyp;

            for (n = 0; n < PSS_TAPS; n++) {
                double rot = -2.0 * M_PI * freq_hyp[fhyp] * n / 1.92e6;
                double cr = cos(rot), ci = sin(rot);

                /* conj(p) times the rotation */
                hr[j][n] = pr[n] * cr + pi[n] * ci;
                hi[j][n] = pr[n] * ci - pi[n] * cr;
                if (fabs(hr[j][n]) > peak)
                    peak = fabs(hr[j][n]);
                if (fabs(hi[j][n]) > peak)
                    peak = fabs(hi[j][n]);
            }
        }
    }

    for (m = 0; m < PSS_REPLICAS; m++) {
        for (n = 0; n < PSS_TAPS; n++) {
            replica_i[m][n] = round_half_away(hr[m][n] * 127.0 / peak);
            replica_q[m][n] = round_half_away(hi[m][n] * 127.0 / peak);
        }
    }
    replica_ready = 1;
}

void mqr_model_pss_replica(int root, int fhyp, int *taps_i, int *taps_q)
{
    int n;

    if (!replica_ready)
        build_replicas();
    for (n = 0; n < PSS_TAPS; n++) {
        taps_i[n] = replica_i[3 * root + fhyp][n];
        taps_q[n] = replica_q[3 * root + fhyp][n];
    }
}

static int sat18(int64_t v)
{
    if (v > 131071)
        return 131071;
    if (v < -131071)
        return -131071;
    return (int)v;
}

void mqr_pss_corr(const unsigned int window[128], int root, int fhyp, int *corr_i, int *corr_q)
{
    int j = 3 * root + fhyp;
    int64_t sum_i = 0, sum_q = 0;
    int n;

    if (!replica_ready)
        build_replicas();
    for (n = 0; n < PSS_TAPS; n++) {
        int64_t xi = (int16_t)(window[n] & 0xffff);
        int64_t xq = (int16_t)(window[n] >> 16);

        sum_i += xi * replica_i[j][n] - xq * replica_q[j][n];
        sum_q += xi * replica_q[j][n] + xq * replica_i[j][n];
    }

    /* arithmetic shift is floor division */
    *corr_i = sat18(sum_i >= 0 ? sum_i >> 11 : -((-sum_i + 2047) >> 11));
    *corr_q = sat18(sum_q >= 0 ? sum_q >> 11 : -((-sum_q + 2047) >> 11));
}

static unsigned half_frame_time(unsigned time)
{
    unsigned tf = time & 0x7ffff;

    return tf < PSS_HALF_FRAME_TS ? tf : tf - PSS_HALF_FRAME_TS;
}

typedef struct {
    int valid;
    int prev_valid;
    uint32_t prev;
    uint32_t cur;
    unsigned cur_time;
    int cur_fhyp;
    int count;
    uint32_t first[2];
    unsigned first_time[2];
    int first_fhyp[2];
} peak_filter_t;

static void insert_candidate(mqr_pss_cand_t *list, int *size, const mqr_pss_cand_t *peak)
{
    int pos = *size;
    int i;

    while (pos > 0 && list[pos - 1].metric < peak->metric)
        pos--;
    if (pos >= 8)
        return;
    for (i = (*size < 8 ? *size : 7); i > pos; i--)
        list[i] = list[i - 1];
    list[pos] = *peak;
    if (*size < 8)
        (*size)++;
}

/* one value into the three-value window of its root */
static void filter_push(peak_filter_t *f, int root, uint32_t value, unsigned time, int fhyp,
                        mqr_pss_cand_t *list, int *size)
{
    if (f->valid && f->prev_valid && f->cur > f->prev && f->cur >= value) {
        mqr_pss_cand_t peak;

        peak.root = root;
        peak.time = f->cur_time;
        peak.fhyp = f->cur_fhyp;
        peak.metric = f->cur;
        insert_candidate(list, size, &peak);
    }
    f->prev = f->cur;
    f->prev_valid = f->valid;
    f->cur = value;
    f->cur_time = time;
    f->cur_fhyp = fhyp;
    f->valid = 1;
}

int mqr_pss_search(int num_antennas, int num_instants, const unsigned int *samples,
                   const unsigned int *times, int start_instant, int halfframes, int thresh,
                   mqr_pss_cand_t cand[8])
{
    static uint32_t metric_mem[PSS_INDICES][3];
    static uint8_t fhyp_mem[PSS_INDICES][3];
    unsigned int window[PSS_TAPS];
    peak_filter_t filter[3];
    mqr_pss_cand_t list[8];
    int list_size = 0;
    int total = halfframes ? halfframes : 1;
    int half_frame = -1;
    int prev_idx = -1;
    uint64_t noise = 0;
    uint64_t floor_value;
    int instant, root, fhyp, a, n, sent;

    memset(metric_mem, 0, sizeof metric_mem);
    memset(fhyp_mem, 0, sizeof fhyp_mem);
    memset(filter, 0, sizeof filter);

    for (instant = 0; instant < num_instants; instant++) {
        unsigned th = half_frame_time(times[instant]);
        int idx = (int)(th >> 4);
        int wrap = prev_idx >= 0 && idx < prev_idx;
        uint32_t v[3];
        int best[3];

        prev_idx = idx;
        if (instant < start_instant)
            continue;
        if (wrap) {
            half_frame++;
            if (half_frame == total)
                break;
        }
        if (half_frame < 0)
            continue;

        /* antenna sum and frequency maximum */
        for (root = 0; root < 3; root++) {
            uint64_t s[3];

            for (fhyp = 0; fhyp < 3; fhyp++) {
                s[fhyp] = 0;
                for (a = 0; a < num_antennas; a++) {
                    int ci, cq;

                    for (n = 0; n < PSS_TAPS; n++) {
                        int src = instant - (PSS_TAPS - 1) + n;

                        window[n] = src >= 0 ? samples[(size_t)src * num_antennas + a] : 0;
                    }
                    mqr_pss_corr(window, root, fhyp, &ci, &cq);
                    s[fhyp] += ((uint64_t)((int64_t)ci * ci + (int64_t)cq * cq)) >> 14;
                }
            }
            best[root] = 0;
            for (fhyp = 1; fhyp < 3; fhyp++)
                if (s[fhyp] > s[best[root]])
                    best[root] = fhyp;
            v[root] = (uint32_t)s[best[root]];
        }

        /* half-frame memory */
        for (root = 0; root < 3; root++) {
            uint64_t acc = half_frame == 0 ? v[root] : (uint64_t)metric_mem[idx][root] + v[root];

            metric_mem[idx][root] = acc > PSS_METRIC_MAX ? PSS_METRIC_MAX : (uint32_t)acc;
            fhyp_mem[idx][root] = (uint8_t)best[root];
        }

        /* final pass */
        if (half_frame == total - 1) {
            unsigned time = (th + PSS_HALF_FRAME_TS - 2032) % PSS_HALF_FRAME_TS;

            for (root = 0; root < 3; root++) {
                peak_filter_t *f = &filter[root];
                uint32_t value = metric_mem[idx][root];

                if (f->count < 2) {
                    f->first[f->count] = value;
                    f->first_time[f->count] = time;
                    f->first_fhyp[f->count] = fhyp_mem[idx][root];
                }
                f->count++;
                noise += value;
                filter_push(f, root, value, time, fhyp_mem[idx][root], list, &list_size);
            }
        }
    }

    if (half_frame < total)
        return -1;

    /* circular tail, root by root */
    for (root = 0; root < 3; root++) {
        peak_filter_t *f = &filter[root];
        int i;

        for (i = 0; i < 2 && i < f->count; i++)
            filter_push(f, root, f->first[i], f->first_time[i], f->first_fhyp[i], list,
                        &list_size);
    }

    floor_value = (noise * 73) >> 21;
    sent = 0;
    while (sent < list_size && 16ull * list[sent].metric >= (uint64_t)thresh * floor_value) {
        cand[sent] = list[sent];
        sent++;
    }
    return sent;
}
