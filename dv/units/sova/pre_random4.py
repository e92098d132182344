#!/usr/bin/env python3
"""Writes the random4 scenario of tb_sova into the test folder."""

from sova_stimulus import run

run("random4")
