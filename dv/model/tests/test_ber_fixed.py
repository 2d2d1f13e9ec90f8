import math

from cwmodel import ber_fixed, waveforms

LAYOUT = ber_fixed.FrameLayout(symbols=900, settle=256, tail=64, preamble=128)


def test_noise_free_frames_have_no_errors():
    points = [ber_fixed.Point(mode, math.inf) for mode in (waveforms.SOQPSK_MIL, waveforms.SOQPSK_TG)]
    tallies = ber_fixed.measure(points, 2 * LAYOUT.counted, LAYOUT, processes=2)
    for point in points:
        tally = tallies[point]
        assert (tally.frames, tally.bits) == (2, 2 * LAYOUT.counted)
        assert tally.fixed_errors == 0 and tally.float_errors == 0
        assert tally.slipped_frames == 0 and tally.lock_events == 0
        assert tally.adc_clips == 0 and tally.agc_saturations == 0


def test_noise_free_artm_frames_have_no_errors():
    points = [ber_fixed.Point(waveforms.ARTM_CPM, math.inf, samples_per_symbol) for samples_per_symbol in (8, 4)]
    tallies = ber_fixed.measure(points, 2 * 2 * LAYOUT.counted, LAYOUT, processes=2)
    for point in points:
        tally = tallies[point]
        assert (tally.frames, tally.bits) == (2, 2 * 2 * LAYOUT.counted)
        assert tally.fixed_errors == 0 and tally.float_errors == 0
        assert tally.slipped_frames == 0 and tally.low_metric_frames == 0


def test_noisy_frame_counts_errors_of_both_detectors():
    point = ber_fixed.Point(waveforms.SOQPSK_MIL, 4.0)
    tally = ber_fixed.run_frame(point, 0, LAYOUT)
    assert 0 < tally.float_errors < 0.1 * tally.bits
    assert 0 < tally.fixed_errors < 0.1 * tally.bits
    assert tally.slipped_frames == 0


def test_a_single_point_without_a_float_bracket_fails(capsys):
    status = ber_fixed.main(["--mode", "soqpsk_mil", "--ebn0", "inf", "--float-ebn0", "20",
                             "--bits", "500", "--frame-symbols", "900", "--settle", "256", "--processes", "1"])
    assert status == 1
    assert "FAIL" in capsys.readouterr().out


def test_crossing_and_point_loss():
    float_points = [(8.0, 4e-4), (9.0, 1e-4), (10.0, 2.5e-5)]
    assert ber_fixed.point_loss(9.5, 1e-4, float_points) == 0.5
    assert ber_fixed.point_loss(9.0, 1e-5, float_points) is None
