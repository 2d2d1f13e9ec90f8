from cwmodel import acquisition, waveforms


def test_starts_cover_the_offset_extremes_at_both_rates():
    starts = [acquisition.draw_start(index, seed=1) for index in range(40)]
    extremes = {(s.frequency_offset, s.samples_per_symbol) for s in starts[:4]}
    assert extremes == {(0.02, 4), (0.02, 8), (-0.02, 4), (-0.02, 8)}
    assert all(abs(s.frequency_offset) <= 0.02 and abs(s.rate_error_ppm) == 100 for s in starts)
    assert {s.samples_per_symbol for s in starts[4:]} == {4, 8}
    assert acquisition.draw_start(7, seed=1) == starts[7]


def test_a_clean_start_locks_and_holds():
    start = acquisition.draw_start(5, seed=2)
    outcome = acquisition.run_start((waveforms.SOQPSK_MIL, 5, 2, 30.0, 1500))
    assert outcome.start == start
    assert outcome.lock_symbol is not None and outcome.lock_symbol <= 1500 and outcome.true_lock
    figures = acquisition.summary([outcome], target=1500)
    assert figures["locked"] == 1 and figures["worst"] == outcome.lock_symbol
