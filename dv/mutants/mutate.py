#!/usr/bin/env python3
"""Line classes and one-line faults for the mutation table.

usage: mutate.py lines FILE...        print file, line and class of every line that has a fault
       mutate.py fault FILE LINE CLASS print operator, old text and new text, tab separated
"""

import random
import re
import sys

SKIP = re.compile(
    r"^\s*(//|`|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|input\b|output\b|inout\b"
    r"|localparam\b|parameter\b|typedef\b|import\b|genvar\b|module\b|endmodule\b"
    r"|function\b|endfunction\b|task\b|endtask\b|package\b|endpackage\b|for\b"
    r"|always\w*\b|initial\b|begin\b|end\b|endcase\b|endgenerate\b|return\b"
    r"|\$|[\w:]+\s*:\s*assert\b|assert\b|assume\b|cover\b)"
)
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\s*\(")
CONTROL_WORDS = re.compile(
    r"(valid|ready|_en\b|_en_|enable|state|busy|stall|start|done|last|active|idle|gnt|grant|req|fire"
    r"|push|pop|full|empty|stop|abort|hit)"
)
ENABLE_WORDS = re.compile(r"(valid|ready|_en|enable|stall|start|fire)(_q|_d|_s\d+)?\b")
GENERATE_LABEL = re.compile(r"\bbegin\s*:\s*g_\w*")
RESET_BRANCH = re.compile(r"^(\s*)if\s*\(\s*!\s*rst_n\w*\s*\)")
ASSIGNMENT = re.compile(r"^(\s*(assign\s+)?[^()=<>!]*?[\w\]}])\s+(<=|=)\s+")
ENABLE_CONDITION = re.compile(r"^(\s*(end\s+)?(else\s+)?if\s*\()\s*!?\s*([\w.\[\]]+)\s*(\).*)$")
LITERAL = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b|'([01])\b")

SWAPS = {
    "eq": [("==", "!="), ("!=", "==")],
    "logic": [("&&", "||"), ("||", "&&")],
    "arith": [(" + ", " - "), (" - ", " + ")],
    "relation": [(" < ", " <= "), (" <= ", " < "), (" > ", " >= "), (" >= ", " > ")],
    "bitwise": [(" & ", " | "), (" | ", " & ")],
}
CONTROL_OPERATORS = ["negate", "eq", "logic", "relation", "force_enable", "constant"]
DATA_OPERATORS = ["arith", "bitwise", "constant", "eq", "logic", "relation"]


def region(text):
    """Span of the line that holds an expression."""
    match = CONDITION.match(text)
    if match:
        return match.end() - 1, len(text)
    match = ASSIGNMENT.match(text)
    if match:
        return match.end(), len(text)
    return 0, len(text)


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def bracket_depth(text, end):
    return text[:end].count("[") - text[:end].count("]")


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def faults(text, operator):
    """Every text the operator can make of the line."""
    start, end = region(text)
    head, body = text[:start], text[start:end]
    results = []
    if operator in SWAPS:
        for old, new in SWAPS[operator]:
            for match in re.finditer(re.escape(old), body):
                before = body[max(0, match.start() - 1) : match.start()]
                after = body[match.end() : match.end() + 1]
                if old.strip() in ("==", "!=") and (before in ("=", "!") or after == "="):
                    continue
                if operator in ("arith", "relation") and bracket_depth(body, match.start()) > 0:
                    continue
                results.append(head + body[: match.start()] + new + body[match.end() :])
    elif operator == "constant":
        for match in LITERAL.finditer(body):
            if match.group(4) is not None:
                flipped = "'1" if match.group(4) == "0" else "'0"
            else:
                width, base, digits = match.group(1), match.group(2), match.group(3)
                value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base]) ^ 1
                if base == "b":
                    flipped = f"{width}'b{value:0{len(digits.replace('_', ''))}b}"
                elif base == "h":
                    flipped = f"{width}'h{value:x}"
                else:
                    flipped = f"{width}'d{value}"
            results.append(head + body[: match.start()] + flipped + body[match.end() :])
    elif operator == "negate":
        match = CONDITION.match(text)
        if match and match.group(3) == "if":
            open_index = match.end() - 1
            close_index = closing_paren(text, open_index)
            if close_index > 0:
                inner = text[open_index + 1 : close_index]
                results.append(text[: open_index + 1] + f"!({inner})" + text[close_index:])
    elif operator == "force_enable":
        match = ENABLE_CONDITION.match(text)
        if match and ENABLE_WORDS.search(match.group(4)):
            results.append(match.group(1) + "1'b1" + match.group(5))
        match = ASSIGNMENT.match(text)
        if match and ENABLE_WORDS.search(match.group(1)) and text.rstrip().endswith(";"):
            if text[match.end() :].strip() not in ("1'b1;", "'1;"):
                results.append(text[: match.end()] + "1'b1;")
    return [result for result in results if result != text]


def line_class(text):
    if CONDITION.match(text):
        return "control"
    match = ASSIGNMENT.match(text)
    if match and CONTROL_WORDS.search(match.group(1)):
        return "control"
    return "data"


def eligible(text):
    code = strip_comment(text)
    if not code.strip() or (SKIP.match(code) and not CONDITION.match(code)):
        return None
    kind = line_class(code)
    operators = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
    if any(faults(code, operator) for operator in operators):
        return kind
    return None


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "lines":
        for path in sys.argv[2:]:
            reset_indent = None
            in_function = False
            with open(path, encoding="utf-8") as handle:
                for number, text in enumerate(handle, 1):
                    text = text.rstrip("\n")
                    indent = len(text) - len(text.lstrip())

                    # reset branches are left alone
                    if reset_indent is not None:
                        if indent > reset_indent or not text.strip():
                            continue
                        reset_indent = None
                        if text.strip() == "end":
                            continue
                    if RESET_BRANCH.match(text):
                        reset_indent = indent
                        continue

                    # elaboration-time code is left alone
                    if re.match(r"^\s*function\b", text):
                        in_function = True
                    if in_function:
                        in_function = not re.match(r"^\s*endfunction\b", text)
                        continue
                    if GENERATE_LABEL.search(text):
                        continue

                    kind = eligible(text)
                    if kind:
                        print(f"{path}\t{number}\t{kind}")
        return 0
    if len(sys.argv) == 5 and sys.argv[1] == "fault":
        path, number, kind = sys.argv[2], int(sys.argv[3]), sys.argv[4]
        with open(path, encoding="utf-8") as handle:
            text = strip_comment(handle.read().split("\n")[number - 1])
        operators = list(CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS)
        random.shuffle(operators)
        for operator in operators:
            options = faults(text, operator)
            if options:
                print(f"{operator}\t{text.strip()}\t{random.choice(options).strip()}")
                return 0
        print(f"mutate.py: no fault for {path}:{number}", file=sys.stderr)
        return 1
    print(__doc__.strip(), file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
