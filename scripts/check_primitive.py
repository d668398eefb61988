#!/usr/bin/env python3
"""Confirm with galois that the GF(2^8) field polynomial in rtl/oxl_gf_pkg.sv is primitive."""
import pathlib
import re
import sys

import galois

# Degree-8 entry [435] of Table A-1, Appendix A of the pseudorandom code generation thesis
EXPECTED_OCTAL = "435"


def main():
    path = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "rtl/oxl_gf_pkg.sv")
    match = re.search(r"GF_POLY\s*=\s*9'h([0-9a-fA-F]+)", path.read_text())
    if not match:
        print(f"FAIL check_primitive: no GF_POLY in {path}")
        return 1
    value = int(match.group(1), 16)
    if value != int(EXPECTED_OCTAL, 8):
        print(f"FAIL check_primitive: GF_POLY 0x{value:x} is not octal {EXPECTED_OCTAL}")
        return 1
    poly = galois.Poly.Int(value)
    if poly.degree != 8 or not poly.is_primitive():
        print(f"FAIL check_primitive: {poly} is not a primitive degree-8 polynomial")
        return 1
    print(f"PASS check_primitive: {poly} (octal {EXPECTED_OCTAL}) is primitive over GF(2)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
