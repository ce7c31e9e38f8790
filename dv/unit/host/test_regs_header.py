# ==============================================================================
# test_regs_header.py : C register header against the RTL register package
# ==============================================================================

import re
import shutil
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "host" / "mub_reg_pkg.sv"
HEADER = ROOT / "sw" / "mub_regs.h"

ENUM_PREFIXES = {
    "mub_seq_state_e": ("SEQ_", "MUB_STATE_"),
    "mub_txs_result_e": ("TXS_", "MUB_TXS_RESULT_"),
}


def sv_number(text):
    text = text.replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
        return int(match.group(3), base)
    return int(text)


def package_expectations():
    """C name and value for every offset, field and enumeration of the package."""
    text = PACKAGE.read_text()
    expected = {}

    for name, value in re.findall(r"localparam\s+logic\s+\[11:0\]\s+REG_(\w+)\s*=\s*([\w']+);", text):
        expected[f"MUB_REG_{name}"] = sv_number(value)

    for value in re.findall(r"localparam\s+logic\s+\[31:0\]\s+ID_VALUE\s*=\s*([\w']+);", text):
        expected["MUB_ID_VALUE"] = sv_number(value)

    fields = {}
    for name, kind, value in re.findall(r"localparam\s+int\s+(\w+?)_(LSB|W|BIT)\s*=\s*(\d+);", text):
        fields.setdefault(name, {})[kind] = int(value)
    for name, parts in fields.items():
        if "BIT" in parts:
            assert set(parts) == {"BIT"}, f"{name}: a bit field with a width"
            lsb, width = parts["BIT"], 1
        else:
            assert set(parts) == {"LSB", "W"}, f"{name}: field without both LSB and W"
            lsb, width = parts["LSB"], parts["W"]
        expected[f"MUB_{name}_SHIFT"] = lsb
        expected[f"MUB_{name}_MASK"] = ((1 << width) - 1) << lsb

    for name, value in re.findall(r"localparam\s+int\s+LIMIT_(\w+)\s*=\s*(\d+);", text):
        expected[f"MUB_LIMIT_{name}"] = int(value)

    for body, type_name in re.findall(r"typedef\s+enum\s+logic\s*\[[^\]]*\]\s*\{([^}]*)\}\s*(\w+);", text):
        if type_name not in ENUM_PREFIXES:
            continue
        sv_prefix, c_prefix = ENUM_PREFIXES[type_name]
        for name, value in re.findall(r"(\w+)\s*=\s*([\w']+)", body):
            assert name.startswith(sv_prefix), f"{type_name}: member {name}"
            expected[c_prefix + name[len(sv_prefix):]] = sv_number(value)
    return expected


def header_defines():
    defines = {}
    for name, value in re.findall(r"^#define\s+(MUB_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$", HEADER.read_text(), re.M):
        assert name not in defines, f"{name} defined twice"
        defines[name] = int(value, 0)
    return defines


def test_package_parsed():
    expected = package_expectations()
    assert sum(name.startswith("MUB_REG_") for name in expected) == 63
    assert len(expected) > 150


def test_limits_parsed():
    expected = package_expectations()
    assert sum(name.startswith("MUB_LIMIT_") for name in expected) == 10


def test_every_package_item_in_header():
    expected = package_expectations()
    defines = header_defines()
    missing = sorted(set(expected) - set(defines))
    assert not missing, f"missing in the header: {missing}"
    wrong = {name: (hex(defines[name]), hex(value))
             for name, value in expected.items() if defines[name] != value}
    assert not wrong, f"header value differs from the RTL (header, RTL): {wrong}"


def test_no_header_item_without_rtl():
    expected = package_expectations()
    lines = [line for line in HEADER.read_text().splitlines() if line.startswith("#define MUB_")]
    names = {line.split()[1] for line in lines}
    assert names - {"MUB_REGS_H"} == set(header_defines()), "a define the test cannot parse"
    extra = sorted(set(header_defines()) - set(expected))
    assert not extra, f"in the header but not in the RTL: {extra}"


def test_header_compiles(tmp_path):
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to check the header"
    source = tmp_path / "use.c"
    source.write_text('#include "mub_regs.h"\nunsigned int offset = MUB_REG_AGC_CTRL;\n')
    result = subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-c", "-I", str(HEADER.parent),
                             str(source), "-o", str(tmp_path / "use.o")], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr
