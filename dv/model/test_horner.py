import random

import pytest

from pmd_model import Config
from pmd_model.arith import horner, horner_float, output_round
from pmd_model.logcheck import main as check_log_main

BUILDS = [
    (Config(), 3),
    (Config(), 1),
    (Config(BINS=2, MAX_DEGREE=2), 2),
    (Config(BINS=6, MAX_DEGREE=4, LANES=16), 4),
    (Config(BINS=3, MATERIALS=5, MAX_DEGREE=3, LANES=4), 3),
]


def random_coefficients(rng, cfg, degree):
    """Coefficients whose absolute sum per material stays at most 2^23 - TERMS(d)."""
    terms = cfg.terms(degree)
    budget = ((1 << 23) - terms) // terms
    return [rng.randint(-budget, budget) for _ in range(cfg.slots(degree))]


@pytest.mark.parametrize("cfg,degree", BUILDS)
def test_horner_error_bound(cfg, degree):
    rng = random.Random(1000 + cfg.BINS * 10 + degree)
    worst = 0.0
    checked = 0
    for _ in range(300):
        c = random_coefficients(rng, cfg, degree)
        x = [rng.randrange(1 << 16) for _ in range(cfg.BINS)]
        shifts = [rng.randrange(16) for _ in range(cfg.MATERIALS)]
        results, overflow = horner(cfg, degree, c, x)
        assert not overflow
        exact = horner_float(cfg, degree, c, x)
        for m in range(cfg.MATERIALS):
            reference = exact[m] / (1 << shifts[m])
            if abs(reference) > 32767:
                continue
            out, clipped = output_round(results[m], shifts[m])
            assert not clipped
            error = abs(out - reference)
            bound = 0.5 + 0.5 * (cfg.terms(degree) - 1) / (1 << shifts[m])
            assert error <= bound + 1e-9, (x, m, shifts[m], error, bound)
            if shifts[m] >= 4 or (1 << shifts[m]) > (cfg.terms(degree) - 1) / 3:
                assert error < 2.0
            worst = max(worst, error / bound)
            checked += 1
    assert checked > 100


def test_horner_matches_float_without_rounding():
    # every product exact: x a power of two fraction and coefficients multiples of 2^16
    cfg = Config()
    rng = random.Random(7)
    c = [rng.randint(-40, 40) << 16 for _ in range(cfg.slots(3))]
    x = [1 << 15, 1 << 14, 1 << 13, 0]
    results, overflow = horner(cfg, 3, c, x)
    assert not overflow
    assert results == [round(v) for v in horner_float(cfg, 3, c, x)]


def test_log_check_passes(capsys):
    assert check_log_main() == 0
    assert "log check: PASS" in capsys.readouterr().out
