"""Register offsets and fields read from the software header."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "lmt_regs.h"

_DEFINE = re.compile(r"^\s*#define\s+(\w+)(\((\w+)\))?\s+(.+?)\s*(/\*.*)?$")
_UNSIGNED = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]\b")


def _python_expression(text):
    return _UNSIGNED.sub(r"\1", text)


class Registers:
    """Every #define of the header as an attribute; function-like macros become callables."""

    def __init__(self, path=HEADER):
        self.path = Path(path)
        self.names = {}
        for line in self.path.read_text().splitlines():
            match = _DEFINE.match(line)
            if not match or match.group(1).endswith("_H"):
                continue
            name, _, argument, body = match.group(1), match.group(2), match.group(3), match.group(4)
            expression = _python_expression(body)
            if argument:
                value = eval(f"lambda {argument}: {expression}", {})
            else:
                value = eval(expression, {}, dict(self.names))
            self.names[name] = value
        if not self.names:
            raise RuntimeError(f"no register definitions in {self.path}")

    def __getattr__(self, name):
        try:
            return self.__dict__["names"][name]
        except KeyError:
            raise AttributeError(f"{name} is not defined in {HEADER.name}") from None


def shift_of(mask):
    return (mask & -mask).bit_length() - 1


def get_field(word, mask):
    return (word & mask) >> shift_of(mask)


def put_field(value, mask):
    field = value << shift_of(mask)
    if field & ~mask:
        raise ValueError(f"value {value:#x} does not fit mask {mask:#x}")
    return field


REGS = Registers()
