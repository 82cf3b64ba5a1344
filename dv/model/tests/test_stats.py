# Student's t quantiles against printed tables

import pytest

from igp_model import stats


@pytest.mark.parametrize("t, df, p", [
    (2.228, 10, 0.975),
    (2.750, 30, 0.995),
    (1.645, 10**7, 0.95),
    (3.291, 10**7, 0.9995),
])
def test_cdf_matches_tables(t, df, p):
    assert stats.student_cdf(t, df) == pytest.approx(p, abs=2e-4)
    assert stats.student_cdf(-t, df) == pytest.approx(1 - p, abs=2e-4)


def test_bonferroni_bound():
    # One test at 10^-3 two-sided is the normal 3.291; more tests raise the bound
    assert stats.threshold(1, 10**7) == pytest.approx(3.2905, abs=1e-3)
    assert stats.threshold(94, 10**7) < stats.threshold(94, 299)
    assert stats.threshold(2, 10**7) == pytest.approx(3.4808, abs=1e-3)
