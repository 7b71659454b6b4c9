import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "include" / "ep_bc_regs.h"

_DEFINE = re.compile(r"^\s*#define\s+EP_BC_(\w+)\s+(.+?)\s*$")
_UNSIGNED = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]\b")


class Regs:
    """Every name of the register header without its EP_BC_ prefix."""

    def __init__(self, path=HEADER):
        self.path = Path(path)
        self.names = {}
        text = re.sub(r"/\*.*?\*/", "", self.path.read_text(), flags=re.S)
        for line in text.splitlines():
            match = _DEFINE.match(line)
            if not match:
                continue
            name, expression = match.groups()
            expression = _UNSIGNED.sub(r"\1", expression)
            if not re.fullmatch(r"[\s0-9a-fA-FxX()<>|&~+\-*]+", expression):
                raise ValueError(f"{self.path}: cannot evaluate EP_BC_{name} = {expression}")
            self.names[name] = int(eval(expression, {"__builtins__": {}}))
        if not self.names:
            raise ValueError(f"{self.path}: no definitions")

    def __getattr__(self, name):
        try:
            return self.__dict__["names"][name]
        except KeyError:
            raise AttributeError(f"register header has no EP_BC_{name}") from None

    def policy(self, index):
        if not 0 <= index < self.POLICY_COUNT:
            raise IndexError(index)
        return self.POLICY_BASE + self.POLICY_STRIDE * index

    def ram(self, byte):
        return self.RAM_BASE + byte

    def desc(self, index):
        return self.DESC_BASE + self.DESC_STRIDE * index

    def result(self, index):
        return self.desc(index) + self.DESC_RESULT_OFFSET

    def health(self, rt, bus):
        return self.HEALTH_BASE + self.HEALTH_RT_STRIDE * rt + self.HEALTH_BUS_STRIDE * bus

    def minor(self, index):
        return self.MINOR_TABLE_BASE + 4 * index

    def outcome_name(self, code):
        for name, value in self.names.items():
            if name.startswith("OUT_") and value == code:
                return name[4:]
        return f"outcome {code}"

    def event_name(self, code):
        for name, value in self.names.items():
            if name.startswith("EV_") and value == code:
                return name[3:]
        return f"event 0x{code:02x}"


REGS = Regs()

# the released version, major in VERSION bits 15:8 and minor in bits 7:0,
# which the header must give too
VERSION_MAJOR = 1
VERSION_MINOR = 1
VERSION_VALUE = VERSION_MAJOR << 8 | VERSION_MINOR
