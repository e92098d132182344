#!/usr/bin/env python3
"""Case of the tlast_missing scenario, see pre_basic.py."""
import subprocess
import sys
from pathlib import Path

sys.exit(subprocess.call([sys.executable, str(Path(__file__).resolve().parent / "pre_basic.py"),
                          *sys.argv[1:], "--scenario", "tlast_missing"]))
