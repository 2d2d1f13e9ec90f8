import os

import cocotb

import stimulus
from cwmodel import waveforms
from cwmodel.fixed_common import MODE_SOQPSK_MIL, MODE_SOQPSK_TG
from env import TopEnv, recorded
from meter_margin import MARGIN_CYCLES, MeterMargin
from top_power_state_tests import real_time_source

SEED = int(os.environ.get("CW_TEST_SEED", "1"))
IMPAIRMENTS = dict(ebn0_db=20, frequency_offset=0.001, timing_offset=0.05)


def log(dut, message):
    dut._log.info(message)


async def margin_at_line_rate(dut, label, config, image, words, model):
    """The loop-delay margin of one mode from an 80 Msample/s source, over the whole frame, and every bit
    against the model. Discarded samples are logged, the model runs on the samples taken."""
    env = TopEnv(dut, SEED, stall_probability=0.0)
    source = real_time_source(env)
    margin = env.bench.add(MeterMargin(dut, env.channel))
    await env.start(config, image)
    outcome, result = await env.drain_and_compare(lambda accepted: model(accepted, config), words)
    log(dut, f"{label}: {outcome.matched} bits identical, {len(source.discarded)} of {len(words)} samples "
             f"discarded, meter margin: {margin.summary()}")
    share = margin.check(f"{label}: ")
    log(dut, f"{label}: {share:.2%} of the events at least {MARGIN_CYCLES} cycles ahead")


async def soqpsk_margin(dut, mode, samples_per_symbol, label):
    waveform = waveforms.SOQPSK_TG if mode == MODE_SOQPSK_TG else waveforms.SOQPSK_MIL
    config = stimulus.quick_lock_config(mode, samples_per_symbol)
    signal = stimulus.soqpsk_signal(800, SEED, mode=waveform, samples_per_symbol=samples_per_symbol, **IMPAIRMENTS)
    await margin_at_line_rate(dut, label, config, stimulus.coefficient_image(), signal.words, stimulus.model)


@cocotb.test()
@recorded
async def margin_soqpsk_mil_4_sps(dut):
    await soqpsk_margin(dut, MODE_SOQPSK_MIL, 4, "SOQPSK-MIL at 4 samples per symbol")


@cocotb.test()
@recorded
async def margin_soqpsk_mil_8_sps(dut):
    await soqpsk_margin(dut, MODE_SOQPSK_MIL, 8, "SOQPSK-MIL at 8 samples per symbol")


@cocotb.test()
@recorded
async def margin_soqpsk_tg_4_sps(dut):
    await soqpsk_margin(dut, MODE_SOQPSK_TG, 4, "SOQPSK-TG at 4 samples per symbol")


async def pcmfm_margin(dut, samples_per_symbol, label):
    config = stimulus.pcmfm_config(samples_per_symbol=samples_per_symbol)
    image = stimulus.pcmfm_coefficient_image(short=samples_per_symbol == 4)
    signal = stimulus.pcmfm_signal(800, SEED, samples_per_symbol=samples_per_symbol, **IMPAIRMENTS)
    await margin_at_line_rate(dut, label, config, image, signal.words, stimulus.pcmfm_model)


@cocotb.test()
@recorded
async def margin_pcmfm_4_sps(dut):
    await pcmfm_margin(dut, 4, "PCM/FM at 4 samples per symbol")


@cocotb.test()
@recorded
async def margin_pcmfm_8_sps(dut):
    await pcmfm_margin(dut, 8, "PCM/FM at 8 samples per symbol")


@cocotb.test()
@recorded
async def margin_artm_8_sps(dut):
    config = stimulus.artm_quick_config()
    signal = stimulus.artm_signal(800, SEED, **IMPAIRMENTS)
    await margin_at_line_rate(dut, "ARTM at 8 samples per symbol", config, stimulus.artm_coefficient_image(),
                              signal.words, stimulus.artm_model)
