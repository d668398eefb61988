#!/usr/bin/env python3
"""Check balance and window properties of the test-data LFSRs over one full period."""
import sys

# Entries of Table A-1, "Octal Representation of Primitive Generator
# Polynomials", Appendix A of the pseudorandom code generation thesis
DATA_POLY_OCTAL = "4000011"   # degree 20, line data in the ECC tests
FIELD_POLY_OCTAL = "435"      # degree 8, the GF(2^8) field polynomial


def lfsr_bits(poly_octal, seed=1):
    """Fibonacci LFSR: bit 0 of the state is the output, the feedback is the
    parity of the state bits whose powers appear below x^n in the polynomial."""
    poly = int(poly_octal, 8)
    degree = poly.bit_length() - 1
    taps = poly & ((1 << degree) - 1)
    state = seed
    while True:
        yield state & 1
        feedback = bin(state & taps).count("1") & 1
        state = (state >> 1) | (feedback << (degree - 1))


def check(poly_octal):
    degree = int(poly_octal, 8).bit_length() - 1
    period = (1 << degree) - 1
    source = lfsr_bits(poly_octal)
    bits = [next(source) for _ in range(period)]
    ones = sum(bits)
    ring = bits + bits[:degree - 1]
    seen = bytearray(1 << degree)
    window = 0
    for i, bit in enumerate(ring):
        window = ((window << 1) | bit) & period
        if i >= degree - 1:
            seen[window] += 1
    balance_ok = ones == (period + 1) // 2
    window_ok = seen[0] == 0 and all(seen[v] == 1 for v in range(1, period + 1))
    repeat_ok = [next(source) for _ in range(degree)] == bits[:degree]
    ok = balance_ok and window_ok and repeat_ok
    verdict = "PASS" if ok else "FAIL"
    print(f"{verdict} msequence_{poly_octal}: degree {degree}, period {period}, "
          f"{ones} ones and {period - ones} zeros, every non-zero {degree}-tuple "
          f"{'exactly once' if window_ok else 'NOT exactly once'}, "
          f"period {'repeats' if repeat_ok else 'does NOT repeat'}")
    return ok


def main():
    results = [check(FIELD_POLY_OCTAL), check(DATA_POLY_OCTAL)]
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
