#!/usr/bin/env python3
"""Checks of the NumPy model against direct formulas on small cases."""

import os
import sys
import tempfile

import numpy as np

import accuracy
import mqr_np_model as model

failures = []


def check(condition, what):
    if not condition:
        failures.append(what)
        print("FAIL", what)


def close(a, b, tolerance=1e-9):
    return np.max(np.abs(np.asarray(a) - np.asarray(b))) <= tolerance


# time weights against the values listed with the rule (normal CP)
listed = {
    0: {1: 16384, 2: 32768, 3: 49152, 5: 21845, 6: 43691, 8: 16384, 9: 32768, 10: 49152, 12: 81920, 13: 98304},
    1: {2: 9362, 3: 18725, 4: 28087, 5: 37449, 6: 46811, 7: 56174, 9: 74898, 10: 84261, 11: 93623, 12: 102985,
        13: 112347},
}
for group, values in listed.items():
    for sym, b1 in values.items():
        taps = model.time_taps(sym, group, 4)
        check(len(taps) == 2 and round(65536 * taps[1][1]) == b1 and abs(taps[0][1] + taps[1][1] - 1) < 1e-12,
              f"group {group} symbol {sym}: taps {taps}, later weight {b1}/65536")
for group, positions in enumerate(model.CRS_SYMBOLS):
    for sym in positions:
        check(model.time_taps(sym, group, 4) == [(sym, 1.0)], f"group {group} CRS symbol {sym} is one tap")
check(model.time_taps(0, 1, 4) == [(1, 1.0)], "group 1 symbol 0 holds symbol 1")
check(model.time_taps(13, 1, 4, "hold") == [(8, 1.0)], "hold rule: symbol 13 of ports 2 and 3 uses symbol 8")
check(model.time_taps(7, 1, 4, "hold") == [(1, 1.0)], "hold rule: symbol 7 of ports 2 and 3 uses symbol 1")
check(model.time_taps(6, 0, 2, "hold") == [(4, 1.0)], "hold rule: symbol 6 of ports 0 and 1 uses symbol 4")

# a channel linear in frequency is interpolated exactly, across DC and beyond the band edges
sc = np.arange(model.NSC)
for k0 in range(6):
    crs_freq = model.signed_frequency(6 * np.arange(model.NUM_CRS) + k0)
    h = (1.0 + 0.01 * crs_freq + 0.003j * crs_freq)[None, :]
    got = model.frequency_interpolate(h, sc, k0)[0]
    ks = model.signed_frequency(sc)
    check(close(got, 1.0 + 0.01 * ks + 0.003j * ks, 1e-9), f"linear channel, k0 = {k0}")
m, t, d = model.bracket(np.array([0, 599, 600, 1199]), 0)
check(list(m) == [0, 99, 100, 198] and list(t) == [0, 5, 0, 11] and list(d) == [6, 7, 6, 6], f"brackets {m} {t} {d}")

# a tone on one subcarrier, with the window advanced, lands on that subcarrier alone
n = np.arange(model.FFT_SIZE)
for target, adv in ((0, 0), (599, 16), (600, -5), (1199, 144)):
    ks = model.signed_frequency(target)
    samples = np.exp(2j * np.pi * ks * (n - adv) / model.FFT_SIZE)
    bins = model.bins_of_symbol(samples, adv)
    expected = np.zeros(model.NSC, dtype=complex)
    expected[target] = model.FFT_SIZE
    check(close(bins, expected, 1e-6), f"tone on subcarrier {target} with adv {adv}")

# LS estimates of a known channel, and the noise variance of white noise on a flat channel
rng = np.random.default_rng(1)
cell, sf = 61, 4
channel = rng.normal(size=(4, 1)) + 1j * rng.normal(size=(4, 1))
bins = np.zeros((4, model.NSC), dtype=complex)
for p in (0, 1):
    k0 = model.crs_offset(cell, p, sf, 0)
    bins[:, 6 * np.arange(model.NUM_CRS) + k0] = channel * model.crs_sequence(cell, sf, 0)
estimates = model.ls_estimates(bins, cell, sf, 0, 2)
check(close(estimates[0], np.repeat(channel, model.NUM_CRS, axis=1)), "LS estimate of port 0")
sigma2 = 0.01
noisy = bins + np.sqrt(sigma2 / 2) * (rng.normal(size=bins.shape) + 1j * rng.normal(size=bins.shape))
estimate = model.noise_variance(model.ls_estimates(noisy, cell, sf, 0, 2))
check(abs(estimate / sigma2 - 1.0) < 0.05, f"noise variance {estimate:.5f} for {sigma2}")
sequence = model.crs_sequence(cell, sf, 0) * np.sqrt(2.0)
check(close(np.abs(sequence.real), 1.0) and close(np.abs(sequence.imag), 1.0), "CRS symbols are (+-1 +-j)/sqrt(2)")

# SFBC and SFBC-FSTD recover the symbols of a noiseless pair exactly
for ports in (2, 4):
    count = 8
    x = np.exp(2j * np.pi * rng.random(count))
    h = rng.normal(size=(count // 2, 4, 4)) + 1j * rng.normal(size=(count // 2, 4, 4))
    h = np.repeat(h, 2, axis=0)
    y = np.zeros((count, 4), dtype=complex)
    for pair in range(count // 2):
        a, b = (0, 1) if ports == 2 else ((0, 2) if pair % 2 == 0 else (1, 3))
        r0, r1 = 2 * pair, 2 * pair + 1
        y[r0] = h[r0, :, a] * x[r0] - h[r0, :, b] * np.conj(x[r1])
        y[r1] = h[r1, :, a] * x[r1] + h[r1, :, b] * np.conj(x[r0])
    got, sinr = model.sfbc_equalize(h, y, np.full(count, 0.5), ports)
    check(close(got, x, 1e-9), f"SFBC on {ports} ports")
    power = np.sum(np.abs(h[0, :, 0 if ports == 2 else 0]) ** 2 + np.abs(h[0, :, 1 if ports == 2 else 2]) ** 2)
    check(abs(sinr[0] - power / 0.5) < 1e-9, f"SFBC SINR on {ports} ports")

# precoders: orthogonal columns of power 1/layers
for ports, scheme, layer_counts, pmis in ((2, 2, (1,), range(4)), (2, 2, (2,), range(2)), (4, 2, (1, 2, 3, 4), range(16)),
                                           (2, 3, (2,), (0,)), (4, 3, (2, 3, 4), (0,))):
    for layers in layer_counts:
        for pmi in pmis:
            for index in range(8):
                p = model.precoder(ports, scheme, layers, pmi, index)
                check(close(p.conj().T @ p, np.eye(layers) / layers, 1e-12),
                      f"precoder ports {ports} scheme {scheme} layers {layers} pmi {pmi} index {index}")
check(close(model.precoder(2, 2, 2, 0, 0), np.array([[1, 1], [1, -1]]) / 2), "two-port PMI 0 for two layers")
check(close(model.precoder(2, 2, 2, 1, 0), np.array([[1, 1], [1j, -1j]]) / 2), "two-port PMI 1 for two layers")

# MMSE against the direct formula, and one layer against |h|^2 / sigma^2
for layers in (1, 2, 4):
    count = 16
    h = rng.normal(size=(count, 4, 4)) + 1j * rng.normal(size=(count, 4, 4))
    y = rng.normal(size=(count, 4)) + 1j * rng.normal(size=(count, 4))
    noise = np.full(count, 0.2)
    scheme = 2 if layers == 1 else 3
    x, sinr = model.mmse_equalize(h, y, noise, 4, scheme, layers, 0)
    for i in range(count):
        # every port at the power of its CRS: twice the precoder of four ports
        heff = h[i] @ (2.0 * model.precoder(4, scheme, layers, 0, i))
        inverse = np.linalg.inv(heff.conj().T @ heff + 0.2 * np.eye(layers))
        estimate = inverse @ heff.conj().T @ y[i]
        q = 0.2 * np.real(np.diag(inverse))
        check(close(x[i], estimate / (1 - q), 1e-9) and close(sinr[i], (1 - q) / q, 1e-9),
              f"MMSE RE {i} with {layers} layers")
        if layers == 1:
            check(abs(sinr[i, 0] - np.sum(np.abs(heff) ** 2) / 0.2) < 1e-9, f"one-layer SINR RE {i}")

# each port of sqrt(ports) times the precoder carries unit power
for ports, scheme, layers, pmi in ((2, 2, 1, 3), (2, 2, 2, 1), (2, 3, 2, 0), (4, 2, 1, 9), (4, 2, 3, 6), (4, 3, 4, 0)):
    p = np.sqrt(ports) * model.precoder(ports, scheme, layers, pmi, 5)
    check(close(np.sum(np.abs(p) ** 2, axis=1), np.ones(ports), 1e-12),
          f"unit port power, ports {ports} scheme {scheme} layers {layers}")

# a layer without channel is void: symbol and SINR 0, the other layer exact, with and without noise
for noise_value in (0.0, 0.3):
    count = 6
    h = np.zeros((count, 2, 4), dtype=complex)
    h[:, :, 0] = h[:, :, 1] = rng.normal(size=(count, 2)) + 1j * rng.normal(size=(count, 2))
    sent = model.modulation_point(0b10110100, 8)
    heff = h[:, :, 0] * np.sqrt(2.0) * (model.precoder(2, 2, 2, 0, 0)[0, 0] + model.precoder(2, 2, 2, 0, 0)[1, 0])
    y = heff * sent
    x, sinr = model.mmse_equalize(h, y, np.full(count, noise_value), 2, 2, 2, 0)
    check(np.all(x[:, 1] == 0) and np.all(sinr[:, 1] == 0), f"void layer with noise {noise_value}")
    if noise_value == 0.0:
        check(close(x[:, 0], np.full(count, sent), 1e-9), "kept layer beside a void one, noiseless")
    else:
        check(close(sinr[:, 0], np.sum(np.abs(heff) ** 2, axis=1) / noise_value, 1e-9),
              "kept layer SINR beside a void one")
x, sinr = model.mmse_equalize(np.zeros((4, 4, 4), dtype=complex), np.zeros((4, 4), dtype=complex), np.zeros(4), 4, 3, 4, 0)
check(np.all(x == 0) and np.all(sinr == 0), "zero channel, four void layers")

# modulation: spot points of 3GPP TS 36.211, section 7.1, and unit power
check(close(model.modulation_point(0b1000, 4), (1 + 3j) / np.sqrt(10)), "16QAM 0001")
check(close(model.modulation_point(0b0110, 4), (3 - 1j) / np.sqrt(10)), "16QAM 0110")
check(close(model.modulation_point(0b001000, 6), (3 + 5j) / np.sqrt(42)), "64QAM 000100")
check(close(model.modulation_point(0, 8), (5 + 5j) / np.sqrt(170)), "256QAM 00000000")
check(close(model.modulation_point(0b11, 2), (-1 - 1j) / np.sqrt(2)), "QPSK 11")
for nbits in (2, 4, 6, 8):
    power = np.mean([abs(model.modulation_point(b, nbits)) ** 2 for b in range(1 << nbits)])
    check(abs(power - 1.0) < 1e-12, f"unit power of {nbits}-bit points")

# amplitude: P_A 0 dB, two ports, P_B 1 gives 1; four-port diversity doubles the power
check(abs(model.amplitude(2, 1, 4, 1, 0) - 1.0) < 1e-12, "amplitude of P_A 0 dB")
check(abs(model.amplitude(4, 1, 4, 1, 2) - np.sqrt(2.0)) < 1e-12, "four-port diversity amplitude")
check(abs(model.amplitude(1, 0, 4, 2, 0) - np.sqrt(0.6)) < 1e-12, "one-port P_B 2 in a CRS symbol")

# windowed samples as the design dumps them, 19-bit parts with three fraction bits: 8 is one
# input LSB. Components (8192, 0) on 2048 points give P = 2^37 of 38 bits, so the FFT shift is
# (50 - 38) >> 1 = 6 and the mean bin power 2^(37 + 12 - 12) = 2^37, 3 dB above the bottom of
# the window
with tempfile.TemporaryDirectory() as folder:
    path = os.path.join(folder, "td.txt")
    with open(path, "w") as handle:
        for lane in range(2):
            handle.write(f"S {lane} 0 {lane} 5 3 -40 2 123\n")
            for n in range(model.FFT_SIZE):
                handle.write(f"{lane} {8192 if n else 12} {0 if n else -4096}\n")
    windows = accuracy.read_windows(path, 2)
    samples = windows[(0, 5, 3)]["samples"][1]
    check(windows[(0, 5, 3)]["adv"] == -40 and close(samples[0], 1.5 - 512j) and close(samples[1], 1024),
          "windowed samples in units of the 16-bit input")
    samples[0] = 1024
    check(abs(accuracy.window_position_db(samples) - 10 * np.log10(2.0)) < 1e-9, "place in the FFT window")

print(f"{'FAILED' if failures else 'PASSED'}: {len(failures)} failures")
sys.exit(1 if failures else 0)
