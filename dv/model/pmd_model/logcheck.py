"""Check the model's Q4.12 log on every count from 1 to 2^20 - 1 against float64."""

import sys
import time

import numpy as np

from .arith import log_l, log_q412, log_q412_array

LIMIT = 1 << 20
TOLERANCE = 1.0  # LSB of Q4.12


def main():
    start = time.perf_counter()
    counts = np.arange(1, LIMIT, dtype=np.int64)
    model = log_q412_array(counts)
    reference = np.log(counts.astype(np.float64)) * 4096.0
    error = np.abs(model - reference)
    worst = int(np.argmax(error))

    # scalar path on a sample, so the vector form stands for the model
    sample = np.unique(np.concatenate([counts[:4096], counts[-4096:], counts[::977], counts[[worst]]]))
    mismatches = [int(n) for n in sample if log_q412(int(n)) != int(model[n - 1])]
    table_max = max(log_l(n) for n in (1, LIMIT - 1))

    ok = error[worst] <= TOLERANCE and not mismatches and table_max < (1 << 25)
    print(f"counts checked: 1 to {LIMIT - 1} ({counts.size})")
    print(f"worst error: {error[worst]:.4f} LSB at n = {int(counts[worst])} "
          f"(model {int(model[worst])}, float64 {reference[worst]:.4f})")
    print(f"scalar and vector paths agree on {sample.size} counts: {'yes' if not mismatches else mismatches[:5]}")
    print(f"time: {time.perf_counter() - start:.1f} s")
    print(f"log check: {'PASS' if ok else 'FAIL'} (limit {TOLERANCE} LSB)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
