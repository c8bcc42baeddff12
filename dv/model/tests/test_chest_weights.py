# =============================================================================
# test_chest_weights.py : interpolation weight table of the estimator model
# =============================================================================

import numpy as np
import pytest

from vzmodel import chest


def rows():
    for kind in range(len(chest.STENCILS)):
        for lg in (1, 2, 3):
            for f in range(1 << lg):
                yield kind, lg, f, chest.WEIGHT_T[(kind << 5) | ((lg - 1) << 3) | f]


def test_rows_sum_to_one():
    for kind, lg, f, row in rows():
        assert row.sum() == chest.WEIGHT_ONE, (kind, lg, f)


def test_grid_point_taken_unchanged():
    for kind, lg, f, row in rows():
        if f or 0 not in chest.STENCILS[kind]:
            continue
        expect = [chest.WEIGHT_ONE if e == 0 else 0 for e in chest.STENCILS[kind]]
        assert list(row) == expect, (kind, lg)


@pytest.mark.parametrize("lg", (1, 2, 3))
def test_weights_near_lagrange(lg):
    g = 1 << lg
    for kind, lgr, f, row in rows():
        if lgr != lg:
            continue
        nodes = np.array(chest.STENCILS[kind], dtype=float)
        x = f / g
        exact = [np.prod([(x - nodes[j]) / (nodes[i] - nodes[j]) for j in range(4) if j != i])
                 for i in range(4)]
        assert np.abs(row / chest.WEIGHT_ONE - exact).sum() <= 4 * 2.0 ** -16


def test_rows_fit_eighteen_bits():
    assert np.abs(chest.WEIGHT_T).max() < 1 << 17
