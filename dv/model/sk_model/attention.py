"""Attention datapath, bit for bit."""

from dataclasses import dataclass

import numpy as np

from . import arith

TILE_TOKENS = 16
SLICE_DIMS = 32
LSE_MINUS_INFINITY = 0xFF800000


@dataclass
class AttentionJob:
    """What the datapath needs from the descriptor and the slot (scales as FP32 encodings)."""

    group: int = 1
    qtok: int = 1
    start: int = 0
    end: int = 0
    qpos0: int = 0
    causal: bool = False
    window: int = 0
    fp8: bool = False
    score_scale: int = arith.ONE_BITS
    k_scale: int = arith.ONE_BITS
    v_scale: int = arith.ONE_BITS

    @property
    def rows(self):
        return self.group * self.qtok


@dataclass
class AttentionResult:
    out: np.ndarray
    lse: np.ndarray
    masked: np.ndarray
    trace: object = None


@dataclass
class Trace:
    """Row state after the last tile and the FP32 outputs before BF16 rounding."""

    score_factor: float
    v_factor: float
    m: np.ndarray
    l: np.ndarray
    o: np.ndarray
    scaled: np.ndarray


def factors(job):
    """Score factor c and V factor of a job.

    The K scale is folded into c and the V scale into the normalization only
    on FP8 slots. BF16 slots use SCORE_SCALE alone and a V factor of 1.0.
    """
    score_scale = arith.from_bits(np.uint32(job.score_scale))
    if not job.fp8:
        return score_scale, np.float64(1.0)
    factor = arith.mul(score_scale, arith.from_bits(np.uint32(job.k_scale)))
    return factor, arith.from_bits(np.uint32(job.v_scale))


def token_mask(job, positions):
    """True where token positions[t] contributes to row r; positions compare as exact integers."""
    positions = np.asarray(positions, dtype=np.int64)
    query = job.qpos0 + np.arange(job.rows, dtype=np.int64) // job.group
    keep = (positions >= job.start) & (positions < job.end)
    keep = np.broadcast_to(keep, (job.rows, positions.size)).copy()
    if job.causal:
        keep &= positions[None, :] <= query[:, None]
    if job.window:
        keep &= positions[None, :] + job.window > query[:, None]
    return keep


def kv_bf16(codes, fp8):
    return arith.e4m3_to_bf16(codes) if fp8 else np.asarray(codes, dtype=np.uint16)


def scores(query, keys, factor):
    """sigma for every row and token: slice trees of 32 products, slices added in order, then scaled."""
    rows, head_dim = query.shape
    tokens = keys.shape[0]
    slices = head_dim // SLICE_DIMS
    products = arith.bf16_mul(query[:, None, :], keys[None, :, :])
    sums = arith.tree(products.reshape(rows, tokens, slices, SLICE_DIMS))
    total = sums[..., 0]
    for index in range(1, slices):
        total = arith.add(total, sums[..., index])
    return arith.mul(total, factor)


def run(job, query, keys, values, positions):
    """Outputs (BF16 encodings), LSE (FP32 encodings) and masked rows of one job.

    keys and values hold one row per token of the pages read, in position
    order (BF16 encodings, or E4M3 codes on FP8 slots). Tiles are the 16-token
    groups of those pages.
    """
    query = np.asarray(query, dtype=np.uint16)
    rows, head_dim = query.shape
    keys = kv_bf16(keys, job.fp8)
    values = kv_bf16(values, job.fp8)
    positions = np.asarray(positions, dtype=np.int64)
    factor, v_factor = factors(job)
    keep = token_mask(job, positions)

    m = np.full(rows, -np.inf)
    total = np.zeros(rows)
    output = np.zeros((rows, head_dim))

    # Run every tile of the pages read, also those no row uses, because such a tile turns an O of -0 into +0
    for first in range(0, positions.size, TILE_TOKENS):
        tile = slice(first, first + TILE_TOKENS)
        live = keep[:, tile]

        # Score the tile, masked tokens at minus infinity
        sigma = scores(query, keys[tile], factor)
        sigma = np.where(live, sigma, -np.inf)

        # Update the running maximum
        tile_max = sigma[:, 0]
        for token in range(1, TILE_TOKENS):
            tile_max = arith.maximum(tile_max, sigma[:, token])
        m_new = arith.maximum(m, tile_max)
        update = ~np.isneginf(m_new)

        # Weigh the tokens and rescale
        alpha = arith.exp2(arith.sub(m, m_new))
        weights = arith.p16(arith.exp2(arith.sub(sigma, m_new[:, None])))
        weights = np.where(live, weights, 0.0)

        # Update sum and accumulators
        new_total = arith.add(arith.mul(alpha, total), arith.tree(weights))
        products = arith.p16_mul(weights[:, :, None], values[None, tile, :])
        products = np.where(live[:, :, None], products, 0.0)
        new_output = arith.add(arith.mul(alpha[:, None], output), arith.tree(products, axis=1))

        total = np.where(update, new_total, total)
        output = np.where(update[:, None], new_output, output)
        m = np.where(update, m_new, m)

    # Flag rows by m as finalize does, so a row whose live tokens all score -inf counts as masked
    masked = np.isneginf(m)
    scale = arith.mul(v_factor, arith.recip(total))
    scaled = arith.mul(output, scale[:, None])
    out = arith.bf16_rne(scaled)
    lse = arith.to_bits(arith.mul(arith.add(m, arith.log2(total)), arith.from_bits(np.uint32(arith.LN2_BITS))))
    out = np.where(masked[:, None], np.uint16(0), out).astype(np.uint16)
    lse = np.where(masked, np.uint32(LSE_MINUS_INFINITY), lse).astype(np.uint32)
    trace = Trace(score_factor=float(factor), v_factor=float(v_factor), m=m, l=total, o=output, scaled=scaled)
    return AttentionResult(out=out, lse=lse, masked=masked, trace=trace)


def quantize_e4m3(bf16_bits, inv_scale_bits):
    """FP8 codes of appended BF16 rows."""
    return arith.e4m3_quant(bf16_bits, inv_scale_bits)
