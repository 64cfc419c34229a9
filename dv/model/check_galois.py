#!/usr/bin/env python3
"""Cross-check the model's t=3 BCH component codec against galois.BCH."""
import ctypes
import os
import sys

# one numba thread, to stay within the shared build budget
os.environ.setdefault("NUMBA_NUM_THREADS", "1")

import numpy as np  # noqa: E402

try:
    import galois  # noqa: E402
except ImportError as exc:
    print("check_galois: FAIL (cannot import galois: %s)" % exc)
    sys.exit(1)

SEED = 1031
TRIALS = 150

# Code length and highest valid degree of each component kind
COMPONENTS = [
    ("row", 1023),
    ("row 0", 869),
    ("column", 1016),
    ("column below 154", 1015),
]


def load(path):
    lib = ctypes.CDLL(path)
    lib.cgf_init.restype = None
    lib.cgf_bch_generator.restype = ctypes.POINTER(ctypes.c_uint8)
    lib.cgf_bch_parity.restype = ctypes.c_uint32
    lib.cgf_bch_parity.argtypes = [ctypes.c_char_p, ctypes.c_int]
    lib.cgf_bch_syndrome.restype = ctypes.c_uint32
    lib.cgf_bch_syndrome.argtypes = [ctypes.c_char_p, ctypes.c_int]
    lib.cgf_bch_decode.restype = ctypes.c_int
    lib.cgf_bch_decode.argtypes = [ctypes.c_uint32, ctypes.c_int, ctypes.POINTER(ctypes.c_int),
                                   ctypes.POINTER(ctypes.c_int * 3)]
    lib.cgf_init()
    return lib


def model_decode(lib, word):
    """Decode one received word (highest degree first); returns (corrected word, nerr) or (None, -1)."""
    n = len(word)
    syn = lib.cgf_bch_syndrome(bytes(word.astype(np.uint8)), n)
    nerr = ctypes.c_int()
    deg = (ctypes.c_int * 3)()
    if lib.cgf_bch_decode(syn, n - 1, ctypes.byref(nerr), ctypes.byref(deg)):
        return None, -1
    out = word.copy()
    for e in range(nerr.value):
        out[n - 1 - deg[e]] ^= 1
    return out, nerr.value


def main():
    lib = load(sys.argv[1])
    rng = np.random.default_rng(SEED)
    field = galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1", primitive_element="x")
    bch = galois.BCH(1023, 993, extension_field=field)
    failures = 0

    gen = lib.cgf_bch_generator()
    model_gen = [gen[i] for i in range(31)][::-1]
    ref_gen = [int(v) for v in bch.generator_poly.coeffs]
    if model_gen != ref_gen:
        print("  generator polynomial differs")
        failures += 1

    for name, n in COMPONENTS:
        k = n - 30
        stats = {"encoded": 0, "decoded": 0, "w4_rejected": 0, "w4_miscorrected": 0}

        # encoding
        msgs = rng.integers(0, 2, (TRIALS, k), dtype=np.uint8)
        ref = np.array(bch.encode(galois.GF2(msgs)), dtype=np.uint8)
        for i in range(TRIALS):
            par = lib.cgf_bch_parity(bytes(msgs[i]), k)
            model_par = np.array([(par >> j) & 1 for j in range(29, -1, -1)], dtype=np.uint8)
            if not np.array_equal(model_par, ref[i, k:]):
                failures += 1
                print("  %s: parity of message %d differs" % (name, i))
            else:
                stats["encoded"] += 1

        # every weight up to three
        for weight in range(4):
            received = ref.copy()
            for i in range(TRIALS):
                received[i, rng.choice(n, weight, replace=False)] ^= 1
            dec, nerr = bch.decode(galois.GF2(received), output="codeword", errors=True)
            dec = np.array(dec, dtype=np.uint8)
            for i in range(TRIALS):
                out, count = model_decode(lib, received[i])
                ok = (out is not None and count == weight and nerr[i] == weight
                      and np.array_equal(out, ref[i]) and np.array_equal(dec[i], ref[i]))
                if not ok:
                    failures += 1
                    print("  %s: weight %d trial %d: model %d, galois %d" % (name, weight, i, count, nerr[i]))
                else:
                    stats["decoded"] += 1

        # weight four: rejected, or miscorrected to the same other codeword as galois
        received = ref.copy()
        for i in range(TRIALS):
            received[i, rng.choice(n, 4, replace=False)] ^= 1
        dec, nerr = bch.decode(galois.GF2(received), output="codeword", errors=True)
        dec = np.array(dec, dtype=np.uint8)
        for i in range(TRIALS):
            out, count = model_decode(lib, received[i])
            if out is None:
                ok = nerr[i] < 0
                stats["w4_rejected"] += ok
            else:
                ok = (nerr[i] == count and np.array_equal(out, dec[i]) and not np.array_equal(out, ref[i])
                      and lib.cgf_bch_syndrome(bytes(out), n) == 0)
                stats["w4_miscorrected"] += ok
            if not ok:
                failures += 1
                print("  %s: weight 4 trial %d: model %d, galois %d" % (name, i, count, nerr[i]))
        print("  %-17s n=%4d  encoded %d, decoded %d of weight <= 3, weight 4: %d rejected, %d miscorrected"
              % (name, n, stats["encoded"], stats["decoded"], stats["w4_rejected"], stats["w4_miscorrected"]))
        if stats["w4_miscorrected"] == 0:
            failures += 1
            print("  %s: no weight-4 miscorrection seen, the comparison did not exercise it" % name)

    if failures:
        print("check_galois: FAIL (%d mismatches)" % failures)
        sys.exit(1)
    print("check_galois: PASS")


if __name__ == "__main__":
    main()
