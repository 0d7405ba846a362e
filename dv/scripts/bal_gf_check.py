#!/usr/bin/env python3
"""GF(64) checker for the reference model."""

import argparse
import ctypes
import pathlib
import subprocess
import sys

try:
    import numpy as np
    import galois
except ImportError as missing:
    print(f"bal_gf_check: {missing}; install numpy and galois")
    print("0 passed, 1 failed")
    sys.exit(1)

ROOT = pathlib.Path(__file__).resolve().parents[2]
INFO_COLS_MAX = 22
DC_MAX = 24
GF = galois.GF(2**6, irreducible_poly="x^6 + x + 1")


class Code(ctypes.Structure):
    _fields_ = [
        ("valid", ctypes.c_int),
        ("z", ctypes.c_int),
        ("dc", ctypes.c_int),
        ("shortening", ctypes.c_int),
        ("iter_limit", ctypes.c_int),
        ("vnp_offset", ctypes.c_int),
        ("hard_table", ctypes.c_int),
        ("shift", (ctypes.c_int * INFO_COLS_MAX) * 2),
        ("coef", (ctypes.c_int * DC_MAX) * 2),
    ]


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, text):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"  FAIL {text}")


def build_model(build_dir):
    build_dir.mkdir(parents=True, exist_ok=True)
    library = build_dir / "libbal_model.so"
    sources = [str(path) for path in sorted((ROOT / "dv" / "model").glob("bal_model_*.c"))
               if not path.name.endswith("_test.c")]
    subprocess.run(["gcc", "-std=c11", "-O2", "-shared", "-fPIC", "-o", str(library), *sources, "-lm"],
                   check=True)
    model = ctypes.CDLL(str(library))
    for name in ("bal_gf_mul", "bal_gf_div"):
        getattr(model, name).restype = ctypes.c_uint8
        getattr(model, name).argtypes = [ctypes.c_uint8, ctypes.c_uint8]
    model.bal_gf_inv.restype = ctypes.c_uint8
    model.bal_gf_inv.argtypes = [ctypes.c_uint8]
    model.bal_encode.restype = ctypes.c_int
    model.bal_encode.argtypes = [ctypes.POINTER(Code), ctypes.c_char_p, ctypes.c_char_p]
    model.bal_syndrome_weight.restype = ctypes.c_int
    model.bal_syndrome_weight.argtypes = [ctypes.POINTER(Code), ctypes.c_char_p]
    model.bal_code_singular.restype = ctypes.c_int
    model.bal_code_singular.argtypes = [ctypes.POINTER(Code)]
    return model


def read_codes(path):
    codes = []
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] == "code":
            fields = dict(word.split("=") for word in words[2:])
            codes.append({"name": words[1], **{key: int(value) for key, value in fields.items()}})
        else:
            codes[-1][words[0]] = [int(value) for value in words[1:]]
    return codes


def to_struct(spec):
    code = Code()
    code.valid = 1
    code.z = spec["z"]
    code.dc = spec["dc"]
    code.shortening = spec["shortening"]
    code.iter_limit = spec["limit"]
    code.vnp_offset = spec["offset"]
    for r in range(2):
        for b, value in enumerate(spec[f"shift{r}"]):
            code.shift[r][b] = value
        for b, value in enumerate(spec[f"coef{r}"]):
            code.coef[r][b] = value
    return code


def parity_check_matrix(spec):
    """H from the code definition, where check (r, k) meets symbol (b, (k + s(r, b)) mod Z) with h(r, b)."""
    z, dc = spec["z"], spec["dc"]
    matrix = np.zeros((2 * z, dc * z), dtype=int)
    for r in range(2):
        for b in range(dc):
            if b < dc - 2:
                shift = spec[f"shift{r}"][b]
            elif b == dc - 1 and r == 0:
                shift = z - 1
            else:
                shift = 0
            for k in range(z):
                matrix[r * z + k, b * z + (k + shift) % z] = spec[f"coef{r}"][b]
    return GF(matrix)


def pack(symbols):
    bits = np.zeros(6 * len(symbols), dtype=np.uint8)
    for i in range(6):
        bits[i::6] = (np.asarray(symbols) >> i) & 1
    return np.packbits(bits, bitorder="little").tobytes()


def unpack(data, count):
    bits = np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")[:6 * count]
    return (bits.reshape(count, 6) << np.arange(6)).sum(axis=1)


def stored_to_word(spec, stored):
    """Full codeword of N symbols with the shortened symbols at zero."""
    z, dc, shortening = spec["z"], spec["dc"], spec["shortening"]
    first_shortened = (dc - 2) * z - shortening
    word = np.zeros(dc * z, dtype=int)
    word[:first_shortened] = stored[:first_shortened]
    word[first_shortened + shortening:] = stored[first_shortened:]
    return GF(word)


def check_field(model, results):
    print("== GF(64) tables against galois")
    elements = GF.elements
    products = np.outer(elements, elements)
    model_products = np.array([[model.bal_gf_mul(a, b) for b in range(64)] for a in range(64)])
    results.check(np.array_equal(model_products, np.asarray(products)), "multiplication table differs")
    inverses = [model.bal_gf_inv(a) for a in range(1, 64)]
    results.check(inverses == [int(value) for value in np.reciprocal(GF(np.arange(1, 64)))], "inverse table differs")
    quotients = [model.bal_gf_div(a, b) for a in range(64) for b in range(1, 64)]
    expected = [int(GF(a) / GF(b)) for a in range(64) for b in range(1, 64)]
    results.check(quotients == expected, "division table differs")
    results.check(galois.Poly([1, 0, 0, 0, 0, 1, 1]).is_primitive(), "x^6 + x + 1 not primitive")
    results.check(int(GF(2) ** 6) == 3, "alpha^6 differs from alpha + 1")


def check_code(model, spec, generator, results):
    z, dc, shortening = spec["z"], spec["dc"], spec["shortening"]
    n = dc * z
    stored = n - shortening
    user_count = (dc - 2) * z - shortening
    code = to_struct(spec)
    matrix = parity_check_matrix(spec)
    parity_rank = np.linalg.matrix_rank(matrix[:, (dc - 2) * z:])
    solvable = parity_rank == 2 * z
    print(f"== {spec['name']}: dc {dc} Z {z} S {shortening}, staircase rank {parity_rank} of {2 * z}")

    results.check(model.bal_code_singular(ctypes.byref(code)) == (0 if solvable else 1),
                  f"{spec['name']}: bal_code_singular disagrees with the rank of the parity part")
    frame_bytes = (6 * stored + 7) // 8
    for trial in range(3):
        user_symbols = generator.integers(0, 64, user_count)
        user = pack(user_symbols)
        frame = ctypes.create_string_buffer(b"\xa5" * frame_bytes, frame_bytes)
        status = model.bal_encode(ctypes.byref(code), user, frame)
        if not solvable:
            results.check(status == -1, f"{spec['name']}: singular slot encoded")
            results.check(frame.raw == b"\xa5" * frame_bytes, f"{spec['name']}: singular slot wrote the frame")
            continue
        results.check(status == 0, f"{spec['name']}: encoder refused a regular slot")
        symbols = unpack(frame.raw, stored)
        results.check(np.array_equal(symbols[:user_count], user_symbols),
                      f"{spec['name']}: information symbols not copied")
        syndrome = matrix @ stored_to_word(spec, symbols)
        results.check(not np.any(syndrome), f"{spec['name']}: codeword has {np.count_nonzero(syndrome)} "
                      "unsatisfied checks under H")
        results.check(model.bal_syndrome_weight(ctypes.byref(code), frame.raw) == 0,
                      f"{spec['name']}: bal_syndrome_weight nonzero on a codeword")

    # Compare syndrome weights of random words and of codewords with a few errors
    for trial in range(8):
        symbols = generator.integers(0, 64, stored)
        if trial % 2 and solvable:
            frame = ctypes.create_string_buffer(frame_bytes)
            model.bal_encode(ctypes.byref(code), pack(generator.integers(0, 64, user_count)), frame)
            symbols = unpack(frame.raw, stored)
            for position in generator.integers(0, stored, 1 + trial // 2):
                symbols[position] ^= int(generator.integers(1, 64))
        expected = int(np.count_nonzero(matrix @ stored_to_word(spec, symbols)))
        observed = model.bal_syndrome_weight(ctypes.byref(code), pack(symbols))
        results.check(observed == expected, f"{spec['name']}: syndrome weight {observed}, galois {expected}")
    print(f"   {results.passed} passed, {results.failed} failed so far")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--codes", type=pathlib.Path, default=ROOT / "dv" / "tests" / "cases" / "codes.txt")
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "gf_check")
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()

    results = Results()
    model = build_model(arguments.build)
    check_field(model, results)
    generator = np.random.default_rng(arguments.seed)
    codes = read_codes(arguments.codes)
    results.check(len(codes) > 0, "no code slots read")
    for spec in codes:
        check_code(model, spec, generator, results)

    print(f"{results.passed} passed, {results.failed} failed")
    print("PASS" if results.failed == 0 else "FAIL")
    return 1 if results.failed else 0


if __name__ == "__main__":
    sys.exit(main())
