#!/usr/bin/env python3
"""Write dv/tests/cases/ecc_vectors.hex: RS(20,16) line vectors from reedsolo and galois."""
import argparse
import pathlib
import random

import galois
import numpy as np
import reedsolo

from check_msequence import DATA_POLY_OCTAL, lfsr_bits

FIELD_POLY = 0x11D
NSYM = 4
DEVICES = 10
CODEWORDS = 4
CLEAN, CORRECTED, POISONED = 0, 1, 2
KIND_ENCODE, KIND_DECODE = 1, 2
CATEGORIES = {
    "clean": 0,
    "single_device": 1,
    "two_symbols": 2,
    "mark_plus_one": 3,
    "mark_second_dead": 4,
    "three_devices": 5,
    "one_symbol_spread": 6,
    "mark_plus_spread": 7,
    "single_alias": 8,
}

reedsolo.init_tables(prim=FIELD_POLY, generator=2, c_exp=8)
FIELD = galois.GF(2**8, irreducible_poly=FIELD_POLY, primitive_element=2)
GALOIS_RS = galois.ReedSolomon(255, 255 - NSYM, field=FIELD, alpha=FIELD(2), c=0)

# codewords from reedsolo, cross-checked against galois in one batch at the end
ENCODED = []
DECODED = []


def place(index):
    """(beat within codeword, device) of codeword symbol index, reedsolo order:
    beat 2c devices 0-7, beat 2c+1 devices 0-7, then (2c,8) (2c,9) (2c+1,8) (2c+1,9)."""
    if index < 16:
        return index // 8, index % 8
    return (index - 16) // 2, 8 + (index - 16) % 2


def device_symbols(device):
    return [i for i in range(20) if place(i)[1] == device]


def get_sym(word, c, index):
    half, dev = place(index)
    return (word >> (80 * (2 * c + half) + 8 * dev)) & 0xFF


def set_sym(word, c, index, value):
    half, dev = place(index)
    shift = 80 * (2 * c + half) + 8 * dev
    return (word & ~(0xFF << shift)) | (value << shift)


def encode(line):
    word = 0
    for c in range(CODEWORDS):
        msg = bytearray(line[16 * c:16 * c + 16])
        cw = reedsolo.rs_encode_msg(msg, NSYM, fcr=0, generator=2)
        ENCODED.append((list(msg), list(cw)))
        for index, value in enumerate(cw):
            word = set_sym(word, c, index, value)
    return word


def decode_lane(cw, erase):
    """Bounded-distance decode of one codeword; None when it fails."""
    try:
        msg, ecc, _ = reedsolo.rs_correct_msg(bytearray(cw), NSYM, fcr=0, generator=2,
                                              erase_pos=list(erase) or None)
    except reedsolo.ReedSolomonError:
        return None
    fixed = list(msg) + list(ecc)
    if max(reedsolo.rs_calc_syndromes(bytearray(fixed), NSYM)) != 0:
        return None
    extra = [i for i in range(20) if fixed[i] != cw[i] and i not in erase]
    if 2 * len(extra) + len(erase) > NSYM:
        return None
    if not erase:
        DECODED.append((list(cw), fixed))
    return fixed


def decode(word, mark):
    """Line outcome: (status, device mask, 512-bit data), mark is a device or None."""
    erase = device_symbols(mark) if mark is not None else []
    clean = True
    ok = True
    devices = set()
    multi = False
    fixed_word = word
    for c in range(CODEWORDS):
        cw = [get_sym(word, c, i) for i in range(20)]
        if max(reedsolo.rs_calc_syndromes(bytearray(cw), NSYM)) != 0:
            clean = False
        fixed = decode_lane(cw, erase)
        if fixed is None:
            ok = False
            continue
        changed = [i for i in range(20) if fixed[i] != cw[i]]
        multi |= len(changed) > 1
        devices |= {place(i)[1] for i in changed}
        for i in changed:
            fixed_word = set_sym(fixed_word, c, i, fixed[i])
    others = devices - ({mark} if mark is not None else set())
    if mark is not None:
        accept = ok and len(others) <= 1
    else:
        accept = ok and (len(devices) <= 1 or not multi)
    status = CLEAN if clean else (CORRECTED if accept else POISONED)
    mask = sum(1 << d for d in devices)
    data = 0
    for c in range(CODEWORDS):
        for i in range(16):
            data |= get_sym(fixed_word, c, i) << (8 * (16 * c + i))
    return status, mask, data


def cross_check():
    messages = FIELD(np.array([m for m, _ in ENCODED], dtype=np.uint8))
    codewords = np.array([c for _, c in ENCODED])
    if not np.array_equal(np.array(GALOIS_RS.encode(messages)), codewords):
        raise SystemExit("reedsolo and galois encoders disagree")
    received = FIELD(np.array([r for r, _ in DECODED], dtype=np.uint8))
    fixed = np.array([f for _, f in DECODED])
    if not np.array_equal(np.array(GALOIS_RS.decode(received, output="codeword")), fixed):
        raise SystemExit("reedsolo and galois decoders disagree")


def line_bytes(source):
    bits = [next(source) for _ in range(512)]
    return bytes(sum(bits[8 * k + b] << b for b in range(8)) for k in range(64))


def corrupt_symbol(rng, word, c, index):
    return set_sym(word, c, index, get_sym(word, c, index) ^ rng.randrange(1, 256))


def kill_device(rng, word, device):
    for c in range(CODEWORDS):
        for index in device_symbols(device):
            word = set_sym(word, c, index, rng.randrange(256))
    return word


def single_alias(rng, word, c):
    """One error plus four more whose S0, S1 and S2 vanish, so only S3 shows
    that the codeword holds more than one error."""
    powers = rng.sample(range(20), 5)
    locators = FIELD([[int(FIELD(2) ** (j * p)) for p in powers[1:]] for j in range(3)])
    values = locators.null_space()[0] * FIELD(rng.randrange(1, 256))
    word = corrupt_symbol(rng, word, c, 19 - powers[0])
    for p, value in zip(powers[1:], values):
        index = 19 - p
        word = set_sym(word, c, index, get_sym(word, c, index) ^ int(value))
    return word


def make_fault(rng, category, word):
    """Returns (corrupted word, device marked in the marked run, rank)."""
    rank = rng.randrange(2)
    devs = list(range(DEVICES))
    rng.shuffle(devs)
    mark = devs[0]
    if category == "single_device":
        for c in range(CODEWORDS):
            for index in device_symbols(devs[1]):
                if rng.random() < 0.75:
                    word = corrupt_symbol(rng, word, c, index)
        word = corrupt_symbol(rng, word, rng.randrange(CODEWORDS), device_symbols(devs[1])[0])
        mark = devs[1] if rng.random() < 0.5 else devs[0]
    elif category == "two_symbols":
        for c in range(CODEWORDS):
            for index in rng.sample(range(20), 2):
                word = corrupt_symbol(rng, word, c, index)
    elif category == "one_symbol_spread":
        for c in range(CODEWORDS):
            word = corrupt_symbol(rng, word, c, rng.randrange(20))
    elif category in ("mark_plus_one", "mark_plus_spread"):
        word = kill_device(rng, word, mark)
        for c in range(CODEWORDS):
            if category == "mark_plus_spread":
                other = rng.choice(devs[1:])
            elif rng.random() < 0.7:
                other = devs[1]
            else:
                continue
            word = corrupt_symbol(rng, word, c, rng.choice(device_symbols(other)))
    elif category == "mark_second_dead":
        word = kill_device(rng, kill_device(rng, word, mark), devs[1])
    elif category == "single_alias":
        word = single_alias(rng, word, rng.randrange(CODEWORDS))
    elif category == "three_devices":
        for device in devs[:3]:
            word = kill_device(rng, word, device)
    return word, mark, rank


def record(kind, category, rank, mark, outcome_free, outcome_marked, first, second, third):
    header = (kind << 60) | (category << 52) | (rank << 48) | (mark << 44)
    header |= (outcome_free[0] << 40) | (outcome_free[1] << 28)
    header |= (outcome_marked[0] << 24) | (outcome_marked[1] << 12)
    return f"{header:x} {first:x} {second:x} {third:x}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases/ecc_vectors.hex")
    parser.add_argument("--seed", type=int, default=20)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    source = lfsr_bits(DATA_POLY_OCTAL)
    counts = {"encode": 32, "clean": 16, "single_device": 80, "two_symbols": 60,
              "mark_plus_one": 60, "mark_second_dead": 40, "three_devices": 40,
              "one_symbol_spread": 40, "mark_plus_spread": 40, "single_alias": 40}

    lines = [f"// Generated by scripts/gen_ecc_vectors.py (reedsolo and galois, seed {args.seed},"
             f" line data from LFSR octal {DATA_POLY_OCTAL}); do not edit",
             "// header: kind 63:60, category 59:52, rank 51:48, mark 47:44, unmarked status"
             " 43:40 mask 37:28, marked status 27:24 mask 21:12; then input, two results"]
    for _ in range(counts["encode"]):
        line = line_bytes(source)
        data = int.from_bytes(line, "little")
        lines.append(record(KIND_ENCODE, 0, 0, 0, (0, 0), (0, 0), data, encode(line), 0))
    for name, category in CATEGORIES.items():
        for n in range(counts[name]):
            line = line_bytes(source)
            word, mark, rank = make_fault(rng, name, encode(line))
            if name == "single_device":
                rank = n % 2
            free = decode(word, None)
            marked = decode(word, mark)
            lines.append(record(KIND_DECODE, category, rank, mark, free[:2], marked[:2],
                                word, free[2], marked[2]))
    cross_check()
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
