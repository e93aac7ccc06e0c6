"""Exhaustive maximum-likelihood detection and max-log LLRs for 4x4 with one modulation on every stream
(QPSK or 16-QAM; 65,536 hypotheses per vector at 16-QAM), in chunks of vectors.

With x = (x01, x23) split over the first and last two streams, ||y - H x||^2 = ||u - w||^2 with
u = y - H[:, :2] x01 and w = H[:, 2:] x23, which is |u|^2 + |w|^2 - 2 Re(u^H w), so the full table of
distances of a vector is one matrix product of the two half tables.
"""
import numpy as np

from dh_channel import grid_factor, levels


def half_table(modulation):
    """Natural symbols of every (stream a, stream b) pair and their levels: [pair, 2] each."""
    m = int(levels(modulation))
    a = grid_factor(modulation)
    point = np.arange(m * m)
    level_i = point % m
    level_q = point // m
    symbol = ((2 * level_i - (m - 1)) + 1j * (2 * level_q - (m - 1))) / a
    first, second = np.meshgrid(point, point, indexing="ij")
    pair_symbols = np.stack([symbol[first.ravel()], symbol[second.ravel()]], axis=1)
    pair_i = np.stack([level_i[first.ravel()], level_i[second.ravel()]], axis=1)
    pair_q = np.stack([level_q[first.ravel()], level_q[second.ravel()]], axis=1)
    return pair_symbols, pair_i, pair_q


def detect(h, y, nvar, modulation, chunk=32):
    """ML hard decisions and max-log LLRs. h [vector, row, column] (4 columns), y [vector, row].

    Returns level_i, level_q [vector, stream] and llr [vector, stream, 8] in natural units (positive
    means bit 0, NaN on unused lanes), with the 802.11 Gray labels of the detector's lanes.
    """
    h = np.asarray(h, dtype=complex)
    y = np.asarray(y, dtype=complex)
    vectors, rows, streams = h.shape
    if streams != 4:
        raise ValueError("exhaustive ML is written for four streams")
    modulation = int(np.asarray(modulation).ravel()[0])
    m = int(levels(modulation))
    bits = int(np.log2(m))
    nvar = np.broadcast_to(np.asarray(nvar, dtype=float), (vectors,))
    pair_symbols, pair_i, pair_q = half_table(modulation)
    pairs = len(pair_symbols)

    # Bit of every lane for every pair, [pair, stream of the pair, lane]
    gray_i = pair_i ^ (pair_i >> 1)
    gray_q = pair_q ^ (pair_q >> 1)
    lane_bits = np.zeros((pairs, 2, 2 * bits), dtype=bool)
    for lane in range(2 * bits):
        gray = gray_i if lane < bits else gray_q
        shift = bits - 1 - (lane % bits)
        lane_bits[:, :, lane] = (gray >> shift) & 1

    level_i = np.zeros((vectors, 4), dtype=np.int64)
    level_q = np.zeros((vectors, 4), dtype=np.int64)
    llr = np.full((vectors, 4, 8), np.nan)
    for start in range(0, vectors, chunk):
        part = slice(start, start + chunk)
        count = min(chunk, vectors - start)
        u = y[part, None, :] - np.einsum("vrc,pc->vpr", h[part, :, :2], pair_symbols)
        w = np.einsum("vrc,pc->vpr", h[part, :, 2:], pair_symbols)
        # Re(u^H w) as a real product, much faster than a batched complex one
        u_real = np.concatenate([u.real, u.imag], axis=2)
        w_real = np.ascontiguousarray(np.concatenate([w.real, w.imag], axis=2).transpose(0, 2, 1))
        distance = (np.sum(u_real**2, axis=2)[:, :, None] + np.sum(w_real**2, axis=1)[:, None, :]
                    - 2.0 * np.matmul(u_real, w_real))
        flat = distance.reshape(count, -1).argmin(axis=1)
        best_first, best_second = np.divmod(flat, pairs)
        level_i[part, :2] = pair_i[best_first]
        level_q[part, :2] = pair_q[best_first]
        level_i[part, 2:] = pair_i[best_second]
        level_q[part, 2:] = pair_q[best_second]

        # Max-log: for each half, the best distance over the other half, then split by bit
        for half, best_over_other in ((0, distance.min(axis=2)), (1, distance.min(axis=1))):
            for stream in range(2):
                for lane in range(2 * bits):
                    one = lane_bits[:, stream, lane]
                    d1 = best_over_other[:, one].min(axis=1)
                    d0 = best_over_other[:, ~one].min(axis=1)
                    llr[part, 2 * half + stream, lane] = (d1 - d0) / nvar[part]
    return {"level_i": level_i, "level_q": level_q, "llr": llr}


def detect_set(channel_set, chunk=32):
    return detect(channel_set.h_float(), channel_set.y_float(),
                  np.full(channel_set.vectors, channel_set.nvar_float()), channel_set.modulation, chunk)
