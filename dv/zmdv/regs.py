"""Register map and shared constants, read from the RTL include files."""

import re
from pathlib import Path

INCLUDE = Path(__file__).resolve().parents[2] / "rtl" / "include"

_LITERAL = re.compile(r"(\d+)?'([bdh])([0-9a-fA-F_]+)")
_LOCALPARAM = re.compile(r"^\s*localparam\s+(\w+)\s*=\s*(.+?);", re.M)


def _python_expr(text):
    def literal(match):
        base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
        return str(int(match.group(3).replace("_", ""), base))

    text = _LITERAL.sub(literal, text)
    text = text.replace("$clog2", "_clog2")
    return re.sub(r"\(([^()?:]+)\)\s*\?\s*([^:]+):\s*(.+)", r"(\2 if \1 else \3)", text)


def _clog2(value):
    return max(0, (int(value) - 1).bit_length())


def load(p=8, files=("zm_params.vh", "zm_regs.vh")):
    """Every localparam of the include files, evaluated for a build with P = p."""
    names = {"P": p, "_clog2": _clog2}
    for name in files:
        for key, expr in _LOCALPARAM.findall((INCLUDE / name).read_text()):
            try:
                names[key] = eval(_python_expr(expr), {}, names)
            except (NameError, SyntaxError, TypeError):
                continue
    names.pop("_clog2")
    return names


def reset_value(name, p=8):
    """Reset of register `name` in a build with P = p, where a build can have its own (ZM_RST_<name>_P<p>)."""
    names = load(p)
    return names.get(f"ZM_RST_{name}_P{p}", names[f"ZM_RST_{name}"])


_DEFAULT = load()

REG_ID = _DEFAULT["ZM_REG_ID"]
ID_VALUE = _DEFAULT["ZM_ID_VALUE"]
REG_CTRL = _DEFAULT["ZM_REG_CTRL"]
REG_STATUS = _DEFAULT["ZM_REG_STATUS"]
REG_CAUSE = _DEFAULT["ZM_REG_CAUSE"]
REG_IRQ_STATUS = _DEFAULT["ZM_REG_IRQ_STATUS"]
REG_IRQ_ENABLE = _DEFAULT["ZM_REG_IRQ_ENABLE"]
REG_FRAME = _DEFAULT["ZM_REG_FRAME"]
REG_COMMIT = _DEFAULT["ZM_REG_COMMIT"]
REG_COMMIT_CANCEL = _DEFAULT["ZM_REG_COMMIT_CANCEL"]
REG_COMMIT_STATUS = _DEFAULT["ZM_REG_COMMIT_STATUS"]
REG_COMMIT_LEAD = _DEFAULT["ZM_REG_COMMIT_LEAD"]
REG_SH_FORMAT = _DEFAULT["ZM_REG_SH_FORMAT"]
REG_SH_CD_BANK = _DEFAULT["ZM_REG_SH_CD_BANK"]
REG_SH_TAPS = _DEFAULT["ZM_REG_SH_TAPS"]
REG_SH_NPHASE = _DEFAULT["ZM_REG_SH_NPHASE"]
ACTIVE_OFFSET = _DEFAULT["ZM_ACTIVE_OFFSET"]
REG_ING_SKEW = _DEFAULT["ZM_REG_ING_SKEW"]
REG_TR_SLIPS = _DEFAULT["ZM_REG_TR_SLIPS"]
REG_TR_FREQ = _DEFAULT["ZM_REG_TR_FREQ"]
REG_SYNC_SEED_X = _DEFAULT["ZM_REG_SYNC_SEED_X"]
REG_SYNC_SEED_Y = _DEFAULT["ZM_REG_SYNC_SEED_Y"]
REG_MON_LOS = _DEFAULT["ZM_REG_MON_LOS"]
REG_MON_WATCHDOG = _DEFAULT["ZM_REG_MON_WATCHDOG"]
REG_MON_STATUS = _DEFAULT["ZM_REG_MON_STATUS"]

CTRL_SEQ_EN = 1 << _DEFAULT["ZM_CTRL_SEQ_EN"]
CTRL_ADAPT_EN = 1 << _DEFAULT["ZM_CTRL_ADAPT_EN"]
CTRL_RESTART = 1 << _DEFAULT["ZM_CTRL_RESTART"]
STATUS_LOCKED = 1 << _DEFAULT["ZM_STATUS_LOCKED"]
STATUS_LOS = 1 << _DEFAULT["ZM_STATUS_LOS"]
STATUS_FOUND = 1 << _DEFAULT["ZM_STATUS_FOUND"]
SEQ_W = _DEFAULT["ZM_SEQ_W"]
SEQ_LOCKED = _DEFAULT["ZM_SEQ_LOCKED"]
CAUSE_CODE_MASK = (1 << _DEFAULT["ZM_CAUSE_W"]) - 1

COMMIT_ARMED = 1 << _DEFAULT["ZM_COMMIT_ARMED"]
COMMIT_DONE = 1 << _DEFAULT["ZM_COMMIT_DONE"]
COMMIT_DEFERRED = 1 << _DEFAULT["ZM_COMMIT_DEFERRED"]
COMMIT_REFUSED = 1 << _DEFAULT["ZM_COMMIT_REFUSED"]
COMMIT_UNLOCKED = 1 << _DEFAULT["ZM_COMMIT_UNLOCKED"]
COMMIT_OFFBOUND = 1 << _DEFAULT["ZM_COMMIT_OFFBOUND"]

WIN_CD_BASE = _DEFAULT["ZM_WIN_CD_BASE"]
WIN_TAP_BASE = _DEFAULT["ZM_WIN_TAP_BASE"]

TAG_TOK = _DEFAULT["ZM_TAG_TOK"]
TAG_SOF = _DEFAULT["ZM_TAG_SOF"]
TAG_SF = _DEFAULT["ZM_TAG_SF"]
TAG_BEAT = _DEFAULT["ZM_TAG_BEAT"]
SF_W = _DEFAULT["ZM_SF_W"]
BEAT_W = _DEFAULT["ZM_BEAT_W"]
SYM_ONE = _DEFAULT["ZM_SYM_ONE"]
TAP_ONE = _DEFAULT["ZM_TAP_ONE"]
CD_ONE = _DEFAULT["ZM_CD_ONE"]
SEED_X = _DEFAULT["ZM_SEED_X"]
SEED_Y = _DEFAULT["ZM_SEED_Y"]

# Window layout of the CD banks and the tap memory, from the unit specifications.
CD_BANK_WORDS = 512
TAP_FILTER_STRIDE = 32
TAP_PUSH_INDEX = 264
TAP_PUSH_TAPS = 1
AGC_TARGET_RMS = 512
