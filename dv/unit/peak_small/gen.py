#!/usr/bin/env python3
"""Stimulus and expected results for the reduced peak search, by the unit's own generator."""
import runpy
import sys
from pathlib import Path

# Run the peak unit's generator with the same arguments
sys.argv[0] = str(Path(__file__).resolve().parent.parent / "peak" / "gen.py")
runpy.run_path(sys.argv[0], run_name="__main__")
