"""802.11ax 80 MHz style packets for the channel estimator, with phase impairments, in its port format.

Tone map: 1,024 tones, subcarrier f = k - 512 at tone k. The 996 used tones are 3 <= |f| <= 500, with
16 pilots at |f| in (24, 92, 158, 226, 298, 366, 432, 500), the positions of the 996-tone RU. The 23 guard
tones and the 5 DC tones are null and are marked as noise tones. Every used tone is trained.

The training values L_k are +-1 from the fixed seed SEED_TRAINING. They stand in for the HE-LTF sequence,
which is not reproduced here; the estimator only needs L_k in {+1, -1} on the trained tones. Training
symbol n sends L_k P[s][n] on stream s. Data symbols carry QAM on the data tones and, on the pilot tones,
p_m w_s on stream s, with p_m the pilot value of the estimator's algorithm specification (polarity,
pattern PILOT_SIGNS and rotation) and w the first column of P.

The channel of packet i is channel set i of a dh_channel seed (SEED_ACCURACY by default), the detector's
15-tap Rayleigh realization. The SNR and the noise follow dh_channel: unit-power channel entries, Es = 1
per stream, noise CN(0, N_ANT / SNR) on every tone of every antenna. Symbols, unit noise and the phase
noise walk come from SEED_EST_PACKETS and the packet index only, so one packet at another SNR differs only
in the noise scale.

Impairments act per tone in the frequency domain on packet symbol t (t = 0 at the first training symbol,
or at the first data symbol with the training left clean):

    phase(t, f) = CFO_STEP t + walk(t) + 2 pi f t SFO_PPM 1e-6 (N_TONES + GUARD) / N_TONES

with CFO_STEP = 10 degrees, walk a random walk with 1-degree rms steps (walk(0) = 0), SFO_PPM = 40 and
GUARD = 256 (the 3.2 us guard interval of a 12.8 us symbol). The input level is that of the detector's
accuracy runs: the received power per antenna is N_ANT (rms 2.0, 12 dB below the full scale of 8.0).
"""
import numpy as np

import dh_channel
from dh_channel import N_ANT, QAM16, grid_factor, levels, quantize_iq, quantize_nvar, snr_to_sigma2

# Seeds
SEED_TRAINING = 20261230
SEED_EST_PACKETS = 20261231

# Numerology
N_TONES = 1024
N_LTF = N_ANT
HALF = N_TONES // 2
USED_EDGE = 500
DC_HALF = 2
PILOT_OFFSETS = (24, 92, 158, 226, 298, 366, 432, 500)

# Impairments
CFO_STEP_DEG = 10.0
SFO_PPM = 40.0
GUARD = 256
WALK_RMS_DEG = 1.0

# Tone map entry fields and CTRL bits (interface specification, registers)
KIND_NULL, KIND_DATA, KIND_PILOT = 0, 1, 2
TRAIN_CODE = {0: 0, 1: 1, -1: 2}
CTRL_SMOOTH = 1 << 0
CTRL_NOISE_REG = 1 << 1
CTRL_SLOPE = 1 << 2
CTRL_PILOT_ROTATE = 1 << 3
CTRL_POLARITY = 1 << 4

# Register values of the runs: the reset values, and a fixed pilot pattern
PILOT_SIGNS = 0x1818
REGISTERS = {
    "ctrl": 0x1D,
    "taps": 0x01020304,
    "noise_var": 0x0100,
    "pilot_signs": PILOT_SIGNS,
    "pilot_cfg": 0x00080004,
    "loop_gain": 0x0202,
}

# 802.11 P matrix for 4 streams, P4[s][n]
P4 = np.array([[1, -1, 1, 1], [1, 1, -1, 1], [1, 1, 1, -1], [-1, 1, 1, 1]])


def p_matrix(n_ant=N_ANT):
    if n_ant == 2:
        return P4[:2, :2].copy()
    if n_ant == 4:
        return P4.copy()
    if n_ant == 8:
        return np.block([[P4, P4], [P4, -P4]])
    raise ValueError(f"no P matrix for {n_ant} streams")


def polarity_sequence():
    """The 127 pilot polarity signs: x^7 + x^4 + 1 scrambler from all ones, output 1 read as -1."""
    state = [1] * 7
    signs = []
    for _ in range(127):
        bit = state[6] ^ state[3]
        signs.append(-1 if bit else 1)
        state = [bit] + state[:6]
    return np.array(signs)


POLARITY = polarity_sequence()


class ToneMap:
    """Kind, training value and noise flag of every tone, and the TMAP_DATA word of each."""

    def __init__(self, n_tones=N_TONES):
        subcarrier = np.arange(n_tones) - n_tones // 2
        magnitude = np.abs(subcarrier)
        used = (magnitude >= DC_HALF + 1) & (magnitude <= USED_EDGE)
        pilot = used & np.isin(magnitude, PILOT_OFFSETS)
        self.kind = np.where(pilot, KIND_PILOT, np.where(used, KIND_DATA, KIND_NULL))
        rng = np.random.default_rng(SEED_TRAINING)
        self.train = np.where(used, 2 * rng.integers(0, 2, n_tones) - 1, 0)
        self.noise = (~used).astype(np.int64)
        self.entry = (self.kind | np.array([TRAIN_CODE[int(value)] for value in self.train]) << 2
                      | self.noise << 4).astype(np.uint8)
        self.subcarrier = subcarrier
        self.data_tones = np.nonzero(self.kind == KIND_DATA)[0]
        self.pilot_tones = np.nonzero(self.kind == KIND_PILOT)[0]


def pilot_values(n_symbols, n_pilots, registers):
    """p[n, m] of data symbols 0 .. n_symbols-1 (algorithm specification, pilot values)."""
    ctrl = registers["ctrl"]
    offset = registers["pilot_cfg"] & 0x7F
    n = np.arange(n_symbols)[:, None]
    m = np.arange(n_pilots)[None, :]
    polarity = POLARITY[(n + offset) % 127] if ctrl & CTRL_POLARITY else np.ones((n_symbols, 1), dtype=np.int64)
    index = (m + n) % n_pilots if ctrl & CTRL_PILOT_ROTATE else np.broadcast_to(m, (n_symbols, n_pilots))
    pattern = np.where((registers["pilot_signs"] >> index) & 1, -1, 1)
    return polarity * pattern


def stream_signs(registers, n_ant=N_ANT):
    bits = (registers["pilot_cfg"] >> 16) & 0xFF
    return np.where((bits >> np.arange(n_ant)) & 1, -1, 1)


class Packet:
    """One packet in port integers, with what the references need."""

    def __init__(self, **fields):
        self.__dict__.update(fields)

    @property
    def n_data(self):
        return self.level_i.shape[0]


def impairment_phase(n_symbols, subcarrier, walk_steps, cfo_deg=CFO_STEP_DEG, sfo_ppm=SFO_PPM,
                     walk_deg=WALK_RMS_DEG):
    """phase[t, tone] in radians, and its common and slope parts per symbol."""
    t = np.arange(n_symbols)
    walk = np.concatenate([[0.0], np.cumsum(np.radians(walk_deg) * walk_steps[1:n_symbols])])
    common = np.radians(cfo_deg) * t + walk
    slope = 2 * np.pi * t * sfo_ppm * 1e-6 * (N_TONES + GUARD) / N_TONES
    return common[:, None] + slope[:, None] * subcarrier[None, :], common, slope


def make_packet(index, snr_db, n_data, tone_map=None, registers=None, modulation=QAM16,
                channel_seed=dh_channel.SEED_ACCURACY, impair_training=True, impaired=True, cfo_deg=CFO_STEP_DEG,
                sfo_ppm=SFO_PPM, walk_deg=WALK_RMS_DEG):
    """Packet number index at snr_db: N_LTF training symbols and n_data data symbols.

    samples [symbol, tone, antenna, 2] are the s_fft beats; y_ref [data symbol, data tone, antenna, 2] the
    same data tones with no impairment; h_port [data tone, row, column, 2] the quantized true channel.
    """
    tone_map = tone_map or ToneMap()
    registers = registers or REGISTERS
    channel_rng = np.random.default_rng(np.random.SeedSequence(channel_seed, spawn_key=(index,)).spawn(3)[0])
    h = dh_channel.channel_tones(channel_rng, N_ANT, N_TONES)
    symbol_rng, noise_rng, walk_rng = [np.random.default_rng(child) for child in
                                       np.random.SeedSequence(SEED_EST_PACKETS, spawn_key=(index,)).spawn(3)]
    n_symbols = N_LTF + n_data
    data = tone_map.data_tones
    pilots = tone_map.pilot_tones

    # Transmitted tones x[t, tone, stream]
    x = np.zeros((n_symbols, N_TONES, N_ANT), dtype=complex)
    p = p_matrix()
    x[:N_LTF] = (tone_map.train[None, :, None] * p.T[:, None, :]).astype(complex)
    m = levels(modulation)
    level_i = np.floor(symbol_rng.random((n_data, len(data), N_ANT)) * m).astype(np.int64)
    level_q = np.floor(symbol_rng.random((n_data, len(data), N_ANT)) * m).astype(np.int64)
    x[N_LTF:, data, :] = ((2 * level_i - (m - 1)) + 1j * (2 * level_q - (m - 1))) / grid_factor(modulation)
    pilot_value = pilot_values(n_data, len(pilots), registers)
    x[N_LTF:, pilots, :] = pilot_value[:, :, None] * stream_signs(registers)[None, None, :]

    # Channel, impairments and noise
    sigma2 = snr_to_sigma2(snr_db, N_ANT)
    unit_noise = (noise_rng.standard_normal((n_symbols, N_TONES, N_ANT))
                  + 1j * noise_rng.standard_normal((n_symbols, N_TONES, N_ANT))) / np.sqrt(2.0)
    walk_steps = walk_rng.standard_normal(n_symbols)
    clean = np.einsum("krs,tks->tkr", h, x)
    noise = unit_noise * np.sqrt(sigma2)
    origin = 0 if impair_training else N_LTF
    phase = np.zeros((n_symbols, N_TONES))
    common = np.zeros(n_symbols)
    slope = np.zeros(n_symbols)
    if impaired:
        phase[origin:], common[origin:], slope[origin:] = impairment_phase(
            n_symbols - origin, tone_map.subcarrier, walk_steps, cfo_deg, sfo_ppm, walk_deg)
    received = np.exp(1j * phase)[:, :, None] * clean + noise

    samples = np.zeros((n_symbols, N_TONES, N_ANT, 2), dtype=np.int16)
    samples[..., 0], samples[..., 1] = quantize_iq(received)
    reference = clean[N_LTF:, data, :] + noise[N_LTF:, data, :]
    y_ref = np.zeros((n_data, len(data), N_ANT, 2), dtype=np.int16)
    y_ref[..., 0], y_ref[..., 1] = quantize_iq(reference)
    h_port = np.zeros((len(data), N_ANT, N_ANT, 2), dtype=np.int16)
    h_port[..., 0], h_port[..., 1] = quantize_iq(h[data])
    full_scale = 2.0 ** (dh_channel.IQ_BITS - 1 - dh_channel.IQ_FRAC)
    clipped = int(np.sum(np.abs(received.real) >= full_scale) + np.sum(np.abs(received.imag) >= full_scale))

    # The channel that the training symbols saw: each tone's impairment phasor averaged over them
    training_phasor = np.mean(np.exp(1j * phase[:N_LTF]), axis=0)
    return Packet(index=index, snr_db=snr_db, sigma2=sigma2, nvar_port=quantize_nvar(sigma2), h=h,
                  h_training=h * training_phasor[:, None, None], samples=samples, y_ref=y_ref, h_port=h_port,
                  level_i=level_i, level_q=level_q, modulation=modulation, phase=phase, common=common, slope=slope,
                  clipped=clipped, tone_map=tone_map, registers=dict(registers))
