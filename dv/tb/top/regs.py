"""Register map read from include/cw_demod_regs.h."""

import re
from pathlib import Path

from cwmodel.fixed_common import MODE_PCMFM, ChannelConfig

HEADER = Path(__file__).resolve().parents[3] / "include" / "cw_demod_regs.h"

DEFINE = re.compile(r"^\s*#define\s+(CW_\w+)(\(([^)]*)\))?\s+(.+?)\s*(/\*.*)?$")
UNSIGNED_SUFFIX = re.compile(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b")
INDEXED = re.compile(r"^(\w+)\[(\d+)\]$")

# Offsets of the detector table registers, used until the header defines them
TABLE_OFFSETS = {
    "CW_ARTM_ENERGY_GAIN_OFFSET": 0x080,
    "CW_PCMFM_PHASE_STEP_OFFSET": 0x084,
    "CW_PCMFM_FEED_FORWARD_OFFSET": 0x0A0,
    "CW_PCMFM_EXPECTED_OFFSET": 0x0C0,
    "CW_PCMFM_ENERGY_OFFSET": 0x0E0,
}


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
        for name, offset in TABLE_OFFSETS.items():
            namespace.setdefault(name, offset)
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

    def channel_address(self, channel, register):
        return self.CW_CHAN_BASE(channel) + self.offset(register)

    def offset(self, register):
        """Offset of REGISTER or of entry k of a table register written REGISTER[k], whether the header gives
        the table as a macro of k or as its base."""
        match = INDEXED.match(register)
        if not match:
            return self.names[f"CW_{register}_OFFSET"]
        base = self.names[f"CW_{match.group(1)}_OFFSET"]
        entry = int(match.group(2))
        return base(entry) if callable(base) else base + 4 * entry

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
            *self.pcmfm_writes(config),
        ]

    def pcmfm_writes(self, config):
        """The PCM/FM table registers, written only for a PCM/FM configuration so that the other modes run on a
        register bank without them."""
        if config.mode != MODE_PCMFM:
            return []
        writes = [("PCMFM_PHASE_STEP", config.pcmfm_phase_step & 0xFFFF)]
        writes += [(f"PCMFM_FEED_FORWARD[{k}]", tap & 0xFFFF) for k, tap in enumerate(config.pcmfm_feed_forward)]
        writes += [(f"PCMFM_EXPECTED[{e}]", (i & 0xFFFF) | ((q & 0xFFFF) << 16))
                   for e, (i, q) in enumerate(config.pcmfm_expected)]
        writes += [(f"PCMFM_ENERGY[{e}]", energy & 0xFFFF) for e, energy in enumerate(config.pcmfm_energy)]
        return writes
