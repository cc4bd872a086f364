#!/usr/bin/env python3
"""Stimulus and expected results for the reduced transform engine, from the full-size generator."""
import runpy
from pathlib import Path

runpy.run_path(str(Path(__file__).resolve().parent.parent / "fft" / "gen.py"), run_name="__main__")
