"""Verilator -Wall and slang lint of single units, so a width slip fails a test of its own."""

import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("top", ["fm_ffe"])
def test_unit_lint_clean(build, top):
    run = subprocess.run(["bash", "scripts/lint.sh", build, top], cwd=ROOT, capture_output=True,
                         text=True, timeout=900)
    assert run.returncode == 0, run.stdout + run.stderr
    assert f"lint {build} {top}: clean" in run.stdout
