# cwmodel

`cwmodel` is the Python reference model of a Coldwater-DEMOD channel. It holds
the transmitters for the four waveforms, a channel with the down-converter and
ADC that sit in front of the demodulator, the pulses and their 16-bit
coefficient images, floating-point detectors for every waveform, and the
bit-exact model of a whole channel built on the same waveforms, channel and
pulses.

| module | contents |
|---|---|
| `waveforms` | frequency pulses, SOQPSK precoders, PCM/FM and ARTM mapping, `transmit()` |
| `channel` | time warp, carrier, AWGN, down-converter, ADC, `apply_channel()` |
| `pulses` | SOQPSK g0, g1 and early-late pulses, windows, fixed-point images, PAM pseudo-symbols |
| `float_detector` | matched filters, branch metrics, `SoqpskPamDetector`, ideal interpolants |
| `ber` | BER sweep of the floating-point detector (`python -m cwmodel.ber`) |
| `pcmfm`, `artm` | PCM/FM and ARTM CPM pulses, tables and floating-point detectors |
| `fixed_common`, `fixed_front`, `fixed_detector`, `fixed_channel`, `fixed_settings` | bit-exact model of a whole channel in every mode and the register settings the tests use |
| `fixed_pcmfm`, `fixed_artm` | bit-exact PCM/FM and ARTM detectors from matched-filter records to decisions |
| `lock_sweep` | ARTM lock time and BER after lock over random starts (`python -m cwmodel.lock_sweep`) |
| `ber_fixed` | BER of the bit-exact channel against the float detector (`python -m cwmodel.ber_fixed`, `make ber`) |
| `acquisition` | lock times of the bit-exact channel over random starts (`python -m cwmodel.acquisition`, `make acquisition`) |
| `soqpsk_class` | path classes of the SOQPSK trellis: clean open-loop starts, noisy starts, the open-loop lock metric, a quarter turn in tracking with or without the timing limit and at any traceback depth (`python -m cwmodel.soqpsk_class`) |
| `ebn0_table` | EBN0 readings of the bit-exact channel in tracking against the true Eb/N0 (`python -m cwmodel.ebn0_table`, `make ebn0`) |

The model needs NumPy only, and the tests need pytest. From this folder:

```
python -m pytest
python -m cwmodel.ber --bits 1e6
```

## Conventions

Time is in symbols everywhere in the package. A transmitter output at N samples
per symbol has symbol 0 starting at sample 0, and sample k sits at t = k/N. The
carrier phase is 0 before symbol 0, and after the last symbol a tail of L + 1
empty symbol periods (alpha = 0) lets every pulse finish. Outside the array, the
channel holds the first and last samples, so the receiver sees an unmodulated
carrier before and after the burst.

SOQPSK starts in sign state 0, whose alphabet is {0, +1}. This is the same as
the four-state precoder starting from u[-1] = u[-2] = 0. The phase map of the
thesis' equation (2.13) then gives 3 pi/2 where our transmitter has 0, and the
two stay a constant 3 pi/2 apart. The data bit of every ternary decision is
|alpha|, whatever the sign state and phase, so the bit output needs no state.

PCM/FM sends bit 1 as +1 and bit 0 as -1. ARTM CPM sends each bit pair, first
bit as the MSB, with the Gray map 00 to -3, 01 to -1, 11 to +1 and 10 to +3. The
ARTM CPM paper does not print its map, but the bit-error counts it gives for the
two dominant mergers (7 and 4 bit errors, section II.B) hold for every sequence
pair only under a Gray map. Even symbols (n = 0, 2, ...) use index 4/16 and odd
ones 5/16.

The PAM pulses are sampled at t = i/4 from the start of their symbol. With a
window starting at interpolant `start`, the matched-filter output of symbol n is

    y_k(n) = sum_i r[4n + start + i] g_k[i]

where interpolant 4n is the start of symbol n. The full SOQPSK pulses have
start 0. The early-late pulse is (T/2) dg0/dt, which is g0(t + T/4) - g0(t - T/4)
to first order, and shares the window of g0. Its correlation along the decided
path is positive when the interpolants are late against the signal.

The channel takes receiver time t in nominal symbols and produces

    r(t) = s((1 + ppm 1e-6)(t - timing_offset)) exp(j(phase + 2 pi frequency_offset t)) + w(t)

with output sample m at t = m / output_sps. AWGN is added at the transmitter
rate with a complex variance of N / (k Eb/N0) per sample for a unit-amplitude
signal, where k is 1 bit per symbol for SOQPSK and PCM/FM and 2 for ARTM CPM.
The down-converter is a zero-delay Kaiser low-pass filter (cutoff 1.25 symbol
rates by default) followed by windowed-sinc resampling to any rate. The ADC
scales the unit-amplitude signal to `adc_peak` LSB (1400 by default), rounds and
clips each rail at +-2047. At low Eb/N0 the default peak clips noise peaks, so
BER runs through the ADC should lower it.

## Reading the thesis

A few points in the SOQPSK/PCM-FM thesis had to be settled by checking that the
PAM sum rebuilds the SOQPSK-MIL signal exactly (the error is about 1e-14).

- The Laurent pulse c0 of section 3.3 is built with index h/2 = 1/4, because
  ternary SOQPSK is the product of two binary CPM signals of that index.
- Equation (3.9) defines u(t) over [0, 2LT), rising over [0, LT) and falling
  over [LT, 2LT), as in Laurent's definition.
- With the pseudo-symbols of Table 3.1 unchanged, g1 must be 2 c0(t) c0(t + T).
  The factor collects the two cross products of the binary components.
- The SOQPSK-TG frequency pulse of equation (2.8) is centred on t = 0. We delay
  it by 4T to the usual support [0, 8T).

The two-pulse approximation of SOQPSK-TG leaves a mean squared error of about
0.4% of the signal power. The 12-tap windows of g0 (interpolants 12 to 23) and
g1 (10 to 21) keep all but 1e-7 and 1.4e-5 of their energy, and an 8-tap window
of g0 keeps 99.8%.

## Results

BER of the floating-point detector over 1e6 bits per point, traceback depth 32
in blocks of 8, with white noise on four samples per symbol:

| Eb/N0 (dB) | SOQPSK-MIL | union bound (4.9) | SOQPSK-TG |
|---|---|---|---|
| 7.0 | 2.00e-3 | 1.98e-3 | 2.61e-3 |
| 8.0 | 4.96e-4 | 5.43e-4 | 8.84e-4 |
| 9.0 | 1.14e-4 | 1.13e-4 | 1.82e-4 |
| 9.5 | 4.0e-5 | 4.55e-5 | 7.2e-5 |
| 10.0 | 1.8e-5 | 1.66e-5 | 4.2e-5 |
| 10.5 | 2e-6 | 5.4e-6 | 1.8e-5 |

SOQPSK-MIL reaches BER 1e-4 at 9.06 dB, against 9.07 dB from the union bound of
the thesis, section 4.4. Through the down-converter at 5.3 samples per symbol
and the ideal interpolator it reaches 9.07 dB. SOQPSK-TG reaches 9.32 dB with the
full pulses and also with the 12-tap windows.
