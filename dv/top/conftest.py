"""Pytest setup for the Python unit tests of the top-level testbench."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))

# The cocotb test modules run only inside a simulator
collect_ignore_glob = ["test_top_*.py"]
