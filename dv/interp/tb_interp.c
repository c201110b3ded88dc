#include <stdint.h>
#include "mqr_model.h"

/* the bench's estimate store: every read address {port, slot, m} holds a value per
   antenna, with magnitudes and exponents that differ from slot to slot. Slots 1
   and 2 of port 0 hold values near full scale whose signs alternate with m and
   between the two slots (slot 2 not on the last antenna), so that the extrapolation past the last CRS symbol and
   past the band edge reaches the largest sums. Their top 18 bits are ones, so
   that with an amplitude of a power of two a channel value rounds up to 2^17 at
   the first exponent tried and the exponent is raised by one. On the last
   antenna, slot 3 of ports 0 and 1 holds zeros at the top exponent and slot 2
   values far below it, which holds the channel exponent at its lower bound with
   nonzero values */
static uint32_t mix(uint32_t x)
{
    x ^= x >> 16;
    x *= 0x7feb352dU;
    x ^= x >> 15;
    x *= 0x846ca68bU;
    x ^= x >> 16;
    return x;
}

static int held_slot(int port_slot, int antenna)
{
    return antenna == 3 && (port_slot == 3 || port_slot == 7);
}

static int low_slot(int port_slot, int antenna)
{
    return antenna == 3 && (port_slot == 2 || port_slot == 6);
}

int tb_interp_estimate(int addr, int antenna, int part)
{
    uint32_t word = mix((uint32_t)(addr * 8 + antenna * 2 + part) + 0x1234U);
    int32_t value = (int32_t)(word << 8) >> 8;
    int port_slot = addr >> 8;

    if (held_slot(port_slot, antenna))
        return 0;
    if (!low_slot(port_slot, antenna) && (port_slot == 1 || port_slot == 2)) {
        int32_t near_full = (1 << 23) - 1 - (int32_t)(word & 0x1fU);

        return ((addr & 1) ^ (port_slot == 1)) ? -near_full - 1 : near_full;
    }
    return value >> (port_slot % 9);
}

/* a spread of seven around a base per antenna, one slot (port 1, slot 3) far
   below on every antenna but the last, whose tap then shifts almost to its
   sign, the full-scale slots of port 0 above the spread, and one slot (port 3,
   slot 1) of the last antenna at the top of the range */
int tb_interp_exponent(int addr, int antenna)
{
    int base = antenna * 8 - 16;
    int port_slot = addr >> 8;

    if (held_slot(port_slot, antenna))
        return 20;
    if (low_slot(port_slot, antenna))
        return -14;
    if (port_slot == 7)
        return -32;
    if (port_slot == 13 && antenna == 3)
        return 20;
    if (port_slot == 1 || port_slot == 2)
        return base + 4;
    return base + ((addr >> 8) * 5 + antenna) % 7 - 3;
}

int tb_interp_noise(int addr)
{
    return (addr >> 8) * 1000 + 17;
}

/* the model's channel of one RE from the same store: h_re and h_im indexed
   antenna * 4 + port, h_exp per antenna, and held per antenna when h_exp is
   at its lower bound, max(E_max - 23, -32) with E_max the largest exponent
   of the antenna's taps */
void tb_interp_expected(int num_antennas, int sc, int sym, int cpext, int cell_id, int bw, int nsym,
                        int ctx_number, int ports_code, int scheme, int pa, int pb, int *h_re, int *h_im,
                        int *h_exp, int *held, int *noise)
{
    mqr_interp_in_t in = {0};
    mqr_interp_out_t out;
    int ports = mqr_model_ports(ports_code);
    int a, p, t;

    in.sc = sc;
    in.sym = sym;
    in.cpext = cpext;
    in.cell_id = cell_id;
    in.bw = bw;
    in.ports_code = ports_code;
    in.scheme = scheme;
    in.pa = pa;
    in.pb = pb;
    *noise = 0;
    for (p = 0; p < MQR_MODEL_PORTS; p++) {
        mqr_model_interp_taps(p / 2, cpext, nsym, ctx_number, sym, MQR_INTERP_EXTRAPOLATE, &in.taps[p]);
        if (p >= ports)
            continue;
        for (t = 0; t < in.taps[p].count; t++) {
            int k0 = mqr_model_interp_k0(p, cell_id, cpext, in.taps[p].sym[t]);
            int m, tt, d, addr;

            mqr_model_interp_bracket(mqr_model_nrb(bw), k0, sc, &m, &tt, &d);
            addr = (p << 10) | (in.taps[p].slot[t] << 8) | m;
            if (p == 0 && t == 0)
                *noise = tb_interp_noise(addr);
            for (a = 0; a < num_antennas; a++) {
                in.exp[a][p][t] = tb_interp_exponent(addr, a);
                in.h0_re[a][p][t] = tb_interp_estimate(addr, a, 0);
                in.h0_im[a][p][t] = tb_interp_estimate(addr, a, 1);
                in.h1_re[a][p][t] = tb_interp_estimate(addr + 1, a, 0);
                in.h1_im[a][p][t] = tb_interp_estimate(addr + 1, a, 1);
            }
        }
    }
    mqr_model_interp(&in, num_antennas, &out);
    for (a = 0; a < MQR_MODEL_ANTENNAS; a++) {
        int e_max = -32;

        for (p = 0; p < ports && a < num_antennas; p++) {
            for (t = 0; t < in.taps[p].count; t++) {
                if (in.exp[a][p][t] > e_max)
                    e_max = in.exp[a][p][t];
            }
        }
        h_exp[a] = a < num_antennas ? out.h_exp[a] : 0;
        held[a] = a < num_antennas && out.h_exp[a] == (e_max - 23 < -32 ? -32 : e_max - 23);
        for (p = 0; p < MQR_MODEL_PORTS; p++) {
            h_re[a * 4 + p] = a < num_antennas ? out.h_re[a][p] : 0;
            h_im[a * 4 + p] = a < num_antennas ? out.h_im[a][p] : 0;
        }
    }
}
