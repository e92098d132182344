#!/usr/bin/env python3
"""Servo front case with the limits scenario."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.argv += ["--scenario", "limits"]

import srv_front_case  # noqa: E402

srv_front_case.main()
