"""Floating-point model of the receive path from the windowed samples to the
equalized points, for 20 MHz, normal CP and FDD."""

import functools

import numpy as np

NRB = 100
FFT_SIZE = 2048
NSC = 12 * NRB
HALF = NSC // 2
NUM_CRS = 2 * NRB
SYMBOLS = 14
SLOT_SYMBOLS = 7
# fraction bits of the windowed samples and of the bins and CRS REs, below the 16-bit input's LSB
COND_FRAC = 3
BIN_FRAC = 6

PA_DB = (-6.0, -10.0 * np.log10(3.0), -3.0, -10.0 * np.log10(1.5), 0.0, 1.0, 2.0, 3.0)
RATIO_ONE_PORT = (1.0, 4.0 / 5.0, 3.0 / 5.0, 2.0 / 5.0)
RATIO_MULTI_PORT = (5.0 / 4.0, 1.0, 3.0 / 4.0, 1.0 / 2.0)

# CRS symbols of each port group in a normal-CP subframe
CRS_SYMBOLS = ((0, 4, 7, 11), (1, 8))

SCHEME_SINGLE = 0
SCHEME_TXDIV = 1
SCHEME_CLSM = 2
SCHEME_OLSM = 3


def signed_frequency(sc):
    """Signed frequency ks of subcarrier sc, DC skipped."""
    sc = np.asarray(sc)
    return np.where(sc < HALF, sc - HALF, sc - HALF + 1)


def bins_of_symbol(samples, adv):
    """FFT of one window, mapped to subcarriers, with the window ramp removed."""
    spectrum = np.fft.fft(samples, FFT_SIZE)
    used = np.concatenate((spectrum[FFT_SIZE - HALF:], spectrum[1:HALF + 1]))
    ks = signed_frequency(np.arange(NSC))
    return used * np.exp(2j * np.pi * ks * adv / FFT_SIZE)


@functools.lru_cache(maxsize=None)
def gold(c_init, length):
    """Pseudo-random sequence c(n) of 3GPP TS 36.211, section 7.2."""
    nc = 1600
    total = length + nc
    x1 = np.zeros(total + 31, dtype=np.uint8)
    x2 = np.zeros(total + 31, dtype=np.uint8)
    x1[0] = 1
    for i in range(31):
        x2[i] = (c_init >> i) & 1
    for n in range(total):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    return (x1[nc:nc + length] ^ x2[nc:nc + length]).astype(np.int64)


@functools.lru_cache(maxsize=None)
def crs_sequence(cell_id, sf, sym):
    """Unit-power CRS symbols r(m), m = 0 to 2 NRB - 1, of one CRS symbol."""
    ns = 2 * sf + sym // SLOT_SYMBOLS
    l = sym % SLOT_SYMBOLS
    c_init = (2 ** 10 * (7 * (ns + 1) + l + 1) * (2 * cell_id + 1) + 2 * cell_id + 1) % 2 ** 31
    c = gold(c_init, 4 * 110)
    m = np.arange(NUM_CRS) + 110 - NRB
    return ((1 - 2 * c[2 * m]) + 1j * (1 - 2 * c[2 * m + 1])) / np.sqrt(2.0)


def crs_ports(sym, ports):
    """Ports with a CRS in symbol sym of the subframe."""
    l = sym % SLOT_SYMBOLS
    if l in (0, 4):
        return [p for p in (0, 1) if p < ports]
    if l == 1 and ports == 4:
        return [2, 3]
    return []


def crs_shift(port, sf, sym):
    """Frequency shift v of a port's CRS in symbol sym."""
    ns = 2 * sf + sym // SLOT_SYMBOLS
    l = sym % SLOT_SYMBOLS
    if port == 0:
        return 0 if l == 0 else 3
    if port == 1:
        return 3 if l == 0 else 0
    if port == 2:
        return 3 * (ns % 2)
    return (3 + 3 * (ns % 2)) % 6


def crs_offset(cell_id, port, sf, sym):
    return (crs_shift(port, sf, sym) + cell_id % 6) % 6


def ls_estimates(bins, cell_id, sf, sym, ports):
    """LS estimates per port of a CRS symbol: {port: array [antenna, m]}."""
    r = crs_sequence(cell_id, sf, sym)
    estimates = {}
    for p in crs_ports(sym, ports):
        k0 = crs_offset(cell_id, p, sf, sym)
        estimates[p] = bins[:, 6 * np.arange(NUM_CRS) + k0] * np.conj(r)
    return estimates


def noise_variance(estimates):
    """Noise variance of a CRS symbol from the second differences of its estimates."""
    total = 0.0
    count = 0
    for h in estimates.values():
        second = h[:, :-2] - 2.0 * h[:, 1:-1] + h[:, 2:]
        total += np.sum(np.abs(second) ** 2)
        count += second.size
    return total / (6.0 * count)


def bracket(sc, k0):
    """Lower CRS index m, distance t and bracket length d of subcarrier sc."""
    sc = np.asarray(sc)
    q = sc // 6
    r = sc - 6 * q
    m = np.where(r >= k0, q, q - 1)
    t = np.where(r >= k0, r - k0, r - k0 + 6)
    below = m < 0
    m = np.where(below, 0, m)
    t = np.where(below, r - k0, t)
    above = m > NUM_CRS - 2
    m = np.where(above, NUM_CRS - 2, m)
    t = np.where(above, t + 6, t)
    dc = m == NRB - 1
    d = np.where(dc, 7, 6)
    t = np.where(dc & (sc >= HALF), t + 1, t)
    return m, t, d


def frequency_interpolate(h, sc, k0):
    """Channel of subcarriers sc from the estimates h [antenna, m] of one port."""
    m, t, d = bracket(sc, k0)
    w1 = t / d
    return (1.0 - w1) * h[:, m] + w1 * h[:, m + 1]


def time_taps(sym, group, ports, rule="interpolate"):
    """CRS symbols and weights of the taps of a data symbol for one port group.

    rule "interpolate" is the linear rule with extrapolation after the last CRS
    symbol; rule "hold" takes the most recent CRS symbol of the port in the
    subframe, as the release does.
    """
    positions = [p for p in CRS_SYMBOLS[group] if p < SYMBOLS]
    if rule == "hold":
        slot = sym // SLOT_SYMBOLS
        l = sym % SLOT_SYMBOLS
        if group == 0:
            return [(SLOT_SYMBOLS * slot + (4 if l >= 4 else 0), 1.0)]
        return [(SLOT_SYMBOLS * slot + 1 if l >= 1 else 1, 1.0)]
    if sym in positions:
        return [(sym, 1.0)]
    n = len(positions)
    for i in range(n - 1):
        if positions[i] < sym < positions[i + 1]:
            tau = (sym - positions[i]) / (positions[i + 1] - positions[i])
            return [(positions[i], 1.0 - tau), (positions[i + 1], tau)]
    if sym > positions[-1] and n >= 2:
        tau = (sym - positions[-2]) / (positions[-1] - positions[-2])
        return [(positions[-2], 1.0 - tau), (positions[-1], tau)]
    return [(positions[0], 1.0)]


def amplitude(ports, scheme, pa, pb, sym):
    """PDSCH-to-CRS amplitude ratio of a data symbol, with the four-port diversity doubling."""
    l = sym % SLOT_SYMBOLS
    crs_symbol = l == 0 or l == 4 or (ports == 4 and l == 1)
    ratio = 1.0
    if crs_symbol:
        ratio = RATIO_ONE_PORT[pb] if ports == 1 else RATIO_MULTI_PORT[pb]
    g = 2.0 if ports == 4 and scheme == SCHEME_TXDIV else 1.0
    return np.sqrt(10.0 ** (PA_DB[pa] / 10.0) * g * ratio)


def channel_of_symbol(estimates, noise, cell_id, sf, sym, sc, ports, scheme, pa, pb, rule="interpolate"):
    """Channel [antenna, port, RE] and noise variance for the REs sc of data symbol sym.

    estimates maps a CRS symbol to its {port: [antenna, m]} estimates and noise
    maps it to its noise variance.
    """
    sc = np.asarray(sc)
    num_antennas = next(iter(estimates[0].values())).shape[0]
    h = np.zeros((num_antennas, 4, sc.size), dtype=complex)
    for p in range(ports):
        group = 0 if p < 2 else 1
        for crs_sym, weight in time_taps(sym, group, ports, rule):
            k0 = crs_offset(cell_id, p, sf, crs_sym)
            h[:, p, :] += weight * frequency_interpolate(estimates[crs_sym][p], sc, k0)
    h *= amplitude(ports, scheme, pa, pb, sym)
    first_tap = time_taps(sym, 0, ports, rule)[0][0]
    return h, noise[first_tap]


def sfbc_equalize(h, y, noise, ports):
    """SFBC or SFBC-FSTD on consecutive RE pairs.

    h is [RE, antenna, port], y is [RE, antenna] and noise [RE]; returns the
    symbols and the SINR of every RE.
    """
    count = y.shape[0] // 2 * 2
    x = np.zeros(y.shape[0], dtype=complex)
    sinr = np.zeros(y.shape[0])
    pair = np.arange(count // 2)
    if ports == 4:
        port_a = np.where(pair % 2 == 0, 0, 1)
        port_b = np.where(pair % 2 == 0, 2, 3)
    else:
        port_a = np.zeros(pair.size, dtype=int)
        port_b = np.ones(pair.size, dtype=int)
    first = 2 * pair
    second = first + 1
    ha0 = h[first, :, port_a]
    hb0 = h[first, :, port_b]
    ha1 = h[second, :, port_a]
    hb1 = h[second, :, port_b]
    y0 = y[first]
    y1 = y[second]
    n0 = np.sum(np.conj(ha0) * y0 + hb1 * np.conj(y1), axis=1)
    n1 = np.sum(np.conj(ha1) * y1 - hb0 * np.conj(y0), axis=1)
    d = 0.5 * np.sum(np.abs(ha0) ** 2 + np.abs(hb0) ** 2 + np.abs(ha1) ** 2 + np.abs(hb1) ** 2, axis=1)
    x[first] = n0 / d
    x[second] = n1 / d
    sinr[first] = d / noise[first]
    sinr[second] = d / noise[first]
    return x, sinr


def householder(u):
    u = np.asarray(u, dtype=complex).reshape(4, 1)
    return np.eye(4) - 2.0 * (u @ u.conj().T) / (u.conj().T @ u)[0, 0]


S2 = 1.0 / np.sqrt(2.0)
CODEBOOK_4 = (
    ((1, -1, -1, -1), "14", "124", "1234"),
    ((1, -1j, 1, 1j), "12", "123", "1234"),
    ((1, 1, -1, 1), "12", "123", "3214"),
    ((1, 1j, 1, -1j), "12", "123", "3214"),
    ((1, (-1 - 1j) * S2, -1j, (1 - 1j) * S2), "14", "124", "1234"),
    ((1, (1 - 1j) * S2, 1j, (-1 - 1j) * S2), "14", "124", "1234"),
    ((1, (1 + 1j) * S2, -1j, (-1 + 1j) * S2), "13", "134", "1324"),
    ((1, (-1 + 1j) * S2, 1j, (1 + 1j) * S2), "13", "134", "1324"),
    ((1, -1, 1, 1), "12", "124", "1234"),
    ((1, -1j, -1, -1j), "14", "134", "1234"),
    ((1, 1, 1, -1), "13", "123", "1324"),
    ((1, 1j, -1, 1j), "13", "134", "1324"),
    ((1, -1, -1, 1), "12", "123", "1234"),
    ((1, -1, 1, -1), "13", "123", "1324"),
    ((1, 1, -1, -1), "13", "123", "3214"),
    ((1, 1, 1, 1), "12", "123", "1234"),
)


def codebook_4(index, layers):
    u, two, three, four = CODEBOOK_4[index]
    columns = {1: "1", 2: two, 3: three, 4: four}[layers]
    w = householder(u)
    return w[:, [int(c) - 1 for c in columns]] / np.sqrt(layers)


def codebook_2(index, layers):
    if layers == 1:
        return np.array([[1, 1], [1, -1], [1, 1j], [1, -1j]][index], dtype=complex).reshape(2, 1) * S2
    return [np.eye(2) * S2, np.array([[1, 1], [1, -1]]) / 2.0, np.array([[1, 1], [1j, -1j]]) / 2.0][index]


def precoder(ports, scheme, layers, pmi, index):
    """Precoding matrix W(i) D(i) U of RE index i, [port, layer], as 3GPP TS 36.211 scales it."""
    if scheme == SCHEME_CLSM:
        if ports == 2:
            return codebook_2(pmi if layers == 1 else pmi + 1, layers)
        return codebook_4(pmi, layers)
    m = np.arange(layers)
    d = np.diag(np.exp(-2j * np.pi * index * m / layers))
    u = np.exp(-2j * np.pi * np.outer(m, m) / layers) / np.sqrt(layers)
    w = codebook_2(0, 2) if ports == 2 else codebook_4(12 + (index // layers) % 4, layers)
    return w @ d @ u


def mmse_equalize(h, y, noise, ports, scheme, layers, pmi):
    """MMSE with bias removal: symbols [RE, layer] and SINR [RE, layer].

    h is [RE, antenna, port], y is [RE, antenna] and noise [RE]. The RE index
    of the open-loop precoder counts the given REs from 0. Every port sends
    its data at the power of its CRS, so the precoder is scaled by the square
    root of the port count. A layer without channel is void, with symbol and
    SINR 0.
    """
    count = y.shape[0]
    period = 4 * layers if scheme == SCHEME_OLSM else 1
    table = [np.sqrt(ports) * precoder(ports, scheme, layers, pmi, i) for i in range(period)]
    p = np.stack([table[i % period] for i in range(count)])
    heff = np.einsum("rap,rpl->ral", h[:, :, :ports], p)
    gram = np.einsum("ral,ram->rlm", heff.conj(), heff)
    void = np.real(np.diagonal(gram, axis1=1, axis2=2)) == 0.0
    # a void layer is held apart by a unit diagonal, which its zero row and column leave exact for the others
    a = gram + noise[:, None, None] * np.eye(layers) + void[:, :, None] * np.eye(layers)
    inverse = np.linalg.inv(a)
    z = np.einsum("ral,ra->rl", heff.conj(), y)
    estimate = np.einsum("rlm,rm->rl", inverse, z)
    q = noise[:, None] * np.real(np.diagonal(inverse, axis1=1, axis2=2))
    beta = 1.0 - q
    with np.errstate(divide="ignore", invalid="ignore"):
        x = np.where(void, 0.0, estimate / np.where(void, 1.0, beta))
        sinr = np.where(void, 0.0, beta / np.where(void, 1.0, q))
    return x, sinr


def modulation_point(bits, nbits):
    """Unit-power point of 3GPP TS 36.211, section 7.1, bit b(i) in bit i."""
    half = nbits // 2
    levels = []
    for part in (0, 1):
        value = 0.0
        for k in range(half - 1, -1, -1):
            b = (bits >> (part + 2 * k)) & 1
            value = (1 - 2 * b) * (2 ** (half - 1 - k) - value)
        levels.append(value)
    norm = {2: np.sqrt(2.0), 4: np.sqrt(10.0), 6: np.sqrt(42.0), 8: np.sqrt(170.0)}[nbits]
    return (levels[0] + 1j * levels[1]) / norm
