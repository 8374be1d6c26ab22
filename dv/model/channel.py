import math

import numpy as np

ADC_SCALE = 20  # codes for a response of 1.0
ADC_MIN = -32
ADC_MAX = 31
LANES = 8
PREAMBLE_UNIT = (1, 1, 0, 0)  # ++--


def random_bits(rng, count):
    return rng.integers(0, 2, size=count, dtype=np.uint8)


def runlength_bits(rng, count, longest=6):
    """Random bits with every run two to longest symbols long (no +-+ or -+-)."""
    out = []
    while len(out) < count:
        value = 1 - out[-1] if out else int(rng.integers(0, 2))
        out.extend([value] * int(rng.integers(2, longest + 1)))
    return np.array(out[:count], dtype=np.uint8)


def symbols(bits):
    return 2.0 * np.asarray(bits, dtype=float) - 1.0


def pattern_bits(pattern, length):
    """Low length bits of pattern, bit 0 first."""
    return np.array([(pattern >> j) & 1 for j in range(length)], dtype=np.uint8)


def bytes_to_bits(data):
    """NRZ bits of data bytes, bit 0 of each byte first (lane 0)."""
    data = np.asarray(data, dtype=np.uint8)
    return ((data[:, None] >> np.arange(LANES)) & 1).astype(np.uint8).reshape(-1)


def bits_to_bytes(bits):
    bits = np.asarray(bits, dtype=np.uint8).reshape(-1, LANES)
    return (bits.astype(np.int64) << np.arange(LANES)).sum(axis=1).astype(np.uint8)


def sector_layout(data, preamble_symbols, sync_pattern, sync_len, pad_symbols):
    """Written bits of a sector: 2T preamble, sync mark, data bytes, pad.

    Returns (bits, sync_end) where sync_end is the symbol of the last mark bit.
    The pad is the 2T pattern continued.
    """
    unit = np.array(PREAMBLE_UNIT, dtype=np.uint8)
    preamble = np.resize(unit, preamble_symbols)
    mark = pattern_bits(sync_pattern, sync_len)
    pad = np.resize(unit, pad_symbols)
    bits = np.concatenate((preamble, mark, bytes_to_bits(data), pad))
    return bits, preamble_symbols + sync_len - 1


def lorentzian_dibit(pw50, taps, delay, phase=0.0):
    """Sampled dibit of a Lorentzian transition response (PW50 in symbols)."""
    t = np.arange(taps) - delay + phase

    def step(u):
        return 1.0 / (1.0 + (2.0 * u / pw50) ** 2)

    return 0.5 * (step(t) - step(t - 1.0))


def noise_sigma(response, snr_db):
    """Noise deviation for an SNR, in the units of the response.

    The SNR is the energy of the response to one symbol over the noise
    variance at the detector input, 10 log10(sum h_k^2 / sigma^2), with
    symbols of +-1 and white Gaussian noise added to every sample.
    """
    energy = float(np.sum(np.asarray(response, dtype=float) ** 2))
    return math.sqrt(energy / 10.0 ** (snr_db / 10.0))


def response_output(bits, response, history=None):
    """Noiseless samples of +-1 symbols through a response, causal.

    history holds the bits written just before, whose tails reach the first
    samples; without it those symbols are taken as absent (0).
    """
    x = symbols(bits)
    lead = 0 if history is None else len(history)
    if lead:
        x = np.concatenate((symbols(history), x))
    out = np.convolve(x, np.asarray(response, dtype=float))
    return out[lead : lead + len(bits)]


def adc_codes(signal, rng=None, sigma=0.0):
    """6-bit ADC codes of a signal in response units (1.0 = 20 codes).

    The noise deviation sigma is in response units. Codes are rounded half
    up and clipped to -32..31.
    """
    value = np.asarray(signal, dtype=float)
    if sigma:
        value = value + rng.normal(0.0, sigma, size=value.shape)
    codes = np.floor(ADC_SCALE * value + 0.5)
    return np.clip(codes, ADC_MIN, ADC_MAX).astype(np.int64)


def equalized_samples(bits, target, snr_db, rng, history_bits=3):
    """Samples at the Viterbi input for a target in its own units (f0 = 32 scale).

    Returns (real, quantized). real is the target output plus noise at the
    SNR of noise_sigma. quantized is real rounded half up and saturated to
    8 bits, as the equalizer delivers it. history_bits random bits precede
    the sector so the first samples are full ideal samples.
    """
    target = np.asarray(target, dtype=float)
    history = random_bits(rng, history_bits)
    clean = response_output(bits, target, history)
    sigma = noise_sigma(target, snr_db) if snr_db is not None else 0.0
    real = clean + (rng.normal(0.0, sigma, size=clean.shape) if sigma else 0.0)
    quantized = np.clip(np.floor(real + 0.5), -128, 127).astype(np.int64)
    return real, quantized


# LORENTZIAN CHANNEL
# The head model of the top-level testbench uses the same response: the
# transition into symbol k sits at k - 0.5, so an isolated symbol is centred
# on its own sample, and outside the written bits the 2T preamble continues.
REACH = 24  # transitions summed on each side of a sample


def lorentzian(u, pw50):
    return 1.0 / (1.0 + (2.0 * np.asarray(u, dtype=float) / pw50) ** 2)


def written_symbol(bits, k):
    if 0 <= k < len(bits):
        return 2.0 * float(bits[k]) - 1.0
    return 1.0 if (k % 4) < 2 else -1.0


def lorentzian_signal(bits, times, pw50, amplitude):
    """Noiseless head signal in ADC codes at the given times (in symbols)."""
    out = np.zeros(len(times))
    for i, t in enumerate(times):
        center = int(math.floor(t))
        k = np.arange(center - REACH, center + REACH + 1)
        step = np.array([written_symbol(bits, j) - written_symbol(bits, j - 1) for j in k])
        out[i] = amplitude * np.sum(0.5 * step * lorentzian(t - k + 0.5, pw50))
    return out


def lorentzian_symbol_response(pw50, amplitude, phase=0.0, reach=REACH):
    """Sampled response to one +1 symbol, in codes, from sample -reach to reach."""
    m = np.arange(-reach, reach + 1) + phase
    return amplitude * 0.5 * (lorentzian(m + 0.5, pw50) - lorentzian(m - 0.5, pw50))


def preamble_peak(pw50, amplitude, grid=64):
    """Peak of the noiseless 2T preamble signal over a whole period, in codes."""
    bits = np.resize(np.array(PREAMBLE_UNIT, dtype=np.uint8), 4 * (REACH + 8))
    times = 2 * REACH + np.arange(4 * grid) / grid
    return float(np.max(np.abs(lorentzian_signal(bits, times, pw50, amplitude))))


def equalizer_table(pw50, amplitude, target, taps=10, delays=range(1, 8), phase=0.0):
    """FIR table that takes the Lorentzian channel to the target at a sampling phase.

    Least squares on the combined response, with the front end at unity gain
    (four times the code) and 8 fraction bits, over every delay in delays.
    Returns (coefficients, delay, residual) of the best delay, where the
    equalized sample n approximates the target output of symbol n - delay.
    """
    h = lorentzian_symbol_response(pw50, amplitude, phase)
    rows = len(h) + taps - 1
    matrix = np.zeros((rows, taps))
    for k in range(taps):
        matrix[k : k + len(h), k] = 4.0 * h / 256.0
    best = None
    for delay in delays:
        want = np.zeros(rows)
        for j, tap in enumerate(target):
            want[REACH + delay + j] = tap
        coef, *_ = np.linalg.lstsq(matrix, want, rcond=None)
        coef = np.clip(np.round(coef), -512, 511).astype(int)
        residual = float(np.linalg.norm(matrix @ coef - want))
        if best is None or residual < best[2]:
            best = (tuple(int(c) for c in coef), delay, residual)
    return best


def lorentzian_sigma(pw50, amplitude, snr_db):
    """Noise deviation in codes for an SNR at the ADC (symbol response energy over noise)."""
    return noise_sigma(lorentzian_symbol_response(pw50, amplitude), snr_db)
