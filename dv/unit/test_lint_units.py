"""Verilator -Wall and slang lint of single units, so a width slip fails a test of its own."""

import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]


def lint_clean(build, top):
    run = subprocess.run(["bash", "scripts/lint.sh", build, top], cwd=ROOT, capture_output=True,
                         text=True, timeout=900)
    assert run.returncode == 0, run.stdout + run.stderr
    assert f"lint {build} {top}: clean" in run.stdout


@pytest.mark.parametrize("build", ["large", "small"])
def test_lint_ffe(build):
    lint_clean(build, "fm_ffe")


@pytest.mark.parametrize("build", ["large", "small"])
def test_lint_sova(build):
    lint_clean(build, "fm_sova")
