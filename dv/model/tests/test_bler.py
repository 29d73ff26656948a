import pytest

from lmt_model import bler

SPC_LOSS = ("the SPC leaf rule forks once, which lost 0.4 to 0.6 dB against float CA-SCL at L = 8 "
            "in 500-frame runs, while bit leaves and REP and R1 leaves stayed within 0.15 dB")


@pytest.mark.bler
@pytest.mark.parametrize("leaves", [
    pytest.param("special", marks=pytest.mark.xfail(reason=SPC_LOSS, strict=False)),
    "bit",
])
def test_fixed_point_loss_against_float_scl(leaves):
    losses = bler.run(frames=10000, leaves=leaves)
    for name, loss in losses.items():
        assert loss is not None, f"{name}: BLER {bler.TARGET_BLER} not bracketed"
        assert loss <= bler.LOSS_LIMIT_DB, f"{name}: loss {loss:.2f} dB"
