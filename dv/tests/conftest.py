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


# Test items by their run time in the instrumented run, slowest first, as prefixes of their
# ids under dv/tests
LONGEST_FIRST = [
    "top/test_top_acquisition.py::test_top[test_acquisition-sweep]",
    "top/test_top_acquisition.py::test_top[test_acquisition-single]",
    "top/test_top_acquisition.py::test_top[test_acquisition-split]",
    "top/test_top_acquisition.py::test_top[test_acquisition-tail]",
    "top/test_top_acquisition.py::test_top[test_acquisition-others]",
    "top/test_top_acquisition.py::test_top[test_acquisition-cases]",
    "top/test_top_acquisition.py::test_top[test_acquisition-latency]",
    "top/test_top_",
    "units/",
]


# Slowest first, so that the workers end together. Items not in the list keep their order
# behind the listed ones, the simulations ahead of the Python-only checks.
def pytest_collection_modifyitems(session, config, items):
    def rank(item):
        name = item.nodeid.split("dv/tests/", 1)[-1]
        for index, prefix in enumerate(LONGEST_FIRST):
            if name.startswith(prefix):
                return index
        return len(LONGEST_FIRST) + (1 if name.startswith(("model/", "top/test_model")) else 0)

    items.sort(key=rank)
