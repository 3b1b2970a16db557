# =============================================================================
# conftest.py : order of the whole suite on parallel workers
# =============================================================================

# The long top-level runs start first and the many short unit tests last,
# so the workers of a parallel run finish together. Within a group the
# order of collection is kept.
FIRST = (("test_top.py", "test_top_8ch"),
         ("test_top.py", "test_top"),
         ("test_host_variant.py", None))


def _rank(item):
    for rank, (file_name, function) in enumerate(FIRST):
        if item.path.name == file_name and function in (None, item.originalname):
            return rank
    return len(FIRST)


def pytest_collection_modifyitems(config, items):
    items.sort(key=_rank)
