#!/usr/bin/env python3
"""Sign errors and post-equalization SINR of top-level runs, with the design's
values put into the NumPy model one stage at a time."""

import argparse
import re
import sys

import numpy as np

import accuracy
import mqr_np_model as model

MODULATIONS = ("QPSK", "16QAM", "64QAM", "256QAM")

# chains from the windowed samples: the design's values up to a stage, the
# model after it. Each names the source of the CRS REs, the estimates, the
# noise variance and the received data REs, or takes the ch beats whole
CHAINS = (
    ("float model", "model", "model", "model", "model"),
    ("design FFT bins", "design", "bins", "bins", "design"),
    ("design LS estimates", "design", "design", "estimates", "design"),
    ("design noise variance", "design", "design", "design", "design"),
    ("design interpolator", "ch", None, None, None),
    ("design equalizer", "eq", None, None, None),
    ("design demapper", "llr", None, None, None),
)

# one design stage in the float chain, and two changes of the algorithm
SWAPS = (
    ("float, design estimates only", "model", "design", "model", "model"),
    ("float, design noise only", "model", "model", "design", "model"),
    ("float, design channel only", "ch_h", None, "model", "model"),
    ("float, guard-band noise", "model", "model", "guard", "model"),
    ("design channel, guard-band noise", "ch_h", None, "guard", "design"),
)


def constellation(nbits):
    codes = np.arange(1 << nbits)
    return codes, np.array([model.modulation_point(int(b), nbits) for b in codes])


TABLES = {n: constellation(n) for n in (2, 4, 6, 8)}


def decided_bits(x, nbits):
    """Bits of the nearest point, which are the signs of max-log LLRs."""
    codes, points = TABLES[nbits]
    out = np.zeros(x.size, dtype=np.int64)
    for start in range(0, x.size, 4096):
        part = x[start:start + 4096]
        out[start:start + 4096] = codes[np.argmin(np.abs(part[:, None] - points[None, :]), axis=1)]
    return out


# grid gain G and weight constant C of the demapper section, by bits per symbol
GRID_GAIN = {2: 5793, 4: 12953, 6: 26546, 8: 53406}
WEIGHT = {2: 32768, 4: 6554, 6: 1560, 8: 386}
NORM = {2: 2, 4: 10, 6: 42, 8: 170}

# demapper settings tried on the design's equalized points: the LLR scale and
# whether a zero LLR from a non-zero product takes the product's sign
DEMAPPERS = (
    ("as specified, LLR_SCALE 1.0", 16, True, "design"),
    ("zero LLR left at 0", 16, False, "design"),
    ("zero LLR left at 0, LLR_SCALE 4.0", 64, False, "design"),
    ("zero LLR left at 0, guard-band SINR", 16, False, "guard"),
)


STAGE_DIFFERENCES = (
    "FFT bins of the data REs",
    "FFT bins of the CRS REs",
    "LS estimates",
    "channel, symbols of one time tap",
    "channel, symbols of two time taps",
    "equalized points",
)


# taps of the multipath profile (Top-level verification, section Channel): delay in
# samples and power in dB
PROFILE = ((0, 0.0), (2, -1.0), (6, -2.0), (12, -3.0), (24, -8.0), (48, -17.2), (80, -20.8))


def curvature_db(draws=2000):
    """Second difference of the profile's channel over CRS six subcarriers apart, over 6,
    against the channel power, with every tap faded at random."""
    generator = np.random.default_rng(1)
    delay = np.array([d for d, _ in PROFILE])
    power = 10.0 ** (np.array([p for _, p in PROFILE]) / 10.0)
    power /= power.sum()
    phase = np.exp(-2j * np.pi * np.outer(6 * np.arange(model.NUM_CRS), delay) / model.FFT_SIZE)
    gains = np.sqrt(power / 2.0) * (generator.standard_normal((draws, delay.size)) +
                                    1j * generator.standard_normal((draws, delay.size)))
    h = gains @ phase.T
    second = h[:, :-2] - 2.0 * h[:, 1:-1] + h[:, 2:]
    return 10.0 * np.log10(np.mean(np.abs(second) ** 2) / 6.0 / np.mean(np.abs(h) ** 2))


def dimension_levels(nbits):
    """Odd levels of one dimension and, per bit of the dimension, the mask of levels whose bit is 1."""
    half = nbits // 2
    codes = np.arange(1 << half)
    full = sum(((codes >> j) & 1) << (2 * j) for j in range(half))
    levels = np.array([int(round(model.modulation_point(int(b), nbits).real * np.sqrt(NORM[nbits]))) for b in full])
    return levels, [((codes >> j) & 1) == 1 for j in range(half)]


LEVELS = {n: dimension_levels(n) for n in (2, 4, 6, 8)}


def demap(words, sinr_word, nbits, llr_scale, keep_sign):
    """LLRs [RE, bit] from equalized words (I, Q) and SINR words, by the demapper's integer steps."""
    levels, masks = LEVELS[nbits]
    w1 = sinr_word.astype(np.int64) * llr_scale
    w = np.minimum((w1 * WEIGHT[nbits] + (1 << 17)) >> 18, 65535)
    llrs = np.zeros((sinr_word.size, nbits), dtype=np.int64)
    for part in (0, 1):
        y = (words[:, part].astype(np.int64) * GRID_GAIN[nbits] + (1 << 12)) >> 13
        metric = levels[None, :] ** 2 * 256 - 2 * levels[None, :] * y[:, None]
        for j, mask in enumerate(masks):
            delta = metric[:, mask].min(axis=1) - metric[:, ~mask].min(axis=1)
            product = delta * w
            value = np.clip((product + (1 << 15)) >> 16, -127, 127)
            if keep_sign:
                value = np.where((value == 0) & (product != 0), np.sign(product), value)
            llrs[:, 2 * j + part] = value
    return llrs


def read_estimates(path):
    """{(c, sf, sym): ({port: [antenna, m]}, noise)} in the units of the FFT bins."""
    rows = accuracy.read_numbers(path, 7 + 2 * model.NUM_CRS)
    estimates = {}
    for row in rows:
        c, sf, sym, ant, port, exponent, word = (int(v) for v in row[:7])
        entry = estimates.setdefault((c, sf, sym), ({}, word))
        values = (row[7::2] + 1j * row[8::2]) * 2.0 ** exponent / np.sqrt(2.0)
        entry[0].setdefault(port, {})[ant] = values
        if entry[1] != word:
            raise ValueError(f"{path}: symbol {(c, sf, sym)} with two noise words")
    out = {}
    for key, (ports, word) in estimates.items():
        stacked = {p: np.stack([per[a] for a in sorted(per)]) for p, per in ports.items()}
        out[key] = (stacked, noise_of_word(word))
    return out


def noise_of_word(word):
    return (word & 0x3FF) * 2.0 ** int(accuracy.signed(word >> 10, 6))


def mrc(h, y, noise):
    gain = np.sum(np.abs(h[:, :, 0]) ** 2, axis=1)
    return (np.sum(np.conj(h[:, :, 0]) * y, axis=1) / gain)[:, None], (gain / noise)[:, None]


def equalize(context, h, y, noise):
    if context["scheme"] == model.SCHEME_SINGLE or context["ports"] == 1:
        return mrc(h, y, noise)
    return accuracy.equalize(context, h, y, noise)


def guard_noise(window):
    """Noise per RE from the unused bins of every antenna, where the transmitter puts noise only."""
    spectrum = np.fft.fft(window["samples"], model.FFT_SIZE, axis=1)
    return np.mean(np.abs(spectrum[:, model.HALF + 100:model.FFT_SIZE - model.HALF - 100]) ** 2)


def log_counts(path):
    counts = {}
    with open(path) as handle:
        for line in handle:
            found = re.match(r"modulation (\d): (\d+) bits checked, (\d+) sign errors", line)
            if found:
                counts[int(found.group(1))] = (int(found.group(2)), int(found.group(3)))
    return counts


def analyze(directory):
    plan = accuracy.read_plan(f"{directory}/plan.txt")
    antennas = plan["antennas"]
    windows = accuracy.read_windows(f"{directory}/td.txt", antennas)
    ch_rows = accuracy.read_numbers(f"{directory}/ch.txt", 5 + 12 * antennas)
    with open(f"{directory}/eq.txt") as handle:
        eq_columns = len(handle.readline().split())
    eq_rows = accuracy.read_numbers(f"{directory}/eq.txt", eq_columns)
    crs_rows = accuracy.read_numbers(f"{directory}/crs.txt", 8)
    sat_rows = accuracy.read_numbers(f"{directory}/sat.txt", 6)
    llr_rows = accuracy.read_numbers(f"{directory}/llr.txt", 17)
    design_estimates = read_estimates(f"{directory}/est.txt")
    exponent = {tuple(int(v) for v in row[:4]): int(row[4]) for row in sat_rows}

    names = [chain[0] for chain in CHAINS + SWAPS]
    errors = {name: np.zeros(4, dtype=np.int64) for name in names}
    bits = np.zeros(4, dtype=np.int64)
    signal = {name: np.zeros(4) for name in names}
    distortion = {name: np.zeros(4) for name in names}
    zeros = np.zeros(4, dtype=np.int64)
    zeros_right = np.zeros(4, dtype=np.int64)
    noise_ratio = []
    demap_errors = {name: np.zeros(4, dtype=np.int64) for name, _, _, _ in DEMAPPERS}
    demap_zeros = {name: np.zeros(4, dtype=np.int64) for name, _, _, _ in DEMAPPERS}
    demap_mismatch = 0
    # mean SINR word and the measured SINR of the design's points, by layer count
    reported = {}
    # squared difference of each stage's output from the model's on the same input, and the power
    difference = {name: np.zeros(2) for name in STAGE_DIFFERENCES}

    def differ(name, ours, theirs):
        difference[name] += (np.sum(np.abs(ours - theirs) ** 2), np.sum(np.abs(theirs) ** 2))

    for (c, seq), context in sorted(plan["subframes"].items()):
        records = context["records"]
        if records.size == 0:
            continue
        cell = plan["carriers"][c]["cell"]
        sf, ports = context["sf"], context["ports"]
        count = records.shape[0]
        syms, scs = records[:, 0], records[:, 1]
        layers = int(records[0, 2])

        # the design's LLR beats of this subframe, in record order
        mine = llr_rows[(llr_rows[:, 0] == c) & (llr_rows[:, 1] == seq)]
        if mine.shape[0] != count * layers or np.any(mine[::layers, 3] != syms):
            raise ValueError(f"{directory}: carrier {c} subframe {seq}: LLR beats differ from the records")
        if not np.any(mine[:, 7]):
            continue

        bins = {}
        guard = []
        for sym in range(model.SYMBOLS):
            window = windows[(c, sf, sym)]
            bins[sym] = np.stack([model.bins_of_symbol(window["samples"][a], window["adv"])
                                  for a in range(antennas)])
            guard.append(guard_noise(window))
        guard = float(np.mean(guard))

        # CRS REs of the design in the units of the bins, whose fraction bits they keep
        design_bins = {sym: bins[sym].copy() for sym in bins}
        for row in crs_rows[(crs_rows[:, 0] == c) & (crs_rows[:, 2] == sf)]:
            _, ant, _, sym, port, m, i_value, q_value = (int(v) for v in row)
            k0 = model.crs_offset(cell, port, sf, sym)
            scale = 2.0 ** (exponent[(c, ant, sf, sym)] - model.BIN_FRAC)
            design_bins[sym][ant, 6 * m + k0] = (i_value + 1j * q_value) * scale

        estimates = {"model": {}, "bins": {}, "design": {}}
        noise = {"model": {}, "bins": {}, "estimates": {}, "design": {}, "guard": {}}
        for sym in range(model.SYMBOLS):
            if not model.crs_ports(sym, ports):
                continue
            estimates["model"][sym] = model.ls_estimates(bins[sym], cell, sf, sym, ports)
            estimates["bins"][sym] = model.ls_estimates(design_bins[sym], cell, sf, sym, ports)
            ours, word = design_estimates[(c, sf, sym)]
            estimates["design"][sym] = {p: ours[p] for p in model.crs_ports(sym, ports)}
            noise["model"][sym] = model.noise_variance(estimates["model"][sym])
            noise["bins"][sym] = model.noise_variance(estimates["bins"][sym])
            noise["estimates"][sym] = model.noise_variance(estimates["design"][sym])
            noise["design"][sym] = word
            noise["guard"][sym] = guard
            noise_ratio.append((noise["model"][sym], word, guard))
            for p in model.crs_ports(sym, ports):
                k0 = model.crs_offset(cell, p, sf, sym)
                columns = 6 * np.arange(model.NUM_CRS) + k0
                differ("FFT bins of the CRS REs", design_bins[sym][:, columns], bins[sym][:, columns])
                differ("LS estimates", estimates["design"][sym][p], estimates["bins"][sym][p])

        y_model = np.zeros((count, antennas), dtype=complex)
        for sym in np.unique(syms):
            index = np.nonzero(syms == sym)[0]
            y_model[index] = bins[sym][:, scs[index]].T
        ch = ch_rows[(ch_rows[:, 0] == c) & (ch_rows[:, 1] == sf)]
        eq = eq_rows[(eq_rows[:, 0] == c) & (eq_rows[:, 1] == sf)]
        for rows in (ch, eq):
            if rows.shape[0] != count or np.any(rows[:, 2] != syms) or np.any(rows[:, 3] != scs):
                raise ValueError(f"{directory}: carrier {c} subframe {seq}: beats differ from the records")
        y_design, h_design, noise_design = accuracy.design_channel(ch, antennas)
        differ("FFT bins of the data REs", y_design, y_model)

        def channel(estimate_source, noise_source):
            h = np.zeros((count, antennas, 4), dtype=complex)
            sigma2 = np.zeros(count)
            for sym in np.unique(syms):
                index = np.nonzero(syms == sym)[0]
                value, level = model.channel_of_symbol(estimates[estimate_source], noise[noise_source], cell, sf,
                                                       int(sym), scs[index], ports, context["scheme"],
                                                       context["pa"], context["pb"])
                h[index] = np.transpose(value, (2, 0, 1))
                sigma2[index] = level
            return h, sigma2

        points = accuracy.points_of_records(records)
        x_design = np.zeros((count, layers), dtype=complex)
        for l in range(layers):
            x_design[:, l] = (eq[:, 4 + 3 * l] + 1j * eq[:, 5 + 3 * l]) * accuracy.EQ_LSB

        h_float = channel("design", "design")[0]
        groups = (0, 1) if ports == 4 else (0,)
        one_tap = np.array([all(len(model.time_taps(int(sym), g, ports)) == 1 for g in groups) for sym in syms])
        for name, keep in (("channel, symbols of one time tap", one_tap),
                           ("channel, symbols of two time taps", ~one_tap)):
            differ(name, h_design[keep][:, :, :ports], h_float[keep][:, :, :ports])
        differ("equalized points", x_design, equalize(context, h_design, y_design, noise_design)[0])

        entry = reported.setdefault(layers, np.zeros(4))
        entry += (np.sum(eq[:, 6:6 + 3 * layers:3]) * accuracy.SINR_LSB, count * layers,
                  np.sum(np.abs(points) ** 2), np.sum(np.abs(x_design - points) ** 2))

        # the equalizer's words again, from the design's ch beats and the guard-band noise
        x_guard, sinr_guard = equalize(context, h_design, y_design, np.full(count, guard))
        words = {"design": [], "guard": []}
        for l in range(layers):
            words["design"].append((np.stack((eq[:, 4 + 3 * l], eq[:, 5 + 3 * l]), axis=1), eq[:, 6 + 3 * l]))
            scaled = np.round(x_guard[:, l] / accuracy.EQ_LSB)
            words["guard"].append((np.stack((scaled.real, scaled.imag), axis=1).astype(np.int64),
                                   np.minimum(np.round(sinr_guard[:, l] / accuracy.SINR_LSB), 65535).astype(np.int64)))
        for l in range(layers):
            nbits = (records[:, 4] >> (4 * l)) & 0xF
            sent = (records[:, 3] >> (8 * l)) & 0xFF
            beats = mine[l::layers]
            for n in np.unique(nbits):
                keep = (nbits == n) & (beats[:, 7] == 1)
                m = int(n) // 2 - 1
                sent_bits = (sent[keep][:, None] >> np.arange(int(n))) & 1
                for name, scale, keep_sign, source in DEMAPPERS:
                    word, sinr_word = words[source][l]
                    llrs = demap(word[keep], sinr_word[keep], int(n), scale, keep_sign)
                    if name == DEMAPPERS[0][0]:
                        demap_mismatch += int(np.sum(llrs != beats[keep][:, 9:9 + int(n)]))
                    demap_errors[name][m] += int(np.sum(np.where(sent_bits == 1, llrs >= 0, llrs <= 0)))
                    demap_zeros[name][m] += int(np.sum(llrs == 0))

        for name, bins_source, estimate_source, noise_source, y_source in CHAINS + SWAPS:
            y = y_model if y_source == "model" else y_design
            if bins_source == "ch":
                x = equalize(context, h_design, y_design, noise_design)[0]
            elif bins_source == "ch_h":
                sigma2 = channel("model", noise_source)[1]
                x = equalize(context, h_design, y, sigma2)[0]
            elif bins_source in ("eq", "llr"):
                x = x_design
            else:
                source = "bins" if bins_source == "design" and estimate_source == "bins" else estimate_source
                h, sigma2 = channel(source, noise_source)
                x = equalize(context, h, y, sigma2)[0]
            for l in range(layers):
                nbits = (records[:, 4] >> (4 * l)) & 0xF
                sent = (records[:, 3] >> (8 * l)) & 0xFF
                beats = mine[l::layers]
                for n in np.unique(nbits):
                    keep = (nbits == n) & (beats[:, 7] == 1)
                    m = int(n) // 2 - 1
                    signal[name][m] += np.sum(np.abs(points[keep, l]) ** 2)
                    distortion[name][m] += np.sum(np.abs(x[keep, l] - points[keep, l]) ** 2)
                    if name == "float model":
                        bits[m] += int(keep.sum()) * int(n)
                    if bins_source == "llr":
                        llrs = beats[keep][:, 9:9 + int(n)]
                        sent_bits = (sent[keep][:, None] >> np.arange(int(n))) & 1
                        wrong = np.where(sent_bits == 1, llrs >= 0, llrs <= 0)
                        errors[name][m] += int(wrong.sum())
                        decided = decided_bits(x[keep, l], int(n))
                        right = ((decided[:, None] >> np.arange(int(n))) & 1) == sent_bits
                        zeros[m] += int(np.sum(llrs == 0))
                        zeros_right[m] += int(np.sum((llrs == 0) & right))
                    else:
                        decided = decided_bits(x[keep, l], int(n))
                        wrong = ((decided ^ sent[keep])[:, None] >> np.arange(int(n))) & 1
                        errors[name][m] += int(wrong.sum())

    logged = log_counts(f"{directory}/sim.log")
    for m in range(4):
        if bits[m] and logged.get(m, (0, 0)) != (int(bits[m]), int(errors["design demapper"][m])):
            raise ValueError(f"{directory}: {MODULATIONS[m]}: {bits[m]} bits and {errors['design demapper'][m]} "
                             f"errors from the LLR beats, the run logged {logged.get(m)}")
    if demap_mismatch:
        raise ValueError(f"{directory}: {demap_mismatch} LLRs of the demapper's steps differ from the design's")
    return {"names": names, "errors": errors, "bits": bits, "signal": signal, "distortion": distortion,
            "zeros": zeros, "zeros_right": zeros_right, "noise": np.array(noise_ratio),
            "demap_errors": demap_errors, "demap_zeros": demap_zeros, "difference": difference,
            "reported": reported}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="folders written by a run with +dump_dir")
    args = parser.parse_args()
    results = [analyze(directory) for directory in args.runs]
    names = results[0]["names"]
    bits = sum(r["bits"] for r in results)
    used = [m for m in range(4) if bits[m]]
    total = {key: {name: sum(r[key][name] for r in results) for name in names}
             for key in ("errors", "signal", "distortion")}

    print(" ".join(args.runs))
    print("bits checked: " + ", ".join(f"{MODULATIONS[m]} {bits[m]}" for m in used))
    print(f"{'stage':36}" + "".join(f"{MODULATIONS[m] + ' errors':>16}{'rate':>10}{'SINR dB':>9}" for m in used))
    for name in names:
        if name == SWAPS[0][0]:
            print("one stage or rule changed in the float chain")
        line = f"{name:36}"
        for m in used:
            rate = total["errors"][name][m] / bits[m]
            sinr = 10.0 * np.log10(total["signal"][name][m] / total["distortion"][name][m])
            line += f"{total['errors'][name][m]:>16}{rate:>10.2e}{sinr:>9.2f}"
        print(line)
    zeros = sum(r["zeros"] for r in results)
    zeros_right = sum(r["zeros_right"] for r in results)
    print("zero LLRs of the design (counted as errors), and of them the bits whose nearest point was right: " +
          ", ".join(f"{MODULATIONS[m]} {zeros[m]} ({zeros_right[m]})" for m in used))
    print("each stage's output against the model's on the same input, squared difference over power")
    for name in STAGE_DIFFERENCES:
        total_difference = sum(r["difference"][name] for r in results)
        ratio = total_difference[0] / total_difference[1]
        print(f"{name:36}" + (f"{10 * np.log10(ratio):>9.1f} dB" if ratio > 1e-20 else "    exact"))
    print("demapper steps on the equalized points (the first equal to the design's LLRs), errors with zeros")
    for name, _, _, _ in DEMAPPERS:
        line = f"{name:36}"
        for m in used:
            wrong = sum(r["demap_errors"][name][m] for r in results)
            zero = sum(r["demap_zeros"][name][m] for r in results)
            line += f"{wrong:>9} ({zero:>5} zero){wrong / bits[m]:>10.2e}"
        print(line)
    noise = np.concatenate([r["noise"] for r in results])
    print(f"noise variance over {noise.shape[0]} CRS symbols, mean against the guard-band noise: model "
          f"{10 * np.log10(np.mean(noise[:, 0] / noise[:, 2])):+.2f} dB, design "
          f"{10 * np.log10(np.mean(noise[:, 1] / noise[:, 2])):+.2f} dB, design against model "
          f"{10 * np.log10(np.mean(noise[:, 1] / noise[:, 0])):+.3f} dB")
    print("mean SINR word against the measured SINR of the design's points, checked subframes by layer count")
    for layers in sorted({k for r in results for k in r["reported"]}):
        words, count, power, error = sum(r["reported"][layers] for r in results if layers in r["reported"])
        print(f"{layers} layers: reported {10 * np.log10(words / count):.2f} dB, measured "
              f"{10 * np.log10(power / error):.2f} dB")
    print(f"second-difference term of the multipath profile alone over its channel power: {curvature_db():.1f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
