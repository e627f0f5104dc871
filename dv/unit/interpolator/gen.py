#!/usr/bin/env python3
"""Copies the committed interpolator table into the test's build folder."""

import shutil
import sys
from pathlib import Path

build = Path(sys.argv[1])
build.mkdir(parents=True, exist_ok=True)
shutil.copy(Path("dv/common/interp_coef.txt"), build / "interp_coef.txt")
