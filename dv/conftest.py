def pytest_collection_modifyitems(items):
    # The four-tile harness has the longest build, so its file goes to a worker first.
    items.sort(key=lambda item: not item.nodeid.startswith("dv/system/test_four_tile.py"))
