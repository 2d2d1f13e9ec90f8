import math

import numpy as np
import pytest

from cwmodel import artm, channel, fixed_artm, fixed_pcmfm, pcmfm, waveforms
from cwmodel.fixed_common import nco_cos_sin, rsh, sat, wrap, wrap_signed

PM_SPREAD_LIMIT = 1 << 21


def _bits(count, seed=41):
    return np.random.default_rng(seed).integers(0, 2, count).astype(np.int8)


def _beats(a, b):
    return wrap_signed(a - b, 24) > 0


def _select(candidates):
    winner = 0
    for c in range(1, len(candidates)):
        if _beats(candidates[c], candidates[winner]):
            winner = c
    distance = min(wrap(candidates[winner] - m, 24) for c, m in enumerate(candidates) if c != winner)
    return winner, distance


def _best(metric):
    best = 0
    for state in range(1, len(metric)):
        if _beats(metric[state], metric[best]):
            best = state
    return best


# Plain integer detectors written from the numerics text, one channel, one symbol at a time


class ScalarPcmfm:
    def __init__(self, feed_forward, expected, energy, phase_step):
        self.f = [int(t) for t in feed_forward]
        self.z = [(int(i), int(q)) for i, q in expected]
        self.w = [int(e) for e in energy]
        self.p = int(phase_step)
        self.records = [(0, 0)] * 6
        self.early_late = [(0, 0)] * 5
        self.metric = [0] * 4
        self.phase = [0] * 4

    def step(self, y, y_el, margin_shift):
        history = [tuple(int(c) for c in y)] + self.records
        v = [sat(rsh(sum(self.f[k] * history[k][part] for k in range(7)), 13), 16) for part in (0, 1)]
        table = []
        for zi, zq in self.z:
            table.append((sat(rsh(v[0] * zi + v[1] * zq, 13), 18), sat(rsh(v[1] * zi - v[0] * zq, 13), 18)))

        metric, phase, decisions, margins = [0] * 4, [0] * 4, [0] * 4, [0] * 4
        for end in range(4):
            sums = []
            for c in (0, 1):
                start = 2 * (end % 2) + c
                wi, wq = table[2 * end + c]
                cos, sin = nco_cos_sin(self.phase[start] << 16)
                z = rsh(wi * cos + wq * sin, 14) - self.w[2 * end + c]
                assert -(1 << 19) <= z < 1 << 19
                sums.append(wrap(self.metric[start] + z, 24))
            winner, distance = _select(sums)
            start = 2 * (end % 2) + winner
            metric[end] = sums[winner]
            phase[end] = wrap(self.phase[start] + (2 * winner - 1) * self.p, 16)
            decisions[end] = winner
            margins[end] = min(15, distance >> margin_shift)

        best = _best(metric)
        start = 2 * (best % 2) + decisions[best]
        entry = 2 * best + decisions[best]
        cos, sin = nco_cos_sin(self.phase[start] << 16)
        wi, wq = table[entry]
        correlation = (rsh(wi * cos + wq * sin, 14), rsh(wq * cos - wi * sin, 14))
        signs = 2 * bin(entry).count("1") - 3
        cos, sin = nco_cos_sin(wrap(self.phase[start] + signs * self.p, 16) << 16)
        old = self.early_late[4]
        timing_error = rsh(old[0] * cos + old[1] * sin, 14)

        self.metric, self.phase = metric, phase
        self.records = history[:6]
        self.early_late = [tuple(int(c) for c in y_el)] + self.early_late[:4]
        return decisions, margins, best, decisions[best], correlation, timing_error


def _rotation(index):
    angle = math.pi * (index % 32) / 16
    return int(fixed_artm.pulses.round_half_away(16384 * math.cos(angle))), \
        int(fixed_artm.pulses.round_half_away(16384 * math.sin(angle)))


def _rotate(x, index):
    c, s = _rotation(index)
    return rsh(x[0] * c + x[1] * s, 14), rsh(x[1] * c - x[0] * s, 14)


class ScalarArtm:
    def __init__(self, energy_gain):
        self.gain = int(energy_gain)
        self.weights = fixed_artm.weight_table()
        self.energy = fixed_artm.energy_constants()
        self.metric = [0] * 32
        self.top = [0] * 32
        self.tilt = 0
        self.previous = None

    def step(self, records, parity, margin_shift):
        y0, y1, y2, y_el = (tuple(int(c) for c in r) for r in records)
        k, before = 4 + parity, 5 - parity
        tau = self.tilt
        y2t = _rotate(y2, tau)
        table = {}
        for u in range(4):
            low, high = 2 * (u % 2) - 1, 2 * (u // 2) - 1
            a = _rotate(y0, tau + k * (2 * u - 3))
            b = _rotate(y1, tau + k * low)
            d = _rotate(y1, tau + 2 * k * high)
            for c in range(4):
                wi, wq = (int(x) for x in self.weights[parity, c, u])
                e = (rsh(y2t[0] * wi + y2t[1] * wq, 12), rsh(y2t[1] * wi - y2t[0] * wq, 12))
                table[c, u] = (sat(a[0] + b[0] + d[0] + e[0], 18), sat(a[1] + b[1] + d[1] + e[1], 18))

        metric, top, decisions, margins, winner_full = [0] * 32, [0] * 32, [0] * 32, [0] * 32, [0] * 32
        for end in range(32):
            phi, u = end // 4, end % 4
            sums, fulls = [], []
            for c in range(4):
                start = 4 * ((phi - before * c) % 8) + c
                full = (start // 4 + 8 * self.top[start] + before * c) % 16
                gi, gq = table[c, u]
                cos, sin = _rotation(2 * full)
                bias = rsh(self.gain * int(self.energy[parity, c, u]), 16)
                z = rsh(gi * cos + gq * sin, 14) - bias
                assert -(1 << 19) <= z < 1 << 19
                sums.append(wrap(self.metric[start] + z, 24))
                fulls.append(full)
            winner, distance = _select(sums)
            metric[end] = sums[winner]
            top[end] = fulls[winner] // 8
            winner_full[end] = fulls[winner]
            decisions[end] = winner
            margins[end] = min(15, distance >> margin_shift)

        best = _best(metric)
        correlation, timing_error = (0, 0), 0
        if self.previous is not None:
            old_table, old_el, old_tau, old_parity, old_decisions = self.previous
            state = 4 * ((best // 4 - before * decisions[best]) % 8) + decisions[best]
            u = state % 4
            full = state // 4 + 8 * self.top[state]
            correlation = _rotate(old_table[old_decisions[state], u], 2 * full)
            timing_error = _rotate(old_el, old_tau + (4 + old_parity) * (2 * u - 3) + 2 * full)[0]

        self.previous = (table, y_el, tau, parity, decisions)
        self.metric, self.top = metric, top
        self.tilt = (tau - 3 * k) % 32
        return decisions, margins, best, decisions[best], correlation, timing_error


def _check_step(result, expected, channel_index):
    decisions, margins, best, decision, correlation, timing_error = expected
    assert result.decisions[channel_index].tolist() == decisions
    assert result.margins[channel_index].tolist() == margins
    assert int(result.best_state[channel_index]) == best
    assert int(result.decision[channel_index]) == decision
    assert tuple(int(c) for c in result.correlation[channel_index]) == tuple(correlation)
    assert int(result.timing_error[channel_index]) == timing_error


# Tables and constants


def test_pcmfm_sine_is_the_nco_table():
    phases = np.arange(1 << 16)
    cos, sin = fixed_pcmfm.cos_sin(phases)
    for phase in range(0, 1 << 16, 37):
        assert (cos[phase], sin[phase]) == nco_cos_sin(phase << 16)


@pytest.mark.parametrize("index", [0.7, 0.5, 0.9])
def test_pcmfm_registers(index):
    settings = fixed_pcmfm.pcmfm_settings(index)
    registers = settings.registers
    assert registers.phase_step == round(index * 2**15)
    z = registers.expected
    assert np.max(np.hypot(z[:, 0], z[:, 1])) == pytest.approx(fixed_pcmfm.EXPECTED_PEAK, abs=1)
    assert np.array_equal(registers.energy, (z[:, 0] ** 2 + z[:, 1] ** 2 + (1 << 13)) >> 14)
    assert np.max(np.abs(registers.feed_forward)) < 1 << 15
    assert settings.mf_shift == 13


def test_artm_constants():
    weights = fixed_artm.weight_table()
    energy = fixed_artm.energy_constants()
    assert np.max(np.abs(weights)) < 1 << 15
    assert np.min(energy) > 0 and np.max(energy) < 1 << 16
    for parity in (0, 1):
        before = artm.phase_step(parity ^ 1)
        exact = artm.hypothesis_weights(parity)[2] * np.exp(-1j * np.pi * before * np.arange(4)[:, None] / 8)
        assert np.max(np.abs(weights[parity, ..., 0] - 4096 * exact.real)) <= 0.5
        assert np.max(np.abs(weights[parity, ..., 1] - 4096 * exact.imag)) <= 0.5
    assert np.max(np.abs(energy - 4096 * artm.energy_table(artm.artm_pulse_set()))) <= 0.5
    assert np.array_equal(energy, energy[:, ::-1, ::-1])


def test_artm_quarter_turns_are_exact():
    x = np.array([-32768, -12345, 0, 1, 32767])
    for quarter in range(4):
        i, q = fixed_artm.rotate(x, x[::-1], 8 * quarter)
        expected = (x + 1j * x[::-1]) * (-1j) ** quarter
        assert np.array_equal(i, expected.real.astype(int))
        assert np.array_equal(q, expected.imag.astype(int))


# Vectorized model against the plain one, with random registers and full-range records


def test_pcmfm_matches_plain_integer_detector():
    rng = np.random.default_rng(5)
    registers = fixed_pcmfm.PcmfmRegisters(rng.integers(-32768, 32768, 7), rng.integers(-32768, 32768, (8, 2)),
                                           rng.integers(0, 1 << 16, 8), int(rng.integers(0, 1 << 16)))
    count = 80
    y = rng.integers(-32768, 32768, (2, count, 2))
    y_el = rng.integers(-32768, 32768, (2, count, 2))
    y[1, : count // 2] //= 64
    trellis = fixed_pcmfm.PcmfmTrellis(registers, batch=2)
    plain = [ScalarPcmfm(*[getattr(registers, name) for name in ("feed_forward", "expected", "energy",
                                                                 "phase_step")]) for _ in range(2)]
    for m in range(count):
        result = trellis.step(y[:, m], y_el[:, m], margin_shift=3)
        for channel_index in range(2):
            _check_step(result, plain[channel_index].step(y[channel_index, m], y_el[channel_index, m], 3),
                        channel_index)


def test_artm_matches_plain_integer_detector():
    rng = np.random.default_rng(6)
    count = 40
    records = rng.integers(-32768, 32768, (2, count, 4, 2))
    records[1] //= 16
    gain = int(rng.integers(0, 1 << 16))
    trellis = fixed_artm.ArtmTrellis(gain, batch=2)
    plain = [ScalarArtm(gain) for _ in range(2)]
    for n in range(count):
        parity = (n + 1) & 1
        result = trellis.step(records[:, n], parity, margin_shift=5)
        for channel_index in range(2):
            _check_step(result, plain[channel_index].step(records[channel_index, n], parity, 5), channel_index)


# Decoding


def _pcmfm_records(samples, settings, count, lead=fixed_pcmfm.LEAD_RECORDS):
    held = np.concatenate([np.full(4 * lead, samples[0]), samples])
    return fixed_pcmfm.records_from_interpolants(fixed_pcmfm.quantize(held[None], settings.amplitude), settings,
                                                 count + lead)


@pytest.mark.parametrize("index", [0.7, 0.55, 0.9])
def test_pcmfm_noise_free(index):
    bits = _bits(1500)
    sent = waveforms.transmit(waveforms.PCM_FM, bits, 4, index=index)
    settings = fixed_pcmfm.pcmfm_settings(index)

    # from the channel start, where the records before the burst are missing
    y, y_el = fixed_pcmfm.records_from_interpolants(fixed_pcmfm.quantize(sent.samples[None], settings.amplitude),
                                                    settings, bits.size + 2)
    run = fixed_pcmfm.run_pcmfm(y, y_el, settings.registers)
    assert np.array_equal(run.bits[0, 2 + 8 :], bits[8:])

    # flushed at data symbol 0 behind the carrier
    y, y_el = _pcmfm_records(sent.samples, settings, bits.size + 2)
    first = fixed_pcmfm.LEAD_RECORDS + 2
    run = fixed_pcmfm.run_pcmfm(y, y_el, settings.registers, flush_at=first)
    assert np.array_equal(run.bits[0, first:], bits)


def test_artm_noise_free():
    bits = _bits(4000)
    sent = waveforms.transmit(waveforms.ARTM_CPM, bits, 4)
    settings = fixed_artm.artm_settings()
    x = fixed_pcmfm.quantize(sent.samples[None], settings.amplitude)
    run = fixed_artm.run_artm(fixed_artm.records_from_interpolants(x, settings, sent.num_symbols),
                              settings.energy_gain)

    # the fresh trellis starts in every state, and symbol -1 is absent in the transmitter
    assert np.array_equal(run.bits[0, 8:], bits[8:])


def test_artm_parity_offset():
    bits = _bits(3000)
    sent = waveforms.transmit(waveforms.ARTM_CPM, bits, 4)
    settings = fixed_artm.artm_settings()
    x = fixed_pcmfm.quantize(sent.samples[4:][None], settings.amplitude)
    count = sent.num_symbols - 1
    records = fixed_artm.records_from_interpolants(x, settings, count, parity_offset=1)
    run = fixed_artm.run_artm(records, settings.energy_gain, parity_offset=1)
    assert np.array_equal(run.bits[0, 16:], bits[18:])


def test_pcmfm_agrees_with_float_at_high_ebn0():
    rng = np.random.default_rng(8)
    ebn0, count = 10.0, 4000
    settings = fixed_pcmfm.pcmfm_settings(amplitude=fixed_pcmfm.signal_amplitude(ebn0, 1))
    detector = pcmfm.PcmfmDetector(settings.tables)
    bits = rng.integers(0, 2, count).astype(np.int8)
    noisy = channel.add_noise(waveforms.transmit(waveforms.PCM_FM, bits, 4).samples, 4, ebn0, 1, rng)
    floating = waveforms.pcmfm_demap(detector.detect(noisy, count).symbols)
    y, y_el = _pcmfm_records(noisy, settings, count + 2)
    first = fixed_pcmfm.LEAD_RECORDS + 2
    fixed = fixed_pcmfm.run_pcmfm(y, y_el, settings.registers, flush_at=first).bits[0, first:]
    inner = slice(16, count - 16)
    assert np.array_equal(fixed[inner], floating[inner])
    assert np.count_nonzero(fixed[inner] != bits[inner]) <= 4


def test_artm_agrees_with_float_at_high_ebn0():
    rng = np.random.default_rng(9)
    ebn0, count = 11.0, 2500
    settings = fixed_artm.artm_settings(fixed_pcmfm.signal_amplitude(ebn0, 2))
    detector = artm.ArtmDetector(known_start=False)
    bits = rng.integers(0, 2, 2 * count).astype(np.int8)
    noisy = channel.add_noise(waveforms.transmit(waveforms.ARTM_CPM, bits, 4).samples, 4, ebn0, 2, rng)
    floating = detector.detect(noisy, count).bits
    x = fixed_pcmfm.quantize(noisy[None], settings.amplitude)
    fixed = fixed_artm.run_artm(fixed_artm.records_from_interpolants(x, settings, count),
                                settings.energy_gain).bits[0]
    inner = slice(32, 2 * count - 32)
    assert np.array_equal(fixed[inner], floating[inner])
    assert np.count_nonzero(fixed[inner] != bits[inner]) <= 6


# Loop inputs


def _received(sent, **impairments):
    config = channel.ChannelConfig(output_sps=4.0, adc_peak=None, **impairments)
    return channel.apply_channel(sent, config).samples


def _pcmfm_loop_inputs(samples, count):
    settings = fixed_pcmfm.pcmfm_settings()
    y, y_el = _pcmfm_records(samples, settings, count)
    run = fixed_pcmfm.run_pcmfm(y, y_el, settings.registers, flush_at=fixed_pcmfm.LEAD_RECORDS + 2)
    steps = run.steps[40:-20]
    return np.array([s.correlation[0] for s in steps]), np.array([s.timing_error[0] for s in steps])


def _artm_loop_inputs(samples, count):
    settings = fixed_artm.artm_settings()
    x = fixed_pcmfm.quantize(samples[None], settings.amplitude)
    run = fixed_artm.run_artm(fixed_artm.records_from_interpolants(x, settings, count), settings.energy_gain)
    steps = run.steps[20:-20]
    return np.array([s.correlation[0] for s in steps]), np.array([s.timing_error[0] for s in steps])


@pytest.mark.parametrize("mode", [waveforms.PCM_FM, waveforms.ARTM_CPM])
def test_loop_input_signs(mode):
    bits = _bits(1200, seed=43)
    sent = waveforms.transmit(mode, bits, 16)
    inputs = _pcmfm_loop_inputs if mode == waveforms.PCM_FM else _artm_loop_inputs
    count = sent.num_symbols

    correlation, timing = inputs(_received(sent), count)
    level = np.mean(correlation[:, 0])
    assert abs(np.mean(correlation[:, 1])) < 0.01 * level
    assert abs(np.mean(timing)) < 0.01 * level

    # carrier leading the NCO, then the receiver sampling late
    for sign in (1, -1):
        correlation, _ = inputs(_received(sent, carrier_phase=0.1 * sign), count)
        assert np.mean(correlation[:, 1]) == pytest.approx(sign * level * math.sin(0.1), rel=0.15)
        _, timing = inputs(_received(sent, timing_offset=-0.05 * sign), count)
        assert sign * np.mean(timing) > 0.02 * level


@pytest.mark.parametrize("mode", [waveforms.PCM_FM, waveforms.ARTM_CPM])
def test_ranges_at_low_ebn0_and_overload(mode):
    rng = np.random.default_rng(10)
    count = 1500
    pcm = mode == waveforms.PCM_FM
    settings = fixed_pcmfm.pcmfm_settings() if pcm else fixed_artm.artm_settings()
    sent = waveforms.transmit(mode, rng.integers(0, 2, count * (1 if pcm else 2)), 4)
    noisy = channel.add_noise(sent.samples, 4, 3.0, sent.bits_per_symbol, rng)
    x = fixed_pcmfm.quantize(noisy[None], 2.5 * settings.amplitude)
    assert np.max(np.abs(x)) == 2048

    if pcm:
        trellis = fixed_pcmfm.PcmfmTrellis(settings.registers)
        y, y_el = fixed_pcmfm.records_from_interpolants(x, settings, count)
        inputs = [(y[:, m], y_el[:, m]) for m in range(count)]
    else:
        trellis = fixed_artm.ArtmTrellis(settings.energy_gain)
        records = fixed_artm.records_from_interpolants(x, settings, count)
        inputs = [(records[:, n], n & 1) for n in range(count)]
    steps = []
    for arguments in inputs:
        steps.append(trellis.step(*arguments))
        relative = [wrap_signed(int(value) - int(trellis.metric[0, 0]), 24) for value in trellis.metric[0]]
        assert max(relative) - min(relative) < PM_SPREAD_LIMIT

    branch = np.array([s.branch[0] for s in steps])
    correlation = np.array([s.correlation[0] for s in steps])
    timing = np.array([s.timing_error[0] for s in steps])
    assert np.max(branch) < 1 << 18 and np.min(branch) >= -(1 << 19)
    assert np.max(np.abs(correlation)) < 1 << 19
    assert np.max(np.abs(timing)) < 1 << 19
