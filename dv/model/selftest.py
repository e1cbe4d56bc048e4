#!/usr/bin/env python3
# Reference model self-test

"""Usage: python3 dv/model/selftest.py"""

import dataclasses
import os
import sys
import tempfile
import time
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from crn_model import colorder, txn  # noqa: E402
from crn_model.code import (Code, has_four_cycle, read_code, validate_words,  # noqa: E402
                            write_code)
from crn_model.decoder import decode, decode_batch  # noqa: E402
from crn_model.encoder import (egress_beats, encode, rate_match, syndrome,  # noqa: E402
                               transmitted_mask)
from crn_model.vectors import make_frame, read_hex, write_case  # noqa: E402

CODE_DIR = os.path.join(HERE, "..", "tests", "cases")
SMALL = ["z16_mb3", "z20_shift19", "mb32_e640", "z24_adjacent", "z32_short_crc",
         "z32_short_all", "z32_limits", "z32_punct_max", "z64_crc"]

passed = 0
failed = 0


def check(name, condition, detail=""):
    global passed, failed
    if condition:
        passed += 1
        print(f"PASS {name}", flush=True)
    else:
        failed += 1
        print(f"FAIL {name} {detail}", flush=True)


def load(name):
    return read_code(os.path.join(CODE_DIR, name + ".code"))


def scalar_decode(code, hard, erase, max_iter, et_en):
    """Independent per-check implementation of the decoding rule, lists and ints only."""
    z = code.z
    sign = lambda value: (value > 0) - (value < 0)  # noqa: E731
    y = [[0 if erase[j][i] else (1 - 2 * int(hard[j][i])) for i in range(z)]
         for j in range(code.nb)]
    v = [[0] * z for _ in range(code.nb)]
    bit = [[int(hard[j][i]) for i in range(z)] for j in range(code.nb)]
    edges = [[[0] * z for _ in layer] for layer in code.layers]
    history = []
    for t in range(max_iter):
        w = code.weights[min(t, 15)]
        unsatisfied = changed = 0
        for row, layer in enumerate(code.layers):
            updates = []
            for check_lane in range(z):
                positions = [(column, (check_lane + shift) % z) for column, shift in layer]
                old = []
                messages = []
                for place, (column, lane) in enumerate(positions):
                    ternary = 0 if (erase[column][lane] and v[column][lane] == 0) else (
                        1 - 2 * bit[column][lane])
                    old.append(ternary)
                    extrinsic = v[column][lane] - edges[row][place][check_lane]
                    messages.append((extrinsic, sign(w * y[column][lane] + extrinsic)))
                xor = sum(bit[column][lane] for column, lane in positions) % 2
                if xor or 0 in old:
                    unsatisfied += 1
                for place, (column, lane) in enumerate(positions):
                    others = [m for index, (_, m) in enumerate(messages) if index != place]
                    product = 1
                    for message in others:
                        product *= message
                    c2v = product
                    extrinsic = messages[place][0]
                    v_new = extrinsic + c2v
                    decision = sign(w * y[column][lane] + v_new) or y[column][lane]
                    new_bit = int(hard[column][lane]) if decision == 0 else int(decision < 0)
                    changed += decision != old[place]
                    updates.append((row, place, check_lane, column, lane, c2v, v_new, new_bit))
            for row_, place, check_lane, column, lane, c2v, v_new, new_bit in updates:
                edges[row_][place][check_lane] = c2v
                v[column][lane] = v_new
                bit[column][lane] = new_bit
        history.append((unsatisfied, changed, [list(r) for r in bit]))
        if et_en and unsatisfied == 0 and changed == 0:
            break
    return history


def test_validator():
    base = load("z16_mb3")
    words = base.words()
    args = dict(z=base.z, nb=base.nb, mb=base.mb, words=words, s=0, p=0, crc=False, base=0)
    check("validator accepts z16_mb3", validate_words(**args) == 0)

    def broken(rule, **change):
        trial = dict(args)
        trial.update(change)
        result = validate_words(**trial)
        check(f"validator rule {rule}", result == rule, f"got {result}")

    kb = base.kb
    broken(1, z=18)
    broken(2, mb=2)
    broken(3, words=words[:-1] + [words[-1] & ~(1 << 15)])
    broken(4, words=[words[0] | (1 << 20)] + words[1:])

    # Duplicate the first column of layer 0 over its second
    first = words[0] & 0x7F
    broken(5, words=[words[0], (words[1] & ~0x7F) | first] + words[2:])
    broken(6, words=[w for i, w in enumerate(words) if i != 1])

    # Add an empty column 0 in front of every other column
    layers = [list(layer) for layer in base.layers]
    wide = Code("wide", base.z, base.nb + 1, base.mb,
                [[(column + 1, shift) for column, shift in layer] for layer in layers])
    result = wide.validate()
    check("validator rule 7", result == 7, f"got {result}")

    # Parity shift on column k_b + 1 made nonzero
    layers8 = [[(c, (1 if c == kb + 1 else s)) for c, s in layer] for layer in layers]
    result = Code("p", base.z, base.nb, base.mb, layers8).validate()
    check("validator rule 8", result == 8, f"got {result}")
    broken(9, s=base.k + 1)
    broken(9, crc=True, s=base.k - 36)
    broken(9, p=base.n - base.k + 1)
    broken(9, s=8, p=base.n - base.k + 1)
    check("validator accepts every parity position punctured",
          validate_words(**dict(args, p=base.n - base.k)) == 0)
    broken(10, base=4)
    broken(10, base=12288 - 16)
    check("validator accepts x = 0", validate_words(**dict(args, words=[
        (w & ~(0xFF << 7)) if (w & 0x7F) == kb else w for w in words])) == 0)


def test_codes():
    import galois
    gf2 = galois.GF(2)
    rng = np.random.default_rng(7)
    for name in SMALL + ["uc1"]:
        code = load(name)
        check(f"{name} validates", code.validate() == 0)
        check(f"{name} E = N - S - P transmitted positions",
              int(transmitted_mask(code).sum()) == code.e)
        payload = rng.integers(0, 2, (3, code.payload_bits), dtype=np.uint8)
        codewords = encode(code, payload)

        # Syndrome over GF(2), layer by layer to bound memory
        h = code.parity_check_matrix() if code.n <= 4096 else None
        if h is not None:
            ok = not np.asarray(gf2(h) @ gf2(codewords.T)).any()
            rank = int(np.linalg.matrix_rank(gf2(h)))
            check(f"{name} H rank {rank} = M", rank == code.mb * code.z)
        else:
            ok = True
            for layer in range(code.mb):
                rows = np.zeros((code.z, code.n), dtype=np.uint8)
                lanes = np.arange(code.z)
                for column, shift in code.layers[layer]:
                    rows[lanes, column * code.z + (lanes + shift) % code.z] = 1
                ok &= not np.asarray(gf2(rows) @ gf2(codewords.T)).any()
        check(f"{name} codewords satisfy H (galois)", ok)
        check(f"{name} syndrome helper agrees", all(syndrome(code, c) == 0 for c in codewords))

        # Shortened zeros and CRC-32 by zlib
        info = codewords[:, :code.k]
        check(f"{name} shortened positions zero", not info[:, code.k - code.s:].any())
        if code.crc:
            good = True
            for row in range(len(payload)):
                data = bytes(int("".join(str(b) for b in payload[row][i:i + 8][::-1]), 2)
                             for i in range(0, code.payload_bits, 8))
                value = zlib.crc32(data)
                field = info[row, code.payload_bits:code.payload_bits + 32]
                good &= sum(int(b) << i for i, b in enumerate(field)) == value
            check(f"{name} CRC-32 field matches zlib", good)
    uc1 = load("uc1")
    check("uc1 has no 4-cycle", not has_four_cycle(uc1))
    check("uc1 column degrees <= 8", max(uc1.column_degrees()) <= 8)
    check("uc1 rate 13/16 and 480 circulants",
          uc1.kb * 16 == uc1.nb * 13 and uc1.count == 480 and uc1.n == 32768)
    stalls = colorder.timeline_stalls(uc1, 10)
    check("uc1 predicted stalls per frame under 1400", sum(stalls.values()) < 1400,
          str(dict(stalls)))


def test_scalar_agreement():
    rng = np.random.default_rng(11)
    dr7 = (0, 2, 1, 3, 0, 1, 2, 3, 1, 0, 2, 1, 3, 2, 0, 1)
    for name, weights, et_en in (("z16_mb3", None, True), ("z20_shift19", None, False),
                                 ("z24_adjacent", dr7, False), ("z16_mb3", dr7, True),
                                 ("mb32_e640", None, True)):
        code = load(name)
        if weights:
            code = dataclasses.replace(code, weights=weights)
        hard, erase, _ = make_frame(code, rng, 0.03, 0.05)
        result = decode(code, hard, erase, 9, et_en)
        history = scalar_decode(code, hard, erase, 9, et_en)
        same = len(history) == result.iterations
        for t, (unsatisfied, changed, bits) in enumerate(history[:result.iterations]):
            same &= unsatisfied == result.unsatisfied[t] and changed == result.changed[t]
            same &= np.array_equal(np.array(bits), result.decisions[t])
        check(f"{name} {'DR-7 weights ' if weights else ''}matches scalar decoder "
              f"({result.iterations} iterations)", same)


def test_decoding():
    rng = np.random.default_rng(5)
    code = load("z64_crc")
    frames = [make_frame(code, rng, 0.004, 0.01) for _ in range(4)]
    results = decode_batch(code, np.array([f[0] for f in frames]), np.array([f[1] for f in frames]),
                           20, True)
    good = all(r.converged and np.array_equal(r.final_bits.reshape(-1), f[2])
               for r, f in zip(results, frames))
    check("z64_crc noisy frames decode to the codeword", good)
    single = decode(code, frames[0][0], frames[0][1], 20, True, keep_decisions=False)
    check("batch and single decode agree", single.iterations == results[0].iterations)

    uc1 = load("uc1")
    hard, erase, codeword = make_frame(uc1, rng, 0.004, 0.01)
    result = decode(uc1, hard, erase, 10, False, keep_decisions=False)
    check("uc1 noisy frame decodes in ten iterations",
          result.converged and np.array_equal(result.final_bits.reshape(-1), codeword))

    for name in ("z16_mb3", "uc1"):
        code = load(name)
        hard = rng.integers(0, 2, (code.nb, code.z))
        erase = np.ones((code.nb, code.z), dtype=np.uint8)
        result = decode(code, hard, erase, 6, True, keep_decisions=False)
        check(f"{name} all-erasure frame never converges",
              not result.converged and result.iterations == 6
              and result.last_unsatisfied == code.mb * code.z
              and np.array_equal(result.final_bits, hard))


def test_transactions():
    rng = np.random.default_rng(9)
    for name in ("z64_crc", "z20_shift19", "z32_limits", "z32_punct_max", "z32_short_all"):
        code = load(name)
        payload = rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
        codeword = encode(code, payload)
        beats = egress_beats(code, payload)
        check(f"{name} egress beat count", len(beats) == -(-code.e // 64))
        hard, erase = txn.derate(code, beats, [0] * len(beats))
        mask = transmitted_mask(code)
        expected = np.where(mask, codeword, 0)
        check(f"{name} de-rate-match restores positions",
              np.array_equal(hard.reshape(-1), expected)
              and np.array_equal(erase.reshape(-1)[code.n - code.p:], np.ones(code.p))
              and not erase.reshape(-1)[:code.n - code.p].any())
        completion = txn.expected_line_decode(code, beats, [0] * len(beats), 10, True)
        want = "DECODE_FAIL" if name in ("z32_limits", "z32_punct_max") else "OK"
        check(f"{name} clean line frame completes {completion.status}",
              completion.status == want and completion.corrected == 0
              and len(completion.output) % 32 == 0)
        short = txn.expected_line_decode(code, beats[:-1], [0] * (len(beats) - 1), 10, True)
        check(f"{name} short frame gives LENGTH_ERROR", short.status == "LENGTH_ERROR")
    check("z32_punct_max punctures every parity position",
          load("z32_punct_max").p == load("z32_punct_max").n - load("z32_punct_max").k)
    check("z32_short_all output is empty",
          txn.pack_output(txn.output_bits(load("z32_short_all"), np.zeros(384), False)) == b"")

    # ARQ merge truth table
    first_hard = np.array([0, 1, 0, 1, 0, 1, 0, 1])
    first_erase = np.array([0, 0, 1, 1, 0, 0, 1, 0])
    retry_hard = np.array([0, 0, 1, 0, 1, 1, 1, 1])
    retry_erase = np.array([0, 0, 0, 1, 1, 0, 1, 1])
    hard, erase = txn.arq_merge(first_hard, first_erase, retry_hard, retry_erase)
    check("ARQ merge", hard.tolist() == [0, 0, 1, 0, 0, 1, 1, 1]
          and erase.tolist() == [0, 1, 0, 1, 0, 0, 1, 0], f"{hard} {erase}")

    # CRC error and corrected bits
    code = load("z32_short_crc")
    payload = rng.integers(0, 2, code.payload_bits, dtype=np.uint8)
    codeword = encode(code, payload)
    wrong_crc = codeword.copy()
    check("CRC check passes on a codeword", txn.crc_matches(code, codeword))
    wrong_crc[0] ^= 1
    check("CRC check fails on a flipped bit", txn.crc_matches(code, wrong_crc) is False)
    hard = codeword.reshape(code.nb, code.z).copy()
    erase = np.zeros_like(hard)
    hard[9, 3] ^= 1
    hard[10, 5] ^= 1
    erase[10, 5] = 1
    completion = txn.expected_decode(code, hard, erase, 10, True)
    check("one corrected bit counted, erased one not",
          completion.status == "OK" and completion.corrected == 1 and completion.erased == 1,
          str(completion.corrected))

    # Channel store parity error found by the unload: the slice's lanes count
    # as erased positions, not as corrected bits (interface specification, Faults and recovery)
    wide = load("z64_crc")
    wide_payload = rng.integers(0, 2, wide.payload_bits, dtype=np.uint8)
    chan_hard = encode(wide, wide_payload).reshape(wide.nb, wide.z).copy()
    erase_in = np.zeros_like(chan_hard)
    chan_hard[3, 5] ^= 1
    chan_hard[3, 40] ^= 1
    erase_in[3, 7] = 1
    decoded = txn.expected_decode(wide, chan_hard, erase_in, 10, True)
    counts = {(column, index): txn.unload_slice_counts(wide, decoded, chan_hard, erase_in, column,
                                                        txn.slice_lanes(wide, index))
              for column, index in ((3, 0), (3, 1), (17, 0), (23, 1))}
    check("unload parity error: decode before it",
          decoded.status == "OK" and decoded.corrected == 2 and decoded.erased == 1,
          f"{decoded.status} {decoded.corrected} {decoded.erased}")
    check("unload parity error: slice lanes erased, their correction no longer counted",
          counts[(3, 0)] == (1, 32) and counts[(3, 1)] == (1, 33), str(counts))
    check("unload parity error: shortened and punctured lanes are not transmitted",
          counts[(17, 0)] == (2, 1) and counts[(23, 1)] == (2, 1), str(counts))
    check("unload parity error: slice lanes stop at Z",
          txn.slice_lanes(wide, 1) == list(range(32, 64))
          and txn.slice_lanes(load("z20_shift19"), 0) == list(range(20))
          and txn.slice_lanes(load("z20_shift19"), 1) == [])

    # Byte layouts
    desc = txn.Descriptor(code_id=5, max_iter=200, et_en=True, whole=True, save=True,
                          combine=False, tdest=6, tag=0xDEADBEEF, addr_out=0x1234560,
                          addr_in=0xABCDE00, addr_save=0xFFFFFFFFFFE0)
    check("descriptor pack and unpack", txn.unpack_descriptor(txn.pack_descriptor(desc)) == desc)
    entry = txn.completion_entry(completion, desc, code_id=5, generation=3, index=77, ring=2)
    image = txn.pack_completion(entry)
    check("completion pack and unpack",
          len(image) == 32 and txn.unpack_completion(image) == entry)
    check("column word image round trip", all(np.array_equal(a, b) for a, b in zip(
        txn.from_column_words(txn.column_words(hard, erase), code.nb, code.z), (hard, erase))))
    check("rate match length", len(rate_match(code, codeword)) == code.e)

    # Memory-sourced frame and TX job from byte buffers
    image = txn.column_words(hard, erase)
    check("memory frame decodes like the channel copy",
          txn.expected_memory_decode(code, image, 10, True) == completion)
    code = load("z64_crc")
    data = bytes(rng.integers(0, 256, code.payload_bits // 8, dtype=np.uint8))
    beats = txn.expected_encode(code, data)
    hard, erase = txn.derate(code, beats, [0] * len(beats))
    check("TX beats carry the payload bytes",
          txn.pack_output(txn.output_bits(code, hard, False))[:len(data)] == data
          and txn.crc_matches(code, hard))


def test_files():
    code = load("z20_shift19")
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "copy.code")
        write_code(code, path)
        check("code file round trip", read_code(path) == code)
        rng = np.random.default_rng(3)
        hard, erase, _ = make_frame(code, rng, 0.02, 0.02)
        result = write_case(os.path.join(folder, "case"), code, hard, erase, 12, True)
        words = read_hex(os.path.join(folder, "case", "code.hex"))
        frame = read_hex(os.path.join(folder, "case", "frame.hex"))
        expect = read_hex(os.path.join(folder, "case", "expect.hex"))
        summary = read_hex(os.path.join(folder, "case", "result.hex"))
        check("vector files consistent",
              len(words) == 8 + code.count and len(frame) == code.nb
              and len(expect) == code.nb * result.iterations
              and len(summary) == 6 + 2 * result.iterations
              and summary[2] == result.iterations and (frame[0] & ((1 << 256) - 1)) == sum(
                  int(b) << i for i, b in enumerate(hard[0])))


def main():
    start = time.time()
    for test in (test_validator, test_codes, test_scalar_agreement, test_decoding,
                 test_transactions, test_files):
        print(f"-- {test.__name__[5:]}", flush=True)
        try:
            test()
        except Exception as error:  # a crash is a failure, never a skip
            check(f"{test.__name__} ran", False, repr(error))
    print(f"time {time.time() - start:.1f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
