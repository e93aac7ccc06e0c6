"""Fixed-seed frequency-selective Rayleigh channels and received vectors in the detector's port formats.

Channel model (after the simulation setup of "A Cost-Effective Adaptive Overlapped Cluster-Based MIMO
Detector in a Frequency Domain Reconfigurable Modem", IEEE Access 2019, Section V): every transmit and
receive antenna pair has its own 15-tap impulse response sampled at SAMPLE_RATE = 40 MHz (the 40 MHz signal
bandwidth of that setup, so taps are 25 ns apart). Tap n is complex Gaussian with power proportional to
exp(-n Ts / tau), and tau is chosen so that this truncated discrete profile has an RMS delay spread of
exactly 100 ns. The tap powers sum to one, so every entry of H is CN(0, 1) on every tone. The impulse
response is transformed to N_TONES tones with an N_TONES-point FFT, and every tone of one channel set
comes from the same realization.

SNR definition: every stream carries unit average symbol energy (Es = 1) and the noise is CN(0, sigma^2)
on every receive antenna, so with unit-power channel entries the received signal power per antenna is
N_ANT and

    SNR = Es/N0 per receive antenna = N_ANT / sigma^2,   SNR_dB = 10 log10(SNR).

Port formats (interface specification, number formats): H and y are signed 16-bit integers with LSB
2^-12, saturated; the noise variance sigma^2 is unsigned 16-bit with LSB 2^-14. The detector is given the
true sigma^2 (quantized) and the quantized H, which it treats as a perfect channel estimate.
"""
import numpy as np

# Seeds, one per purpose
SEED_ACCURACY = 20261220
SEED_SEARCH = 20261221
SEED_ML = 20261222
SEED_SMOKE = 20261223

# Channel model
N_ANT = 4
N_TONES = 1024
N_TAPS = 15
SAMPLE_RATE = 40e6
RMS_DELAY = 100e-9

# Port formats
IQ_BITS = 16
IQ_FRAC = 12
NVAR_BITS = 16
NVAR_FRAC = 14

# Modulation codes of the MODULATION register
QPSK, QAM16, QAM64, QAM256 = 0, 1, 2, 3
MOD_NAMES = {QPSK: "qpsk", QAM16: "16qam", QAM64: "64qam", QAM256: "256qam"}


def levels(modulation):
    """Levels per axis M."""
    return 2 << (np.asarray(modulation) & 3)


def grid_factor(modulation):
    """a = sqrt(2 (M^2 - 1) / 3), so a grid value v is the natural value v / a."""
    m = levels(modulation).astype(float)
    return np.sqrt(2.0 * (m * m - 1.0) / 3.0)


def rms_delay(tau, taps=N_TAPS, rate=SAMPLE_RATE):
    delays = np.arange(taps) / rate
    power = np.exp(-delays / tau)
    power /= power.sum()
    mean = np.sum(power * delays)
    return np.sqrt(np.sum(power * delays**2) - mean**2)


def power_delay_profile(taps=N_TAPS, rate=SAMPLE_RATE, target=RMS_DELAY):
    """Tap powers of the truncated exponential profile with the target RMS delay, summing to one."""
    low, high = 1e-12, 1e-5
    for _ in range(200):
        middle = 0.5 * (low + high)
        if rms_delay(middle, taps, rate) < target:
            low = middle
        else:
            high = middle
    tau = 0.5 * (low + high)
    power = np.exp(-np.arange(taps) / rate / tau)
    return power / power.sum(), tau


PDP, PDP_TAU = power_delay_profile()


def channel_tones(rng, n_ant=N_ANT, n_tones=N_TONES):
    """One realization: H[tone, row, column], complex, unit average power per entry."""
    gains = np.sqrt(PDP / 2.0)[:, None, None]
    taps = gains * (rng.standard_normal((N_TAPS, n_ant, n_ant)) + 1j * rng.standard_normal((N_TAPS, n_ant, n_ant)))
    return np.fft.fft(taps, n=n_tones, axis=0)


def quantize_iq(x):
    """Complex values to signed 16-bit I and Q integers, LSB 2^-12, saturated."""
    scale = float(1 << IQ_FRAC)
    top = (1 << (IQ_BITS - 1)) - 1
    bottom = -(1 << (IQ_BITS - 1))
    re = np.clip(np.round(x.real * scale), bottom, top).astype(np.int64)
    im = np.clip(np.round(x.imag * scale), bottom, top).astype(np.int64)
    return re, im


def quantize_nvar(sigma2):
    return int(np.clip(np.round(sigma2 * (1 << NVAR_FRAC)), 0, (1 << NVAR_BITS) - 1))


def snr_to_sigma2(snr_db, n_ant=N_ANT):
    return n_ant / 10.0 ** (snr_db / 10.0)


class ChannelSet:
    """One channel set and the vectors sent on it, in port integers, plus the transmitted levels."""

    def __init__(self, h_re, h_im, nvar, y_re, y_im, tone, level_i, level_q, modulation):
        self.h_re = h_re  # [tone, row, column]
        self.h_im = h_im
        self.nvar = nvar  # port integer, same on every tone
        self.y_re = y_re  # [vector, row]
        self.y_im = y_im
        self.tone = tone  # [vector]
        self.level_i = level_i  # [vector, stream], level index k
        self.level_q = level_q
        self.modulation = modulation  # [stream]

    @property
    def vectors(self):
        return len(self.tone)

    def h_float(self):
        """Dequantized H of every vector, [vector, row, column]."""
        scale = 2.0**-IQ_FRAC
        return (self.h_re[self.tone] + 1j * self.h_im[self.tone]) * scale

    def y_float(self):
        return (self.y_re + 1j * self.y_im) * 2.0**-IQ_FRAC

    def nvar_float(self):
        return self.nvar * 2.0**-NVAR_FRAC


def make_set(seed, set_index, snr_db, modulation, vectors_per_set, n_ant=N_ANT, n_tones=N_TONES):
    """Channel set number set_index of a seed at one SNR.

    The channel, the symbols and the unit noise come from streams derived from (seed, set_index) only,
    so the same set at another SNR differs only in the noise scale.
    """
    modulation = np.broadcast_to(np.asarray(modulation, dtype=np.int64), (n_ant,)).copy()
    channel_rng, symbol_rng, noise_rng = [
        np.random.default_rng(child) for child in np.random.SeedSequence(seed, spawn_key=(set_index,)).spawn(3)
    ]
    h = channel_tones(channel_rng, n_ant, n_tones)
    h_re, h_im = quantize_iq(h)

    tone = np.arange(vectors_per_set, dtype=np.int64) % n_tones
    m = levels(modulation)
    level_i = np.floor(symbol_rng.random((vectors_per_set, n_ant)) * m).astype(np.int64)
    level_q = np.floor(symbol_rng.random((vectors_per_set, n_ant)) * m).astype(np.int64)
    symbols = ((2 * level_i - (m - 1)) + 1j * (2 * level_q - (m - 1))) / grid_factor(modulation)

    sigma2 = snr_to_sigma2(snr_db, n_ant)
    noise = (noise_rng.standard_normal((vectors_per_set, n_ant)) + 1j * noise_rng.standard_normal(
        (vectors_per_set, n_ant))) * np.sqrt(sigma2 / 2.0)
    y = np.einsum("vrc,vc->vr", h[tone], symbols) + noise
    y_re, y_im = quantize_iq(y)
    return ChannelSet(h_re, h_im, quantize_nvar(sigma2), y_re, y_im, tone, level_i, level_q, modulation)
