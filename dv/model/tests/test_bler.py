import pytest

from lmt_model import bler


# one case per (K, E) pair and leaf kind, so make bler runs them side by side
@pytest.mark.bler
@pytest.mark.parametrize("point", bler.POINTS, ids=[point[0].replace(" ", "_") for point in bler.POINTS])
@pytest.mark.parametrize("leaves", ["special", "bit"])
def test_fixed_point_loss_against_float_scl(leaves, point):
    losses = bler.run(frames=10000, leaves=leaves, points=[point])
    loss = losses[point[0]]
    assert loss is not None, f"{point[0]}: BLER {bler.TARGET_BLER} not bracketed"
    assert loss <= bler.LOSS_LIMIT_DB, f"{point[0]}: loss {loss:.2f} dB"


# the retry gain has no target, so a case fails only when a crossing is not bracketed
@pytest.mark.bler
@pytest.mark.parametrize("point", bler.POINTS, ids=[point[0].replace(" ", "_") for point in bler.POINTS])
@pytest.mark.parametrize("list_size", bler.RETRY_LIST_SIZES)
def test_retry_gain(list_size, point):
    gains = bler.run_retry(frames=10000, points=[point], list_sizes=[list_size])
    assert gains[point[0], list_size] is not None, f"{point[0]} L = {list_size}: BLER {bler.TARGET_BLER} not bracketed"


@pytest.mark.bler
@pytest.mark.parametrize("flips", [0, bler.RETRY_FLIPS])
def test_search_mix_false_alarms(flips):
    hits, candidates, decodes = bler.false_alarms(2000, flips)
    assert candidates == 2000 * 36
    assert decodes >= candidates
