"""FP64 attention reference."""

from dataclasses import dataclass

import ml_dtypes
import numpy as np

TARGET_ROW_ERROR = 2.0**-9
TARGET_LSE_ERROR = 2.0**-12


@dataclass
class AttentionResult:
    out: np.ndarray
    lse: np.ndarray
    masked: np.ndarray

    @property
    def masked_bits(self):
        """Row mask as the completion record's masked_rows field."""
        return sum(1 << int(row) for row in np.flatnonzero(self.masked))


def bf16_to_f64(bits):
    return np.asarray(bits, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)


def e4m3_to_f64(bits, scale=1.0):
    return np.asarray(bits, dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64) * scale


def token_mask(rows, group, positions, start, end, qpos0, causal=False, window=0):
    """True where token positions[j] contributes to row r (query token r // group)."""
    positions = np.asarray(positions, dtype=np.int64)
    query_pos = qpos0 + np.arange(rows, dtype=np.int64) // group
    keep = np.broadcast_to((positions >= start) & (positions < end), (rows, positions.size)).copy()
    if causal:
        keep &= positions[None, :] <= query_pos[:, None]
    if window:
        keep &= positions[None, :] + window > query_pos[:, None]
    return keep


def attention(q, k, v, scale, start, end, qpos0, group=1, causal=False, window=0, positions=None):
    """Softmax attention in FP64 for rows of q against tokens of k and v.

    q is rows x D, k and v are tokens x D (already dequantized). Token j has
    position positions[j], by default j. Returns outputs, natural-log LSE and
    the rows that have no contributing token (output 0, LSE minus infinity).
    """
    q = np.asarray(q, dtype=np.float64)
    k = np.asarray(k, dtype=np.float64)
    v = np.asarray(v, dtype=np.float64)
    rows = q.shape[0]
    if positions is None:
        positions = np.arange(k.shape[0])
    keep = token_mask(rows, group, positions, start, end, qpos0, causal, window)
    masked = ~keep.any(axis=1)

    # Mask before exp so that data of masked tokens never matters
    scores = np.full(keep.shape, -np.inf)
    if keep.any():
        columns = np.flatnonzero(keep.any(axis=0))
        product = (q @ k[columns].T) * scale
        scores[:, columns] = np.where(keep[:, columns], product, -np.inf)
    row_max = np.where(masked, 0.0, scores.max(axis=1, initial=-np.inf))
    weights = np.where(keep, np.exp(scores - row_max[:, None]), 0.0)
    total = weights.sum(axis=1)

    out = np.zeros((rows, v.shape[1]))
    live = ~masked
    if live.any():
        columns = np.flatnonzero(keep.any(axis=0))
        if np.isfinite(v[columns]).all():
            out[live] = (weights[live][:, columns] @ v[columns]) / total[live, None]
        else:
            # Sum row by row because a zero weight times a non-finite V of a masked token is NaN
            for row in np.flatnonzero(live):
                own = np.flatnonzero(keep[row])
                out[row] = (weights[row, own] @ v[own]) / total[row]
    lse = np.full(rows, -np.inf)
    lse[live] = row_max[live] + np.log(total[live])
    return AttentionResult(out, lse, masked)


def round_bf16(values):
    """FP64 values rounded to BF16 (nearest-even) and back."""
    return np.asarray(values, dtype=np.float64).astype(np.float32).astype(ml_dtypes.bfloat16).astype(np.float64)


def row_errors(out, ref):
    """Per-row relative L2 error ||o - o_ref|| / ||o_ref||, absolute where the reference row is zero."""
    out = np.asarray(out, dtype=np.float64)
    ref = np.asarray(ref, dtype=np.float64)
    diff = np.linalg.norm(out - ref, axis=1)
    norm = np.linalg.norm(ref, axis=1)
    return np.where(norm > 0, diff / np.where(norm > 0, norm, 1.0), diff)


def lse_errors(lse, ref_lse):
    """|lse - lse_ref| in natural-log units, zero where both are minus infinity."""
    lse = np.asarray(lse, dtype=np.float64)
    ref_lse = np.asarray(ref_lse, dtype=np.float64)
    both_empty = np.isneginf(lse) & np.isneginf(ref_lse)
    with np.errstate(invalid="ignore"):
        error = np.abs(lse - ref_lse)
    return np.where(both_empty, 0.0, np.where(np.isnan(error), np.inf, error))


@dataclass
class AccuracyReport:
    rows: int
    worst_row: int
    worst_error: float
    share_over_target: float
    worst_lse_error: float
    lse_over_target: int
    worst_engine_error: float

    def lines(self):
        return [
            f"rows {self.rows}: worst relative L2 error {self.worst_error:.3e} (2^{np.log2(max(self.worst_error, 1e-300)):.2f}) at row {self.worst_row}",
            f"rows above 2^-9: {100 * self.share_over_target:.2f}%",
            f"worst LSE error {self.worst_lse_error:.3e}, {self.lse_over_target} rows above 2^-12",
            f"worst distance to the BF16-rounded reference {self.worst_engine_error:.3e}",
        ]


def accuracy(out, lse, ref):
    """Measure outputs (FP64 values of the BF16 results) and LSE against the reference."""
    errors = row_errors(out, ref.out)
    lse_error = lse_errors(lse, ref.lse)
    engine = row_errors(out, round_bf16(ref.out))
    worst = int(np.argmax(errors)) if errors.size else 0
    return AccuracyReport(
        rows=int(errors.size),
        worst_row=worst,
        worst_error=float(errors[worst]) if errors.size else 0.0,
        share_over_target=float(np.mean(errors > TARGET_ROW_ERROR)) if errors.size else 0.0,
        worst_lse_error=float(lse_error.max()) if lse_error.size else 0.0,
        lse_over_target=int(np.sum(lse_error > TARGET_LSE_ERROR)),
        worst_engine_error=float(engine.max()) if engine.size else 0.0,
    )
