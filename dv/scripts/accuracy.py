#!/usr/bin/env python3
"""Block error rate and false-alarm studies of the bit-exact decoder model."""

import argparse
import json
import math
import os
import subprocess
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_vectors as gv  # noqa: E402
from py3gpp.helper import polar_precode_interleave  # noqa: E402

LIST_SIZE = 8
RNTI_COUNT = 8
CRC_LEN = 24
MASK_LEN = 16
LLR_MIN = -32
LLR_MAX = 31
PM_MAX = 4095
LEVELS = (1, 2, 4, 8, 16)
# Reset values of THR_AL1 to THR_AL16
SHIPPED_THRESHOLDS = {1: 4095, 2: 4095, 4: 4095, 8: 4095, 16: 4095}
# One final path passes the eight unmasked CRC bits and matches one of the
# distinct RNTIs on the 16 masked ones.
PATH_PASS_PROBABILITY = RNTI_COUNT * 2.0 ** -CRC_LEN
TARGET_BLER = 1e-2
GAP_LIMIT_DB = 0.25
MIN_ERRORS_NEAR_TARGET = 100
FALSE_ALARM_HYPOTHESES = 200000
FALSE_ALARM_LIMIT = 1
SHORTENED_LLR = 1e3

OUTCOMES = {0: "detected", 1: "crc_fail", 2: "early_stop", 3: "threshold"}
DETECTED = 0
CRC_FAIL = 1
THRESHOLD = 3

# A = 100 at AL 2 shortens a 256-bit code, A = 64 at AL 4 punctures a 512-bit
# code and A = 140 at AL 8 repeats 352 bits of a 512-bit code, so the three
# points cover every rate-matching mode and the largest payload.
CODE_POINTS = ((100, 2), (64, 4), (140, 8))

# The largest legal payload of each level, and the Es/N0 of its BLER 1e-2 on
# the model from short runs. Noise-only hypotheses and the metric study of
# correct decodes use these points.
LEVEL_POINTS = {1: (84, 6.2), 2: (140, 1.9), 4: (140, -2.7), 8: (140, -5.9), 16: (140, -8.8)}


# CODE CONSTRUCTION


class DciCode:

    def __init__(self, a_bits, level):
        self.a = a_bits
        self.level = level
        self.k = a_bits + CRC_LEN
        self.e = gv.E_PER_CCE * level
        code = gv.construct(self.k, self.e, gv.DCI_N_LOG_MAX)
        self.n = code["n"]
        self.n_log = code["n_log"]
        self.mode = code["mode"]
        self.info_pos = np.array(code["info_pos"], dtype=int)
        self.frozen = np.ones(self.n, dtype=bool)
        self.frozen[self.info_pos] = False
        self.interleave = np.asarray(polar_precode_interleave(self.k), dtype=int)

        # Natural index of every transmitted bit
        pattern = np.asarray(code["pattern"], dtype=int)
        index = np.arange(self.e)
        if self.mode == 0:
            self.rm_index = pattern[index % self.n]
        elif self.mode == 1:
            self.rm_index = pattern[index + self.n - self.e]
        else:
            self.rm_index = pattern[index]
        self.punctured = np.zeros(self.n, dtype=bool)
        self.punctured[code["punctured"]] = True
        self.shortened = np.zeros(self.n, dtype=bool)
        self.shortened[code["shortened"]] = True

        # The CRC is affine in the payload, so one column per payload bit
        # and the parity of the all-zero payload describe it.
        zero = np.zeros(self.a, dtype=int)
        self.crc_init = gv.dci_crc(zero, 0)
        self.crc_columns = np.zeros((self.a, CRC_LEN), dtype=np.int64)
        for j in range(self.a):
            unit = zero.copy()
            unit[j] = 1
            self.crc_columns[j] = gv.dci_crc(unit, 0) ^ self.crc_init

        self.generator = np.ones((1, 1))
        for _ in range(self.n_log):
            self.generator = np.kron(np.array([[1.0, 0.0], [1.0, 1.0]]), self.generator)

    @property
    def name(self):
        return f"A{self.a}_AL{self.level}"

    def crc(self, payload, rntis):
        parity = (self.crc_init + payload @ self.crc_columns) % 2
        parity[:, CRC_LEN - MASK_LEN:] ^= rnti_bits(rntis)
        return parity

    def encode(self, payload, rntis):
        c_vec = np.concatenate([payload, self.crc(payload, rntis)], axis=1)
        u_vec = np.zeros((len(payload), self.n), dtype=np.int64)
        u_vec[:, self.info_pos] = c_vec[:, self.interleave]
        d_vec = np.rint(u_vec.astype(float) @ self.generator) % 2
        return d_vec[:, self.rm_index].astype(np.int64)

    def recover(self, llr):
        """Natural-order mother-code LLRs from the received LLRs, in floating point."""
        stored = np.zeros((len(llr), self.n))
        np.add.at(stored.T, self.rm_index, llr.T)
        stored[:, self.shortened] = SHORTENED_LLR
        return stored


def rnti_bits(rntis):
    shifts = np.arange(MASK_LEN - 1, -1, -1)
    return (np.asarray(rntis, dtype=np.int64)[:, None] >> shifts) & 1


def check_encoder(code, rng, frames=4):
    """The vectorised encoder against the vector generator's chain."""
    checks = {"py3gpp chain": 0, "sionna codeword": 0, "sionna set without PC bits": 0,
              "sionna pre-freeze deviation": 0}
    payload = rng.integers(0, 2, (frames, code.a))
    rntis = rng.integers(0, 1 << 16, frames)
    coded = code.encode(payload, rntis)
    for index in range(frames):
        _, expected = gv.encode_dci(payload[index], int(rntis[index]), code.level, checks)
        if not np.array_equal(coded[index], expected):
            sys.exit(f"accuracy: encoder differs from gen_vectors for {code.name}")


# FLOATING-POINT LIST DECODER


def box_plus(first, second):
    mag = np.minimum(np.abs(first), np.abs(second))
    sign = np.where((first < 0) ^ (second < 0), -1.0, 1.0)
    return sign * mag + np.log1p(np.exp(-np.abs(first + second))) - \
        np.log1p(np.exp(-np.abs(first - second)))


def gather(array, rows):
    """Rows of a (frames, paths, width) array by flat frame-major path index."""
    frames, paths, width = array.shape
    flat = np.take(array.reshape(frames * paths, width), rows, axis=0)
    return flat.reshape(frames, paths, width)


class ListDecoder:
    """CRC-aided list SC decoder in floating point, bit by bit, over a batch of frames.

    LLR updates use the exact box-plus rule and path metrics add ln(1 + exp(-x)),
    so nothing is approximated beyond the list size. The CRC is checked on
    every path of the final list.
    """

    def __init__(self, code, list_size=LIST_SIZE):
        self.code = code
        self.list_size = list_size

    def decode(self, channel, rntis):
        code = self.code
        frames = len(channel)
        size = self.list_size
        n_size = code.n
        self.llr = np.zeros((frames, size, 2 * n_size))
        self.llr[:, :, n_size:] = channel[:, None, :]
        self.beta_left = np.zeros((frames, size, 2 * n_size), dtype=np.int8)
        self.beta_right = np.zeros((frames, size, 2 * n_size), dtype=np.int8)
        self.bits = np.zeros((frames, size, code.k), dtype=np.int8)
        self.metric = np.full((frames, size), np.inf)
        self.metric[:, 0] = 0.0
        self.info_count = 0
        self.node(code.n_log, 0, False)
        return self.choose(rntis)

    # Stage s of a path lives at [2^s, 2^(s+1)). Left and right children keep
    # their partial sums apart because a split reorders paths between them.
    def node(self, stage, u_base, is_right):
        if stage == 0:
            self.leaf(u_base, is_right)
            return
        half = 1 << (stage - 1)
        child = slice(half, 2 * half)
        parent = self.llr[:, :, 2 * half:4 * half]
        self.llr[:, :, child] = box_plus(parent[:, :, :half], parent[:, :, half:])
        self.node(stage - 1, u_base, False)

        parent = self.llr[:, :, 2 * half:4 * half]
        sign = 1.0 - 2.0 * self.beta_left[:, :, child]
        self.llr[:, :, child] = parent[:, :, half:] + sign * parent[:, :, :half]
        self.node(stage - 1, u_base + half, True)

        left = self.beta_left[:, :, child]
        right = self.beta_right[:, :, child]
        target = self.beta_right if is_right else self.beta_left
        target[:, :, 2 * half:3 * half] = left ^ right
        target[:, :, 3 * half:4 * half] = right

    def leaf(self, u_index, is_right):
        value = self.llr[:, :, 1]
        target = self.beta_right if is_right else self.beta_left
        if self.code.frozen[u_index]:
            self.metric += np.logaddexp(0.0, -value)
            target[:, :, 1] = 0
            return

        size = self.list_size
        candidates = np.concatenate([self.metric + np.logaddexp(0.0, -value),
                                     self.metric + np.logaddexp(0.0, value)], axis=1)
        order = np.argsort(candidates, axis=1, kind="stable")[:, :size]
        parent = order % size
        choice = (order // size).astype(np.int8)
        self.metric = np.take_along_axis(candidates, order, axis=1)
        rows = (np.arange(len(parent))[:, None] * size + parent).reshape(-1)
        self.llr = gather(self.llr, rows)
        self.beta_left = gather(self.beta_left, rows)
        self.beta_right = gather(self.beta_right, rows)
        self.bits = gather(self.bits, rows)
        target = self.beta_right if is_right else self.beta_left
        target[:, :, 1] = choice
        self.bits[:, :, self.info_count] = choice
        self.info_count += 1

    def choose(self, rntis):
        """Best-metric path whose CRC matches one of the frame's RNTIs."""
        code = self.code
        frames = len(rntis)
        c_vec = np.zeros_like(self.bits)
        c_vec[:, :, code.interleave] = self.bits
        payload = c_vec[:, :, :code.a].astype(np.int64)
        parity = c_vec[:, :, code.a:].astype(np.int64)
        syndrome = ((code.crc_init + payload @ code.crc_columns) % 2) ^ parity
        unmasked = ~syndrome[:, :, :CRC_LEN - MASK_LEN].any(axis=2)
        masked = syndrome[:, :, CRC_LEN - MASK_LEN:]
        candidates = rnti_bits(rntis.reshape(-1)).reshape(frames, 1, RNTI_COUNT, MASK_LEN)
        matches = (masked[:, :, None, :] == candidates).all(axis=3)
        passed = unmasked & matches.any(axis=2) & np.isfinite(self.metric)
        detected = passed.any(axis=1)
        ranked = np.where(passed, self.metric, np.inf)
        winner = np.argmin(ranked, axis=1)
        rnti_index = np.argmax(matches[np.arange(frames), winner], axis=1)
        return detected, payload[np.arange(frames), winner], rnti_index


# FRAMES


def quantize(llr, scale):
    return np.clip(np.round(scale * llr), LLR_MIN, LLR_MAX).astype(np.int64)


def draw_rntis(rng, frames):
    rntis = rng.integers(0, 1 << 16, (frames, RNTI_COUNT))
    for index in range(frames):
        while len(set(rntis[index].tolist())) < RNTI_COUNT:
            rntis[index] = rng.integers(0, 1 << 16, RNTI_COUNT)
    return rntis


def make_frames(code, es_n0_db, frames, rng, scale, noise_only=False):
    """Payloads, RNTI sets, the index of the sent RNTI and both channel forms."""
    payload = rng.integers(0, 2, (frames, code.a))
    rntis = draw_rntis(rng, frames)
    sent = rng.integers(0, RNTI_COUNT, frames)
    sigma = math.sqrt(1.0 / (2.0 * 10 ** (es_n0_db / 10.0)))
    noise = rng.normal(0.0, sigma, (frames, code.e))
    if noise_only:
        received = noise
    else:
        coded = code.encode(payload, rntis[np.arange(frames), sent])
        received = (1 - 2 * coded) + noise
    llr = 2.0 * received / sigma ** 2
    return payload, rntis, sent, llr, quantize(llr, scale)


def write_frames(path, code, rntis, quantized, threshold):
    octets = (quantized & 0xFF).astype(np.uint8)
    with open(path, "w", encoding="ascii") as handle:
        for index, values in enumerate(octets):
            rnti_text = "".join(f"{int(r):04x}" for r in rntis[index])
            handle.write(f"f{index} {code.a} {code.level} {threshold} {rnti_text} "
                         f"{values.tobytes().hex()}\n")


def read_results(path, frames, a_bits, paths=False):
    """Model results, and with paths the metric and CRC check value of every final path."""
    outcome = np.zeros(frames, dtype=int)
    rnti_index = np.zeros(frames, dtype=int)
    metric = np.zeros(frames, dtype=int)
    payload = np.zeros((frames, a_bits), dtype=int)
    path_metric = np.zeros((frames, LIST_SIZE), dtype=int)
    path_check = np.zeros((frames, LIST_SIZE), dtype=np.int64)
    seen = 0
    with open(path, encoding="ascii") as handle:
        for line in handle:
            words = line.split()
            if len(words) != 5 + paths or not words[0].startswith("f") or \
                    len(words[4]) != a_bits:
                sys.exit(f"accuracy: unparsed result line {line.strip()!r} in {path}")
            index = int(words[0][1:])
            outcome[index] = int(words[1])
            rnti_index[index] = int(words[2])
            metric[index] = int(words[3])
            payload[index] = [int(b) for b in words[4]]
            if paths:
                pairs = [item.split(":") for item in words[5].split(",")]
                if len(pairs) != LIST_SIZE or any(len(pair) != 2 for pair in pairs):
                    sys.exit(f"accuracy: unparsed final paths {words[5]!r} in {path}")
                path_metric[index] = [int(pair[0]) for pair in pairs]
                path_check[index] = [int(pair[1], 16) for pair in pairs]
            seen += 1
    if seen != frames:
        sys.exit(f"accuracy: {path} holds {seen} results for {frames} frames")
    if paths:
        return outcome, rnti_index, metric, payload, path_metric, path_check
    return outcome, rnti_index, metric, payload


def start_model(harness, work, tag, code, rntis, quantized, threshold, paths=False):
    frame_path = os.path.join(work, f"{tag}.frames")
    result_path = os.path.join(work, f"{tag}.results")
    write_frames(frame_path, code, rntis, quantized, threshold)
    log = open(os.path.join(work, f"{tag}.log"), "w", encoding="ascii")
    command = [harness, f"+frames={frame_path}", f"+results={result_path}"]
    if paths:
        command.append("+paths")
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
    return process, log, result_path, paths


def finish_model(job, frames, a_bits):
    process, log, result_path, paths = job
    status = process.wait()
    log.close()
    if status != 0:
        sys.exit(f"accuracy: harness exited with {status}, see {log.name}")
    results = read_results(result_path, frames, a_bits, paths)
    os.remove(result_path)
    os.remove(result_path[:-len(".results")] + ".frames")
    return results


# BLER RUNS


def run_chunk(args, code, es_n0_db, frames, seed, tag):
    """Decodes one chunk of frames on the model and the floating-point baseline at once."""
    rng = np.random.default_rng(seed)
    payload, rntis, sent, llr, quantized = make_frames(code, es_n0_db, frames, rng, args.scale)
    job = start_model(args.harness, args.work, tag, code, rntis, quantized,
                      SHIPPED_THRESHOLDS[code.level])

    detected, decided, rnti_index = ListDecoder(code).decode(code.recover(llr), rntis)
    float_error = ~(detected & (decided == payload).all(axis=1) & (rnti_index == sent))

    outcome, model_rnti, metric, model_payload = finish_model(job, frames, code.a)
    right = (model_payload == payload).all(axis=1) & (model_rnti == sent)
    model_error = ~((outcome == DETECTED) & right)
    # The threshold only relabels a CRC pass, so the same frames give the
    # figure without it.
    open_error = ~(((outcome == DETECTED) | (outcome == THRESHOLD)) & right)
    return model_error, open_error, float_error, metric


def run_point(args, code, es_n0_db, frames, seed_base):
    model_errors = []
    open_errors = []
    float_errors = []
    metrics = []
    done = 0
    chunk_index = 0
    while done < frames:
        count = min(args.chunk, frames - done)
        seed = [args.seed, code.a, code.level, int(round(es_n0_db * 1000)) + 100000, chunk_index,
                seed_base]
        tag = f"{code.name}_{es_n0_db:+.3f}_{seed_base}_{chunk_index}"
        model_error, open_error, float_error, metric = run_chunk(args, code, es_n0_db, count,
                                                                 seed, tag)
        metrics.append(metric)
        model_errors.append(model_error)
        open_errors.append(open_error)
        float_errors.append(float_error)
        done += count
        chunk_index += 1
    return (np.concatenate(model_errors), np.concatenate(open_errors),
            np.concatenate(float_errors), np.concatenate(metrics))


def halving_threshold(report, level):
    """Largest threshold with at most half of the level's noise-only final paths at or below."""
    for entry in report.get("false_alarm", {}).get("levels", []):
        if entry["level"] == level:
            counts = np.zeros(PM_MAX + 1, dtype=np.int64)
            for value, count in entry["histogram"].items():
                counts[int(value)] = count
            below = np.flatnonzero(np.cumsum(counts) <= 0.5 * counts.sum())
            return int(below[-1]) if len(below) else None
    return None


def crossing(snrs, blers):
    """Es/N0 where log BLER, linear between neighbouring points, crosses the target."""
    points = sorted(zip(snrs, blers))
    for (low_snr, low_bler), (high_snr, high_bler) in zip(points, points[1:]):
        if low_bler >= TARGET_BLER >= high_bler and low_bler > high_bler:
            if high_bler == 0:
                return None
            slope = (math.log10(high_bler) - math.log10(low_bler)) / (high_snr - low_snr)
            return low_snr + (math.log10(TARGET_BLER) - math.log10(low_bler)) / slope
    return None


def fitted_crossing(snrs, errors, frames):
    """Es/N0 at the target from a least-squares line of log BLER over every point."""
    rates = [e / f for e, f in zip(errors, frames)]
    keep = [i for i, r in enumerate(rates) if r > 0]
    if len(keep) < 2:
        return None
    x_values = np.array([snrs[i] for i in keep])
    y_values = np.log10([rates[i] for i in keep])
    weights = np.array([errors[i] for i in keep], dtype=float)
    slope, offset = np.polyfit(x_values, y_values, 1, w=np.sqrt(weights))
    if slope >= 0:
        return None
    return (math.log10(TARGET_BLER) - offset) / slope


def gap_with_spread(snrs, model_sets, float_sets, rng, draws):
    """Gap of the fitted crossings, and its spread from a paired bootstrap over frames."""
    def gap(model_list, float_list):
        frames = [len(m) for m in model_list]
        model_at = fitted_crossing(snrs, [int(m.sum()) for m in model_list], frames)
        float_at = fitted_crossing(snrs, [int(f.sum()) for f in float_list], frames)
        if model_at is None or float_at is None:
            return None, None, None
        return model_at - float_at, model_at, float_at

    value, model_at, float_at = gap(model_sets, float_sets)
    samples = []
    for _ in range(draws):
        model_draw = []
        float_draw = []
        for model_errors, float_errors in zip(model_sets, float_sets):
            pick = rng.integers(0, len(model_errors), len(model_errors))
            model_draw.append(model_errors[pick])
            float_draw.append(float_errors[pick])
        sample, _, _ = gap(model_draw, float_draw)
        if sample is not None:
            samples.append(sample)
    if not samples:
        return value, model_at, float_at, None, None
    low, high = np.percentile(samples, [2.5, 97.5])
    return value, model_at, float_at, float(low), float(high)


# STUDIES


def self_check(args, code, rng):
    check_encoder(code, rng)
    payload, rntis, sent, llr, quantized = make_frames(code, 30.0, 16, rng, args.scale)
    job = start_model(args.harness, args.work, f"{code.name}_noiseless", code, rntis, quantized,
                      SHIPPED_THRESHOLDS[code.level])
    detected, decided, rnti_index = ListDecoder(code).decode(code.recover(llr), rntis)
    outcome, model_rnti, _, model_payload = finish_model(job, 16, code.a)
    float_ok = detected.all() and (decided == payload).all() and (rnti_index == sent).all()
    model_ok = (outcome == 0).all() and (model_payload == payload).all() and \
        (model_rnti == sent).all()
    if not (float_ok and model_ok):
        sys.exit(f"accuracy: noiseless frames of {code.name} do not decode "
                 f"(baseline {float_ok}, model {model_ok})")


def cross_check(args, code, report):
    """Plain list decoding, best metric without the CRC, against sionna-no-rt on the same LLRs.

    sionna's decoder replaces rate-1 sub-trees by a single flip, so the two
    decoders can differ on a few frames and only the error counts are compared.
    """
    import torch
    from sionna.phy.fec.polar import PolarSCLDecoder

    torch.set_num_threads(1)
    frames = args.cross_check
    rng = np.random.default_rng([args.seed, code.a, code.level, 11])
    es_n0_db = args.snrs[code.name][0]
    payload, rntis, sent, llr, _ = make_frames(code, es_n0_db, frames, rng, args.scale)
    c_vec = np.concatenate([payload, code.crc(payload, rntis[np.arange(frames), sent])], axis=1)
    truth = c_vec[:, code.interleave]
    channel = code.recover(llr)

    decoder = ListDecoder(code)
    decoder.decode(channel, rntis)
    best = np.argmin(decoder.metric, axis=1)
    ours = decoder.bits[np.arange(frames), best]

    reference = PolarSCLDecoder(np.flatnonzero(code.frozen), code.n, list_size=LIST_SIZE,
                                precision="double", device="cpu")
    theirs = reference(torch.tensor(-channel, dtype=torch.float64)).numpy().astype(int)

    entry = {"code": code.name, "es_n0_db": es_n0_db, "frames": frames,
             "baseline_errors": int((ours != truth).any(axis=1).sum()),
             "sionna_errors": int((theirs != truth).any(axis=1).sum()),
             "same_decision": int((ours == theirs).all(axis=1).sum())}
    report["cross_check"].append(entry)
    print(f"accuracy: {code.name} list decoding without CRC at Es/N0 {es_n0_db:+.2f} dB: "
          f"baseline {entry['baseline_errors']}, sionna {entry['sionna_errors']} errors in "
          f"{frames} frames, same decision on {entry['same_decision']}", flush=True)


def bler_study(args, code, report):
    snrs = [float(s) for s in args.snrs[code.name]]
    entry = {"code": code.name, "a": code.a, "al": code.level, "e": code.e, "n": code.n,
             "k": code.k, "mode": gv.MODE_LETTER[code.mode],
             "threshold": SHIPPED_THRESHOLDS[code.level], "points": []}
    model_sets = []
    open_sets = []
    float_sets = []
    metric_sets = []
    for index, es_n0_db in enumerate(snrs):
        start = time.time()
        model_errors, open_errors, float_errors, metrics = run_point(args, code, es_n0_db,
                                                                     args.frames, index)
        model_sets.append(model_errors)
        open_sets.append(open_errors)
        float_sets.append(float_errors)
        metric_sets.append(metrics)
        metrics = metrics[~open_errors]
        point = {"es_n0_db": es_n0_db,
                 "eb_n0_db": es_n0_db + 10 * math.log10(code.e / code.a),
                 "frames": int(len(model_errors)), "model_errors": int(model_errors.sum()),
                 "open_errors": int(open_errors.sum()),
                 "float_errors": int(float_errors.sum()),
                 "detected_metric_max": int(metrics.max()),
                 "detected_metric_p999": float(np.percentile(metrics, 99.9)),
                 "seconds": round(time.time() - start, 1)}
        entry["points"].append(point)
        print(f"accuracy: {code.name} Es/N0 {es_n0_db:+.2f} dB: model {point['model_errors']} "
              f"({point['open_errors']} without the threshold), baseline "
              f"{point['float_errors']} errors in {point['frames']} frames "
              f"({point['seconds']} s)", flush=True)

    rng = np.random.default_rng([args.seed, code.a, 7])
    gap, model_at, float_at, low, high = gap_with_spread(snrs, model_sets, float_sets, rng,
                                                         args.bootstrap)
    open_gap, open_at, _, open_low, open_high = gap_with_spread(snrs, open_sets, float_sets, rng,
                                                                args.bootstrap)
    frames = [len(m) for m in model_sets]
    entry["model_es_n0_db"] = model_at
    entry["float_es_n0_db"] = float_at
    entry["model_es_n0_db_linear"] = crossing(snrs, [m.sum() / f for m, f in zip(model_sets,
                                                                                   frames)])
    entry["float_es_n0_db_linear"] = crossing(snrs, [f.sum() / n for f, n in zip(float_sets,
                                                                                   frames)])
    entry["gap_db"] = gap
    entry["gap_low_db"] = low
    entry["gap_high_db"] = high
    entry["open_es_n0_db"] = open_at
    entry["open_gap_db"] = open_gap
    entry["open_gap_low_db"] = open_low
    entry["open_gap_high_db"] = open_high

    # The same frames at the threshold that would halve the expected
    # false-detection rate of this level
    halving = args.halving.get(str(code.level), halving_threshold(report, code.level))
    entry["halving_threshold"] = halving
    if halving is not None:
        half_sets = [e | (m > halving) for e, m in zip(open_sets, metric_sets)]
        half_gap, _, _, half_low, half_high = gap_with_spread(snrs, half_sets, float_sets, rng,
                                                              args.bootstrap)
        entry["halving_gap_db"] = half_gap
        entry["halving_gap_low_db"] = half_low
        entry["halving_gap_high_db"] = half_high
        entry["halving_errors"] = [int(e.sum()) for e in half_sets]
    near = [p for p in entry["points"]
            if 0.3 * TARGET_BLER <= p["model_errors"] / p["frames"] <= 3 * TARGET_BLER]
    entry["min_errors_near_target"] = min(
        [min(p["model_errors"], p["float_errors"]) for p in near], default=0)
    report["bler"].append(entry)
    write_report(args, report)


# THRESHOLD STUDIES


def run_parallel(args, code, chunks, make_chunk, threshold, paths):
    """Runs chunks on up to args.processes harness processes and yields each one's results."""
    pending = list(range(chunks))
    while pending:
        jobs = []
        for chunk_index in pending[:args.processes]:
            data, quantized, rntis, count = make_chunk(chunk_index)
            tag = f"{'paths' if paths else 'metric'}_{code.name}_{chunk_index}"
            jobs.append((start_model(args.harness, args.work, tag, code, rntis, quantized,
                                     threshold, paths), data, count))
        pending = pending[args.processes:]
        for job, data, count in jobs:
            yield data, finish_model(job, count, code.a)


def chunk_sizes(total, chunk):
    return [min(chunk, total - start) for start in range(0, total, chunk)]


def histogram_summary(counts):
    """Quantiles of a metric histogram, and its range."""
    total = int(counts.sum())
    if total == 0:
        return {"count": 0}
    cumulative = np.cumsum(counts)
    summary = {"count": total, "min": int(np.flatnonzero(counts)[0]),
               "max": int(np.flatnonzero(counts)[-1])}
    for quantile in (0.001, 0.01, 0.1, 0.5, 0.9, 0.99, 0.999):
        summary[f"p{quantile * 100:g}"] = int(np.searchsorted(cumulative, quantile * total))
    return summary


def sparse(counts):
    return {int(value): int(counts[value]) for value in np.flatnonzero(counts)}


def false_alarm_study(args, report):
    """Noise-only hypotheses at each level, decoded to the end without early stop.

    Every final path is kept with its metric and CRC check value, so the
    expected false-detection rate at any threshold follows from the metric
    histogram, and the check values test the pass probability of a path.
    """
    entry = {"rntis": RNTI_COUNT, "path_pass_probability": PATH_PASS_PROBABILITY,
             "hypotheses": 0, "levels": []}
    report["false_alarm"] = entry
    for level in LEVELS:
        a_bits, es_n0_db = LEVEL_POINTS[level]
        code = DciCode(a_bits, level)
        threshold = SHIPPED_THRESHOLDS[level]
        counts = {name: 0 for name in list(OUTCOMES.values()) + ["other"]}
        histogram = np.zeros(PM_MAX + 1, dtype=np.int64)
        zero_top = {8: 0, 12: 0, 16: 0}
        unmasked_below = 0
        passed_metrics = []
        disagree = 0
        start = time.time()
        sizes = chunk_sizes(args.hypotheses, args.fa_chunk)

        def make_chunk(chunk_index):
            rng = np.random.default_rng([args.seed, code.a, code.level, 99, chunk_index])
            _, rntis, _, _, quantized = make_frames(code, es_n0_db, sizes[chunk_index], rng,
                                                    args.scale, noise_only=True)
            return rntis, quantized, rntis, sizes[chunk_index]

        for rntis, results in run_parallel(args, code, len(sizes), make_chunk,
                                                  threshold, True):
            outcome, _, metric, _, path_metric, path_check = results
            frames = len(outcome)
            for value, name in OUTCOMES.items():
                counts[name] += int((outcome == value).sum())
            counts["other"] += int((outcome > max(OUTCOMES)).sum())
            histogram += np.bincount(path_metric.ravel(), minlength=PM_MAX + 1)[:PM_MAX + 1]
            for bits in zero_top:
                zero_top[bits] += int(((path_check >> (CRC_LEN - bits)) == 0).sum())
            unmasked_zero = (path_check >> MASK_LEN) == 0
            unmasked_below += int((unmasked_zero & (path_metric <= threshold)).sum())

            # Final choice from the paths against the model's outcome
            matches = ((path_check & 0xFFFF)[:, :, None] == rntis[:, None, :]).any(axis=2)
            passed = unmasked_zero & matches
            passed_metrics += [int(m) for m in path_metric[passed]]
            best = np.where(passed, path_metric, PM_MAX + 1).min(axis=1)
            any_pass = passed.any(axis=1)
            expected_outcome = np.where(any_pass, np.where(best <= threshold, DETECTED, THRESHOLD),
                                        CRC_FAIL)
            wrong = (outcome != expected_outcome) | (any_pass & (metric != best))
            disagree += int(wrong.sum())
            if time.time() - args.started > args.budget > 0:
                break

        done = sum(counts.values())
        paths = int(histogram.sum())
        below = int(histogram[:threshold + 1].sum())
        fraction = below / paths if paths else None
        level_entry = {
            "level": level, "code": code.name, "es_n0_db": es_n0_db, "threshold": threshold,
            "hypotheses": done, "counts": counts, "final_paths": paths,
            "paths_at_or_below_threshold": below, "fraction_at_or_below": fraction,
            "expected_open": PATH_PASS_PROBABILITY * paths / max(done, 1),
            "expected_shipped": PATH_PASS_PROBABILITY * below / max(done, 1),
            "zero_top": {str(bits): value for bits, value in zero_top.items()},
            "unmasked_zero_at_or_below": unmasked_below,
            "passed_paths": len(passed_metrics), "passed_metrics": passed_metrics,
            "outcome_disagreements": disagree, "metrics": histogram_summary(histogram),
            "histogram": sparse(histogram), "seconds": round(time.time() - start, 1)}
        entry["levels"].append(level_entry)
        entry["hypotheses"] += done
        scale = FALSE_ALARM_HYPOTHESES
        print(f"accuracy: noise only AL {level} ({code.name}, Es/N0 {es_n0_db:+.2f} dB): "
              f"{done} hypotheses, {counts}, {len(passed_metrics)} final paths passed the CRC, "
              f"{below} of {paths} final paths at or below {threshold}, expected "
              f"{level_entry['expected_shipped'] * scale:.3f} detections in {scale} "
              f"({level_entry['expected_open'] * scale:.3f} without the threshold) "
              f"({level_entry['seconds']} s)", flush=True)
        write_report(args, report)
    entry["detected"] = sum(level["counts"]["detected"] for level in entry["levels"])
    entry["crc_passed"] = entry["detected"] + sum(level["counts"]["threshold"]
                                                  for level in entry["levels"])
    write_report(args, report)


def metric_study(args, report):
    """Winner metrics of correct decodes at each level point, on the model alone."""
    entry = {"levels": []}
    report["metric"] = entry
    for level in LEVELS:
        a_bits, es_n0_db = LEVEL_POINTS[level]
        code = DciCode(a_bits, level)
        threshold = SHIPPED_THRESHOLDS[level]
        histogram = np.zeros(PM_MAX + 1, dtype=np.int64)
        errors = 0
        start = time.time()
        sizes = chunk_sizes(args.metric_frames, args.fa_chunk)

        def make_chunk(chunk_index):
            rng = np.random.default_rng([args.seed, code.a, code.level, 55, chunk_index])
            payload, rntis, sent, _, quantized = make_frames(code, es_n0_db, sizes[chunk_index],
                                                             rng, args.scale)
            return (payload, sent), quantized, rntis, sizes[chunk_index]

        for (payload, sent), results in run_parallel(args, code, len(sizes), make_chunk,
                                                        PM_MAX, False):
            outcome, rnti_index, metric, decided = results
            right = ((outcome == DETECTED) & (decided == payload).all(axis=1) &
                     (rnti_index == sent))
            errors += int((~right).sum())
            histogram += np.bincount(metric[right], minlength=PM_MAX + 1)[:PM_MAX + 1]

        frames = sum(sizes)
        rejected = int(histogram[threshold + 1:].sum())
        level_entry = {
            "level": level, "code": code.name, "es_n0_db": es_n0_db, "threshold": threshold,
            "frames": frames, "errors_open": errors, "rejected": rejected,
            "bler_open": errors / frames, "bler_shipped": (errors + rejected) / frames,
            "metrics": histogram_summary(histogram), "histogram": sparse(histogram),
            "seconds": round(time.time() - start, 1)}
        entry["levels"].append(level_entry)
        print(f"accuracy: correct decodes AL {level} ({code.name}, Es/N0 {es_n0_db:+.2f} dB): "
              f"BLER {level_entry['bler_open']:.4f} without the threshold, "
              f"{level_entry['bler_shipped']:.4f} at {threshold}, metrics "
              f"{level_entry['metrics']} ({level_entry['seconds']} s)", flush=True)
        write_report(args, report)


def threshold_summary(report):
    """Per level, the largest threshold that halves the expected rate, and what it rejects."""
    noise = {level["level"]: level for level in report.get("false_alarm", {}).get("levels", [])}
    correct = {level["level"]: level for level in report.get("metric", {}).get("levels", [])}
    lines = []
    for level in LEVELS:
        if level not in noise or level not in correct:
            continue
        counts = np.zeros(PM_MAX + 1, dtype=np.int64)
        for value, count in noise[level]["histogram"].items():
            counts[int(value)] = count
        kept = np.zeros(PM_MAX + 1, dtype=np.int64)
        for value, count in correct[level]["histogram"].items():
            kept[int(value)] = count
        fraction = np.cumsum(counts) / max(counts.sum(), 1)
        halving = np.flatnonzero(fraction <= 0.5)
        if len(halving) == 0:
            lines.append(f"accuracy: AL {level}: no threshold halves the expected rate, "
                         f"{fraction[0]:.3f} of final paths have metric 0")
            continue
        value = int(halving[-1])
        rejected = kept[value + 1:].sum() / max(correct[level]["frames"], 1)
        lines.append(f"accuracy: AL {level}: threshold {value} halves the expected rate "
                     f"({fraction[value]:.3f} of final paths at or below) and rejects "
                     f"{rejected:.4f} of all frames as correct decodes above it")
    return lines


def write_report(args, report):
    with open(os.path.join(args.work, "accuracy.json"), "w", encoding="ascii") as handle:
        json.dump(report, handle, indent=1)


def show(value):
    return "none" if value is None else f"{value:+.3f}"


def verdict(report, args):
    """One line per figure. A figure that was not measured counts as failed."""
    lines = []
    failed = False
    for entry in report["bler"]:
        ok = entry["gap_high_db"] is not None and entry["gap_high_db"] <= GAP_LIMIT_DB and \
            entry["min_errors_near_target"] >= MIN_ERRORS_NEAR_TARGET
        failed |= not ok
        lines.append(
            f"accuracy: {'PASS' if ok else 'FAIL'} {entry['code']} (N {entry['n']}, mode "
            f"{entry['mode']}, threshold {entry['threshold']}): model "
            f"{show(entry['model_es_n0_db'])} dB, baseline {show(entry['float_es_n0_db'])} dB "
            f"Es/N0 at BLER 1e-2, gap {show(entry['gap_db'])} dB (95 % "
            f"{show(entry['gap_low_db'])} to {show(entry['gap_high_db'])}), without the "
            f"threshold {show(entry['open_gap_db'])} dB, fewest errors near 1e-2 "
            f"{entry['min_errors_near_target']}")
        if entry.get("halving_errors"):
            rates = [e / p["frames"] for e, p in zip(entry["halving_errors"], entry["points"])]
            # A crossing outside the grid is an extrapolation, so only the rates are shown.
            gap = show(entry["halving_gap_db"]) + " dB" \
                if min(rates) <= TARGET_BLER <= max(rates) else "not in the grid"
            lines.append(f"accuracy: {entry['code']} at the halving threshold "
                         f"{entry['halving_threshold']}: model BLER {max(rates):.4f} to "
                         f"{min(rates):.4f} over the grid, gap {gap}")
    if not args.skip_bler and len(report["bler"]) < len(CODE_POINTS):
        failed = True
        lines.append(f"accuracy: FAIL {len(report['bler'])} code points run, "
                     f"{len(CODE_POINTS)} needed")
    if not args.skip_false_alarm:
        entry = report.get("false_alarm", {})
        levels = entry.get("levels", [])
        run = entry.get("hypotheses", 0)
        detected = entry.get("detected")
        # A longer run keeps the same rate, one in 200,000.
        allowed = FALSE_ALARM_LIMIT * run // FALSE_ALARM_HYPOTHESES
        short = [level["level"] for level in levels
                 if level["hypotheses"] < FALSE_ALARM_HYPOTHESES]
        ok = len(levels) == len(LEVELS) and not short and detected is not None and \
            detected <= allowed
        failed |= not ok
        expected = sum(level["expected_shipped"] * level["hypotheses"] for level in levels)
        expected_open = sum(level["expected_open"] * level["hypotheses"] for level in levels)
        lines.append(f"accuracy: {'PASS' if ok else 'FAIL'} {run} noise-only hypotheses at "
                     f"{len(levels)} levels (short: {short or 'none'}), "
                     f"{entry.get('crc_passed', 'unknown')} passed the CRC, "
                     f"{detected if detected is not None else 'unknown'} detected at the "
                     f"shipped thresholds, at most {allowed} allowed, {expected:.2f} expected "
                     f"({expected_open:.2f} without the thresholds)")

        # The model of the expected rate against the final paths
        paths = sum(level["final_paths"] for level in levels)
        disagree = sum(level["outcome_disagreements"] for level in levels)
        passed = sum(level["passed_paths"] for level in levels)
        model_ok = paths > 0 and disagree == 0
        for bits in (8, 12, 16):
            seen = sum(level["zero_top"][str(bits)] for level in levels)
            mean = paths * 2.0 ** -bits
            model_ok &= abs(seen - mean) <= 4 * math.sqrt(mean) + 1
            lines.append(f"accuracy: final paths with the top {bits} CRC check bits zero: "
                         f"{seen} of {paths}, {mean:.1f} expected")
        mean = paths * PATH_PASS_PROBABILITY
        lines.append(f"accuracy: final paths passing the CRC: {passed} of {paths}, "
                     f"{mean:.2f} expected")
        failed |= not model_ok
        lines.append(f"accuracy: {'PASS' if model_ok else 'FAIL'} pass probability of a final "
                     f"path within 4 standard deviations of 2^-k, and {disagree} final choices "
                     f"that disagree with the final paths")
    if not args.skip_false_alarm and not args.skip_metric:
        lines += threshold_summary(report)
    return lines, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--harness", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--seed", type=int, default=3212)
    parser.add_argument("--scale", type=float, default=4.0,
                        help="channel LLR steps per natural-log unit")
    parser.add_argument("--frames", type=int, default=20000, help="frames per Es/N0 point")
    parser.add_argument("--chunk", type=int, default=1000)
    parser.add_argument("--hypotheses", type=int, default=200000,
                        help="noise-only hypotheses per level")
    parser.add_argument("--metric-frames", type=int, default=20000,
                        help="frames per level for the metrics of correct decodes")
    parser.add_argument("--fa-chunk", type=int, default=5000)
    parser.add_argument("--processes", type=int, default=2,
                        help="harness processes of the threshold studies")
    parser.add_argument("--budget", type=float, default=0.0,
                        help="seconds after which the false-alarm run stops, 0 for none")
    parser.add_argument("--codes", default="all", help="comma list of A:AL or all")
    parser.add_argument("--skip-bler", action="store_true")
    parser.add_argument("--skip-false-alarm", action="store_true")
    parser.add_argument("--skip-metric", action="store_true")
    parser.add_argument("--bootstrap", type=int, default=400)
    parser.add_argument("--cross-check", type=int, default=1000,
                        help="frames per code point against sionna-no-rt, 0 for none")
    parser.add_argument("--halving", type=json.loads, default={},
                        help="JSON map of level to the halving threshold, for a run without "
                        "the false-alarm study")
    parser.add_argument("--grid", type=json.loads, default=None,
                        help="JSON map of code name to Es/N0 list in dB")
    args = parser.parse_args()
    args.started = time.time()
    os.makedirs(args.work, exist_ok=True)

    points = CODE_POINTS
    if args.codes != "all":
        points = [tuple(int(x) for x in item.split(":")) for item in args.codes.split(",")]
    codes = [DciCode(a_bits, level) for a_bits, level in points]

    # Es/N0 grids bracket BLER 1e-2 of both decoders, found from short runs.
    args.snrs = {"A100_AL2": [-0.6, -0.45, -0.3, -0.15], "A64_AL4": [-6.1, -5.9, -5.7, -5.5],
                 "A140_AL8": [-6.2, -6.05, -5.9, -5.75]}
    if args.grid:
        args.snrs.update(args.grid)

    report = {"seed": args.seed, "scale": args.scale, "list_size": LIST_SIZE,
              "thresholds": {str(level): value for level, value in SHIPPED_THRESHOLDS.items()},
              "level_points": {str(level): list(point) for level, point in LEVEL_POINTS.items()},
              "bler": [], "cross_check": []}
    rng = np.random.default_rng(args.seed)
    for code in codes:
        self_check(args, code, rng)
    if args.cross_check:
        for code in codes:
            cross_check(args, code, report)
    if not args.skip_metric:
        metric_study(args, report)
    if not args.skip_false_alarm:
        false_alarm_study(args, report)
    if not args.skip_bler:
        for code in codes:
            bler_study(args, code, report)

    lines, failed = verdict(report, args)
    report["verdict"] = lines
    write_report(args, report)
    for line in lines:
        print(line)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
