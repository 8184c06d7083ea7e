import pytest

from .test_four_tile import NETWORK_MODULE, NETWORK_TESTS, known, run


# One simulation per test, so that an assertion stopping one run leaves the others standing
@pytest.mark.parametrize("name", [known(name) for name in NETWORK_TESTS])
def test_four_tile_network(name):
    run([name], module=NETWORK_MODULE)
