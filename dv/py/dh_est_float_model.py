"""Double-precision model of the channel estimator's algorithm, on the same inputs as the bit-exact model.

Every step of the estimator's algorithm specification is kept (LS over P, smoothing normalized over the
trained tones of the window, noise variance from the noise tones, pilot references with the stream signs,
pilot values, the second-order phase and slope loop with its power-of-two rate gains, the rotation of the
data tones), but values are doubles, angles come from atan2 in radians, and nothing is rounded or
saturated. Inputs are the port integers and register values; outputs are in natural units (port value
times 2^-12, noise variance times 2^-14).
"""
import numpy as np

from dh_est_packets import (CTRL_NOISE_REG, CTRL_POLARITY, CTRL_PILOT_ROTATE, CTRL_SLOPE, CTRL_SMOOTH, KIND_DATA,
                            KIND_PILOT, POLARITY, p_matrix)

IQ_SCALE = 2.0**-12
NVAR_SCALE = 2.0**-14


def decode_tone_map(entry):
    entry = np.asarray(entry, dtype=np.int64)
    kind = entry & 3
    code = (entry >> 2) & 3
    train = np.where(code == 1, 1, np.where(code == 2, -1, 0))
    noise = (entry >> 4) & 1
    return kind, train, noise


def smoothing_taps(registers):
    if not registers["ctrl"] & CTRL_SMOOTH:
        return np.array([1.0, 0.0, 0.0, 0.0])
    return np.array([(registers["taps"] >> (8 * index)) & 0xFF for index in range(4)], dtype=float)


def channel_pass(samples, entry, registers):
    """Smoothed channel [tone, row, stream] of every tone (zero off data and pilot tones), the noise
    variance, and the count of data tones without a trained tone in their window."""
    kind, train, noise = decode_tone_map(entry)
    n_tones = len(entry)
    n_ant = samples.shape[2]
    n_ltf = n_ant
    training = samples[:n_ltf].astype(float)
    y = (training[..., 0] + 1j * training[..., 1]) * IQ_SCALE
    p = p_matrix(n_ant)

    # LS estimate
    h_ls = train[:, None, None] * np.einsum("sn,nkr->krs", p, y) / n_ltf

    # Normalized smoothing over the trained tones of the window
    taps = smoothing_taps(registers)
    trained = (train != 0).astype(float)
    numerator = np.zeros_like(h_ls)
    weight = np.zeros(n_tones)
    for offset in range(-3, 4):
        tap = taps[abs(offset)]
        if tap == 0:
            continue
        lo, hi = max(0, -offset), min(n_tones, n_tones - offset)
        numerator[lo:hi] += tap * trained[lo + offset:hi + offset, None, None] * h_ls[lo + offset:hi + offset]
        weight[lo:hi] += tap * trained[lo + offset:hi + offset]
    wanted = (kind == KIND_DATA) | (kind == KIND_PILOT)
    h = np.where((wanted & (weight > 0))[:, None, None], numerator / np.where(weight > 0, weight, 1.0)[:, None, None], 0)
    no_trained = int(np.sum((kind == KIND_DATA) & (weight == 0)))

    # Noise variance
    noise_tones = noise != 0
    if registers["ctrl"] & CTRL_NOISE_REG or not np.any(noise_tones):
        sigma2 = (registers["noise_var"] & 0xFFFF) * NVAR_SCALE
    else:
        sigma2 = float(np.mean(np.abs(y[:, noise_tones, :]) ** 2))
    return h, sigma2, no_trained


def estimate(samples, entry, registers):
    """The estimator on one packet: samples [symbol, tone, antenna, 2] port integers (N_ANT training symbols
    first), entry the TMAP_DATA word of every tone, registers as in dh_est_packets.REGISTERS.

    Returns h [data tone, row, stream], sigma2, phase and slope [data symbol] (radians, radians per tone),
    y [data symbol, data tone, antenna] after rotation, and the symbols corrected by prediction alone.
    """
    kind, _, _ = decode_tone_map(entry)
    n_ant = samples.shape[2]
    n_ltf = n_ant
    ctrl = registers["ctrl"]
    slope_on = bool(ctrl & CTRL_SLOPE)
    h, sigma2, no_trained = channel_pass(samples, entry, registers)
    data = np.nonzero(kind == KIND_DATA)[0]
    pilots = np.nonzero(kind == KIND_PILOT)[0]
    n_pilots = len(pilots)

    # Pilot references and centre
    signs = np.where(((registers["pilot_cfg"] >> 16) >> np.arange(n_ant)) & 1, -1.0, 1.0)
    g = np.einsum("mrs,s->mr", h[pilots], signs)
    kbar = float(np.mean(pilots)) if n_pilots else 0.0
    distance = pilots - kbar
    q = float(np.sum(distance**2))

    # Pilot values
    n_data = samples.shape[0] - n_ltf
    offset = registers["pilot_cfg"] & 0x7F
    n = np.arange(n_data)[:, None]
    m = np.arange(n_pilots)[None, :]
    polarity = POLARITY[(n + offset) % 127] if ctrl & CTRL_POLARITY else np.ones((n_data, 1))
    index = (m + n) % max(n_pilots, 1) if ctrl & CTRL_PILOT_ROTATE else np.broadcast_to(m, (n_data, n_pilots))
    pilot_value = polarity * np.where((registers["pilot_signs"] >> index) & 1, -1.0, 1.0)

    # Phase and slope loop
    phase_shift = registers["loop_gain"] & 0x1F
    slope_shift = (registers["loop_gain"] >> 8) & 0x1F
    data_symbols = (samples[n_ltf:, ..., 0] + 1j * samples[n_ltf:, ..., 1]) * IQ_SCALE
    y_pilots = data_symbols[:, pilots, :]
    correlation = np.einsum("mr,nmr->nm", g.conj(), y_pilots) * pilot_value
    phi = delta = phi_rate = delta_rate = 0.0
    phases = np.zeros(n_data)
    slopes = np.zeros(n_data)
    no_pilot = 0
    for symbol in range(n_data):
        phi_p = phi + phi_rate
        delta_p = delta + delta_rate if slope_on else 0.0
        a = correlation[symbol] * np.exp(-1j * (phi_p + delta_p * distance))
        total = np.sum(a)
        e0 = e1 = 0.0
        if n_pilots == 0 or total == 0:
            no_pilot += 1
        else:
            e0 = float(np.angle(total))
            theta = np.where(a != 0, np.angle(a * np.exp(-1j * e0)), 0.0)
            if slope_on and q > 0:
                e1 = float(np.sum(distance * theta) / q)
        phi = phi_p + e0
        delta = delta_p + e1 if slope_on else 0.0
        phi_rate += e0 / 2.0**phase_shift
        delta_rate = delta_rate + e1 / 2.0**slope_shift if slope_on else 0.0
        phases[symbol] = phi
        slopes[symbol] = delta

    # Rotation of the data tones
    y_data = data_symbols[:, data, :]
    turn = np.exp(-1j * (phases[:, None] + slopes[:, None] * (data[None, :] - kbar)))
    return {"h": h[data], "sigma2": sigma2, "phase": phases, "slope": slopes, "y": y_data * turn[:, :, None],
            "kbar": kbar, "no_trained": no_trained, "no_pilot": no_pilot}
