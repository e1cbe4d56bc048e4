#!/usr/bin/env python3
# BSC/OOK Monte Carlo of the use case 1 code

"""Frame and bit error rates of the decoder over a binary symmetric channel.

    python3 dv/model/montecarlo.py --out RESULTS [--frames 256] [--p 0.004 0.006 ...]
"""

import argparse
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from crn_model.code import read_code  # noqa: E402
from crn_model.decoder import decode_batch, plan_layers  # noqa: E402
from crn_model.encoder import encode  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("results", nargs="?", help="results file to write")
    parser.add_argument("--out", help="results file to write (same as the positional)")
    parser.add_argument("--code", default=os.path.join(HERE, "..", "tests", "cases", "uc1.code"))
    parser.add_argument("--frames", type=int, default=256, help="frames per point")
    parser.add_argument("--batch", type=int, default=32)
    parser.add_argument("--p", type=float, nargs="+", default=[0.004, 0.006, 0.008, 0.010, 0.012])
    parser.add_argument("--erase", type=float, default=0.0, help="erasure (fade) probability")
    parser.add_argument("--iterations", type=int, default=10)
    parser.add_argument("--et", action="store_true", help="enable early termination")
    parser.add_argument("--seed", type=int, default=2024)
    args = parser.parse_args()

    args.results = args.out or args.results
    if not args.results:
        parser.error("give the results file")
    os.makedirs(os.path.dirname(os.path.abspath(args.results)), exist_ok=True)
    code = read_code(args.code)
    plans = plan_layers(code)
    rng = np.random.default_rng(args.seed)
    rows = []
    start = time.time()
    for p in args.p:
        frame_errors = bit_errors = failures = frames = iterations = 0
        while frames < args.frames:
            count = min(args.batch, args.frames - frames)

            # Random codewords through the channel
            payload = rng.integers(0, 2, (count, code.payload_bits), dtype=np.uint8)
            codewords = encode(code, payload)
            hard = codewords ^ (rng.random(codewords.shape) < p).astype(np.uint8)
            erase = (rng.random(codewords.shape) < args.erase).astype(np.uint8)
            hard[:, code.k - code.s:code.k] = 0
            erase[:, code.k - code.s:code.k] = 0
            erase[:, code.n - code.p:] = 1
            shape = (count, code.nb, code.z)
            results = decode_batch(code, hard.reshape(shape), erase.reshape(shape),
                                   args.iterations, args.et, plans)

            # Count information errors
            for result, codeword in zip(results, codewords):
                wrong = int((result.final_bits.reshape(-1)[:code.k - code.s]
                             != codeword[:code.k - code.s]).sum())
                bit_errors += wrong
                frame_errors += wrong > 0
                failures += not result.converged
                iterations += result.iterations
            frames += count
        info_bits = frames * (code.k - code.s)
        rows.append((p, args.erase, frames, frame_errors, failures, bit_errors,
                     frame_errors / frames, bit_errors / info_bits, iterations / frames))
        print(f"p={p:.4f} erase={args.erase:.3f} frames={frames} frame errors={frame_errors} "
              f"not converged={failures} FER={frame_errors / frames:.3e} "
              f"BER={bit_errors / info_bits:.3e} ({time.time() - start:.0f} s)", flush=True)

    with open(args.results, "w") as handle:
        handle.write(f"# code {code.name}, {args.iterations} iterations, early termination "
                     f"{'on' if args.et else 'off'}, seed {args.seed}, weights "
                     f"{' '.join(str(w) for w in code.weights)}\n")
        handle.write("# p erase frames frame_errors not_converged bit_errors FER BER "
                     "mean_iterations\n")
        for row in rows:
            handle.write(f"{row[0]:.4f} {row[1]:.3f} {row[2]} {row[3]} {row[4]} {row[5]} "
                         f"{row[6]:.4e} {row[7]:.4e} {row[8]:.2f}\n")
    print(f"PASS: results written to {args.results}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
