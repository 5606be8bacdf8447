"""Register offsets read from the C header that software includes."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "vt_dmc_regs.h"

_OBJECT = re.compile(r"^#define\s+(\w+)\s+(.+?)\s*$")
_FUNCTION = re.compile(r"^#define\s+(\w+)\((\w+)\)\s+(.+?)\s*$")


class RegHeader:
    """Object-like and one-argument macros of the header, evaluated on demand."""

    def __init__(self, path=HEADER):
        self.objects = {}
        self.functions = {}
        for line in Path(path).read_text().splitlines():
            line = re.sub(r"/\*.*?\*/", "", line).strip()
            match = _FUNCTION.match(line)
            if match:
                self.functions[match.group(1)] = (match.group(2), match.group(3))
                continue
            match = _OBJECT.match(line)
            if match and not match.group(1).endswith("_H"):
                self.objects[match.group(1)] = match.group(2)

    def _python(self, text):
        return re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", text)

    def _namespace(self):
        namespace = {"__builtins__": {}}
        for name, (arg, body) in self.functions.items():
            namespace[name] = eval(f"lambda {arg}: {self._python(body)}", namespace)
        for name, body in self.objects.items():
            namespace[name] = eval(self._python(body), namespace)
        return namespace

    def value(self, expression):
        """Evaluate a macro name or call, for example `VT_QOS_QCAP(3)`."""
        return int(eval(self._python(expression), self._namespace()))

    def __getattr__(self, name):
        if name.startswith("VT_"):
            return self.value(name)
        raise AttributeError(name)

