# Layered Gallager-E decoder, bit-exact per iteration

import dataclasses
import numpy as np


@dataclasses.dataclass
class DecodeResult:
    """Outcome of one frame; arrays are n_b x Z."""
    iterations: int
    converged: bool
    unsatisfied: list
    changed: list
    decisions: list
    final_bits: np.ndarray
    final_v: np.ndarray

    @property
    def last_unsatisfied(self):
        return self.unsatisfied[-1]


class LayerPlan:
    """Gather indices of one layer, shared by every frame."""

    def __init__(self, code, row, first_edge):
        layer = code.layers[row]
        z = code.z
        self.columns = np.array([column for column, _ in layer])
        self.shifts = np.array([shift for _, shift in layer])
        self.lanes = (np.arange(z)[None, :] + self.shifts[:, None]) % z
        self.edges = np.arange(first_edge, first_edge + len(layer))


def plan_layers(code):
    plans = []
    edge = 0
    for row in range(code.mb):
        plans.append(LayerPlan(code, row, edge))
        edge += len(code.layers[row])
    return plans


def channel_value(hard, erase):
    return np.where(erase.astype(bool), 0, 1 - 2 * hard.astype(np.int8)).astype(np.int8)


def decode_batch(code, hard, erase, max_iter, et_en, plans=None, keep_decisions=False):
    """Decode F frames at once; hard and erase are F x n_b x Z arrays of 0/1.

    Returns a list of DecodeResult, one per frame. A frame that stops early
    keeps the state of its last executed iteration.
    """
    hard = np.asarray(hard, dtype=np.int8)
    erase = np.asarray(erase, dtype=bool)
    frames = hard.shape[0]
    if plans is None:
        plans = plan_layers(code)

    # Frame start state
    y = channel_value(hard, erase)
    v = np.zeros(hard.shape, dtype=np.int8)
    bits = hard.copy()
    c2v = np.zeros((frames, code.count, code.z), dtype=np.int8)

    active = np.ones(frames, dtype=bool)
    stop_iter = np.full(frames, max_iter, dtype=np.int64)
    unsatisfied = [[] for _ in range(frames)]
    changed = [[] for _ in range(frames)]
    decisions = [[] for _ in range(frames)]
    final_bits = bits.copy()
    final_v = v.copy()

    for iteration in range(max_iter):
        w = np.int8(code.weight(iteration))
        unsat_count = np.zeros(frames, dtype=np.int64)
        change_count = np.zeros(frames, dtype=np.int64)

        for plan in plans:
            # First phase: read and rotate
            columns = plan.columns[:, None]
            v_read = v[:, columns, plan.lanes]
            bit_read = bits[:, columns, plan.lanes]
            y_read = y[:, columns, plan.lanes]
            erase_read = erase[:, columns, plan.lanes]
            hard_read = hard[:, columns, plan.lanes]
            old_decision = np.where(erase_read & (v_read == 0), 0, 1 - 2 * bit_read)
            c2v_old = c2v[:, plan.edges, :]
            extrinsic = v_read - c2v_old
            v2c = np.sign(w * y_read + extrinsic).astype(np.int8)

            # Check lane totals
            is_zero = v2c == 0
            zero_count = is_zero.sum(axis=1, keepdims=True)
            negative_parity = (v2c < 0).sum(axis=1, keepdims=True) & 1
            sign_product = (1 - 2 * negative_parity).astype(np.int8)
            undecided_any = (old_decision == 0).any(axis=1)
            parity = bit_read.sum(axis=1) & 1
            unsat_count += (undecided_any | (parity == 1)).sum(axis=1)

            # Second phase: new messages and decisions
            others_zero = zero_count - is_zero
            c2v_new = np.where(others_zero > 0, 0,
                               np.where(is_zero, sign_product, sign_product * v2c)).astype(np.int8)
            v_new = (extrinsic + c2v_new).astype(np.int8)
            decision = np.sign(w * y_read + v_new).astype(np.int8)
            decision = np.where(decision == 0, y_read, decision)
            bit_new = np.where(decision == 0, hard_read, decision < 0).astype(np.int8)
            change_count += (decision != old_decision).sum(axis=(1, 2))

            # Write back
            v[:, columns, plan.lanes] = v_new
            bits[:, columns, plan.lanes] = bit_new
            c2v[:, plan.edges, :] = c2v_new

        # Iteration bookkeeping
        for frame in np.nonzero(active)[0]:
            unsatisfied[frame].append(int(unsat_count[frame]))
            changed[frame].append(int(change_count[frame]))
            if keep_decisions:
                decisions[frame].append(bits[frame].copy())
        done = unsat_count == 0
        done &= change_count == 0
        stopping = active & done & bool(et_en)
        final_bits[active] = bits[active]
        final_v[active] = v[active]
        stop_iter[stopping] = iteration + 1
        active &= ~stopping
        if not active.any():
            break

    results = []
    for frame in range(frames):
        count = int(stop_iter[frame])
        converged = unsatisfied[frame][count - 1] == 0 and changed[frame][count - 1] == 0
        results.append(
            DecodeResult(iterations=count, converged=bool(converged),
                         unsatisfied=unsatisfied[frame][:count], changed=changed[frame][:count],
                         decisions=decisions[frame][:count], final_bits=final_bits[frame],
                         final_v=final_v[frame]))
    return results


def decode(code, hard, erase, max_iter, et_en, keep_decisions=True):
    """Decode one frame given as n_b x Z hard bits and erasure flags."""
    return decode_batch(code, np.asarray(hard)[None], np.asarray(erase)[None], max_iter, et_en,
                        keep_decisions=keep_decisions)[0]


def undecided(code, result, erase):
    """Positions whose final ternary decision is undecided."""
    return np.asarray(erase, dtype=bool) & (result.final_v == 0)
