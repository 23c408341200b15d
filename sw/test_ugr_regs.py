"""The firmware header must carry exactly the register map of the RTL package."""

import os
import re
import shutil
import subprocess
import tempfile

import pytest

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
RTL = os.path.join(ROOT, "rtl")
PACKAGE = os.path.join(RTL, "ugr_pkg.sv")
HEADER = os.path.join(ROOT, "sw", "ugr_regs.h")

# package enums that firmware reads from completions, COMMIT_STATUS and STRIPE_STATUS
ENUMS = ("cpl_status_e", "code_err_e", "stripe_state_e")

# helpers of the header that carry no register map fact of their own
HELPERS = {"UGR_BIT", "UGR_FIELD_MASK", "UGR_FIELD_GET", "UGR_FIELD_PUT", "UGR_CHAN_STATUS_GET"}
GUARD = "UGR_REGS_H"

# header names taken from the package enums, which the RTL spells without the prefix
enum_names = set()


def sv_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F]+)", text)
    if match:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        return int(match.group(4), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(f"cannot read the SystemVerilog number {text!r}")


def package_map():
    with open(PACKAGE, encoding="utf-8") as handle:
        source = re.sub(r"//.*", "", handle.read())
    values = {}
    enum_names.clear()
    for match in re.finditer(r"localparam\b[^;=]*?\b(UGR_\w+)\s*=\s*([^;]+);", source):
        values[match.group(1)] = sv_number(match.group(2))
    for match in re.finditer(r"typedef\s+enum\b[^{]*\{([^}]*)\}\s*(\w+)\s*;", source):
        if match.group(2) not in ENUMS:
            continue
        for item in match.group(1).split(","):
            name, _, value = item.partition("=")
            values["UGR_" + name.strip()] = sv_number(value)
            enum_names.add("UGR_" + name.strip())
    missing = [enum for enum in ENUMS if not re.search(r"\}\s*" + enum + r"\s*;", source)]
    assert not missing, f"package has no enum {missing}"
    assert values, "package has no register map"
    return values


def header_defines():
    with open(HEADER, encoding="utf-8") as handle:
        source = handle.read().replace("\\\n", " ")
    plain, derived, functions = {}, {}, {}
    for line in source.splitlines():
        match = re.match(r"\s*#\s*define\s+(\w+)(\(([^)]*)\))?\s*(.*)$", line)
        if not match:
            continue
        name, arguments, body = match.group(1), match.group(3), match.group(4).strip()
        if name == GUARD:
            continue
        if arguments is not None:
            functions[name] = [argument.strip() for argument in arguments.split(",")]
        elif re.fullmatch(r"(0x[0-9a-fA-F]+|\d+)u?", body):
            plain[name] = int(body.rstrip("u"), 0)
        else:
            derived[name] = body
    return plain, derived, functions


def evaluate(expressions):
    """Values of C expressions over the header, computed by the C compiler."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to evaluate the header"
    with tempfile.TemporaryDirectory() as work:
        program = os.path.join(work, "probe.c")
        with open(program, "w", encoding="utf-8") as handle:
            handle.write('#include <stdio.h>\n#include "ugr_regs.h"\nint main(void) {\n')
            for key, expression in expressions.items():
                handle.write(f'  printf("%s %llu\\n", "{key}", (unsigned long long)({expression}));\n')
            handle.write("  return 0;\n}\n")
        binary = os.path.join(work, "probe")
        subprocess.run(
            [compiler, "-std=c99", "-Wall", "-Werror", "-I", os.path.dirname(HEADER), program, "-o", binary],
            check=True,
        )
        output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout
    values = dict(line.split() for line in output.splitlines())
    assert set(values) == set(expressions)
    return {key: int(value) for key, value in values.items()}


@pytest.fixture(scope="module")
def maps():
    return package_map(), header_defines()


def test_same_names_and_values(maps):
    package, (plain, _, _) = maps
    only_package = sorted(set(package) - set(plain))
    only_header = sorted(set(plain) - set(package))
    assert not only_package, f"in the package but not the header: {only_package}"
    assert not only_header, f"in the header but not the package: {only_header}"
    wrong = {name: (plain[name], package[name]) for name in plain if plain[name] != package[name]}
    assert not wrong, f"header and package values differ (header, package): {wrong}"


def test_header_compiles_to_package_values(maps):
    package, (plain, _, _) = maps
    values = evaluate({name: name for name in plain})
    wrong = {name: values[name] for name in values if values[name] != package.get(name)}
    assert not wrong, f"header values differ from the package: {wrong}"


def test_field_masks(maps):
    package, (_, derived, _) = maps
    fields = sorted(name[: -len("_LSB")] for name in package if name.endswith("_LSB"))
    masks = sorted(name[: -len("_MASK")] for name in derived if name.endswith("_MASK"))
    others = sorted(name for name in derived if not name.endswith("_MASK"))
    assert not others, f"header macros of unknown kind: {others}"
    assert fields == masks, f"fields without a mask {sorted(set(fields) - set(masks))}, masks without a field {sorted(set(masks) - set(fields))}"
    values = evaluate({field: field + "_MASK" for field in fields})
    for field in fields:
        width = package.get(field + "_W", 1)
        expected = ((1 << width) - 1) << package[field + "_LSB"]
        assert values[field] == expected, f"{field}_MASK is {values[field]:#x}, expected {expected:#x}"


def test_window_addresses(maps):
    package, (_, _, functions) = maps
    windows = sorted(name for name in package if name.startswith("UGR_WIN_") and not name.endswith("_STRIDE"))
    macros = {name: arguments for name, arguments in functions.items() if name not in HELPERS}
    assert sorted(name[: -len("_ADDR")] for name in macros) == windows, f"windows {windows}, macros {sorted(macros)}"
    used = set()
    expressions, expected = {}, {}
    for window in windows:
        arguments = macros[window + "_ADDR"]
        for trial, indices in enumerate(([0] * len(arguments), [1] * len(arguments), list(range(3, 3 + len(arguments))))):
            address = package[window]
            for argument, index in zip(arguments, indices):
                stride = f"{window}_{argument.upper()}_STRIDE"
                assert stride in package, f"{window}_ADDR takes {argument}, the package has no {stride}"
                used.add(stride)
                address += index * package[stride]
            key = f"{window}_{trial}"
            expressions[key] = f"{window}_ADDR({', '.join(str(index) for index in indices)})"
            expected[key] = address
    strides = {name for name in package if name.startswith("UGR_WIN_") and name.endswith("_STRIDE")}
    assert strides == used, f"strides no macro uses: {sorted(strides - used)}"
    assert evaluate(expressions) == expected


def test_helpers(maps):
    _, (_, _, functions) = maps
    assert HELPERS <= set(functions), f"missing helpers {sorted(HELPERS - set(functions))}"
    values = evaluate(
        {
            "bit": "UGR_BIT(5)",
            "mask": "UGR_FIELD_MASK(4, 3)",
            "wide": "UGR_FIELD_MASK(0, 32)",
            "get": "UGR_FIELD_GET(0x12345678u, 8, 8)",
            "put": "UGR_FIELD_PUT(4, 3, 0xFu)",
            "chan": "UGR_CHAN_STATUS_GET(0x44332211u, 2)",
        }
    )
    assert values == {"bit": 32, "mask": 0x70, "wide": 0xFFFFFFFF, "get": 0x56, "put": 0x70, "chan": 0x33}


def test_rtl_decodes_the_map(maps):
    """Every constant of the map is used by the RTL, so the header is checked against the decode."""
    package, _ = maps
    with open(PACKAGE, encoding="utf-8") as handle:
        package_source = re.sub(r"//.*", "", handle.read())
    sources = []
    for name in sorted(os.listdir(RTL)):
        if name.endswith(".sv") and os.path.join(RTL, name) != PACKAGE:
            with open(os.path.join(RTL, name), encoding="utf-8") as handle:
                sources.append(re.sub(r"//.*", "", handle.read()))
    rtl_source = "\n".join(sources)
    assert rtl_source, "no RTL source besides the package"
    # the counters of one status each are indexed from UGR_STAT_CLEAN by the completion status
    status_counters = {"UGR_STAT_" + name[len("UGR_CPL_"):] for name in package if name.startswith("UGR_CPL_")}
    status_counters.discard("UGR_STAT_CLEAN")
    unused = []
    for name in sorted(package):
        if name in enum_names or name in status_counters:
            continue
        in_rtl = re.search(r"\b" + name + r"\b", rtl_source)
        in_package = len(re.findall(r"\b" + name + r"\b", package_source)) > 1
        if not (in_rtl or in_package):
            unused.append(name)
    assert not unused, f"register map constants that no RTL uses: {unused}"
