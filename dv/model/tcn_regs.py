import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "tcn_hdr_regs.h"

# field widths are not in the header, only shifts and single-bit masks
FIELD_WIDTHS = {
    "STATUS_QUEUE_COUNT": 3,
    "DESC_CTRL_MODE": 2,
    "DESC_CTRL_FRAMES": 4,
    "DESC_CTRL_REF_INDEX": 3,
    "DESC_CTRL_BAYER": 2,
    "DESC_SIZE_WIDTH": 14,
    "DESC_SIZE_HEIGHT": 13,
    "DESC_MERGE_K": 8,
    "DESC_MERGE_PEDESTAL": 12,
    "DESC_LEVELS_CLIP": 12,
    "DESC_LEVELS_CEILING": 16,
    "FRAME_GAIN_GAIN": 12,
    "FRAME_GAIN_EXP": 3,
    "FRAME_NOISE_A": 16,
    "FRAME_NOISE_B": 16,
    "ERR_INFO_RESP": 2,
    "ERR_INFO_TAG": 2,
    "ERR_INFO_CLIENT": 3,
    "ERR_INFO_JOB_ID": 16,
}

_DEFINE = re.compile(r"^\s*#define\s+(\w+)(\(([^)]*)\))?\s+(.+?)\s*$")
_LITERAL = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")


def _to_python(text):
    text = re.sub(r"/\*.*?\*/", "", text)
    return _LITERAL.sub(r"\1", text).strip()


class Registers:
    def __init__(self, path=HEADER):
        self.path = Path(path)
        self.values = {}
        self.functions = {}
        sources = {}
        macros = {}
        for line in self.path.read_text().splitlines():
            match = _DEFINE.match(line)
            if not match:
                continue
            name, _, params, body = match.groups()
            body = _to_python(body)
            if not body:
                continue
            if params is not None:
                macros[name] = ([p.strip() for p in params.split(",")], body)
            else:
                sources[name] = body

        namespace = {}
        for name, (params, body) in macros.items():
            code = "lambda {}: {}".format(", ".join(params), body)
            namespace[name] = eval(code, namespace)
            self.functions[name] = namespace[name]

        # object-like macros may refer to each other in any order
        pending = dict(sources)
        while pending:
            progress = False
            for name, body in list(pending.items()):
                try:
                    value = eval(body, dict(namespace))
                except NameError:
                    continue
                if isinstance(value, int):
                    namespace[name] = value
                    self.values[name] = value
                progress = True
                del pending[name]
            if not progress:
                raise ValueError("unresolved macros: " + ", ".join(pending))

    def __getitem__(self, name):
        if not name.startswith("TCN_"):
            name = "TCN_" + name
        return self.values[name]

    def __getattr__(self, name):
        full = "TCN_" + name
        if full in self.functions:
            return self.functions[full]
        if full in self.values:
            return self.values[full]
        raise AttributeError(name)

    def field(self, name, value):
        width = FIELD_WIDTHS[name]
        if value < 0 or value >= 1 << width:
            raise ValueError(f"{name} value {value} does not fit {width} bits")
        return value << self[name + "_SHIFT"]

    def extract(self, name, word):
        return (word >> self[name + "_SHIFT"]) & ((1 << FIELD_WIDTHS[name]) - 1)

    def flag(self, name, on):
        return self[name] if on else 0


_registers = None


def registers():
    global _registers
    if _registers is None:
        _registers = Registers()
    return _registers


if __name__ == "__main__":
    regs = registers()
    for key in sorted(regs.values, key=lambda k: (regs.values[k], k)):
        print(f"{key:32s} 0x{regs.values[key]:08x}")
    for key in sorted(regs.functions):
        print(f"{key:32s} function")
