"""Synthetic calibration sets, their memory images and float64 references.

Example::

    from pmd_model import Config, Memory
    from pmd_cal import make_calibration

    cfg = Config()
    cal = make_calibration(cfg, degree=3, group_count=4, seed=1)
    mem = Memory()
    builder = cal.place(mem, desc_base=0x1000, data_base=0x10000)
    # program DEGREE, FLUX_REF, RATE_SHIFT and OUT_SHIFT from cal.params(),
    # DESC_BASE = 0x1000, DESC_COUNT = builder.count, then START
"""

import os

# Small solves are far slower with a threaded BLAS on a loaded machine.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

from .generate import (Calibration, block_air, block_calibration, block_front_end,  # noqa: F401
                       block_groups, fit_coefficients, make_calibration, pile_up, pileup_table,
                       rate_table)
from .images import (AIR, BAD, COEF, MAP, PILEUP, RATE, ListBuilder, air_image,  # noqa: F401
                     bad_image, coef_image, descriptor, map_image, pileup_image, rate_image)
from .reference import (beats_error, error_bound, material_reference, material_error,  # noqa: F401
                        worst_material_error)
