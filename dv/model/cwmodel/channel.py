"""Channel, down-converter and ADC models."""

from dataclasses import dataclass

import numpy as np

ADC_FULL_SCALE = 2047
ADC_NOMINAL_PEAK = 1400.0

INTERPOLATOR_HALF_WIDTH = 16
INTERPOLATOR_BETA = 9.0
LOWPASS_SYMBOLS = 8
LOWPASS_BETA = 6.0
CHUNK = 1 << 16


# Receiver time t is in nominal symbols. The received signal is
#   r(t) = s((1 + ppm 1e-6) (t - timing_offset)) exp(j (carrier_phase + 2 pi frequency_offset t)) + w(t)
# and output sample m is taken at t = m / output_sps. With no impairments,
# output sample m * output_sps is therefore the start of symbol m.


@dataclass
class ChannelConfig:
    carrier_phase: float = 0.0
    frequency_offset: float = 0.0
    timing_offset: float = 0.0
    rate_error_ppm: float = 0.0
    ebn0_db: float | None = None
    output_sps: float = 4.0
    lowpass_cutoff: float = 1.25
    adc_peak: float | None = ADC_NOMINAL_PEAK
    seed: int | None = None


@dataclass
class ChannelOutput:
    samples: np.ndarray
    samples_per_symbol: float
    gain: float
    clipped: int

    def axis_words(self):
        """s_axis_tdata words: I in bits 11:0, Q in bits 27:16, two's complement."""
        in_phase = self.samples.real.astype(np.int64) & 0xFFF
        quadrature = self.samples.imag.astype(np.int64) & 0xFFF
        return (in_phase | (quadrature << 16)).astype(np.uint32)


def kaiser_sinc(offsets, cutoff, beta, half_width):
    """Windowed sinc with cutoff in cycles per sample (0.5 is Nyquist), unit DC gain."""
    offsets = np.asarray(offsets, dtype=float)
    ratio = np.clip(offsets / half_width, -1.0, 1.0)
    window = np.i0(beta * np.sqrt(1.0 - ratio**2)) / np.i0(beta)
    window = np.where(np.abs(offsets) <= half_width, window, 0.0)
    return 2.0 * cutoff * np.sinc(2.0 * cutoff * offsets) * window


def interpolate(samples, positions, cutoff=0.5, half_width=INTERPOLATOR_HALF_WIDTH, beta=INTERPOLATOR_BETA):
    """Band-limited values of samples at fractional sample positions.

    The first and last samples are held outside the array, which for our
    transmitter is the unmodulated carrier before symbol 0 and after the tail.
    The kernel is normalised per output so that a constant passes with unit gain.
    """
    samples = np.asarray(samples)
    positions = np.asarray(positions, dtype=float)
    padded = np.pad(samples, half_width + 1, mode="edge")
    taps = np.arange(-half_width + 1, half_width + 1)
    output = np.empty(positions.size, dtype=np.result_type(samples.dtype, float))
    for first in range(0, positions.size, CHUNK):
        chunk = positions[first : first + CHUNK]
        base = np.floor(chunk).astype(np.int64)
        fraction = chunk - base
        weights = kaiser_sinc(taps[None, :] - fraction[:, None], cutoff, beta, half_width)
        weights /= np.sum(weights, axis=1, keepdims=True)
        index = np.clip(base[:, None] + taps[None, :] + half_width + 1, 0, padded.size - 1)
        output[first : first + CHUNK] = np.sum(padded[index] * weights, axis=1)
    return output


def lowpass_taps(samples_per_symbol, cutoff, symbols=LOWPASS_SYMBOLS, beta=LOWPASS_BETA):
    """Linear-phase FIR with cutoff in symbol rates, odd length, unit DC gain."""
    half = int(round(symbols * samples_per_symbol / 2))
    offsets = np.arange(-half, half + 1)
    taps = kaiser_sinc(offsets, cutoff / samples_per_symbol, beta, half + 1)
    return taps / np.sum(taps)


def lowpass(samples, samples_per_symbol, cutoff):
    """Zero-delay filtering, with the end samples held outside the array."""
    taps = lowpass_taps(samples_per_symbol, cutoff)
    delay = taps.size // 2
    return np.convolve(np.pad(samples, delay, mode="edge"), taps, mode="valid")


def time_warp(samples, samples_per_symbol, timing_offset=0.0, rate_error_ppm=0.0, num_samples=None):
    """Delay by timing_offset symbols and speed the symbol clock up by rate_error_ppm."""
    if num_samples is None:
        num_samples = len(samples)
    if timing_offset == 0.0 and rate_error_ppm == 0.0:
        return np.pad(samples, (0, max(0, num_samples - len(samples))), mode="edge")[:num_samples]
    t = np.arange(num_samples) / samples_per_symbol
    source = (1.0 + rate_error_ppm * 1e-6) * (t - timing_offset)
    return interpolate(samples, source * samples_per_symbol)


def rotate(samples, samples_per_symbol, carrier_phase=0.0, frequency_offset=0.0):
    t = np.arange(len(samples)) / samples_per_symbol
    return samples * np.exp(1j * (carrier_phase + 2.0 * np.pi * frequency_offset * t))


def noise_variance(samples_per_symbol, ebn0_db, bits_per_symbol, signal_power=1.0):
    """Complex noise variance per sample for the given Eb/N0 (Es = signal_power * T)."""
    esn0 = bits_per_symbol * 10.0 ** (ebn0_db / 10.0)
    return samples_per_symbol * signal_power / esn0


def add_noise(samples, samples_per_symbol, ebn0_db, bits_per_symbol, rng, signal_power=1.0):
    variance = noise_variance(samples_per_symbol, ebn0_db, bits_per_symbol, signal_power)
    sigma = np.sqrt(variance / 2.0)
    noise = rng.normal(0.0, sigma, len(samples)) + 1j * rng.normal(0.0, sigma, len(samples))
    return samples + noise


def resample(samples, input_sps, output_sps, num_samples=None):
    """Change the rate of an oversampled, band-limited signal."""
    if num_samples is None:
        num_samples = int(np.floor(len(samples) * output_sps / input_sps))
    ratio = input_sps / output_sps
    if float(ratio).is_integer():
        step = int(ratio)
        out = np.zeros(num_samples, dtype=complex)
        picked = samples[::step][:num_samples]
        out[: picked.size] = picked
        return out
    return interpolate(samples, np.arange(num_samples) * ratio)


def downconvert(samples, input_sps, output_sps, cutoff):
    """Band-limiting low-pass filter, then resampling to output_sps (4 to 8, any real)."""
    return resample(lowpass(samples, input_sps, cutoff), input_sps, output_sps)


def adc(samples, gain, full_scale=ADC_FULL_SCALE):
    """12-bit converter: rounds each rail to the nearest code and clips at +-full_scale."""
    scaled = gain * np.asarray(samples)
    rails = np.stack((scaled.real, scaled.imag))
    codes = np.rint(rails)
    clipped = int(np.count_nonzero(np.abs(codes) > full_scale))
    codes = np.clip(codes, -full_scale, full_scale)
    return codes[0] + 1j * codes[1], clipped


def apply_channel(waveform, config=None, rng=None):
    """Run a transmitted Waveform through the channel, down-converter and ADC.

    With adc_peak None the float signal comes out at unit amplitude. Otherwise the
    unit-amplitude signal is scaled so its noise-free peak is adc_peak LSB.
    """
    if config is None:
        config = ChannelConfig()
    if rng is None:
        rng = np.random.default_rng(config.seed)
    sps = waveform.samples_per_symbol

    length = len(waveform.samples) + max(0, int(np.ceil(config.timing_offset * sps)))
    received = time_warp(waveform.samples, sps, config.timing_offset, config.rate_error_ppm, length)
    received = rotate(received, sps, config.carrier_phase, config.frequency_offset)
    if config.ebn0_db is not None:
        received = add_noise(received, sps, config.ebn0_db, waveform.bits_per_symbol, rng)
    received = downconvert(received, sps, config.output_sps, config.lowpass_cutoff)

    if config.adc_peak is None:
        return ChannelOutput(received, config.output_sps, 1.0, 0)
    gain = config.adc_peak
    codes, clipped = adc(received, gain)
    return ChannelOutput(codes, config.output_sps, gain, clipped)
