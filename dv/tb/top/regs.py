"""Register map read from include/cw_demod_regs.h."""

import re
from pathlib import Path

from cwmodel.fixed_common import ChannelConfig

HEADER = Path(__file__).resolve().parents[3] / "include" / "cw_demod_regs.h"

INDEXED = re.compile(r"^(\w+)\[(\d+)\]$")
DEFINE = re.compile(r"^\s*#define\s+(CW_\w+)(\(([^)]*)\))?\s+(.+?)\s*(/\*.*)?$")
UNSIGNED_SUFFIX = re.compile(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b")

def _python_expression(text):
    text = UNSIGNED_SUFFIX.sub(r"\1", text)
    return text.replace("(unsigned)", "")


class RegisterMap:
    """Every #define of the header as an attribute: constants as ints, function-like macros as callables."""

    def __init__(self, path=HEADER):
        self.path = Path(path)
        namespace = {"__builtins__": {}}
        pending = []
        for line in self.path.read_text().splitlines():
            match = DEFINE.match(line)
            if not match:
                continue
            name, _, arguments, body, _ = match.groups()
            body = _python_expression(body)
            if arguments is not None:
                source = f"lambda {arguments}: {body}"
            else:
                source = body
            pending.append((name, source))

        # Aliases can name a macro defined further down, so resolve until nothing changes
        while pending:
            unresolved = []
            for name, source in pending:
                try:
                    namespace[name] = eval(source, namespace)
                except (NameError, SyntaxError):
                    unresolved.append((name, source))
            if len(unresolved) == len(pending):
                self.unparsed = [name for name, _ in unresolved]
                break
            pending = unresolved
        else:
            self.unparsed = []
        del namespace["__builtins__"]
        self.names = namespace

    def __getattr__(self, name):
        try:
            return self.__dict__["names"][name]
        except KeyError:
            raise AttributeError(f"{name} is not defined in {HEADER.name}") from None

    def field(self, register, field_name, value):
        """Value placed in a register field, checked against the field mask."""
        shift = self.names[f"CW_{register}_{field_name}_SHIFT"]
        mask = self.names[f"CW_{register}_{field_name}_MASK"]
        placed = int(value) << shift
        if placed & ~mask:
            raise ValueError(f"{value:#x} does not fit {register}.{field_name}")
        return placed

    def read_field(self, register, field_name, word):
        shift = self.names[f"CW_{register}_{field_name}_SHIFT"]
        mask = self.names[f"CW_{register}_{field_name}_MASK"]
        return (word & mask) >> shift

    def offset(self, register):
        """Channel offset of a register, with table entries named as in the interface, PCMFM_ENERGY[3]."""
        indexed = INDEXED.match(register)
        if indexed:
            name, index = indexed.group(1), int(indexed.group(2))
            if index >= self.names[f"CW_{name}_COUNT"]:
                raise ValueError(f"{register}: {name} has {self.names[f'CW_{name}_COUNT']} entries")
            return self.names[f"CW_{name}_OFFSET"](index)
        return self.names[f"CW_{register}_OFFSET"]

    def channel_address(self, channel, register):
        return self.CW_CHAN_BASE(channel) + self.offset(register)

    def table_writes(self, config):
        """(register, value) pairs for the ARTM gain and the PCM/FM tables. The model's configuration may not
        carry these fields yet, and a missing field is written with its reset value 0."""
        f = self.field
        feed_forward = getattr(config, "pcmfm_feed_forward", None) or [0] * self.CW_PCMFM_FEED_FORWARD_COUNT
        expected = getattr(config, "pcmfm_expected", None) or [0] * self.CW_PCMFM_EXPECTED_COUNT
        energy = getattr(config, "pcmfm_energy", None) or [0] * self.CW_PCMFM_ENERGY_COUNT
        writes = [
            ("ARTM_ENERGY_GAIN", f("ARTM_ENERGY_GAIN", "VALUE", getattr(config, "artm_energy_gain", 0))),
            ("PCMFM_PHASE_STEP", f("PCMFM_PHASE_STEP", "VALUE", getattr(config, "pcmfm_phase_step", 0))),
        ]
        for index, tap in enumerate(feed_forward):
            writes.append((f"PCMFM_FEED_FORWARD[{index}]", f("PCMFM_FEED_FORWARD", "VALUE", int(tap) & 0xFFFF)))
        for index, value in enumerate(expected):
            real, imaginary = (value.real, value.imag) if isinstance(value, complex) else \
                (value if isinstance(value, (tuple, list)) else (value, 0))
            writes.append((f"PCMFM_EXPECTED[{index}]", f("PCMFM_EXPECTED", "I", int(real) & 0xFFFF)
                           | f("PCMFM_EXPECTED", "Q", int(imaginary) & 0xFFFF)))
        for index, value in enumerate(energy):
            writes.append((f"PCMFM_ENERGY[{index}]", f("PCMFM_ENERGY", "VALUE", value)))
        return writes

    def artm_acq_writes(self, config):
        """(register, value) pairs of the ARTM acquisition, a field that the configuration lacks written as 0."""
        f = self.field

        def value(name):
            return getattr(config, name, 0)

        return [
            ("ARTM_ACQ", f("ARTM_ACQ", "ENABLE", value("artm_acq_enable"))
             | f("ARTM_ACQ", "EST_LENGTH_LOG2", value("artm_est_length_log2"))
             | f("ARTM_ACQ", "PSP_SHIFT", value("psp_shift"))
             | f("ARTM_ACQ", "PSP_GEAR_SHIFT", value("psp_gear_shift"))),
            ("ARTM_CELL", f("ARTM_CELL", "CELL_DWELL", value("cell_dwell"))
             | f("ARTM_CELL", "PSP_GEAR_TIME", value("psp_gear_time"))),
            ("ARTM_CELL_THRESHOLD", f("ARTM_CELL_THRESHOLD", "VALUE", value("cell_threshold"))),
        ]

    def configuration_writes(self, config):
        """(register, value) pairs that program every shadow from a ChannelConfig."""
        config = config if isinstance(config, ChannelConfig) else ChannelConfig.from_dict(config)
        f = self.field
        gains = []
        for loop in ("PHASE", "TIMING"):
            for kind in ("KP", "KI"):
                for phase in ("ACQ", "TRK"):
                    stem = f"{loop.lower()}_{kind.lower()}_{phase.lower()}"
                    value = (f("GAIN", "MANT", getattr(config, f"{stem}_mant"))
                             | f("GAIN", "SHIFT", getattr(config, f"{stem}_shift")))
                    gains.append((f"{loop}_{kind}_{phase}", value))
        gains.append(("PHASE_KF_ACQ", f("GAIN", "MANT", config.phase_kf_acq_mant)
                      | f("GAIN", "SHIFT", config.phase_kf_acq_shift)))
        tap_count = (f("TAP_COUNT", "Y0", config.tap_count[0]) | f("TAP_COUNT", "Y1", config.tap_count[1])
                     | f("TAP_COUNT", "Y2", config.tap_count[2]) | f("TAP_COUNT", "EL", config.tap_count[3]))
        tap_start = (f("TAP_START", "Y0", config.tap_start[0]) | f("TAP_START", "Y1", config.tap_start[1])
                     | f("TAP_START", "Y2", config.tap_start[2]) | f("TAP_START", "EL", config.tap_start[3]))
        return [
            ("MODE", f("MODE", "VALUE", config.mode)),
            ("INGRESS", f("INGRESS", "DC_SHIFT", config.dc_shift) | f("INGRESS", "AGC_ENABLE", config.agc_enable)),
            ("AGC_GAIN_INIT", f("AGC_GAIN_INIT", "VALUE", config.agc_gain_init)),
            ("AGC_GAIN_LIMIT", f("AGC_GAIN_LIMIT", "MIN", config.agc_gain_min)
             | f("AGC_GAIN_LIMIT", "MAX", config.agc_gain_max)),
            ("AGC_REFERENCE", f("AGC_REFERENCE", "VALUE", config.agc_reference)),
            ("AGC_CTRL", f("AGC_CTRL", "WINDOW_LOG2", config.agc_window_log2)
             | f("AGC_CTRL", "ATTACK", config.agc_attack_shift) | f("AGC_CTRL", "DECAY", config.agc_decay_shift)
             | f("AGC_CTRL", "SUBSAMPLE_LOG2", config.agc_track_subsample_log2)),
            ("NCO_FREQUENCY_INIT", f("NCO_FREQUENCY_INIT", "VALUE", config.nco_frequency_init & 0xFFFFFFFF)),
            ("FLL_SHIFT", f("FLL_SHIFT", "VALUE", config.fll_shift)),
            ("COUNTER_STEP", f("COUNTER_STEP", "VALUE", config.counter_step)),
            ("COUNTER_RECIPROCAL", f("COUNTER_RECIPROCAL", "VALUE", config.counter_reciprocal)),
            ("PARITY_OFFSET", f("PARITY_OFFSET", "VALUE", config.parity_offset)),
            ("TAP_COUNT", tap_count),
            ("TAP_START", tap_start),
            ("MF_SHIFT", f("MF_SHIFT", "VALUE", config.mf_shift)),
            ("TRACEBACK_DEPTH", f("TRACEBACK_DEPTH", "VALUE", config.traceback_depth)),
            ("MARGIN_SHIFT", f("MARGIN_SHIFT", "VALUE", config.margin_shift)),
            *gains,
            ("FREQ_DWELL", f("FREQ_DWELL", "VALUE", config.freq_dwell)),
            ("PHASE_DWELL", f("PHASE_DWELL", "VALUE", config.phase_dwell)),
            ("FREQ_AID_DWELL", f("FREQ_AID_DWELL", "VALUE", config.freq_aid_dwell)),
            ("TRACK_DWELL", f("TRACK_DWELL", "VALUE", config.track_dwell)),
            ("LOCK_CTRL", f("LOCK_CTRL", "LOCK_SHIFT", config.lock_shift)
             | f("LOCK_CTRL", "EBN0_WINDOW_LOG2", config.ebn0_window_log2)),
            ("LOCK_ON_THRESHOLD", f("LOCK_ON_THRESHOLD", "VALUE", config.lock_on_threshold)),
            ("LOCK_OFF_THRESHOLD", f("LOCK_OFF_THRESHOLD", "VALUE", config.lock_off_threshold)),
            ("TIMING_LIMIT", f("TIMING_LIMIT", "VALUE", config.timing_limit)),
            ("FREQ_DISC", f("FREQ_DISC", "MANT", config.freq_disc_mant)
             | f("FREQ_DISC", "SHIFT", config.freq_disc_shift) | f("FREQ_DISC", "ENABLE", config.freq_disc_enable)),
            ("PHASE_SLOPE_LIMIT", f("PHASE_SLOPE_LIMIT", "VALUE", config.phase_slope_limit)),
            *self.artm_acq_writes(config),
            *self.table_writes(config),
        ]
