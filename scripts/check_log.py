#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dv" / "model"))

from pmd_model.check_log import main  # noqa: E402

sys.exit(main())
