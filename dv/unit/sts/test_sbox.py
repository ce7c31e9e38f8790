# ==============================================================================
# test_sbox.py : generated S-box file against its generator and the model
# ==============================================================================

import contextlib
import importlib.util
import io
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl" / "sts"
sys.path.insert(0, str(ROOT / "dv" / "model"))

from mub_model import sts  # noqa: E402


def load_generator():
    spec = importlib.util.spec_from_file_location("gen_sbox", RTL / "gen_sbox.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def test_file_is_generator_output():
    text = io.StringIO()
    with contextlib.redirect_stdout(text):
        load_generator().main()
    assert (RTL / "mub_sts_sbox.sv").read_text() == text.getvalue()


def test_table_matches_model():
    entries = re.findall(r"8'h([0-9a-f]{2}): o_byte = 8'h([0-9a-f]{2});",
                         (RTL / "mub_sts_sbox.sv").read_text())
    table = {int(a, 16): int(s, 16) for a, s in entries}
    assert sorted(table) == list(range(256))
    assert [table[a] for a in range(256)] == [int(s) for s in sts.sbox()]
