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
FRAME_WORDS = 255
INFO_WORDS = 239
WORD = 64
BLOCK_FRAMES = 8
LAG = 18


class BlockStatus(ctypes.Structure):
    _fields_ = [(name, ctypes.c_int) for name in
                ("mode", "bypass", "rs_corrected", "rs_uncorr", "vote_mode", "vote_dist", "vote_count")]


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
    lib.cgf_tx_new.restype = ctypes.c_void_p
    lib.cgf_tx_push.argtypes = [ctypes.c_void_p, ctypes.c_char_p, ctypes.c_int]
    lib.cgf_tx_pop.argtypes = [ctypes.c_void_p, ctypes.c_char_p]
    lib.cgf_tx_request.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_int]
    lib.cgf_rx_new.restype = ctypes.c_void_p
    lib.cgf_rx_push.argtypes = [ctypes.c_void_p, ctypes.c_char_p]
    lib.cgf_rx_pop.argtypes = [ctypes.c_void_p, ctypes.c_char_p, ctypes.POINTER(ctypes.c_int),
                               ctypes.POINTER(ctypes.c_int)]
    lib.cgf_rx_block_status.argtypes = [ctypes.c_void_p, ctypes.c_long, ctypes.POINTER(BlockStatus)]
    lib.cgf_scramble_frame.argtypes = [ctypes.c_char_p]
    lib.cgf_init()
    return lib


def corrupt(rng, word, count):
    bad = bytearray(word)
    for pos in rng.choice(len(word), count, replace=False):
        bad[pos] ^= int(rng.integers(1, 256))
    return bad


def descramble(lib, frame):
    buf = ctypes.create_string_buffer(bytes(frame), len(frame))
    lib.cgf_scramble_frame(buf)
    return bytearray(buf.raw[:len(frame)])


def check_stream(lib, codec, rng):
    """RS mode through the transmit and receive streams: a change to RS with a lead of 32 blocks, then two RS
    blocks whose codewords carry 0 to 12 byte errors. Every RS frame row must hold reedsolo's parity, and every
    received word must be what reedsolo corrects it to, flagged where reedsolo gives up."""
    first_rs = 33
    blocks = first_rs + 3
    tx = lib.cgf_tx_new()
    rx = lib.cgf_rx_new(1, 7)
    expect = []
    row_bad = []
    failures = 0
    rows_checked = 0
    line = ctypes.create_string_buffer(WORD)

    for f in range(blocks * BLOCK_FRAMES + 4):
        block, fi = divmod(f, BLOCK_FRAMES)
        frame = bytearray()
        if f == 3 and lib.cgf_tx_request(tx, 1, 32) != 0:
            print("  stream: request refused")
            return 1
        for s in range(INFO_WORDS):
            lib.cgf_tx_push(tx, bytes(rng.integers(0, 256, WORD, dtype=np.uint8)), int(s == 0))
        while lib.cgf_tx_pop(tx, line):
            frame += line.raw[:WORD]
        plain = descramble(lib, frame)
        bad_rows = [False] * 4

        for fr in range(4):
            if block < first_rs or (block == first_rs and 4 * fi + fr < LAG):
                continue
            row = plain[fr * FROW:(fr + 1) * FROW]
            for way in range(WAYS):
                if bytes(row[way::WAYS]) != bytes(codec.encode(bytes(row[way::WAYS][:K]))):
                    failures += 1
                    print("  stream: frame %d row %d codeword %d parity differs from reedsolo" % (f, fr, way))
            rows_checked += 1
            if block == first_rs or block == blocks - 1:
                continue

            # byte errors go onto the line, and reedsolo's answer into the expected frame
            for way in range(WAYS):
                bad = bytearray(row[way::WAYS])
                for pos in rng.choice(N, int(rng.integers(0, 13)), replace=False):
                    err = int(rng.integers(1, 256))
                    bad[pos] ^= err
                    frame[fr * FROW + way + WAYS * pos] ^= err
                try:
                    plain[fr * FROW + way:(fr + 1) * FROW:WAYS] = bytes(codec.decode(bytes(bad))[1])
                except reedsolo.ReedSolomonError:
                    plain[fr * FROW + way:(fr + 1) * FROW:WAYS] = bad
                    bad_rows[fr] = True
        expect.append(plain)
        row_bad.append(bad_rows)
        for k in range(FRAME_WORDS):
            lib.cgf_rx_push(rx, bytes(frame[k * WORD:(k + 1) * WORD]))

    out = ctypes.create_string_buffer(WORD)
    sof = ctypes.c_int()
    uncorr = ctypes.c_int()
    n = 0
    words = 0
    while lib.cgf_rx_pop(rx, out, ctypes.byref(sof), ctypes.byref(uncorr)):
        f, s = divmod(n, INFO_WORDS)
        n += 1
        if f // BLOCK_FRAMES <= first_rs:
            continue
        lanes = [4 * s + k for k in range(4)]
        want = b"".join(bytes(expect[f][j // K * FROW + j % K * 16:][:16]) for j in lanes)
        flag = any(row_bad[f][j // K] for j in lanes)
        words += 1
        if out.raw[:WORD] != want or uncorr.value != flag:
            failures += 1
            if failures < 10:
                print("  stream: info word %d of frame %d differs from reedsolo's correction" % (s, f))
    status = BlockStatus()
    lib.cgf_rx_block_status(rx, first_rs, ctypes.byref(status))
    if status.mode != 1 or status.rs_uncorr != LAG * WAYS:
        failures += 1
        print("  stream: first RS block in mode %d with %d uncorrectable codewords" % (status.mode, status.rs_uncorr))
    if words != 2 * BLOCK_FRAMES * INFO_WORDS:
        failures += 1
    print("  stream: %d RS frame rows against reedsolo, %d received words checked" % (rows_checked, words))
    return failures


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

    failures += check_stream(lib, codec, rng)

    print("  %d codewords: %d corrected, %d rejected, %d miscorrected as reedsolo"
          % (TRIALS, outcome["corrected"], outcome["rejected"], outcome["miscorrected"]))
    if failures:
        print("check_reedsolo: FAIL (%d mismatches)" % failures)
        sys.exit(1)
    print("check_reedsolo: PASS")


if __name__ == "__main__":
    main()
