#!/usr/bin/env python3
import argparse
import os
import re
import sys
import time

import numpy as np
from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_tables  # noqa: E402
import gen_vectors  # noqa: E402

ROOT = gen_vectors.ROOT

# PBCH CODE
MIB_BITS = 24                      # A' of TS 38.212 clause 7.1.1
PAYLOAD_BITS = 32                  # A
CRC_BITS = 24
K_BITS = PAYLOAD_BITS + CRC_BITS
N_LOG = 9
N_SIZE = 1 << N_LOG
E_BITS = 864
L_MAX_VALUES = (4, 8, 64)

# Table 7.1.1-1 of TS 38.212, G(j) for j = 0 to 31
PAYLOAD_PATTERN = np.array([
    16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
    9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31])

# Slots j of the interleaver. The six SFN bits of the MIB (a-bar 1 to 6) take
# j = 0 to 5 and the 4th to 1st SFN LSBs j = 6 to 9.
MIB_SFN_FIRST = 1
MIB_SFN_BITS = 6
SLOT_SFN_LSB = {3: 6, 2: 7, 1: 8, 0: 9}    # SFN bit number to j
SLOT_HALF_FRAME = 10
SLOT_EXTRA = 11                    # a-bar A'+5 to A'+7 take j = 11 to 13
SLOT_OTHER = 14

# TS 38.211 clause 5.2.1
GOLD_LENGTH = 31
GOLD_OFFSET = 1600

TTI_HALF_FRAMES = 16


class CheckError(Exception):
    pass


def expect(condition, message):
    if not condition:
        raise CheckError(message)


def bits_of(value, count):
    return np.array([(value >> (count - 1 - i)) & 1 for i in range(count)], dtype=np.uint8)


# GOLD SEQUENCE


def gold_sequence(c_init, length):
    total = GOLD_OFFSET + length + GOLD_LENGTH
    x1 = np.zeros(total, dtype=np.uint8)
    x2 = np.zeros(total, dtype=np.uint8)
    x1[0] = 1
    x2[:GOLD_LENGTH] = [(c_init >> i) & 1 for i in range(GOLD_LENGTH)]
    for n in range(total - GOLD_LENGTH):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    return x1[GOLD_OFFSET:GOLD_OFFSET + length] ^ x2[GOLD_OFFSET:GOLD_OFFSET + length]


def step_matrix(taps):
    # State bit i holds x(n + i). One step shifts down and feeds x(n + 31).
    matrix = np.zeros((GOLD_LENGTH, GOLD_LENGTH), dtype=np.uint8)
    for i in range(GOLD_LENGTH - 1):
        matrix[i, i + 1] = 1
    matrix[GOLD_LENGTH - 1, list(taps)] = 1
    return matrix


def matrix_power(matrix, exponent):
    result = np.eye(len(matrix), dtype=np.uint8)
    while exponent:
        if exponent & 1:
            result = (result.astype(int) @ matrix % 2).astype(np.uint8)
        matrix = (matrix.astype(int) @ matrix % 2).astype(np.uint8)
        exponent >>= 1
    return result


X1_STEP = step_matrix((0, 3))
X2_STEP = step_matrix((0, 1, 2, 3))


def gold_jump(c_init, start):
    """x1 and x2 states at n = 1600 + start, reached by matrix powers."""
    x1 = np.zeros(GOLD_LENGTH, dtype=np.uint8)
    x1[0] = 1
    x2 = np.array([(c_init >> i) & 1 for i in range(GOLD_LENGTH)], dtype=np.uint8)
    steps = GOLD_OFFSET + start
    x1 = matrix_power(X1_STEP, steps).astype(int) @ x1 % 2
    x2 = matrix_power(X2_STEP, steps).astype(int) @ x2 % 2
    return x1.astype(np.uint8), x2.astype(np.uint8)


def gold_from_states(x1, x2, length):
    x1 = [int(b) for b in x1]
    x2 = [int(b) for b in x2]
    out = np.zeros(length, dtype=np.uint8)
    for n in range(length):
        out[n] = x1[0] ^ x2[0]
        x1 = x1[1:] + [x1[0] ^ x1[3]]
        x2 = x2[1:] + [x2[0] ^ x2[1] ^ x2[2] ^ x2[3]]
    return out


# PAYLOAD, TS 38.212 CLAUSES 7.1.1 AND 7.1.2


def timing_bits(sfn, half_frame, l_max, ssb_index, kssb_msb=0):
    """a-bar A' to A'+7: SFN LSBs 4 to 1, half-frame bit, then three bits set by L_max."""
    sfn_lsbs = [(sfn >> bit) & 1 for bit in (3, 2, 1, 0)]
    if l_max == 64:
        extra = [(ssb_index >> bit) & 1 for bit in (5, 4, 3)]
    else:
        extra = [kssb_msb, 0, 0]
    return np.array(sfn_lsbs + [half_frame] + extra, dtype=np.uint8)


def payload_bits(mib, sfn, half_frame, l_max, ssb_index, kssb_msb=0):
    mib = np.asarray(mib, dtype=np.uint8)
    expect(len(mib) == MIB_BITS, "the MIB must have 24 bits")
    return np.concatenate([mib, timing_bits(sfn, half_frame, l_max, ssb_index, kssb_msb)])


def payload_slots():
    """Interleaver slot j of every a-bar bit."""
    slots = []
    other = SLOT_OTHER
    for i in range(MIB_BITS):
        if MIB_SFN_FIRST <= i < MIB_SFN_FIRST + MIB_SFN_BITS:
            slots.append(i - MIB_SFN_FIRST)
        else:
            slots.append(other)
            other += 1
    slots += [SLOT_SFN_LSB[bit] for bit in (3, 2, 1, 0)]
    slots.append(SLOT_HALF_FRAME)
    slots += [SLOT_EXTRA, SLOT_EXTRA + 1, SLOT_EXTRA + 2]
    return np.array(slots)


PAYLOAD_POSITION = PAYLOAD_PATTERN[payload_slots()]


def interleave_payload(a_bar):
    a_vec = np.zeros(PAYLOAD_BITS, dtype=np.uint8)
    a_vec[PAYLOAD_POSITION] = a_bar
    return a_vec


def scrambling_offset_step(l_max):
    return PAYLOAD_BITS - (6 if l_max == 64 else 3)


def unscrambled_positions(l_max):
    slots = [SLOT_HALF_FRAME, SLOT_SFN_LSB[2], SLOT_SFN_LSB[1]]
    if l_max == 64:
        slots += [SLOT_EXTRA, SLOT_EXTRA + 1, SLOT_EXTRA + 2]
    return set(int(PAYLOAD_PATTERN[j]) for j in slots)


_GOLD_CACHE = {}


def payload_scrambling(cell_id, l_max, offset_index):
    """s_i for one scrambling offset v, zero at the bits that are not scrambled."""
    if cell_id not in _GOLD_CACHE:
        _GOLD_CACHE[cell_id] = gold_sequence(cell_id, 4 * PAYLOAD_BITS)
    sequence = _GOLD_CACHE[cell_id][offset_index * scrambling_offset_step(l_max):]
    skipped = unscrambled_positions(l_max)
    out = np.zeros(PAYLOAD_BITS, dtype=np.uint8)
    j = 0
    for i in range(PAYLOAD_BITS):
        if i not in skipped:
            out[i] = sequence[j]
            j += 1
    return out


def offset_index_of(sfn):
    # v = 2 x (3rd LSB) + (2nd LSB)
    return (sfn >> 1) & 3


# CRC, POLAR CODE AND RATE MATCHING, TS 38.212 CLAUSES 7.1.3 TO 7.1.5

CRC24C_POLY = gen_tables.crc_polynomial("24C", CRC_BITS)


def crc24c(bits):
    register = 0
    for bit in bits:
        feedback = ((register >> (CRC_BITS - 1)) & 1) ^ int(bit)
        register = (register << 1) & ((1 << CRC_BITS) - 1)
        if feedback:
            register ^= CRC24C_POLY
    return bits_of(register, CRC_BITS)


def information_set():
    sequence = [int(q) for q in frozen_pos_table if q < N_SIZE]
    return np.array(sorted(sequence[-K_BITS:]))


INFO_SET = information_set()
INPUT_INTERLEAVER = polar_precode_interleave(K_BITS).astype(int)
SUBBLOCK_PATTERN = subblock_interleaving(np.arange(N_SIZE)).astype(int)


def polar_transform(u_vec):
    d_vec = np.array(u_vec, dtype=np.uint8)
    step = 1
    while step < len(d_vec):
        blocks = d_vec.reshape(-1, 2 * step)
        blocks[:, :step] ^= blocks[:, step:]
        step <<= 1
    return d_vec


def polar_encode(c_vec):
    u_vec = np.zeros(N_SIZE, dtype=np.uint8)
    u_vec[INFO_SET] = np.asarray(c_vec, dtype=np.uint8)[INPUT_INTERLEAVER]
    return polar_transform(u_vec)


def circular_buffer(d_vec):
    return d_vec[SUBBLOCK_PATTERN]


def rate_match(d_vec):
    return np.resize(circular_buffer(d_vec), E_BITS)


def encode_payload(scrambled):
    """Scrambled payload a' to the CRC-attached, coded, stored and rate-matched words."""
    c_vec = np.concatenate([scrambled, crc24c(scrambled)])
    d_vec = polar_encode(c_vec)
    return {"crc": c_vec, "coded": d_vec, "stored": circular_buffer(d_vec),
            "matched": rate_match(d_vec)}


def encode_burst(mib, cell_id, l_max, sfn, half_frame, ssb_index, kssb_msb=0):
    a_bar = payload_bits(mib, sfn, half_frame, l_max, ssb_index, kssb_msb)
    a_vec = interleave_payload(a_bar)
    scrambled = a_vec ^ payload_scrambling(cell_id, l_max, offset_index_of(sfn))
    burst = encode_payload(scrambled)
    burst.update({"payload": a_bar, "interleaved": a_vec, "scrambled": scrambled})
    return burst


def burst_llrs(matched, es_n0_db, rng):
    """6-bit LLRs of BPSK over AWGN, quantized as in the DCI vectors."""
    sigma = np.sqrt(1 / (2 * 10 ** (es_n0_db / 10)))
    received = (1 - 2 * matched.astype(float)) + rng.normal(0.0, sigma, len(matched))
    return np.clip(np.round(gen_vectors.LLR_SCALE * received),
                   gen_vectors.LLR_MIN, gen_vectors.LLR_MAX).astype(int)


# FLIP PATTERNS
# Hypothesis p is the newest burst's half frame in its TTI, so SFN mod 8 is
# p // 2 and the half-frame bit is p % 2. The CRC has a zero start, so every
# step from a' on is linear and a burst difference is the code word of the
# payload difference.


def timing_of(position):
    return position // 2, position % 2


def payload_difference(cell_id, l_max, newest, older):
    new_sfn, new_half = timing_of(newest)
    old_sfn, old_half = timing_of(older)
    delta = np.zeros(PAYLOAD_BITS, dtype=np.uint8)
    for bit in (0, 1, 2):
        if ((new_sfn ^ old_sfn) >> bit) & 1:
            delta[PAYLOAD_PATTERN[SLOT_SFN_LSB[bit]]] ^= 1
    if new_half != old_half:
        delta[PAYLOAD_PATTERN[SLOT_HALF_FRAME]] ^= 1
    delta ^= payload_scrambling(cell_id, l_max, offset_index_of(new_sfn))
    delta ^= payload_scrambling(cell_id, l_max, offset_index_of(old_sfn))
    return delta


def flip_pattern(cell_id, l_max, newest, delta):
    """Stored-order (512) and transmitted-order (864) difference words, older XOR newest."""
    expect(0 <= newest < TTI_HALF_FRAMES and 0 <= newest - delta, "burst outside the TTI")
    words = encode_payload(payload_difference(cell_id, l_max, newest, newest - delta))
    return words["stored"], words["matched"]


def basis_words(cell_id, l_max):
    """Stored-order basis: SFN LSBs 1 to 3, the half-frame bit and one word per offset v."""
    names = []
    payloads = []
    for bit in (0, 1, 2):
        unit = np.zeros(PAYLOAD_BITS, dtype=np.uint8)
        unit[PAYLOAD_PATTERN[SLOT_SFN_LSB[bit]]] = 1
        names.append(f"sfn{bit}")
        payloads.append(unit)
    unit = np.zeros(PAYLOAD_BITS, dtype=np.uint8)
    unit[PAYLOAD_PATTERN[SLOT_HALF_FRAME]] = 1
    names.append("hrf")
    payloads.append(unit)
    for offset_index in range(4):
        names.append(f"scr{offset_index}")
        payloads.append(payload_scrambling(cell_id, l_max, offset_index))
    return names, np.array([encode_payload(p)["stored"] for p in payloads])


def basis_selection(newest, older):
    """Basis words whose XOR is the difference of bursts at newest and older."""
    new_sfn, new_half = timing_of(newest)
    old_sfn, old_half = timing_of(older)
    chosen = [f"sfn{bit}" for bit in (0, 1, 2) if ((new_sfn ^ old_sfn) >> bit) & 1]
    if new_half != old_half:
        chosen.append("hrf")
    new_offset = offset_index_of(new_sfn)
    old_offset = offset_index_of(old_sfn)
    if new_offset != old_offset:
        chosen += [f"scr{new_offset}", f"scr{old_offset}"]
    return chosen


def folded_basis(names, words):
    """Five words: SFN LSB 1, the half-frame bit and one word per offset v of 1 to 3.

    The 2nd and 3rd SFN LSBs set v, so their words always come with a change
    of offset and fold into the offset words, taken relative to v = 0.
    """
    index = {name: i for i, name in enumerate(names)}
    folded = {"sfn0": words[index["sfn0"]], "hrf": words[index["hrf"]]}
    for offset_index in (1, 2, 3):
        word = words[index[f"scr{offset_index}"]] ^ words[index["scr0"]]
        for bit in (1, 2):
            if (offset_index >> (bit - 1)) & 1:
                word = word ^ words[index[f"sfn{bit}"]]
        folded[f"off{offset_index}"] = word
    return folded


def folded_selection(newest, older):
    new_sfn, new_half = timing_of(newest)
    old_sfn, old_half = timing_of(older)
    chosen = ["sfn0"] if (new_sfn ^ old_sfn) & 1 else []
    if new_half != old_half:
        chosen.append("hrf")
    offsets = (offset_index_of(new_sfn), offset_index_of(old_sfn))
    if offsets[0] != offsets[1]:
        chosen += [f"off{v}" for v in offsets if v]
    return chosen


def gf2_rank(rows):
    matrix = np.array(rows, dtype=np.uint8) % 2
    rank = 0
    for column in range(matrix.shape[1]):
        pivots = np.nonzero(matrix[rank:, column])[0]
        if len(pivots) == 0:
            continue
        pivot = rank + pivots[0]
        matrix[[rank, pivot]] = matrix[[pivot, rank]]
        others = np.nonzero(matrix[:, column])[0]
        others = others[others != rank]
        matrix[others] ^= matrix[rank]
        rank += 1
        if rank == matrix.shape[0]:
            break
    return rank


# SELF-CHECK


def random_case(rng, l_max=None, py3gpp_inputs=False):
    l_max = int(rng.choice(L_MAX_VALUES)) if l_max is None else l_max
    ssb_limit = 8 if py3gpp_inputs else l_max
    return {
        "mib": rng.integers(0, 2, MIB_BITS).astype(np.uint8),
        "cell_id": int(rng.integers(0, 1008)),
        "l_max": l_max,
        "sfn": int(rng.integers(0, 1024)),
        "half_frame": int(rng.integers(0, 2)),
        "ssb_index": int(rng.integers(0, min(ssb_limit, l_max))),
        "kssb_msb": 0 if py3gpp_inputs or l_max == 64 else int(rng.integers(0, 2)),
    }


def check_gold(rng, counts):
    from py3gpp.nrPBCHPRBS import nrPBCHPRBS
    from py3gpp.nrPRBS import nrPRBS
    from sionna.phy.nr.utils import generate_prng_seq

    for _ in range(20):
        cell_id = int(rng.integers(0, 1008))
        ours = gold_sequence(cell_id, 4 * E_BITS)
        expect(np.array_equal(ours, nrPRBS(cell_id, 4 * E_BITS).astype(np.uint8)),
               f"Gold sequence differs from py3gpp nrPRBS, cell {cell_id}")
        expect(np.array_equal(ours[:PAYLOAD_BITS * 4],
                              nrPBCHPRBS(cell_id, 0, PAYLOAD_BITS * 4).astype(np.uint8)),
               f"Gold sequence differs from py3gpp nrPBCHPRBS, cell {cell_id}")
        expect(np.array_equal(ours, generate_prng_seq(4 * E_BITS, cell_id).astype(np.uint8)),
               f"Gold sequence differs from sionna, cell {cell_id}")
        counts["Gold sequence"] += 1

        for l_max in L_MAX_VALUES:
            step = scrambling_offset_step(l_max)
            for offset_index in range(4):
                x1, x2 = gold_jump(cell_id, offset_index * step)
                jumped = gold_from_states(x1, x2, PAYLOAD_BITS)
                expect(np.array_equal(jumped, ours[offset_index * step:][:PAYLOAD_BITS]),
                       f"Gold jump differs, cell {cell_id} v {offset_index}")
                counts["Gold jump"] += 1


def check_chain(rng, count, counts):
    from py3gpp.nrBCH import nrBCH
    from py3gpp.nrCRCEncode import nrCRCEncode
    from py3gpp.nrPolarEncode import nrPolarEncode
    from py3gpp.nrRateMatchPolar import nrRateMatchPolar

    expect(sorted(PAYLOAD_PATTERN.tolist()) == list(range(PAYLOAD_BITS)),
           "payload interleaver pattern is not a permutation")
    expect(sorted(PAYLOAD_POSITION.tolist()) == list(range(PAYLOAD_BITS)),
           "payload bits do not fill the interleaver")
    _, info = generate_5g_ranking(K_BITS, N_SIZE)
    expect(np.array_equal(INFO_SET, info), "information set differs from py3gpp")

    scrambled_all = []
    matched_all = []
    for number in range(count):
        # nrBCH leaves a-bar A'+5 to A'+7 at zero, so every other case keeps
        # them at zero and is encoded by nrBCH as well.
        case = random_case(rng, py3gpp_inputs=number % 2 == 0)
        burst = encode_burst(case["mib"], case["cell_id"], case["l_max"], case["sfn"],
                             case["half_frame"], case["ssb_index"], case["kssb_msb"])
        tag = f"cell {case['cell_id']} L_max {case['l_max']} SFN {case['sfn']}"

        crc = nrCRCEncode(burst["scrambled"].astype(int), "24C")[:, 0].astype(np.uint8)
        expect(np.array_equal(crc, burst["crc"]), f"CRC differs from py3gpp, {tag}")
        coded = nrPolarEncode(burst["crc"].astype(int), 0, nmax=N_LOG, iil=True).astype(np.uint8)
        expect(np.array_equal(coded, burst["coded"]), f"polar code differs from py3gpp, {tag}")
        matched = nrRateMatchPolar(burst["coded"].astype(int), K_BITS, E_BITS).astype(np.uint8)
        expect(np.array_equal(matched, burst["matched"]),
               f"rate matching differs from py3gpp, {tag}")
        counts["py3gpp CRC, polar code, rate matching"] += 1

        extra = burst["payload"][MIB_BITS + 5:]
        if not extra.any():
            whole = nrBCH(case["mib"].astype(int), case["sfn"], case["half_frame"], case["l_max"],
                          0, case["cell_id"]).astype(np.uint8)
            expect(np.array_equal(whole, burst["matched"]),
                   f"burst differs from py3gpp nrBCH, {tag}")
            counts["py3gpp nrBCH burst"] += 1
        else:
            counts["bursts with k_SSB or SSB index bits (clause text)"] += 1
        scrambled_all.append(burst["scrambled"])
        matched_all.append(burst["matched"])

    check_sionna_chain(np.array(scrambled_all), np.array(matched_all), counts)


def check_decode(rng, count, counts):
    from py3gpp.nrBCHDecode import nrBCHDecode

    # nrBCHDecode descrambles with the M of L_max 8, which L_max 4 shares.
    for _ in range(count):
        case = random_case(rng, l_max=int(rng.choice((4, 8))), py3gpp_inputs=True)
        burst = encode_burst(case["mib"], case["cell_id"], case["l_max"], case["sfn"],
                             case["half_frame"], case["ssb_index"])
        llrs = 1.0 - 2.0 * burst["matched"]
        decoded = nrBCHDecode(llrs, 8, case["l_max"], case["cell_id"])
        _, crc_flag, mib, sfn_lsbs, half_frame, _ = decoded
        expect(not np.any(crc_flag) and np.array_equal(mib, case["mib"])
               and list(sfn_lsbs) == [(case["sfn"] >> bit) & 1 for bit in (3, 2, 1, 0)]
               and half_frame == case["half_frame"],
               f"nrBCHDecode does not recover the burst, cell {case['cell_id']} SFN {case['sfn']}")
        counts["py3gpp nrBCHDecode of a noiseless burst"] += 1


def check_sionna_chain(scrambled, matched, counts):
    import torch
    from sionna.phy.fec.crc import CRCEncoder
    from sionna.phy.fec.polar import Polar5GEncoder

    bits = torch.tensor(scrambled, dtype=torch.float32)
    with_crc = CRCEncoder("CRC24C")(bits).numpy().astype(np.uint8)
    expect(np.array_equal(with_crc[:, PAYLOAD_BITS:],
                          np.array([crc24c(row) for row in scrambled])), "CRC differs from sionna")

    # sionna stops the downlink code at E = 576. That code has the same N,
    # information set and interleavers, so it gives the first 576 bits.
    prefix = 576
    encoder = gen_vectors.quiet(Polar5GEncoder, PAYLOAD_BITS, prefix, channel_type="downlink")
    expect(encoder.n_polar == N_SIZE, "sionna mother code size differs")
    sionna_info = sorted(set(range(N_SIZE)) - set(encoder._frozen_pos.tolist()))
    expect(sionna_info == INFO_SET.tolist(), "sionna information set differs")
    observed = encoder(bits).numpy().astype(np.uint8)
    expect(np.array_equal(observed, matched[:, :prefix]), "sionna code words differ")
    counts["sionna code word, first 576 bits"] += len(scrambled)


def read_table(name):
    path = os.path.join(ROOT, "rtl", "pkg", "fth_tables_pkg.sv")
    with open(path, encoding="ascii") as handle:
        text = handle.read()
    body = text.split(f" {name}[")[1].split("};")[0].split("'{", 1)[1]
    return [int(value) for value in re.findall(r"\d+'d(\d+)", body)]


def check_dci_code(rng, counts):
    """The PBCH code against the project's DCI code of A = 32 at AL 8."""
    a_bits = 32
    level = 8
    e_bits = gen_vectors.E_PER_CCE * level
    k_bits = a_bits + gen_vectors.DCI_CRC_LEN
    expect((e_bits, k_bits) == (E_BITS, K_BITS), "DCI code at A = 32, AL 8 has other sizes")
    code = gen_vectors.construct(k_bits, e_bits, gen_vectors.DCI_N_LOG_MAX)
    expect(code["n"] == N_SIZE and code["mode"] == 0, "DCI code is not N = 512 with repetition")
    expect(not code["prefrozen"], "DCI code has pre-frozen positions")
    expect(code["info_set"] == INFO_SET.tolist(), "DCI information set differs from PBCH")
    expect(np.array_equal(code["pattern"], SUBBLOCK_PATTERN), "DCI sub-block pattern differs")

    # The same rules applied to the constant tables of the RTL
    reliability = [q for q in read_table("REL_SEQ") if q < N_SIZE]
    expect(sorted(reliability[-K_BITS:]) == INFO_SET.tolist(),
           "REL_SEQ gives another information set")
    interleaver_max = read_table("DCI_ILV_MAX")
    shift = len(interleaver_max) - K_BITS
    expect([p - shift for p in interleaver_max if p >= shift] == INPUT_INTERLEAVER.tolist(),
           "DCI_ILV_MAX gives another input interleaver")
    block = read_table("SUBBLOCK_PERM")
    width = N_SIZE // 32
    pattern = [block[n // width] * width + n % width for n in range(N_SIZE)]
    expect(pattern == SUBBLOCK_PATTERN.tolist(), "SUBBLOCK_PERM gives another sub-block pattern")
    counts["DCI code tables"] += 1

    # Same c' in, same bits out, and the CRCs differ by a constant plus the RNTI
    constant = None
    for _ in range(50):
        payload = rng.integers(0, 2, a_bits).astype(np.uint8)
        rnti = int(rng.integers(0, 1 << 16))
        c_vec = np.concatenate([payload, crc24c(payload)])
        dci_out, _ = gen_vectors.encode_chain(c_vec[INPUT_INTERLEAVER], code, e_bits, uplink=False)
        expect(np.array_equal(dci_out.astype(np.uint8), encode_payload(payload)["matched"]),
               "DCI chain and PBCH chain differ on the same payload")
        difference = gen_vectors.dci_crc(payload.astype(int), rnti).astype(np.uint8)
        difference ^= crc24c(payload)
        difference[8:] ^= bits_of(rnti, 16)
        if constant is None:
            constant = difference
        expect(np.array_equal(difference, constant),
               "DCI and PBCH CRCs differ by more than a constant")
        counts["DCI chain against PBCH chain"] += 1
    return "".join(str(b) for b in constant)


def check_flip_patterns(rng, count, counts):
    ranks = set()
    for _ in range(count):
        case = random_case(rng)
        tti_start = 8 * int(rng.integers(0, 128))
        names, words = basis_words(case["cell_id"], case["l_max"])
        index = {name: i for i, name in enumerate(names)}
        folded = folded_basis(names, words)
        bursts = [encode_burst(case["mib"], case["cell_id"], case["l_max"], tti_start + p // 2,
                               p % 2, case["ssb_index"], case["kssb_msb"])
                  for p in range(TTI_HALF_FRAMES)]
        differences = []
        for newest in range(TTI_HALF_FRAMES):
            for delta in range(1, newest + 1):
                stored, matched = flip_pattern(case["cell_id"], case["l_max"], newest, delta)
                brute = bursts[newest - delta]["matched"] ^ bursts[newest]["matched"]
                expect(np.array_equal(matched, brute),
                       f"flip pattern differs, p {newest} delta {delta}")
                expect(np.array_equal(np.resize(stored, E_BITS), matched),
                       "transmitted flip pattern is not the stored one repeated")
                combined = np.zeros(N_SIZE, dtype=np.uint8)
                for name in basis_selection(newest, newest - delta):
                    combined ^= words[index[name]]
                expect(np.array_equal(combined, stored),
                       f"basis XOR differs, p {newest} delta {delta}")
                combined = np.zeros(N_SIZE, dtype=np.uint8)
                for name in folded_selection(newest, newest - delta):
                    combined ^= folded[name]
                expect(np.array_equal(combined, stored),
                       f"folded basis XOR differs, p {newest} delta {delta}")
                differences.append(stored)
                counts["flip patterns"] += 1
        basis_rank = gf2_rank(words)
        folded_rank = gf2_rank(list(folded.values()))
        span_rank = gf2_rank(differences)
        expect(gf2_rank(np.vstack([words, differences])) == basis_rank,
               "difference outside the basis")
        ranks.add((basis_rank, folded_rank, span_rank))
        counts["flip configurations"] += 1
    return ranks


def self_check(seed):
    rng = np.random.default_rng(seed)
    counts = {name: 0 for name in (
        "Gold sequence", "Gold jump", "py3gpp CRC, polar code, rate matching",
        "py3gpp nrBCH burst", "bursts with k_SSB or SSB index bits (clause text)",
        "sionna code word, first 576 bits", "py3gpp nrBCHDecode of a noiseless burst",
        "DCI code tables", "DCI chain against PBCH chain", "flip patterns",
        "flip configurations")}
    start = time.time()
    try:
        check_gold(rng, counts)
        check_chain(rng, 300, counts)
        check_decode(rng, 20, counts)
        crc_offset = check_dci_code(rng, counts)
        ranks = check_flip_patterns(rng, 60, counts)
    except CheckError as error:
        sys.exit(f"gen_pbch: check failed: {error}")
    for name, value in counts.items():
        print(f"gen_pbch: {name}: {value}")
    print(f"gen_pbch: DCI CRC XOR PBCH CRC at RNTI 0: {crc_offset}")
    for basis_rank, folded_rank, span_rank in sorted(ranks):
        print(f"gen_pbch: ranks over GF(2): 8 basis words {basis_rank}, "
              f"5 folded words {folded_rank}, all differences {span_rank}")
    print(f"gen_pbch: check passed in {time.time() - start:.0f} s")


# COMBINING VECTORS
# Each case is a job of the combiner: the stored bursts of one MIB, a new
# burst or none, the distances and the selected hypotheses. The expected
# flips come from flip_pattern and are compared with the brute-force
# difference of two encoded bursts before they are written.

VECTOR_FILE = "pbch_vectors.txt"
VECTOR_SEED = 3213
VECTOR_CASES = 40
STORED_LLR_MAX = 127
REPEATED = E_BITS - N_SIZE         # stored positions that take a second LLR


def stored_llrs(matched, es_n0_db, rng):
    """Stored LLRs of an AL 8 candidate, each position plus its repetition."""
    llrs = burst_llrs(matched, es_n0_db, rng)
    stored = llrs[:N_SIZE].copy()
    stored[:REPEATED] += llrs[N_SIZE:]
    return stored


def vector_case(rng, number):
    l_max = L_MAX_VALUES[number % 3]
    cell_id = (0, 1007)[number] if number < 2 else int(rng.integers(0, 1008))
    mib = rng.integers(0, 2, MIB_BITS).astype(np.uint8)
    ssb_index = int(rng.integers(0, l_max))
    kssb_msb = 0 if l_max == 64 else int(rng.integers(0, 2))
    tti_start = 8 * int(rng.integers(0, 128))
    new_burst = number % 4 != 3
    slots = [int(s) for s in rng.permutation(4)]
    old_count = int(rng.integers(0 if new_burst else 1, 4 if new_burst else 5))
    new_slot = slots.pop() if new_burst else 0
    old_slots = sorted(slots[:old_count])

    # Distances, a few of them equal or zero, then a reference position that
    # keeps every burst inside the TTI
    distance = [0, 0, 0, 0]
    for s in old_slots:
        distance[s] = int(rng.integers(0, TTI_HALF_FRAMES))
    if number % 5 == 1 and len(old_slots) > 1:
        distance[old_slots[1]] = distance[old_slots[0]]
    largest = max([distance[s] for s in old_slots] + [0])
    position = int(rng.integers(largest, TTI_HALF_FRAMES))
    legal = [p for p in range(largest, TTI_HALF_FRAMES)]
    if number % 7 == 0:
        chosen = legal
    else:
        chosen = [p for p in legal if rng.integers(0, 2)] or [position]
    hyp_mask = sum(1 << p for p in chosen)

    def burst_at(at):
        return encode_burst(mib, cell_id, l_max, tti_start + at // 2, at % 2, ssb_index, kssb_msb)

    # Noisy bursts at three Es/N0, or uniform values to load the saturation
    es_n0_db = (None, -3.0, 0.0, 6.0)[number % 4]
    bursts = []
    members = ([(new_slot, 0)] if new_burst else []) + [(s, distance[s]) for s in old_slots]
    for slot, back in sorted(members):
        if es_n0_db is None:
            llrs = rng.integers(-STORED_LLR_MAX, STORED_LLR_MAX + 1, N_SIZE)
        else:
            llrs = stored_llrs(burst_at(position - back)["matched"], es_n0_db, rng)
        bursts.append((slot, back, llrs))

    reference = burst_at(position)
    masks = [payload_scrambling(cell_id, l_max, v) for v in range(4)]

    hypotheses = []
    for p in chosen:
        flips = []
        total = np.zeros(N_SIZE, dtype=int)
        for slot, back, llrs in bursts:
            if back == 0:
                stored = np.zeros(N_SIZE, dtype=np.uint8)
            else:
                stored, _ = flip_pattern(cell_id, l_max, p, back)
                brute = burst_at(p - back)["stored"] ^ burst_at(p)["stored"]
                expect(np.array_equal(stored, brute), f"flip pattern differs, p {p} back {back}")
            flips.append((slot, stored))
            total += np.where(stored == 1, -llrs, llrs)
        combined = np.clip(total, -STORED_LLR_MAX, STORED_LLR_MAX)

        # Post-processing of the reference burst's a' under p
        unscrambled = reference["scrambled"] ^ masks[offset_index_of(p // 2)]
        payload = unscrambled[PAYLOAD_POSITION]
        sfn_bits = payload[MIB_BITS + 1:MIB_BITS + 4]
        decoded = 2 * (4 * int(sfn_bits[0]) + 2 * int(sfn_bits[1]) + int(sfn_bits[2])) \
            + int(payload[MIB_BITS + 4])
        if p == position:
            expect(np.array_equal(payload, reference["payload"]) and decoded == position,
                   "post-processing under the true position does not recover the payload")
        hypotheses.append((p, flips, combined, payload, decoded))

    return {
        "name": f"pbch{number:03d}", "cell_id": cell_id, "l_max": l_max, "mib": mib,
        "position": position, "new_burst": new_burst, "new_slot": new_slot,
        "old_mask": sum(1 << s for s in old_slots), "distance": distance,
        "hyp_mask": hyp_mask, "raw": reference["scrambled"], "code": reference["stored"],
        "masks": masks,
        "bursts": bursts, "hypotheses": hypotheses,
    }


def llr_text(values):
    return "".join(f"{int(v) & 0xFF:02x}" for v in values)


def write_vectors(out_dir):
    import importlib.metadata

    rng = np.random.default_rng(VECTOR_SEED)
    versions = ", ".join(f"{name} {importlib.metadata.version(name)}"
                         for name in ("py3gpp", "numpy"))
    lines = [
        "# PBCH combining vectors, generated by dv/scripts/gen_pbch.py, do not edit",
        f"# packages: {versions}",
        f"# numpy seed {VECTOR_SEED}",
        "# one case is a case line followed by its other lines, in this order:",
        "#   case id cell_id l_max mib position new_burst new_slot old_mask d0 d1 d2 d3 hyp_mask",
        "#   raw bits           a' of the reference burst",
        "#   code bits          its 512 coded bits in stored order",
        "#   mask v bits        m[v] for v = 0 to 3",
        "#   burst slot d llrs  stored LLRs of each burst in slot order, d half-frames back",
        "#   flip p slot bits   flip pattern of the burst in a slot under hypothesis p",
        "#   cand p llrs        combined candidate of hypothesis p",
        "#   post p bits pos    a-bar descrambled under p, and the position it gives",
        "# bits are 0/1 characters, the first bit first (a'_0, a-bar 0 or stored position 0);",
        "# llrs are 512 stored LLRs of two hex digits each, 8-bit two's complement, position 0",
        "# first; hyp_mask has bit p for hypothesis p, in 4 hex digits",
    ]
    for number in range(VECTOR_CASES):
        case = vector_case(rng, number)
        lines.append(" ".join([
            "case", case["name"], str(case["cell_id"]), str(case["l_max"]), bit_text(case["mib"]),
            str(case["position"]), str(int(case["new_burst"])), str(case["new_slot"]),
            str(case["old_mask"])] + [str(d) for d in case["distance"]]
            + [f"{case['hyp_mask']:04x}"]))
        lines.append(f"raw {bit_text(case['raw'])}")
        lines.append(f"code {bit_text(case['code'])}")
        for v, mask in enumerate(case["masks"]):
            lines.append(f"mask {v} {bit_text(mask)}")
        for slot, back, llrs in case["bursts"]:
            lines.append(f"burst {slot} {back} {llr_text(llrs)}")
        for p, flips, combined, payload, decoded in case["hypotheses"]:
            for slot, stored in flips:
                lines.append(f"flip {p} {slot} {bit_text(stored)}")
            lines.append(f"cand {p} {llr_text(combined)}")
            lines.append(f"post {p} {bit_text(payload)} {decoded}")
    path = os.path.join(out_dir, VECTOR_FILE)
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"gen_pbch: {VECTOR_CASES} combining cases written to {path}")


# COMMAND LINE


def bit_text(bits):
    return "".join(str(int(b)) for b in bits)


def main():
    parser = argparse.ArgumentParser(description="PBCH bursts and flip patterns")
    parser.add_argument("--check", action="store_true", help="compare with py3gpp and sionna")
    parser.add_argument("--vectors", metavar="DIR",
                        help=f"write {VECTOR_FILE} of combining cases into DIR")
    parser.add_argument("--seed", type=int, default=3211)
    parser.add_argument("--cell-id", type=int, default=0)
    parser.add_argument("--l-max", type=int, choices=L_MAX_VALUES, default=8)
    parser.add_argument("--mib", help="24 characters 0/1, a-bar 0 first (random if left out)")
    parser.add_argument("--sfn", type=int, default=0)
    parser.add_argument("--half-frame", type=int, choices=(0, 1), default=0)
    parser.add_argument("--ssb-index", type=int, default=0)
    parser.add_argument("--kssb-msb", type=int, choices=(0, 1), default=0)
    parser.add_argument("--es-n0-db", type=float, help="add LLRs at this Es/N0")
    parser.add_argument("--flip", type=int, metavar="P",
                        help="print the basis and the flip patterns of hypothesis P")
    args = parser.parse_args()

    if args.check:
        self_check(args.seed)
        return
    if args.vectors:
        try:
            write_vectors(args.vectors)
        except CheckError as error:
            sys.exit(f"gen_pbch: {error}")
        return

    rng = np.random.default_rng(args.seed)
    if args.mib is None:
        mib = rng.integers(0, 2, MIB_BITS).astype(np.uint8)
    elif len(args.mib) == MIB_BITS and set(args.mib) <= {"0", "1"}:
        mib = np.array([int(c) for c in args.mib], dtype=np.uint8)
    else:
        sys.exit("gen_pbch: the MIB must be 24 characters 0 or 1")
    if not (0 <= args.ssb_index < args.l_max and 0 <= args.sfn < 1024
            and 0 <= args.cell_id < 1008):
        sys.exit("gen_pbch: SSB index, SFN or cell ID out of range")
    if args.flip is not None and not 0 <= args.flip < TTI_HALF_FRAMES:
        sys.exit("gen_pbch: the hypothesis must be 0 to 15")
    try:
        burst = encode_burst(mib, args.cell_id, args.l_max, args.sfn, args.half_frame,
                             args.ssb_index, args.kssb_msb)
    except CheckError as error:
        sys.exit(f"gen_pbch: {error}")
    for name in ("payload", "interleaved", "scrambled", "crc", "coded", "stored", "matched"):
        print(f"{name} {bit_text(burst[name])}")
    if args.es_n0_db is not None:
        llrs = burst_llrs(burst["matched"], args.es_n0_db, rng)
        print("llr " + "".join(f"{v & 0xFF:02x}" for v in llrs))
    if args.flip is not None:
        names, words = basis_words(args.cell_id, args.l_max)
        for name, word in zip(names, words):
            print(f"basis {name} {bit_text(word)}")
        for name, word in folded_basis(names, words).items():
            print(f"folded {name} {bit_text(word)}")
        for delta in range(1, args.flip + 1):
            stored, _ = flip_pattern(args.cell_id, args.l_max, args.flip, delta)
            older = args.flip - delta
            plain = "+".join(basis_selection(args.flip, older))
            folded = "+".join(folded_selection(args.flip, older))
            print(f"flip {delta} {bit_text(stored)} basis {plain} folded {folded}")


if __name__ == "__main__":
    main()
