# The two four-tile builds are the longest, so the files that build them go to workers first, and the
# other files that share the builds come last, when the builds are likely done.
FIRST = ("dv/system/test_four_tile.py", "dv/system/test_mixed_tiles.py")
LAST = ("dv/system/test_four_tile_network.py", "dv/system/test_four_tile_random.py", "dv/system/test_ecc_system.py")


def rank(item):
    path = item.nodeid.split("::")[0]
    if path in FIRST:
        return FIRST.index(path)
    if path in LAST:
        return len(FIRST) + 1 + LAST.index(path)
    return len(FIRST)


def pytest_collection_modifyitems(items):
    items.sort(key=rank)
