# Generalized minimum distance trials over the RS decoder

from . import rs


def rank(reliabilities):
    """Return block positions, smallest reliability first, ties by position."""
    return sorted(range(len(reliabilities)), key=lambda j: (reliabilities[j], j))


def decode(received, reliabilities, field, nsym, trials=5, erase_step=2, binary=False):
    """Run every trial and pick the first passing candidate.

    Trial i erases the first erase_step x i positions of the ranking. With binary
    set, a trial passes only on a candidate whose symbols are all 0 or 1.
    """
    ranking = rank(reliabilities)
    candidates = []
    passed = []
    details = []
    for trial in range(trials):
        erasures = ranking[:erase_step * trial]
        candidate, ok, detail = rs.decode_trial(received, erasures, field, nsym, binary)
        candidates.append(candidate)
        passed.append(ok)
        details.append(detail)

    chosen = passed.index(True) if any(passed) else None
    return {
        "ranking": ranking,
        "candidates": candidates,
        "passed": passed,
        "details": details,
        "chosen": chosen,
        "decoded": None if chosen is None else candidates[chosen],
    }
