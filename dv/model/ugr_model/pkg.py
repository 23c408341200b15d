import functools
import pathlib
import re

PKG_PATH = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "ugr_pkg.sv"

_PARAM = re.compile(r"localparam\s+(?:int\s+unsigned|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;{]+);")
_ENUM = re.compile(r"typedef\s+enum\s+logic\s*(?:\[[^\]]*\])?\s*\{([^}]*)\}\s*(\w+)\s*;", re.S)
_VECTOR = re.compile(r"localparam\s+logic\s*\[[^\]]*\]\s+(\w+)\s*=\s*\{([^}]*)\}\s*;", re.S)
_ENUM_ITEM = re.compile(r"(\w+)\s*=\s*([0-9]*'[bdh][0-9a-fA-F_]+|\d+)")


def _literal(text, names):
    text = text.strip()
    text = re.sub(r"\d*'([bdh])([0-9a-fA-F_]+)",
                  lambda m: str(int(m.group(2).replace("_", ""),
                                    {"b": 2, "d": 10, "h": 16}[m.group(1)])),
                  text)
    text = re.sub(r"\b[A-Z][A-Z0-9_]*\b", lambda m: str(names[m.group(0)]), text)
    text = text.replace("/", "//")
    return int(eval(text, {"__builtins__": {}}))


@functools.lru_cache(maxsize=None)
def constants(path=PKG_PATH):
    source = pathlib.Path(path).read_text()
    source = re.sub(r"//[^\n]*", "", source)
    names = {}
    for name, value in _PARAM.findall(source):
        names[name] = _literal(value, names)
    for name, body in _VECTOR.findall(source):
        names[name] = [_literal(item, names) for item in body.split(",")]
    for body, enum_name in _ENUM.findall(source):
        for item, value in _ENUM_ITEM.findall(body):
            names[item] = _literal(value, names)
    return names


def const(name):
    return constants()[name]
