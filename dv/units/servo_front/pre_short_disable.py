#!/usr/bin/env python3
"""Servo front case with the short disable scenario."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.argv += ["--scenario", "short_disable"]

import srv_front_case  # noqa: E402

srv_front_case.main()
