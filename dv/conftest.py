"""pytest set-up for dv/.

The cocotb test modules in dv/tests run inside a simulator, not under pytest:
pytest leaves them alone and collects dv/runner.py, which builds the design
and runs each of them as one case per simulator and parameter set.
"""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
RUNNER = HERE / "runner.py"

# test code imports dv.model and dv.env from the repository root
if str(HERE.parent) not in sys.path:
    sys.path.insert(0, str(HERE.parent))

collect_ignore = ["tests"]


def pytest_configure(config):
    config.addinivalue_line("markers", "xdist_group(name): cases that share a build")


def pytest_collect_file(file_path, parent):
    # runner.py is no test_*.py file; collect it unless it was named itself
    if file_path == RUNNER and not parent.session.isinitpath(file_path):
        return pytest.Module.from_parent(parent, path=file_path)
    return None
