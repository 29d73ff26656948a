"""Bound on how early a special-leaf schedule build ends before its own job can end by early termination."""

import pytest

from lmt_model import construct

# idle issue cycles after every forking leaf, and from the last step of the
# stopping leaf to the job's end, both at L = 1 (a larger list only adds)
FORK_HOLD = 5
END_LAG = 10
# a job's first step comes at least this many cycles after its first leaf is written
FIRST_STEP_LAG = 4


def leaf_steps(schedule, n_log):
    steps = []
    for index, (_, first, size) in enumerate(schedule):
        size_log = size.bit_length() - 1
        if size_log == n_log:
            head = n_log + 1
        elif index == 0:
            head = n_log
        else:
            head = (first & -first).bit_length()
        steps.append(head - size_log)
    return steps


def build_margins():
    seen = set()
    margins = []
    for k_size in range(36, 165):
        for e_size in range(k_size, 1100):
            try:
                code = construct.build("dl", k_size, e_size)
            except ValueError:
                continue
            key = (k_size, code.n_size, code.frozen.tobytes())
            if key in seen:
                continue
            seen.add(key)
            schedule = code.schedule("special")
            check = code.info_positions[int(code.check_position.min())]
            stop = next(i for i, (_, first, size) in enumerate(schedule) if first <= check < first + size)
            forks = sum(1 for (kind, _, _) in schedule[:stop] if kind != construct.R0)
            job_end = sum(leaf_steps(schedule, code.n_log)[: stop + 1]) + FORK_HOLD * forks + FIRST_STEP_LAG + END_LAG
            build_end = len(schedule) - 1
            margins.append((job_end - build_end, k_size, e_size))
    return margins


# Every downlink code is built (about 15,600 distinct frozen sets), which takes
# a few minutes, so the sweep runs outside CI (make sweep).
@pytest.mark.sweep
def test_special_leaf_build_ends_before_early_stop():
    margins = build_margins()
    closest = min(margins)
    print(f"{len(margins)} codes, closest margin {closest[0]} cycles at (K, E) = ({closest[1]}, {closest[2]})")
    assert closest[0] > 0
