#!/usr/bin/env python3
"""Cycle count of one fth_pe frame on the worst legal DCI codes."""

import argparse
import math
import sys
from collections import Counter

import numpy as np
from py3gpp.helper import frozen_pos_table
from py3gpp.nrRateMatchPolar import subblock_interleaving


LIST = 8
PES = 64
NODE_MAX = 32
E_PER_CCE = 108
CRC_LEN = 24

# With 32 entries every sub-block holds one index, so this is the pattern.
SUBBLOCK = subblock_interleaving(np.arange(32)).astype(int).tolist()

# ENGINE COSTS
START = 34            # after dispatch until the first root F beat, 32 load beats among them
FLOP_GAP = 1          # operand register, then PE and write
MACRO_READ = 1        # macro output and SECDED decode take one more cycle
LEAF_PRE = 4          # PE register, sort, merge register, then the path grant
SPLIT_STEP = 2
PATH_DONE = 1         # leaf end, the next op issues in the cycle after
COMB = 1
FINAL = 6             # last CRC update, final choice request and answer
TRACE_LAT = 2         # bit memory read and SECDED decode before the first pair
RESULT = 1


def mother_code(a, al):
    """Code size and pre-frozen set by TS 38.212 clauses 5.3.1 and 5.4.1.1."""
    k = a + CRC_LEN
    e = E_PER_CCE * al
    ceil_log = math.ceil(math.log2(e))
    if e <= 9 / 8 * 2 ** (ceil_log - 1) and k / e < 9 / 16:
        n1 = ceil_log - 1
    else:
        n1 = ceil_log
    n2 = math.ceil(math.log2(8 * k))
    n = 1 << max(min(n1, n2, 9), 5)
    block = n // 32
    pattern = [SUBBLOCK[i // block] * block + i % block for i in range(n)]
    prefrozen = set()
    if e < n and k / e <= 7 / 16:
        prefrozen |= set(pattern[:n - e])
        if e >= 3 * n / 4:
            t = math.ceil(3 / 4 * n - e / 2)
        else:
            t = math.ceil(9 / 16 * n - e / 4)
        prefrozen |= set(range(t))
    elif e < n:
        prefrozen |= set(pattern[e:])
    ranking = [int(p) for p in frozen_pos_table if p < n]
    candidates = [p for p in ranking if p not in prefrozen]
    info = set(candidates[-k:])
    return n, k, e, [u in info for u in range(n)]


def classify(info):
    size = len(info)
    count = sum(info)
    if count == 0:
        return "R0"
    if size == 1:
        return "R1"
    if count == 1 and info[-1] and size <= NODE_MAX:
        return "REP"
    if count == size and size <= NODE_MAX:
        return "R1"
    if count == size - 1 and not info[0] and size <= NODE_MAX:
        return "SPC"
    return None


def walk(info):
    """Instruction list in decode order: (op, stage, u_base, info bits)."""
    program = []

    def emit(base, stage, right, spine):
        size = 1 << stage
        bits = info[base:base + size]
        leaf = classify(bits)
        if leaf:
            program.append((leaf, stage, base, sum(bits)))
            return
        half = size // 2
        program.append(("F", stage, base, 0))
        left_leaf = classify(info[base:base + half]) is not None
        emit(base, stage - 1, False, False)
        program.append(("G" if left_leaf else "GC", stage, base, 0))
        emit(base + half, stage - 1, True, spine)
        if right and not spine:
            program.append(("C", stage, base, 0))

    stage = len(info).bit_length() - 1
    emit(0, stage, False, True)
    return program


def splits(op, size):
    if op == "REP":
        return 1
    if op == "R1":
        return min(LIST - 1, size)
    if op == "SPC":
        return min(LIST, size) - 1
    return 0


def data_cycles(stage, live, regroup):
    """Cycles of an F or G at this stage with 8 PEs per live path."""
    outputs = 1 << (stage - 1)
    groups = PES // LIST
    if regroup == "all" or (regroup == "flops" and stage <= 6):
        groups = PES // live
    return max(1, math.ceil(outputs / groups))


def count(program, opts):
    phases = Counter()
    live = 1
    leaves = 0
    words = 0
    steps = 0
    for index, (op, stage, _base, _bits) in enumerate(program):
        following = program[index + 1] if index + 1 < len(program) else None
        if op in ("F", "G", "GC"):
            phases["F and G data cycles"] += data_cycles(stage, live, opts.regroup)
            if following[0] == "R0":
                # An R0 leaf decides nothing, so the next op never waits for it,
                # except a Comb that reads the sums the op is writing.
                after = program[index + 2][0] if index + 2 < len(program) else None
                if after == "C":
                    phases["dependent F and G latency"] += FLOP_GAP
                continue
            if following[0] in ("REP", "R1", "SPC"):
                phases["leaf preparation and path request"] += LEAF_PRE
                continue
            gap = FLOP_GAP + (MACRO_READ if stage in (7, 8) else 0)
            phases["dependent F and G latency"] += gap
        elif op == "C":
            phases["Comb"] += COMB
        elif op == "R0":
            leaves += 1
        else:
            leaves += 1
            words += 1
            step = splits(op, 1 << stage)
            steps += step
            phases["split steps"] += SPLIT_STEP * step
            phases["leaf end"] += PATH_DONE
            live = min(LIST, live << step)
    trace = math.ceil(words / opts.trace_leaves)
    phases["final choice and traceback"] = FINAL + TRACE_LAT + trace + RESULT
    phases["dispatch, program start, channel LLR load"] = START
    return phases, leaves, words, steps


def check_sionna(a, e, n, info):
    # Polar5GEncoder takes the punctured positions from a sub-block pattern of
    # length 32 ceil((N - E) / 32) and pre-freezes one position fewer than the
    # clause. Both differences fall on positions that every DCI code freezes
    # anyway, so any difference found here is a fault.
    from sionna.phy.fec.polar import Polar5GEncoder  # pylint: disable=import-outside-toplevel

    encoder = Polar5GEncoder(a, e, channel_type="downlink")
    frozen = sorted(int(p) for p in encoder.frozen_pos)
    if encoder.n_polar != n or frozen != [u for u in range(n) if not info[u]]:
        sys.exit(f"cycle_model: frozen set of A={a} E={e} differs from Polar5GEncoder")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trace-leaves", type=int, default=2, help="leaves per traceback cycle")
    parser.add_argument("--regroup", choices=("none", "flops", "all"), default="none",
                        help="stages on which PEs serve fewer live paths")
    parser.add_argument("--all", action="store_true", help="every legal (A, AL) pair")
    parser.add_argument("--check-sionna", action="store_true",
                        help="compare each frozen set with Polar5GEncoder, which the clause "
                             "matches on every DCI code")
    opts = parser.parse_args()

    if opts.all:
        codes = [(a, al) for al in (1, 2, 4, 8, 16) for a in range(12, 141)
                 if a + CRC_LEN <= E_PER_CCE * al]
    else:
        codes = [(140, 8), (140, 16), (100, 4), (140, 4)]

    worst = None
    for a, al in codes:
        n, k, e, info = mother_code(a, al)
        # Polar5GEncoder refuses downlink E above 576, where no bit is pre-frozen.
        if opts.check_sionna and e <= 576:
            check_sionna(a, e, n, info)
        program = walk(info)
        phases, leaves, words, steps = count(program, opts)
        total = sum(phases.values())
        ops = Counter(op for op, *_ in program)
        if not opts.all:
            print(f"A={a} AL={al} N={n} K={k} E={e}: {leaves} leaves ({words} with splits), "
                  f"{steps} split steps, ops {dict(sorted(ops.items()))}")
            for name, cycles in phases.items():
                print(f"    {name:45s} {cycles:5d}")
            print(f"    {'total':45s} {total:5d}")
        if worst is None or total > worst[0]:
            worst = (total, a, al)
    print(f"worst: {worst[0]} cycles at A={worst[1]} AL={worst[2]}")
    return 0 if worst[0] <= 900 else 1


if __name__ == "__main__":
    sys.exit(main())
