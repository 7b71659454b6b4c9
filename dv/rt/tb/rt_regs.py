import re
from pathlib import Path

PACKAGE = Path(__file__).resolve().parents[3] / "rtl" / "rt" / "ep_rt_reg_pkg.sv"

_PARAM = re.compile(r"localparam\s+(?:logic\s*\[[^\]]*\]|int\s+unsigned)\s+(\w+)\s*=\s*([^;]+);")


def _number(text):
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"\d*'([hdb])([0-9a-fA-F]+)", text)
    if sized:
        return int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
    return int(text, 0)


class RtRegs:
    """Constants of the register package by name without the Rt prefix
    (RtRegCtrl is RegCtrl)."""

    def __init__(self, path=PACKAGE):
        self.names = {}
        for name, value in _PARAM.findall(Path(path).read_text()):
            self.names[name] = _number(value)
        if "RtRegCtrl" not in self.names:
            raise ValueError(f"{path}: no register offsets")

    def __getattr__(self, name):
        try:
            return self.__dict__["names"]["Rt" + name]
        except KeyError:
            raise AttributeError(name) from None


REGS = RtRegs()

# message ram window and its map
RAM_BASE = 0x4000
RAM_BYTES = 0x4000
RAM_WORDS = RAM_BYTES // 2
DESC_BYTES = 16
TABLE_BYTE = 0x400
DATA_BYTE = 0x600


def ram(byte):
    return RAM_BASE + byte


def desc_byte(transmit, subaddress):
    return DESC_BYTES * (int(bool(transmit)) << 5 | subaddress)
