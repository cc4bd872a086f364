#!/usr/bin/env python3
"""Write the cases of a one-link tracker unit test with the full-size generator"""
import os
import runpy
import sys

sys.argv[0] = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "trk", "gen.py")
runpy.run_path(sys.argv[0], run_name="__main__")
