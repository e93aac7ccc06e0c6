"""Double-precision model of the detector's algorithm (algorithm and fixed-point specification), batched
over vectors.

Every step of the bit-exact algorithm is kept (sorted MMSE QR with the diagonal load and floor, per-survivor
estimate, overlapped windows with edge-ratio removal and its fallback, the box, dynamic sizing, the
N_CAND cap, K-best selection on (metric, index), the sigma^2 ||s||^2 correction and max-log LLRs), but
every value is a double and nothing is rounded or saturated. The thresholds are the register values
divided by their LSB weights, so the model runs the configuration the hardware runs.
"""
import numpy as np

from dh_channel import IQ_FRAC, NVAR_FRAC, grid_factor, levels

FLOOR2 = 2.0**-10
DIAG_LOAD = 2.0**-8
EXP_MAX = 15
DEFAULT_CONFIG = {"k": 12, "t1": 3277, "t2": 4915, "tb": 1872, "clip": 31}

# Search changes for the accuracy ablation (accuracy.py ablation), off by default:
#   keep_edges  no edge-ratio removal (every overlapped cluster is kept)
#   no_sizing   no dynamic sizing, the box of the kept clusters at every gain
#   grow_all    the box grown as for a weak layer at every gain, never narrowed
#   no_shrink   the box grown below t1 as usual, never narrowed
#   shrink_levels  above t2 each axis wider than 2 levels drops its level farthest from the estimate,
#               instead of the box dropping its farthest corner
#   shrink_one_axis  as shrink_levels, but only the axis whose estimate lies farther from its box centre
#   shrink_one_point  the specification's rule above t2 (the default), which overrides shrink_levels, so
#               shrink_levels+root_shrink_one_point narrows by levels below the root only
#   root_*      one of the sizing changes at the root layer only, the others sized as usual
#   unbiased    per-layer increment r_ii^2 |e - s|^2 - sigma^2 |s|^2, so every path metric is the ML
#               metric up to a constant and the soft output takes it without the sigma^2 ||s||^2 correction
#   centre_unbiased  the clusters are chosen around e r_ii^2 / (r_ii^2 - sigma^2), the estimate without
#               the MMSE shrinkage, while the PED still uses e
SIZING_ABLATIONS = ("no_sizing", "grow_all", "no_shrink", "shrink_levels", "shrink_one_axis", "shrink_one_point")
ABLATIONS = (("keep_edges", "unbiased", "centre_unbiased") + SIZING_ABLATIONS
             + tuple("root_" + name for name in SIZING_ABLATIONS))


def bit_length(x):
    """Bits of the integer part of x, 0 for x below 1."""
    _, exponent = np.frexp(np.floor(x))
    return np.where(x >= 1, exponent, 0)


def block_exponent(h, nvar):
    """Per-vector block exponent of the input's integer codes. h [vector, row, column], nvar [vector]."""
    amax = np.max(np.maximum(np.abs(h.real), np.abs(h.imag)), axis=(1, 2)) * 2.0**IQ_FRAC
    noise = nvar * 2.0**NVAR_FRAC
    amax_bits = bit_length(amax)
    noise_bits = bit_length(noise)
    shift_h = np.where(amax_bits > 0, np.maximum(15 - amax_bits, 0), EXP_MAX)
    shift_n = np.where(noise_bits > 0, (16 - noise_bits) // 2, EXP_MAX)
    return np.minimum(shift_h, shift_n)


def preprocess(h, nvar):
    """Sorted MMSE QR by Cholesky of H^H H + nvar I. h [vector, row, column], nvar [vector].

    Returns perm [vector, layer], gain [vector, layer], r [vector, layer, layer] upper triangular with a
    real diagonal, q [vector, row, layer].
    """
    vectors, n_ant, _ = h.shape
    # The block exponent cancels everywhere except at the diagonal floor and the load of the noise term,
    # which the hardware applies to the channel scaled by 2^bexp, so for the unscaled channel the floor
    # is 2^-10 4^-bexp and the noise term at least 2^-8 4^-bexp.
    scale = 4.0 ** -block_exponent(h, nvar)
    floor2 = FLOOR2 * scale
    noise = np.maximum(nvar, DIAG_LOAD * scale)
    element = np.abs(h) ** 2
    energy = element.sum(axis=1)
    largest = element.max(axis=(1, 2))
    perm = np.argsort(energy, axis=1, kind="stable")
    sorted_energy = np.take_along_axis(energy, perm, axis=1)
    gain = np.where(largest[:, None] > 0, sorted_energy / np.where(largest > 0, largest, 1.0)[:, None], 0.0)

    hp = np.take_along_axis(h, perm[:, None, :], axis=2)
    gram = np.einsum("vri,vrj->vij", hp.conj(), hp) + noise[:, None, None] * np.eye(n_ant)
    r = np.zeros((vectors, n_ant, n_ant), dtype=complex)
    q = np.zeros((vectors, n_ant, n_ant), dtype=complex)
    for i in range(n_ant):
        d = gram[:, i, i].real - np.sum(np.abs(r[:, :i, i]) ** 2, axis=1)
        floored = d < floor2
        diagonal = np.sqrt(np.where(floored, floor2, d))
        r[:, i, i] = diagonal
        if i + 1 < n_ant:
            numerator = gram[:, i, i + 1:] - np.einsum("vk,vkj->vj", r[:, :i, i].conj(), r[:, :i, i + 1:])
            r[:, i, i + 1:] = np.where(floored[:, None], 0.0, numerator / diagonal[:, None])
        column = hp[:, :, i] - np.einsum("vk,vrk->vr", r[:, :i, i], q[:, :, :i])
        q[:, :, i] = np.where(floored[:, None], 0.0, column / diagonal[:, None])
    return perm, gain, r, q


def axis_box(es, m):
    """Windows, ratios and slicer output of one axis; es is the clamped estimate in grid units."""
    k0 = np.clip(np.floor((es + m) / 2.0), 0, m - 1)
    starts = [np.minimum(np.maximum(k0 - 1, 0), m - 2), np.minimum(k0, m - 2)]
    mins = []
    maxs = []
    for start in starts:
        lo = 2 * start - m
        hi = 2 * start + 4 - m
        d1 = es - lo
        d2 = hi - es
        mins.append(np.maximum(np.minimum(d1, d2), 0.0))
        maxs.append(np.maximum(d1, d2))
    return starts, mins, maxs


def survivor_boxes(e, m, gain, config, n_cand, ablation=()):
    """Box of every survivor after edge-ratio removal and dynamic sizing: (lo, hi) per axis, then whether a
    strong layer drops a corner and its offsets from lo on each axis."""
    tb = config["tb"] / 65536.0
    t1 = config["t1"] / 4096.0
    t2 = config["t2"] / 4096.0
    es_i = np.clip(e.real, -(m + 1), m + 1)
    es_q = np.clip(e.imag, -(m + 1), m + 1)
    start_i, min_i, max_i = axis_box(es_i, m)
    start_q, min_q, max_q = axis_box(es_q, m)

    # Edge-ratio removal
    keep = [[min_i[wi] * min_q[wq] >= tb * max_i[wi] * max_q[wq] for wq in range(2)] for wi in range(2)]
    if "keep_edges" in ablation:
        keep = [[np.ones(e.shape, dtype=bool)] * 2] * 2
    none_kept = ~(keep[0][0] | keep[0][1] | keep[1][0] | keep[1][1])
    upper_i = min_i[1] * max_i[0] > min_i[0] * max_i[1]
    upper_q = min_q[1] * max_q[0] > min_q[0] * max_q[1]
    fallback_i = np.where(upper_i, start_i[1], start_i[0])
    fallback_q = np.where(upper_q, start_q[1], start_q[0])

    # Box of the kept clusters
    big = np.full(e.shape, 1e9)
    lo_i, hi_i, lo_q, hi_q = big.copy(), -big, big.copy(), -big
    for wi in range(2):
        for wq in range(2):
            kept = keep[wi][wq]
            lo_i = np.where(kept, np.minimum(lo_i, start_i[wi]), lo_i)
            hi_i = np.where(kept, np.maximum(hi_i, start_i[wi] + 1), hi_i)
            lo_q = np.where(kept, np.minimum(lo_q, start_q[wq]), lo_q)
            hi_q = np.where(kept, np.maximum(hi_q, start_q[wq] + 1), hi_q)
    lo_i = np.where(none_kept, fallback_i, lo_i)
    hi_i = np.where(none_kept, fallback_i + 1, hi_i)
    lo_q = np.where(none_kept, fallback_q, lo_q)
    hi_q = np.where(none_kept, fallback_q + 1, hi_q)

    # Dynamic sizing
    near_i = es_i >= lo_i + hi_i - (m - 1)
    near_q = es_q >= lo_q + hi_q - (m - 1)
    grow = gain < t1
    shrink = (~grow) & (gain > t2)
    if "no_sizing" in ablation or "grow_all" in ablation:
        grow = np.full(np.broadcast(gain, e).shape, "grow_all" in ablation)
    if "no_sizing" in ablation or "grow_all" in ablation or "no_shrink" in ablation:
        shrink = np.zeros(np.broadcast(gain, e).shape, dtype=bool)
    by_levels = ("shrink_levels" in ablation or "shrink_one_axis" in ablation) and "shrink_one_point" not in ablation

    width_i = hi_i - lo_i + 1
    width_q = hi_q - lo_q + 1
    grow_i = grow & (width_i < m) & ((width_i + 1) * width_q <= n_cand)
    high_i = (near_i & (hi_i < m - 1)) | (lo_i == 0)
    hi_i = np.where(grow_i & high_i, hi_i + 1, hi_i)
    lo_i = np.where(grow_i & ~high_i, lo_i - 1, lo_i)
    width_i = hi_i - lo_i + 1
    grow_q = grow & (width_q < m) & (width_i * (width_q + 1) <= n_cand)
    high_q = (near_q & (hi_q < m - 1)) | (lo_q == 0)
    hi_q = np.where(grow_q & high_q, hi_q + 1, hi_q)
    lo_q = np.where(grow_q & ~high_q, lo_q - 1, lo_q)

    # Strong layer: drop the corner farthest from the estimate, near high dropping the low side
    width_i = hi_i - lo_i + 1
    width_q = hi_q - lo_q + 1
    drop = shrink & ~by_levels & (width_i * width_q > 4)
    drop_i = np.where(near_i, 0, width_i - 1)
    drop_q = np.where(near_q, 0, width_q - 1)
    shrink = shrink & by_levels

    shrink_i = shrink & (width_i > 2)
    if "shrink_one_axis" in ablation:
        centre_i = (lo_i + hi_i - (m - 1)).astype(float)
        centre_q = (lo_q + hi_q - (m - 1)).astype(float)
        width_q = hi_q - lo_q + 1
        i_first = np.abs(es_i - centre_i) >= np.abs(es_q - centre_q)
        shrink_i = shrink_i & (i_first | (width_q <= 2))
        shrink = shrink & ~shrink_i
    lo_i = np.where(shrink_i & near_i, lo_i + 1, lo_i)
    hi_i = np.where(shrink_i & ~near_i, hi_i - 1, hi_i)
    width_q = hi_q - lo_q + 1
    shrink_q = shrink & (width_q > 2)
    lo_q = np.where(shrink_q & near_q, lo_q + 1, lo_q)
    hi_q = np.where(shrink_q & ~near_q, hi_q - 1, hi_q)
    return lo_i, hi_i, lo_q, hi_q, drop, drop_i, drop_q


def detect(h, y, nvar, modulation, config=None, k_max=12, n_cand=16, ablation=()):
    """Detect a batch. h [vector, row, column], y [vector, row], nvar [vector], modulation [stream].

    ablation names search changes of ABLATIONS. Returns a dict with the hard decision levels (level_i,
    level_q [vector, stream]), the LLRs in natural units by lane (llr [vector, stream, 8], NaN on unused
    lanes, +inf/-inf where no counter-hypothesis survives) and the port LLRs (llr_port, 6-bit magnitude in
    units of 0.5 with the clip value).
    """
    config = dict(DEFAULT_CONFIG, **(config or {}))
    h = np.asarray(h, dtype=complex)
    y = np.asarray(y, dtype=complex)
    vectors, n_ant, _ = h.shape
    nvar = np.broadcast_to(np.asarray(nvar, dtype=float), (vectors,))
    modulation = np.asarray(modulation, dtype=np.int64)
    k = min(config["k"], k_max)

    perm, gain, r, q = preprocess(h, nvar)
    z = np.einsum("vri,vr->vi", q.conj(), y)
    layer_mod = modulation[perm]
    layer_m = levels(layer_mod).astype(float)
    layer_a = grid_factor(layer_mod)
    diagonal = r[:, np.arange(n_ant), np.arange(n_ant)].real

    # Root list: one path of metric 0
    metric = np.full((vectors, k), np.inf)
    metric[:, 0] = 0.0
    symbols = np.zeros((vectors, k, n_ant), dtype=complex)
    slot = np.arange(16)
    slot_i = slot % 4
    slot_q = slot // 4
    for layer in range(n_ant - 1, -1, -1):
        m = layer_m[:, layer][:, None]
        a = layer_a[:, layer][:, None]
        cancel = np.einsum("vj,vkj->vk", r[:, layer, layer + 1:], symbols[:, :, layer + 1:] / layer_a[:, None, layer + 1:])
        e = a * (z[:, layer][:, None] - cancel) / diagonal[:, layer][:, None]
        sizing = ablation
        if layer == n_ant - 1:
            sizing = tuple(ablation) + tuple(name[5:] for name in ablation if name.startswith("root_"))
        e_box = e
        if "centre_unbiased" in ablation:
            d2 = (diagonal[:, layer] ** 2)[:, None]
            above = d2 > nvar[:, None]
            e_box = e * np.where(above, d2 / np.where(above, d2 - nvar[:, None], 1.0), 1.0)
        lo_i, hi_i, lo_q, hi_q, drop, drop_i, drop_q = survivor_boxes(e_box, m, gain[:, layer][:, None], config,
                                                                      n_cand, sizing)
        es = np.clip(e.real, -(m + 1), m + 1) + 1j * np.clip(e.imag, -(m + 1), m + 1)
        if "centre_unbiased" in ablation:
            # The clusters move with e_box, but the dropped corner stays the one farthest from e
            drop_i = np.where(es.real >= lo_i + hi_i - (m - 1), 0, hi_i - lo_i)
            drop_q = np.where(es.imag >= lo_q + hi_q - (m - 1), 0, hi_q - lo_q)

        # Children in slot order
        corner = drop[..., None] & (slot_i == drop_i[..., None]) & (slot_q == drop_q[..., None])
        valid = ((slot_i < (hi_i - lo_i + 1)[..., None]) & (slot_q < (hi_q - lo_q + 1)[..., None]) & ~corner
                 & np.isfinite(metric)[..., None])
        child = ((2 * (lo_i[..., None] + slot_i) - (m[..., None] - 1))
                 + 1j * (2 * (lo_q[..., None] + slot_q) - (m[..., None] - 1)))
        weight = (diagonal[:, layer] ** 2)[:, None, None] / (a[..., None] ** 2)
        ped = weight * np.abs(es[..., None] - child) ** 2
        if "unbiased" in ablation:
            ped = ped - (nvar[:, None, None] / a[..., None] ** 2) * np.abs(child) ** 2
        child_metric = np.where(valid, metric[..., None] + ped, np.inf).reshape(vectors, -1)

        # K smallest (metric, index); a stable sort keeps the lower index first on equal metrics
        order = np.argsort(child_metric, axis=1, kind="stable")[:, :k]
        metric = np.take_along_axis(child_metric, order, axis=1)
        parent = order // 16
        symbols = np.take_along_axis(symbols, parent[..., None], axis=1)
        symbols[:, :, layer] = np.take_along_axis(child.reshape(vectors, -1), order, axis=1)

    return soft_output(metric, symbols, nvar, perm, modulation, layer_a, config["clip"], "unbiased" in ablation)


def soft_output(metric, symbols, nvar, perm, modulation, layer_a, clip, bias_removed=False):
    vectors, k, n_ant = symbols.shape
    natural = symbols / layer_a[:, None, :]
    corrected = metric - nvar[:, None] * np.sum(np.abs(natural) ** 2, axis=2)
    if bias_removed:
        corrected = metric
    corrected = np.where(np.isfinite(metric), corrected, np.inf)
    best = np.argmin(corrected, axis=1)
    best_cm = corrected[np.arange(vectors), best]

    level_i = np.zeros((vectors, n_ant), dtype=np.int64)
    level_q = np.zeros((vectors, n_ant), dtype=np.int64)
    llr = np.full((vectors, n_ant, 8), np.nan)
    llr_port = np.zeros((vectors, n_ant, 8), dtype=np.int64)
    rows = np.arange(vectors)
    for layer in range(n_ant):
        stream = perm[:, layer]
        m = levels(modulation[stream])
        bits = np.log2(m).astype(np.int64)
        path_i = np.rint((symbols[:, :, layer].real + (m[:, None] - 1)) / 2).astype(np.int64)
        path_q = np.rint((symbols[:, :, layer].imag + (m[:, None] - 1)) / 2).astype(np.int64)
        level_i[rows, stream] = path_i[rows, best]
        level_q[rows, stream] = path_q[rows, best]
        gray_i = path_i ^ (path_i >> 1)
        gray_q = path_q ^ (path_q >> 1)
        for lane in range(8):
            used = lane < 2 * bits
            axis_lane = np.where(lane < bits, lane, lane - bits)
            shift = np.maximum(bits - 1 - axis_lane, 0)
            gray = np.where((lane < bits)[:, None], gray_i, gray_q)
            path_bit = (gray >> shift[:, None]) & 1
            best_bit = path_bit[rows, best]
            other = np.where(path_bit != best_bit[:, None], corrected, np.inf).min(axis=1)
            distance = (other - best_cm) / nvar
            sign = np.where(best_bit == 0, 1.0, -1.0)
            value = np.where(np.isfinite(other), sign * distance, sign * np.inf)
            magnitude = np.where(np.isfinite(other), np.clip(np.floor(2 * distance + 0.5), 1, 31), clip)
            llr[rows, stream, lane] = np.where(used, value, np.nan)
            llr_port[rows, stream, lane] = np.where(used, sign.astype(np.int64) * magnitude.astype(np.int64), 0)
    return {"level_i": level_i, "level_q": level_q, "llr": llr, "llr_port": llr_port}


def detect_set(channel_set, config=None, k_max=12, n_cand=16, chunk=4096, ablation=()):
    """Run a ChannelSet through the model in chunks."""
    results = []
    h = channel_set.h_float()
    y = channel_set.y_float()
    nvar = np.full(channel_set.vectors, channel_set.nvar_float())
    for start in range(0, channel_set.vectors, chunk):
        part = slice(start, start + chunk)
        results.append(detect(h[part], y[part], nvar[part], channel_set.modulation, config, k_max, n_cand,
                              ablation))
    return {key: np.concatenate([result[key] for result in results]) for key in results[0]}
