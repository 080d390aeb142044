"""Float64 references for the material outputs and the log."""

import numpy as np

from pmd_model.arith import postorder


def material_reference(cfg, degree, slots, x, out_shift):
    """F / 2^OUT_SHIFT per material, F = sum_v c_v prod(u) in float64 on u = x / 2^16."""
    u = np.asarray(x, dtype=np.float64) / 65536.0
    values = np.zeros(cfg.MATERIALS)
    for p, node in enumerate(postorder(cfg.BINS, degree)):
        term = float(np.prod([u[j] for j in node])) if node else 1.0
        for m in range(cfg.MATERIALS):
            values[m] += slots[cfg.slot_groups * p + m] * term
    return values / np.power(2.0, np.asarray(out_shift[: cfg.MATERIALS], dtype=np.float64))


def material_error(cfg, degree, slots, x, out_shift, outputs):
    """Per-material |output - reference| in LSB, or None where the reference clips."""
    reference = material_reference(cfg, degree, slots, x, out_shift)
    errors = []
    for m, (out, ref) in enumerate(zip(outputs, reference)):
        errors.append(None if abs(ref) > 32767 else abs(out - ref))
    return errors


def worst_material_error(cfg, samples):
    """Worst error over samples of (degree, slots, x, out_shift, outputs).

    Returns (worst LSB, the sample index, the material, checked count).  Samples whose
    reference lies outside signed 16 bits are not counted.
    """
    worst, where, checked = 0.0, None, 0
    for n, (degree, slots, x, out_shift, outputs) in enumerate(samples):
        for m, err in enumerate(material_error(cfg, degree, slots, x, out_shift, outputs)):
            if err is None:
                continue
            checked += 1
            if err > worst:
                worst, where = err, (n, m)
    return worst, where, checked


def log_reference(n):
    """round(ln(n) * 4096) in float64, the log unit's target."""
    return np.log(np.asarray(n, dtype=np.float64)) * 4096.0


def error_bound(cfg, degree, out_shift):
    """The specified bound on |out - F/2^s| without saturation."""
    return 0.5 + 0.5 * (cfg.terms(degree) - 1) / (1 << out_shift)



def beats_error(cfg, beats, coefficients):
    """Worst |out - F / 2^s| over the model's pixel beats (OutBeat with its info).

    Pads and pixels with RANGE or CLIPPED are left out, since the bound assumes no
    saturation.  Returns (worst LSB, pixels checked).
    """
    worst, checked = 0.0, 0
    for beat in beats:
        info = beat.info
        if info.get("kind") != "pixel" or info["flags"] & 0x50:
            continue
        reference = material_reference(cfg, info["degree"], coefficients[info["group"]], info["x"],
                                       info["out_shift"])
        worst = max([worst] + [abs(o - r) for o, r in zip(info["materials"], reference)])
        checked += 1
    return worst, checked
