# =============================================================================
# conftest.py : markers of the top-level tests
# =============================================================================


def pytest_configure(config):
    config.addinivalue_line("markers", "long: runs of many columns, deselect with -m 'not long'")
