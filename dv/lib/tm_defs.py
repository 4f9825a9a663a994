# =============================================================================
# tm_defs.py : field positions read from the shared Verilog definitions
# =============================================================================
"""Reads the `define lines of tm_defs.vh so tests pack records the RTL way."""

import os
import re

_ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
_PATH = os.path.join(_ROOT, "rtl", "include", "tm_defs.vh")


def _load():
    defs = {}
    pattern = re.compile(r"`define\s+(TM_\w+)\s+(.+?)\s*(//.*)?$")
    with open(_PATH) as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if not match:
                continue
            name, text = match.group(1), match.group(2).strip()
            field = re.fullmatch(r"(\d+):(\d+)", text)
            if field:
                defs[name] = (int(field.group(2)), int(field.group(1)) - int(field.group(2)) + 1)
                continue
            number = re.fullmatch(r"(\d+)'([dhb])([0-9a-fA-F_]+)", text)
            if number:
                base = {"d": 10, "h": 16, "b": 2}[number.group(2)]
                defs[name] = int(number.group(3).replace("_", ""), base)
            elif re.fullmatch(r"\d+", text):
                defs[name] = int(text)
    return defs


DEFS = _load()


def field(prefix, name):
    """(low bit, width) of a record field; single-bit fields have width 1."""
    value = DEFS["%s_%s" % (prefix, name)]
    return value if isinstance(value, tuple) else (value, 1)


def pack(prefix, **values):
    word = 0
    for name, value in values.items():
        low, width = field(prefix, name)
        assert 0 <= value < (1 << width), "%s_%s = %d does not fit" % (prefix, name, value)
        word |= value << low
    return word


def unpack(prefix, word, names):
    out = {}
    for name in names:
        low, width = field(prefix, name)
        out[name] = (word >> low) & ((1 << width) - 1)
    return out


DESC_FIELDS = [
    "INGRESS", "CLASS", "DEST", "HSR_IN", "VLAN_IN", "TAG_NEW", "SEQ_NEW", "SEQ", "PTP", "SUP", "META", "HOLD",
    "HOLD_PORT", "HOLD_GEN", "HOST_TAG", "TS_REQ", "RAW", "PTP_TYPE", "PTP_DOMAIN", "TWO_STEP", "PTP_SEQ", "LEN", "PATH",
    "PTP_SRC",
]

HDR_FIELDS = [
    "DA", "SA", "VLAN", "PCP", "VID", "HSR", "PATH", "SIZE", "SEQ", "ETYPE", "PTP", "PTP_TYPE", "PTP_DOMAIN",
    "TWO_STEP", "SUP", "PDELAY", "SHORT",
]
