# The four-tile builds are the longest, so the files that build them go to workers first. The other
# four-tile files follow at once and wait for the builds, which use every core meanwhile, so their
# runs start as soon as a build is done.
FIRST = (
    "dv/system/test_four_tile.py",
    "dv/system/test_mixed_tiles.py",
    "dv/system/test_four_tile_network.py",
    "dv/system/test_mixed_queues.py",
    "dv/system/test_four_tile_random.py",
    "dv/system/test_ecc_system.py",
)


def rank(item):
    path = item.nodeid.split("::")[0]
    return FIRST.index(path) if path in FIRST else len(FIRST)


def pytest_collection_modifyitems(items):
    items.sort(key=rank)
