"""Synthetic detector physics: attenuation curves, step wedges and dead time.

The attenuation curves are simple analytic shapes (a photoelectric E^-3 term, a flat
scatter term and an iodine K edge) chosen to look plausible, not tabulated data.
"""

import numpy as np

MATERIAL_NAMES = ("water", "iodine", "calcium")
IODINE_K_EDGE_KEV = 33.2

# photoelectric and scatter terms at 60 keV, per unit of line integral
_PHOTO = {"water": 0.02, "iodine": 0.25, "calcium": 0.45}
_SCATTER = {"water": 0.18, "iodine": 0.01, "calcium": 0.12}


def bin_energies(bins, low=25.0, high=120.0):
    """Mean energy (keV) of each counter bin, spread evenly over the spectrum."""
    edges = np.linspace(low, high, bins + 1)
    return 0.5 * (edges[:-1] + edges[1:])


def attenuation(material, energy):
    """Linear attenuation per unit line integral of a basis material."""
    energy = np.asarray(energy, dtype=np.float64)
    photo = _PHOTO[material] * (60.0 / energy) ** 3
    if material == "iodine":
        photo = photo * np.where(energy >= IODINE_K_EDGE_KEV, 1.0, 0.18)
    return photo + _SCATTER[material] * (60.0 / energy) ** 0.3


def attenuation_matrix(bins, materials, energies=None):
    """mu[b, m] for the first `materials` basis materials (cycled past three)."""
    energies = bin_energies(bins) if energies is None else energies
    names = [MATERIAL_NAMES[m % 3] for m in range(materials)]
    mu = np.stack([attenuation(n, energies) for n in names], axis=1)
    # extra materials beyond three get a scaled copy so that the fit stays solvable
    for m in range(3, materials):
        mu[:, m] *= 1.0 + 0.25 * (m // 3)
    return mu


def bin_transmission(bins, materials, thickness, sub_energies=4, low=25.0, high=120.0, shift=1.0):
    """Transmitted fraction of every bin behind line integrals (samples, materials).

    Each bin is a flat spectrum sampled at sub_energies points, so that the bin's line
    integral bends with thickness (beam hardening) and the polynomial has work to do.
    """
    edges = np.linspace(low, high, bins + 1) * shift
    thickness = np.atleast_2d(np.asarray(thickness, dtype=np.float64))
    out = np.zeros((thickness.shape[0], bins))
    for b in range(bins):
        step = (edges[b + 1] - edges[b]) / sub_energies
        energies = edges[b] + step * (np.arange(sub_energies) + 0.5)
        mu = attenuation_matrix(bins, materials, energies=energies)
        out[:, b] = np.exp(-(thickness @ mu.T)).mean(axis=1)
    return out


def step_wedge(materials, steps=(8, 5, 5), maxima=(20.0, 1.0, 2.0)):
    """Every combination of material steps: array (samples, materials) of line integrals."""
    axes = []
    for m in range(materials):
        count = steps[m] if m < len(steps) else 3
        top = maxima[m] if m < len(maxima) else 1.0
        axes.append(np.linspace(0.0, top, count))
    grid = np.meshgrid(*axes, indexing="ij")
    return np.stack([g.ravel() for g in grid], axis=1)


def dead_time_measured(true_total, tau, paralyzable=False):
    """Measured total for a true total count (counts per frame, tau per count)."""
    true_total = np.asarray(true_total, dtype=np.float64)
    if paralyzable:
        return true_total * np.exp(-true_total * tau)
    return true_total / (1.0 + true_total * tau)


def dead_time_gain(measured_total, tau, paralyzable=False):
    """True over measured count as a function of the measured total."""
    measured = np.asarray(measured_total, dtype=np.float64)
    if not paralyzable:
        return 1.0 / np.maximum(1.0 - measured * tau, 1e-6)
    # lower branch of m = n exp(-n tau), solved by Newton steps from n = m
    limit = 1.0 / (np.e * tau)
    m = np.minimum(measured, 0.999 * limit)
    n = m.copy()
    for _ in range(60):
        f = n * np.exp(-n * tau) - m
        df = (1.0 - n * tau) * np.exp(-n * tau)
        n = n - f / np.maximum(df, 1e-12)
    return np.where(measured > 0, n / np.maximum(m, 1e-12), 1.0)


def measured_counts(rng, true_mean, tau, paralyzable=False):
    """Poisson counts of every bin, thinned by the dead-time loss of the pixel total.

    true_mean: array (..., bins) of expected true counts.  Returns uint16 counts.
    """
    true_counts = rng.poisson(true_mean).astype(np.float64)
    total = true_counts.sum(axis=-1, keepdims=True)
    ratio = np.where(total > 0, dead_time_measured(total, tau, paralyzable) / np.maximum(total, 1), 1)
    return np.clip(np.rint(true_counts * ratio), 0, 0xFFFF).astype(np.int64)
