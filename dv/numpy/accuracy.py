#!/usr/bin/env python3
"""Post-equalization SINR of the design against the NumPy model, from the
stream files of one or more accuracy runs of the top-level testbench."""

import argparse
import json
import os
import sys

import numpy as np

import mqr_np_model as model

RE_LIMIT = 2 ** 23
EQ_LSB = 2.0 ** -9
SINR_LSB = 2.0 ** -6
SINR_WORD_MAX = 65535 * SINR_LSB
LIMIT_DB = 0.3


def signed(value, width):
    value = np.asarray(value, dtype=np.int64)
    return np.where(value >= 1 << (width - 1), value - (1 << width), value)


def read_numbers(path, columns):
    with open(path) as handle:
        data = np.array(handle.read().split(), dtype=np.int64)
    if data.size % columns:
        raise ValueError(f"{path}: {data.size} numbers do not form rows of {columns}")
    return data.reshape(-1, columns)


def read_plan(path):
    plan = {"carriers": {}, "subframes": {}}
    with open(path) as handle:
        lines = handle.read().splitlines()
    i = 0
    while i < len(lines):
        words = lines[i].split()
        i += 1
        if words[0] in ("mode",):
            plan[words[0]] = words[1]
        elif words[0] in ("seed", "antennas"):
            plan[words[0]] = int(words[1])
        elif words[0] in ("backoff", "snr", "doppler"):
            plan[words[0]] = float(words[1])
        elif words[0] == "carrier":
            c, cell, first_sf, tx_seed = map(int, words[1:])
            plan["carriers"][c] = {"cell": cell, "first_sf": first_sf, "tx_seed": tx_seed}
        elif words[0] == "subframe":
            c, seq, sf, ports, cfi, scheme, layers, pmi, mod0, mod1, pa, pb, groups = map(int, words[1:])
            records = np.array([list(map(int, lines[i + k].split())) for k in range(groups)], dtype=np.int64)
            i += groups
            plan["subframes"][(c, seq)] = {
                "sf": sf, "ports": ports, "cfi": cfi, "scheme": scheme, "layers": layers, "pmi": pmi,
                "pa": pa, "pb": pb, "records": records.reshape(-1, 5)}
        else:
            raise ValueError(f"{path}: cannot parse line {i}: {lines[i - 1]}")
    return plan


def read_windows(path, antennas):
    """Windowed samples per (carrier, sf, sym): adv, slip, frequency word and samples [antenna, N]."""
    windows = {}
    open_symbol = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words[0] == "S":
                lane, c, ant, sf, sym, adv, slip, freq = map(int, words[1:])
                key = (c, sf, sym)
                entry = windows.setdefault(key, {"adv": adv, "slip": slip, "freq": freq,
                                                 "samples": np.zeros((antennas, model.FFT_SIZE), dtype=complex),
                                                 "filled": np.zeros(antennas, dtype=int)})
                if entry["filled"][ant]:
                    raise ValueError(f"{path}: symbol {key} antenna {ant} windowed twice")
                if entry["adv"] != adv:
                    raise ValueError(f"{path}: symbol {key}: antennas with different windows")
                open_symbol[lane] = (entry, ant)
            else:
                lane, i_value, q_value = map(int, words)
                entry, ant = open_symbol[lane]
                n = entry["filled"][ant]
                entry["samples"][ant, n] = (i_value + 1j * q_value) / 2 ** model.COND_FRAC
                entry["filled"][ant] = n + 1
    for key, entry in windows.items():
        if np.any(entry["filled"] != model.FFT_SIZE):
            raise ValueError(f"{path}: symbol {key} has {entry['filled']} samples")
    return windows


def window_position_db(samples):
    """Mean bin power of a 2048-point symbol in its 6 dB FFT window, in dB above 2^36 (FFT section)."""
    words = np.round(np.concatenate((samples.real, samples.imag)) * 2 ** model.COND_FRAC).astype(np.int64)
    power = int(np.sum(words ** 2))
    peak = int(np.max(np.where(words < 0, -words - 1, words)))
    shift = min(max((50 - power.bit_length()) >> 1, 0), 26 - peak.bit_length(), 22)
    return 10.0 * np.log10(power * 2.0 ** (2 * shift - 12) / 2.0 ** 36)


def points_of_records(records):
    """Transmitted points [RE, layer] of the records (sym, sc, layers, bits, nbits)."""
    layers = int(records[0, 2])
    points = np.zeros((records.shape[0], layers), dtype=complex)
    cache = {}
    for i, (_, _, _, bits, nbits) in enumerate(records):
        for l in range(layers):
            key = ((int(bits) >> (8 * l)) & 0xFF, (int(nbits) >> (4 * l)) & 0xF)
            if key not in cache:
                cache[key] = model.modulation_point(*key)
            points[i, l] = cache[key]
    return points


def equalize(context, h, y, noise):
    """Symbols [RE, layer] and SINR [RE, layer] by the context's mode."""
    if context["scheme"] in (model.SCHEME_CLSM, model.SCHEME_OLSM):
        return model.mmse_equalize(h, y, noise, context["ports"], context["scheme"], context["layers"],
                                   context["pmi"])
    x, sinr = model.sfbc_equalize(h, y, noise, context["ports"])
    return x[:, None], sinr[:, None]


def design_channel(rows, antennas):
    """y [RE, antenna], h [RE, antenna, port] and noise [RE] of the design's ch beats."""
    noise_word = rows[:, 4]
    mantissa = noise_word & 0x3FF
    exponent = signed(noise_word >> 10, 6)
    noise = mantissa * 2.0 ** exponent
    y = np.zeros((rows.shape[0], antennas), dtype=complex)
    h = np.zeros((rows.shape[0], antennas, 4), dtype=complex)
    for a in range(antennas):
        base = 5 + 3 * a
        y[:, a] = (rows[:, base + 1] + 1j * rows[:, base + 2]) * 2.0 ** rows[:, base]
        base = 5 + 3 * antennas + 9 * a
        for p in range(4):
            h[:, a, p] = (rows[:, base + 1 + 2 * p] + 1j * rows[:, base + 2 + 2 * p]) * 2.0 ** rows[:, base]
    return y, h, noise


def symbol_class(sym, ports):
    """Time-interpolation class of a data symbol by the taps of its last port group."""
    taps = model.time_taps(sym, 1 if ports == 4 else 0, ports)
    if len(taps) == 1:
        return "one tap"
    positions = model.CRS_SYMBOLS[1 if ports == 4 else 0]
    return "extrapolated" if sym > positions[-1] else "interpolated"


def measure(points, x, blocks):
    """SINR in dB and its jackknife standard error over the blocks."""
    signal = np.abs(points) ** 2
    error = np.abs(x - points) ** 2
    total = 10.0 * np.log10(signal.sum() / error.sum())
    labels = np.unique(blocks)
    if labels.size < 2:
        return total, float("nan")
    values = []
    for label in labels:
        keep = blocks != label
        values.append(10.0 * np.log10(signal[keep].sum() / error[keep].sum()))
    values = np.array(values)
    spread = np.sqrt((labels.size - 1) / labels.size * np.sum((values - values.mean()) ** 2))
    return total, spread


def analyze_run(directory):
    plan = read_plan(os.path.join(directory, "plan.txt"))
    antennas = plan["antennas"]
    windows = read_windows(os.path.join(directory, "td.txt"), antennas)
    ch_rows = read_numbers(os.path.join(directory, "ch.txt"), 5 + 3 * antennas + 9 * antennas)
    eq_rows = read_numbers(os.path.join(directory, "eq.txt"), 4 + 3 * 4)
    crs_rows = read_numbers(os.path.join(directory, "crs.txt"), 8)
    sat_rows = read_numbers(os.path.join(directory, "sat.txt"), 6)

    collected = {}
    window_db = []
    kappa_spread = []

    def add(name, values):
        collected.setdefault(name, []).append(values)

    for (c, seq), context in sorted(plan["subframes"].items()):
        cell = plan["carriers"][c]["cell"]
        sf = context["sf"]
        records = context["records"]
        if records.size == 0:
            continue
        ports = context["ports"]

        # the model from the windowed samples
        bins = {}
        for sym in range(model.SYMBOLS):
            key = (c, sf, sym)
            if key not in windows:
                raise ValueError(f"{directory}: carrier {c} subframe {sf} symbol {sym} was never windowed")
            bins[sym] = np.stack([model.bins_of_symbol(windows[key]["samples"][a], windows[key]["adv"])
                                  for a in range(antennas)])
            for a in range(antennas):
                window_db.append(window_position_db(windows[key]["samples"][a]))
        estimates = {}
        noise = {}
        for sym in range(model.SYMBOLS):
            if model.crs_ports(sym, ports):
                estimates[sym] = model.ls_estimates(bins[sym], cell, sf, sym, ports)
                noise[sym] = model.noise_variance(estimates[sym])

        count = records.shape[0]
        syms = records[:, 0]
        scs = records[:, 1]
        y_model = np.zeros((count, antennas), dtype=complex)
        h_rule = {rule: np.zeros((count, antennas, 4), dtype=complex) for rule in ("interpolate", "hold")}
        n_rule = {rule: np.zeros(count) for rule in ("interpolate", "hold")}
        for sym in np.unique(syms):
            index = np.nonzero(syms == sym)[0]
            y_model[index] = bins[sym][:, scs[index]].T
            for rule in h_rule:
                h, sigma2 = model.channel_of_symbol(estimates, noise, cell, sf, int(sym), scs[index], ports,
                                                    context["scheme"], context["pa"], context["pb"], rule)
                h_rule[rule][index] = np.transpose(h, (2, 0, 1))
                n_rule[rule][index] = sigma2

        # the design's beats of this subframe, in record order
        def rows_of(rows):
            mine = rows[(rows[:, 0] == c) & (rows[:, 1] == sf)]
            if mine.shape[0] != count:
                raise ValueError(f"{directory}: carrier {c} subframe {sf}: {mine.shape[0]} beats, {count} records")
            if np.any(mine[:, 2] != syms) or np.any(mine[:, 3] != scs):
                raise ValueError(f"{directory}: carrier {c} subframe {sf}: beats out of record order")
            return mine

        eq = rows_of(eq_rows)
        ch = rows_of(ch_rows)
        layers = context["layers"] if context["scheme"] >= model.SCHEME_CLSM else 1
        x_design = np.zeros((count, layers), dtype=complex)
        sinr_design = np.zeros((count, layers))
        for l in range(layers):
            x_design[:, l] = (eq[:, 4 + 3 * l] + 1j * eq[:, 5 + 3 * l]) * EQ_LSB
            sinr_design[:, l] = eq[:, 6 + 3 * l] * SINR_LSB
        y_design, h_design, noise_design = design_channel(ch, antennas)

        # the design's received REs in the model's units, one scale per symbol and antenna
        y_design_m = np.zeros_like(y_design)
        h_design_m = np.zeros_like(h_design)
        noise_design_m = np.zeros_like(noise_design)
        for sym in np.unique(syms):
            index = np.nonzero(syms == sym)[0]
            kappa = np.array([np.vdot(y_model[index, a], y_design[index, a]) /
                              np.vdot(y_model[index, a], y_model[index, a]) for a in range(antennas)])
            kappa_spread.append(np.ptp(np.abs(kappa)) / np.mean(np.abs(kappa)))
            y_design_m[index] = y_design[index] / kappa
            h_design_m[index] = h_design[index] / kappa[None, :, None]
            noise_design_m[index] = noise_design[index] / np.mean(np.abs(kappa) ** 2)

        points = points_of_records(records)
        blocks = np.full(count, c * 100 + seq)
        classes = np.array([symbol_class(int(s), ports) for s in syms])
        add("points", points)
        add("blocks", blocks)
        add("classes", classes)
        add("design", x_design)
        add("design_sinr", sinr_design)
        for rule in h_rule:
            x, sinr = equalize(context, h_rule[rule], y_model, n_rule[rule])
            add("model_" + rule, x)
            add("model_" + rule + "_sinr", sinr)
        add("float_eq_on_design_ch", equalize(context, h_design, y_design, noise_design)[0])
        add("design_y_model_h", equalize(context, h_rule["interpolate"], y_design_m, n_rule["interpolate"])[0])
        add("model_y_design_h", equalize(context, h_design_m, y_model, noise_design_m)[0])
        add("h_error", np.abs(h_design_m[:, :, :ports] - h_rule["interpolate"][:, :, :ports]) ** 2)
        add("h_power", np.abs(h_rule["interpolate"][:, :, :ports]) ** 2)
        add("h_error_hold", np.abs(h_design_m[:, :, :ports] - h_rule["hold"][:, :, :ports]) ** 2)

    data = {name: np.concatenate(values) for name, values in collected.items()}

    # saturated LS estimates by the CRS estimator's rule, from the design's CRS REs
    saturated = 0
    for c, ant, sf, sym, port, m, i_value, q_value in crs_rows:
        r = model.crs_sequence(plan["carriers"][int(c)]["cell"], int(sf), int(sym))[m] * np.sqrt(2.0)
        a, b = int(round(r.real)), int(round(r.imag))
        ti = i_value * a + q_value * b
        tq = q_value * a - i_value * b
        if not (-RE_LIMIT <= ti < RE_LIMIT and -RE_LIMIT <= tq < RE_LIMIT):
            saturated += 1

    # the FFT_SAT registers that the run read at its end
    register_sat = 0
    register_lines = 0
    with open(os.path.join(directory, "sim.log")) as handle:
        for line in handle:
            if line.startswith("accuracy: carrier") and "FFT_SAT" in line:
                register_sat += int(line.split()[-1])
                register_lines += 1
    if register_lines != len(plan["carriers"]):
        raise ValueError(f"{directory}: FFT_SAT read for {register_lines} carriers")
    if register_sat != int(np.sum(sat_rows[:, 5])):
        raise ValueError(f"{directory}: FFT_SAT registers sum to {register_sat}, {int(np.sum(sat_rows[:, 5]))} "
                         "saturated symbols seen on the bin stream")

    window_db = np.array(window_db)
    return {
        "plan": plan,
        "data": data,
        "crs_count": int(crs_rows.shape[0]),
        "crs_saturated": saturated,
        "fft_symbols": int(sat_rows.shape[0]),
        "fft_saturated": int(np.sum(sat_rows[:, 5])),
        "window_mean_db": float(np.mean(window_db)),
        "window_top_fraction": float(np.mean(window_db >= 3.0)),
        "kappa_spread": float(np.max(kappa_spread)),
    }


def db(value):
    return 10.0 * np.log10(value)


def report(results, rule):
    """One row per case, level, class and layer; returns the number of misses."""
    misses = 0
    rows = []
    for result in results:
        plan = result["plan"]
        data = result["data"]
        layers = data["design"].shape[1]
        class_names = ["all"]
        if plan["mode"] in ("sfbc4", "mmse4"):
            class_names += ["interpolated", "one tap", "extrapolated"]
        for class_name in class_names:
            keep = np.ones(data["blocks"].size, dtype=bool) if class_name == "all" else data["classes"] == class_name
            if not keep.any():
                continue
            for l in range(layers):
                points = data["points"][keep, l]
                blocks = data["blocks"][keep]
                design, design_se = measure(points, data["design"][keep, l], blocks)
                reference, reference_se = measure(points, data["model_" + rule][keep, l], blocks)
                other = "hold" if rule == "interpolate" else "interpolate"
                other_value, _ = measure(points, data["model_" + other][keep, l], blocks)
                difference = design - reference
                # spread of the difference over the blocks
                labels = np.unique(blocks)
                per_block = np.array([measure(points[blocks == b], data["design"][keep, l][blocks == b],
                                              blocks[blocks == b])[0] -
                                      measure(points[blocks == b], data["model_" + rule][keep, l][blocks == b],
                                              blocks[blocks == b])[0] for b in labels])
                difference_se = np.std(per_block, ddof=1) / np.sqrt(labels.size) if labels.size > 1 else float("nan")
                row = {
                    "mode": plan["mode"], "backoff": plan["backoff"], "class": class_name, "layer": l,
                    "res": int(keep.sum()),
                    "design_db": design, "design_se": design_se,
                    "model_db": reference, "model_se": reference_se, "model_other_db": other_value,
                    "difference_db": difference, "difference_se": difference_se,
                    "design_reported_db": db(np.mean(data["design_sinr"][keep, l])),
                    "model_reported_raw_db": db(np.mean(data["model_" + rule + "_sinr"][keep, l])),
                    "model_reported_capped_db": db(np.mean(np.minimum(data["model_" + rule + "_sinr"][keep, l],
                                                                      SINR_WORD_MAX))),
                    "float_eq_on_design_ch_db": measure(points, data["float_eq_on_design_ch"][keep, l], blocks)[0],
                    "design_y_model_h_db": measure(points, data["design_y_model_h"][keep, l], blocks)[0],
                    "model_y_design_h_db": measure(points, data["model_y_design_h"][keep, l], blocks)[0],
                }
                row["miss"] = class_name == "all" and abs(difference) > LIMIT_DB
                misses += row["miss"]
                rows.append(row)
    return rows, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="folders of accuracy runs")
    parser.add_argument("--rule", default="interpolate", choices=("interpolate", "hold"),
                        help="time rule of the model that the design is judged against")
    parser.add_argument("--json", help="write the rows to this file")
    args = parser.parse_args()

    results = []
    for directory in args.runs:
        result = analyze_run(directory)
        results.append(result)
        h_error = result["data"]["h_error"].sum() / result["data"]["h_power"].sum()
        h_error_hold = result["data"]["h_error_hold"].sum() / result["data"]["h_power"].sum()
        print(f"{directory}: {result['plan']['mode']} at backoff {result['plan']['backoff']:.2f} dB: "
              f"window position {result['window_mean_db']:.2f} dB mean, "
              f"{100 * result['window_top_fraction']:.1f} % of symbols in the upper 3 dB, "
              f"FFT saturated {result['fft_saturated']} of {result['fft_symbols']} symbols, "
              f"CRS estimates saturated {result['crs_saturated']} of {result['crs_count']}, "
              f"channel difference to the model {db(h_error):.1f} dB (hold rule {db(h_error_hold):.1f} dB), "
              f"scale spread over antennas {result['kappa_spread']:.2e}")
    rows, misses = report(results, args.rule)
    header = ("mode", "backoff", "class", "layer", "REs", "design", "se", "model", "se", "diff", "se", "other rule",
              "rep design", "rep model", "rep raw", "eq on ch", "dY mH", "mY dH")
    print(" ".join(f"{h:>12}" for h in header))
    # design and model SINR in dB with their standard errors, the difference,
    # the model under the other time rule, the mean reported SINR (design,
    # model capped at the word's limit, model uncapped), and the model's
    # equalizer on the design's ch beats, on the design's received REs with the
    # model's channel, and on the model's received REs with the design's channel
    for row in rows:
        print(f"{row['mode']:>12} {row['backoff']:>12.2f} {row['class']:>12} {row['layer']:>12} {row['res']:>12} "
              f"{row['design_db']:>12.2f} {row['design_se']:>12.3f} {row['model_db']:>12.2f} {row['model_se']:>12.3f} "
              f"{row['difference_db']:>12.2f} "
              f"{row['difference_se']:>12.3f} {row['model_other_db']:>12.2f} {row['design_reported_db']:>12.2f} "
              f"{row['model_reported_capped_db']:>12.2f} {row['model_reported_raw_db']:>12.2f} "
              f"{row['float_eq_on_design_ch_db']:>12.2f} "
              f"{row['design_y_model_h_db']:>12.2f} {row['model_y_design_h_db']:>12.2f}"
              f"{'  MISS' if row['miss'] else ''}")
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(rows, handle, indent=1, default=float)
    print(f"{misses} of {sum(1 for r in rows if r['class'] == 'all')} case layers beyond {LIMIT_DB} dB of the model")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
