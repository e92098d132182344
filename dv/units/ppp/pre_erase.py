#!/usr/bin/env python3
"""Writes the ERASE and FREEZE scenario of tb_ppp into the test folder."""

import sys

from ppp_stim import main

sys.argv += ["--scenario", "erase"]
main()
