import pytest

from lmt_model import bler


@pytest.mark.bler
@pytest.mark.parametrize("leaves", ["special", "bit"])
def test_fixed_point_loss_against_float_scl(leaves):
    losses = bler.run(frames=10000, leaves=leaves)
    for name, loss in losses.items():
        assert loss is not None, f"{name}: BLER {bler.TARGET_BLER} not bracketed"
        assert loss <= bler.LOSS_LIMIT_DB, f"{name}: loss {loss:.2f} dB"
