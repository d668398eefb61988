#!/usr/bin/env python3
"""Confirm with galois that the sampler and field polynomials are primitive."""
import pathlib
import re
import sys

import galois

# Degree-32 entries [40020000007] and [40460216667] and degree-8 entry [435]
# of Table A-1, Appendix A of the pseudorandom code generation thesis
SAMPLER_OCTAL = {"POLY_A": "40020000007", "POLY_B": "40460216667"}
FIELD_OCTAL = "435"


def read_param(text, pattern, base):
    match = re.search(pattern, text)
    return int(match.group(1), base) if match else None


def step_matrix(taps, degree):
    """Update matrix of the RTL's Fibonacci LFSR: bit i takes bit i + 1, and
    the top bit takes the parity of the tapped bits."""
    matrix = galois.GF2.Zeros((degree, degree))
    for i in range(degree - 1):
        matrix[i, i + 1] = 1
    for i in range(degree):
        if (taps >> i) & 1:
            matrix[degree - 1, i] = 1
    return matrix


def matrix_power(matrix, exponent):
    result = galois.GF2.Identity(matrix.shape[0])
    while exponent:
        if exponent & 1:
            result = result @ matrix
        matrix = matrix @ matrix
        exponent >>= 1
    return result


def full_period(taps, degree):
    """The update has period 2^n - 1 when it returns to the identity after
    2^n - 1 steps and after no proper divisor of it."""
    period = 2**degree - 1
    matrix = step_matrix(taps, degree)
    identity = galois.GF2.Identity(degree)
    if not (matrix_power(matrix, period) == identity).all():
        return False
    for prime in galois.factors(period)[0]:
        if (matrix_power(matrix, period // prime) == identity).all():
            return False
    return True


def check(label, value, octal, degree):
    """A primitive polynomial of degree n makes the LFSR run through all
    2^n - 1 non-zero states, which is the period we cannot simulate."""
    if value is None:
        print(f"FAIL check_lfsr_{label}: polynomial not found in the RTL")
        return False
    if value != int(octal, 8):
        print(f"FAIL check_lfsr_{label}: RTL has octal {value:o}, table entry is {octal}")
        return False
    poly = galois.Poly.Int(value)
    if poly.degree != degree or not poly.is_primitive():
        print(f"FAIL check_lfsr_{label}: {poly} is not primitive of degree {degree}")
        return False
    # The order of x modulo the polynomial is the LFSR period
    field = galois.GF(2**degree, irreducible_poly=poly, verify=False)
    order = int(field(2).multiplicative_order())
    if order != 2**degree - 1:
        print(f"FAIL check_lfsr_{label}: period {order}, expected {2**degree - 1}")
        return False
    if degree > 8 and not full_period(value & (2**degree - 1), degree):
        print(f"FAIL check_lfsr_{label}: the RTL's shift-register update does not have period "
              f"{2**degree - 1}")
        return False
    print(f"PASS check_lfsr_{label}: {poly} (octal {octal}) is primitive, period {order}")
    return True


def main():
    root = pathlib.Path(__file__).resolve().parent.parent
    sampler = (root / "rtl/oxl_refresh_sampler.sv").read_text()
    results = []
    for name, octal in SAMPLER_OCTAL.items():
        value = read_param(sampler, name + r"\s*=\s*33'o([0-7]+)", 8)
        results.append(check(name.lower(), value, octal, 32))
    field_path = root / "rtl/oxl_gf_pkg.sv"
    if field_path.exists():
        value = read_param(field_path.read_text(), r"GF_POLY\s*=\s*9'h([0-9a-fA-F]+)", 16)
        results.append(check("gf_poly", value, FIELD_OCTAL, 8))
    else:
        print("FAIL check_lfsr_gf_poly: rtl/oxl_gf_pkg.sv is missing")
        results.append(False)
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
