"""Keeps pytest away from the cocotb test modules, which only run inside the simulator."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))


def pytest_ignore_collect(collection_path, config):
    path = Path(collection_path)
    if path.suffix != ".py":
        return None
    if "@cocotb.test" in path.read_text(errors="ignore"):
        return True
    return None
