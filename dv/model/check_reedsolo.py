#!/usr/bin/env python3
"""Cross-check the model's G.709 RS(255,239) mode against reedsolo."""
import ctypes
import sys

import numpy as np

try:
    import reedsolo
except ImportError as exc:
    print("check_reedsolo: FAIL (cannot import reedsolo: %s)" % exc)
    sys.exit(1)

SEED = 2039
TRIALS = 400
N = 255
K = 239
FROW = 4080
WAYS = 16


def load(path):
    lib = ctypes.CDLL(path)
    lib.cgf_init.restype = None
    lib.cgf_rs_encode.restype = None
    lib.cgf_rs_encode.argtypes = [ctypes.c_char_p, ctypes.c_char_p]
    lib.cgf_rs_decode.restype = ctypes.c_int
    lib.cgf_rs_decode.argtypes = [ctypes.c_char_p, ctypes.POINTER(ctypes.c_int)]
    lib.cgf_rs_encode_frow.restype = None
    lib.cgf_rs_encode_frow.argtypes = [ctypes.c_char_p]
    lib.cgf_rs_decode_frow.restype = ctypes.c_int
    lib.cgf_rs_decode_frow.argtypes = [ctypes.c_char_p, ctypes.POINTER(ctypes.c_int * WAYS),
                                       ctypes.POINTER(ctypes.c_int * WAYS)]
    lib.cgf_init()
    return lib


def corrupt(rng, word, count):
    bad = bytearray(word)
    for pos in rng.choice(len(word), count, replace=False):
        bad[pos] ^= int(rng.integers(1, 256))
    return bad


def main():
    lib = load(sys.argv[1])
    rng = np.random.default_rng(SEED)
    codec = reedsolo.RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)
    failures = 0
    outcome = {"corrected": 0, "rejected": 0, "miscorrected": 0}

    for trial in range(TRIALS):
        msg = bytes(rng.integers(0, 256, K, dtype=np.uint8))
        cw = ctypes.create_string_buffer(N)
        lib.cgf_rs_encode(msg, cw)
        ref = bytes(codec.encode(msg))
        if cw.raw != ref:
            failures += 1
            print("  trial %d: encoded codeword differs" % trial)
            continue

        # up to 8 byte errors must decode, 9 to 16 are rejected or land on the same word as reedsolo
        count = trial % 17
        bad = corrupt(rng, ref, count)
        buf = ctypes.create_string_buffer(bytes(bad), N)
        corrected = ctypes.c_int()
        ret = lib.cgf_rs_decode(buf, ctypes.byref(corrected))
        try:
            ref_word = bytes(codec.decode(bytes(bad))[1])
            ref_ok = True
        except reedsolo.ReedSolomonError:
            ref_ok = False
        if count <= 8:
            ok = ret == count and buf.raw[:N] == ref and ref_ok and ref_word == ref
            outcome["corrected"] += ok
        elif ret < 0:
            ok = not ref_ok
            outcome["rejected"] += ok
        else:
            ok = ref_ok and buf.raw[:N] == ref_word and buf.raw[:N] != ref
            outcome["miscorrected"] += ok
        if not ok:
            failures += 1
            print("  trial %d: %d errors, model %d, reedsolo %s" % (trial, count, ret, "ok" if ref_ok else "error"))

    # frame row: subrow i holds bytes i, i+16, ... and its parity sits in bytes 3824..4079
    for trial in range(20):
        frow = bytearray(rng.integers(0, 256, FROW, dtype=np.uint8))
        buf = ctypes.create_string_buffer(bytes(frow), FROW)
        lib.cgf_rs_encode_frow(buf)
        coded = bytearray(buf.raw[:FROW])
        for way in range(WAYS):
            sub = bytes(frow[way::WAYS][:K])
            if bytes(coded[way::WAYS]) != bytes(codec.encode(sub)):
                failures += 1
                print("  frame row %d: subrow %d parity differs" % (trial, way))
        errs = [int(v) for v in rng.integers(0, 11, WAYS)]
        for way in range(WAYS):
            for pos in rng.choice(N, errs[way], replace=False):
                coded[way + WAYS * pos] ^= int(rng.integers(1, 256))
        buf = ctypes.create_string_buffer(bytes(coded), FROW)
        fixed = (ctypes.c_int * WAYS)()
        uncorr = (ctypes.c_int * WAYS)()
        lib.cgf_rs_decode_frow(buf, ctypes.byref(fixed), ctypes.byref(uncorr))
        for way in range(WAYS):
            if errs[way] <= 8 and (uncorr[way] or fixed[way] != errs[way]):
                failures += 1
                print("  frame row %d subrow %d: %d errors, corrected %d" % (trial, way, errs[way], fixed[way]))

    print("  %d codewords: %d corrected, %d rejected, %d miscorrected as reedsolo"
          % (TRIALS, outcome["corrected"], outcome["rejected"], outcome["miscorrected"]))
    if failures:
        print("check_reedsolo: FAIL (%d mismatches)" % failures)
        sys.exit(1)
    print("check_reedsolo: PASS")


if __name__ == "__main__":
    main()
