# Student's t distribution and the bounds of the leakage tests

import math

FAMILY_ERROR = 1e-3


def student_cdf(t, df):
    """P(T <= t) of Student's t, from the regularized incomplete beta function."""
    x = df / (df + t * t)
    tail = 0.5 * incomplete_beta(df / 2, 0.5, x)
    return 1 - tail if t > 0 else tail


def incomplete_beta(a, b, x):
    if x <= 0 or x >= 1:
        return 0.0 if x <= 0 else 1.0
    front = math.exp(math.lgamma(a + b) - math.lgamma(a) - math.lgamma(b)
                     + a * math.log(x) + b * math.log(1 - x))
    if x > (a + 1) / (a + b + 2):
        return 1 - incomplete_beta(b, a, 1 - x)

    # Lentz's continued fraction
    tiny = 1e-300
    c, d = 1.0, 1 - (a + b) * x / (a + 1)
    d = 1 / (d if abs(d) > tiny else tiny)
    value = d
    for m in range(1, 400):
        for numerator in (m * (b - m) * x / ((a + 2 * m - 1) * (a + 2 * m)),
                          -(a + m) * (a + b + m) * x / ((a + 2 * m) * (a + 2 * m + 1))):
            d = 1 + numerator * d
            d = 1 / (d if abs(d) > tiny else tiny)
            c = 1 + numerator / c
            c = c if abs(c) > tiny else tiny
            value *= c * d
        if abs(c * d - 1) < 1e-15:
            break
    return front * value / a


def threshold(tests, df, family_error=FAMILY_ERROR):
    """Two-sided Bonferroni bound on |t| at the family-wise error rate."""
    upper = 1 - family_error / tests / 2
    low, high = 0.0, 100.0
    for _ in range(200):
        middle = (low + high) / 2
        if student_cdf(middle, df) < upper:
            low = middle
        else:
            high = middle
    return high
